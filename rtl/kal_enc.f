rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_enc_pkg.sv
rtl/kal_ram_2p.sv
rtl/kal_enc_crc.sv
rtl/kal_enc_polar.sv
rtl/kal_enc_rm.sv
rtl/kal_enc_out.sv
rtl/kal_enc.sv
