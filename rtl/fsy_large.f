+incdir+rtl
rtl/fsy_pkg.sv
rtl/fsy_shift_table.sv
rtl/fsy_seg_finder.sv
rtl/fsy_suppressor.sv
rtl/fsy_region_pairer.sv
rtl/fsy_compactor.sv
rtl/fsy_road_linker.sv
rtl/fsy_track_fitter.sv
