rtl/kal_pkg.sv
rtl/kal_dec.sv
