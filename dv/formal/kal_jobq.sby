[tasks]
safety
progress
reach
fair

[options]
safety: mode prove
safety: depth 3
progress: mode prove
progress: depth 3
reach: mode cover
reach: depth 30
fair: mode cover
fair: depth 64
multiclock off

[engines]
safety: smtbmc yices
progress: smtbmc bitwuzla
reach: smtbmc yices
fair: smtbmc yices

[script]
safety: read_slang -D SYNTHESIS --top kal_jobq_formal kal_pkg.sv kal_regs_pkg.sv kal_jobq_pkg.sv kal_regarray.sv kal_axi_rd.sv kal_jobq_wr.sv kal_jobq_desc.sv kal_jobq_fetch.sv kal_jobq_engine.sv kal_jobq.sv kal_jobq_formal.sv
progress: read_slang -D SYNTHESIS -D KAL_JOBQ_PROGRESS --top kal_jobq_formal kal_pkg.sv kal_regs_pkg.sv kal_jobq_pkg.sv kal_regarray.sv kal_axi_rd.sv kal_jobq_wr.sv kal_jobq_desc.sv kal_jobq_fetch.sv kal_jobq_engine.sv kal_jobq.sv kal_jobq_formal.sv
reach: read_slang -D SYNTHESIS -D KAL_JOBQ_REACH --top kal_jobq_formal kal_pkg.sv kal_regs_pkg.sv kal_jobq_pkg.sv kal_regarray.sv kal_axi_rd.sv kal_jobq_wr.sv kal_jobq_desc.sv kal_jobq_fetch.sv kal_jobq_engine.sv kal_jobq.sv kal_jobq_formal.sv
fair: read_slang -D SYNTHESIS -D KAL_JOBQ_REACH -D KAL_JOBQ_FAIR --top kal_jobq_formal kal_pkg.sv kal_regs_pkg.sv kal_jobq_pkg.sv kal_regarray.sv kal_axi_rd.sv kal_jobq_wr.sv kal_jobq_desc.sv kal_jobq_fetch.sv kal_jobq_engine.sv kal_jobq.sv kal_jobq_formal.sv
prep -top kal_jobq_formal
progress: chformal -assert2assume c:* c:progress_* %d
reach: chformal -assert2assume
fair: chformal -assert2assume

[files]
../../rtl/kal_pkg.sv
../../rtl/kal_regs_pkg.sv
../../rtl/kal_jobq_pkg.sv
../../rtl/kal_regarray.sv
../../rtl/kal_axi_rd.sv
../../rtl/kal_jobq_wr.sv
../../rtl/kal_jobq_desc.sv
../../rtl/kal_jobq_fetch.sv
../../rtl/kal_jobq_engine.sv
../../rtl/kal_jobq.sv
kal_jobq_formal.sv
