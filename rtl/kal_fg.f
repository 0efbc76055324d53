rtl/kal_pkg.sv
rtl/kal_fg.sv
