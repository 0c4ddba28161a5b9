rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/ICGx1_ASAP7_75t_R.sv
