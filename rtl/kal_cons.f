rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_regarray.sv
rtl/kal_cons.sv
