[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 40
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top kal_jobq_formal kal_pkg.sv kal_regs_pkg.sv kal_jobq_pkg.sv kal_regarray.sv kal_axi_rd.sv kal_jobq_wr.sv kal_jobq_desc.sv kal_jobq.sv kal_jobq_formal.sv
prep -top kal_jobq_formal

[files]
../../rtl/kal_pkg.sv
../../rtl/kal_regs_pkg.sv
../../rtl/kal_jobq_pkg.sv
../../rtl/kal_regarray.sv
../../rtl/kal_axi_rd.sv
../../rtl/kal_jobq_wr.sv
../../rtl/kal_jobq_desc.sv
../../rtl/kal_jobq.sv
kal_jobq_formal.sv
