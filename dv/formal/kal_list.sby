[tasks]
structure
metrics
reach

[options]
structure: mode prove
structure: depth 4
metrics: mode prove
metrics: depth 4
reach: mode cover
reach: depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
structure: read_slang -D SYNTHESIS --top kal_list_formal kal_pkg.sv kal_tables_pkg.sv kal_regarray.sv kal_crc.sv kal_psum.sv kal_list.sv kal_list_formal.sv
reach: read_slang -D SYNTHESIS --top kal_list_formal kal_pkg.sv kal_tables_pkg.sv kal_regarray.sv kal_crc.sv kal_psum.sv kal_list.sv kal_list_formal.sv
metrics: read_slang -D SYNTHESIS -D KAL_LIST_METRICS --top kal_list_formal kal_pkg.sv kal_tables_pkg.sv kal_regarray.sv kal_crc.sv kal_psum.sv kal_list.sv kal_list_formal.sv
prep -flatten -top kal_list_formal
opt_clean

[files]
../../rtl/kal_pkg.sv
../../rtl/kal_tables_pkg.sv
../../rtl/kal_regarray.sv
../../rtl/kal_crc.sv
../../rtl/kal_psum.sv
../../rtl/kal_list.sv
kal_list_formal.sv
