+incdir+rtl
rtl/sim/fsy_macro_model.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_256x34.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_2048x39.sv
