rtl/kal_pkg.sv
rtl/kal_tables_pkg.sv
rtl/kal_llr_pkg.sv
rtl/kal_srch_pkg.sv
rtl/kal_regarray.sv
rtl/kal_gold.sv
rtl/kal_pbch_payload.sv
rtl/kal_srch_issue.sv
rtl/kal_srch_rec.sv
rtl/kal_srch_hits.sv
rtl/kal_srch.sv
