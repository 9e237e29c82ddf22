+incdir+rtl
rtl/fsy_pkg.sv
