rtl/kal_pkg.sv
rtl/kal_regs_pkg.sv
rtl/kal_jobq_pkg.sv
rtl/kal_regarray.sv
rtl/kal_axi_rd.sv
rtl/kal_jobq_wr.sv
rtl/kal_jobq_desc.sv
rtl/kal_jobq_fetch.sv
rtl/kal_jobq_engine.sv
rtl/kal_jobq.sv
