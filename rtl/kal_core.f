rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_regarray.sv
rtl/kal_fg.sv
rtl/kal_tree_row.sv
rtl/kal_tree.sv
rtl/kal_leaf.sv
rtl/kal_sort.sv
rtl/kal_crc.sv
rtl/kal_psum.sv
rtl/kal_list.sv
rtl/kal_dec.sv
rtl/kal_core.sv
