[tasks]
prove
bound
reach

[options]
prove: mode prove
prove: depth 4
bound: mode bmc
bound: depth 160
reach: mode cover
reach: depth 48
multiclock off
vcd off

[engines]
prove: smtbmc yices
bound: abc bmc3
reach: smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D KAL_CORE_PROVE --top kal_core_formal kal_pkg.sv kal_tables_pkg.sv kal_regarray.sv kal_fg.sv kal_tree_row.sv kal_tree.sv kal_leaf.sv kal_sort.sv kal_crc.sv kal_psum.sv kal_list.sv kal_dec.sv kal_core.sv kal_core_formal.sv
bound: read_slang -D SYNTHESIS --top kal_core_formal kal_pkg.sv kal_tables_pkg.sv kal_regarray.sv kal_fg.sv kal_tree_row.sv kal_tree.sv kal_leaf.sv kal_sort.sv kal_crc.sv kal_psum.sv kal_list.sv kal_dec.sv kal_core.sv kal_core_formal.sv
reach: read_slang -D SYNTHESIS --top kal_core_formal kal_pkg.sv kal_tables_pkg.sv kal_regarray.sv kal_fg.sv kal_tree_row.sv kal_tree.sv kal_leaf.sv kal_sort.sv kal_crc.sv kal_psum.sv kal_list.sv kal_dec.sv kal_core.sv kal_core_formal.sv
prep -flatten -top kal_core_formal
# The list manager's status, outcome and trace become free values, which removes the metric datapath. The final
# status keeps the harness assumption that it is HIT, NO_HIT or GATED.
cutpoint w:dut.u_list.o_final w:dut.u_list.o_stop w:dut.u_list.o_trace w:dut.u_list.o_all_failed w:dut.u_list.o_gate_exceeded
opt_clean

[files]
../../rtl/kal_pkg.sv
../../rtl/kal_tables_pkg.sv
../../rtl/kal_regarray.sv
../../rtl/kal_fg.sv
../../rtl/kal_tree_row.sv
../../rtl/kal_tree.sv
../../rtl/kal_leaf.sv
../../rtl/kal_sort.sv
../../rtl/kal_crc.sv
../../rtl/kal_psum.sv
../../rtl/kal_list.sv
../../rtl/kal_dec.sv
../../rtl/kal_core.sv
kal_core_formal.sv
