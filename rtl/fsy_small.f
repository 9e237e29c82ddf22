+define+FSY_SMALL
+incdir+rtl
rtl/fsy_pkg.sv
