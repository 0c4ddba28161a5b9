# per-build parameters of tmg_top, in the -GNAME=VALUE form that every tool
# here accepts
PARAMS_large :=
PARAMS_small := -GN_OUT=2 -GN_RO=1 -GN_THR=4 -GIMEM_DEPTH=1024

# simulation
SIM_EXE := poppy
SIM = $(SIM_EXE) sim --seed $(SEED)

# the module named in $(1) and everything below it start from values drawn
# from the seed, so the design cannot lean on an initial value
SIM_RANDOM_START = --two-state=random:$(SEED) --two-state-module $(1)

# $(1) file list, $(2) module under test
SIM_UNIT = $(SIM) $(call SIM_RANDOM_START,$(2)) --top tb -f $(1)

# gate netlists with the kit's cell models, timing checks off. the flops
# start unknown, or with SIM_NETLIST_RANDOM from values drawn from the seed.
SIM_NETLIST = $(SIM) -nospecify --threads 2
SIM_NETLIST_RANDOM = -initreg random:$(SEED)

# lines of a simulation log that mark an error
SIM_ERROR_LINE := ^(ERROR|FATAL)\b|: error:

# elaboration check, $(1) file list, $(2) parameters
ELAB_EXE := gatesyn
ELAB = $(ELAB_EXE) lint --top $(TOP) --rules chip --no-latches --portable --blackbox tmg_clk_gate -f $(1) $(2)

# modules that synthesis keeps whole in the unit runs, so that the unit is
# proved module by module. the envelope slot and interpolator are kept
# although they take the slot's gated clock at a port, because flattened
# into tmg_env they stop the guide of its check at the first step. their
# checks run without the control rule. tmg_nco and tmg_ro_tone stay flat,
# since their units' tops prove them with the control rule. each output
# sample of the predistorter is kept, so that no check holds more than the
# 24 products of one sample. the readout lane keeps its frame multipliers,
# because the tone multipliers of its frame unit sit behind the source
# selects, and flattened into tmg_frame they left its check without a
# verdict in the hour.
export SYNTH_KEEP_tmg_lane := tmg_env tmg_env_slot tmg_env_interp tmg_frame tmg_mix tmg_pd tmg_pd_sample tmg_tq \
	tmg_nco_table tmg_ram_sp
export SYNTH_KEEP_tmg_ro := tmg_frame tmg_frame_mul tmg_tq tmg_nco_table

# synthesis, $(1) top module, $(2) file list, $(3) output folder,
# $(4) parameters, $(5) modules left as black boxes. with a run record the
# exit status tells the end of the run, so a constraint that synthesis
# cannot apply (SDC-002, otherwise a warning) fails the run.
SYNTH_EXE := gatesyn
SYNTH = $(SYNTH_EXE) --run-record $(3)/synth.run.json tools/synth.tcl $(1) $(2) syn/tmg.sdc $(3) $(4) \
	$(addprefix -blackbox=,$(5))

# layout under the OpenROAD flow scripts, $(1) netlist, $(2) work folder,
# $(3) top module
PNR_EXE := laypnr
PNR = $(MAKE) -j1 -C $(2) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	DESIGN_NAME=$(3) OPENROAD_EXE=$$(command -v $(PNR_EXE)) SYNTH_NETLIST_FILES=$(abspath $(1))

# skew limit of the lane and readout lane trees, an option of laypnr's own
# clock_tree_synthesis. without one the trees ended at 439 and 355 ps of
# skew, most of it between the memory macros and the registers. with it
# they ended at 23 and 21 ps.
PNR_BLOCK_CTS_ARGS := -max_skew 60

# the same limit on the small build's top, whose tree is balanced against
# the latency of the blocks' trees that their timing models give
PNR_TOP_CTS_ARGS := -max_skew 60

# equivalence of a routed netlist with its RTL, $(1) synthesis folder,
# $(2) layout folder, $(3) top module, $(4) modules kept as black boxes
EQUIV_EXE := eqcheck
EQUIV = tools/equiv.sh $(1) $(2) $(3) $(4)

# report_power of the power measurement. OpenSTA's own sta had not finished
# the flat lane netlist after 40 minutes, the layout tool took under 10.
POWER_STA := laypnr -exit -no_init -no_splash -threads 2

# figures of synthesis and layout runs, $(1) synth, pnr or corners, $(2) run
# folders
IMPL_SUMMARY = python3 tools/summary.py $(1) --synth $(SYNTH_DIR) $(2)
