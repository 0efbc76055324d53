rtl/kal_pkg.sv
rtl/kal_leaf.sv
