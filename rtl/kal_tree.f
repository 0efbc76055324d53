rtl/kal_pkg.sv
rtl/kal_regarray.sv
rtl/kal_fg.sv
rtl/kal_tree_row.sv
rtl/kal_tree.sv
