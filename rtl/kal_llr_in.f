rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_llr_pkg.sv
rtl/kal_regarray.sv
rtl/kal_ram_1p.sv
rtl/kal_llr_bank.sv
rtl/kal_llr_norm.sv
rtl/kal_llr_in.sv
