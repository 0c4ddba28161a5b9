# sourced by the equivalence scripts. copy_libs FOLDER copies the slow-corner
# cell libraries, unpacked, and the memory macros' libraries into FOLDER and
# lists their file names in the array libs.
copy_libs() {
  local folder=$1 lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM group source_lib macro
  libs=()
  for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
               SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
    source_lib=$(ls "$lib_dir"/asap7sc7p5t_$group.lib*)
    case $source_lib in
      *.gz) gunzip -c "$source_lib" > "$folder/$group.lib" ;;
      *) cp "$source_lib" "$folder/$group.lib" ;;
    esac
    libs+=("$group.lib")
  done
  for macro in fakeram_256x128 fakeram7_128x64; do
    cp "$lib_dir/$macro.lib" "$folder/"
    libs+=("$macro.lib")
  done
}
