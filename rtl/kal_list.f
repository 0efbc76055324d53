rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_regarray.sv
rtl/kal_crc.sv
rtl/kal_psum.sv
rtl/kal_list.sv
