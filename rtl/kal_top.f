rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_llr_pkg.sv
rtl/kal_regs_pkg.sv
rtl/kal_jobq_pkg.sv
rtl/kal_srch_pkg.sv
rtl/kal_enc_pkg.sv
rtl/kal_regarray.sv
rtl/kal_ram_1p.sv
rtl/kal_ram_2p.sv
rtl/kal_regs.sv
rtl/kal_axi_rd.sv
rtl/kal_jobq_desc.sv
rtl/kal_jobq_fetch.sv
rtl/kal_jobq_engine.sv
rtl/kal_jobq_wr.sv
rtl/kal_jobq.sv
rtl/kal_llr_bank.sv
rtl/kal_llr_norm.sv
rtl/kal_llr_in.sv
rtl/kal_gold.sv
rtl/kal_rrec.sv
rtl/kal_cons.sv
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
rtl/kal_pbch_payload.sv
rtl/kal_srch_issue.sv
rtl/kal_srch_rec.sv
rtl/kal_srch_hits.sv
rtl/kal_srch.sv
rtl/kal_enc_crc.sv
rtl/kal_enc_polar.sv
rtl/kal_enc_rm.sv
rtl/kal_enc_out.sv
rtl/kal_enc.sv
rtl/kal_top.sv
