`verilator_config

// Only the ports are visible to the testbench, so Verilator can still optimise the gates of the netlist.
public_flat_rw -module "kal_top" -var "clk"
public_flat_rw -module "kal_top" -var "rst_n"
public_flat_rw -module "kal_top" -var "s_axil_*"
public_flat_rw -module "kal_top" -var "m_axi_*"
public_flat_rw -module "kal_top" -var "s_axis_llr_*"
public_flat_rw -module "kal_top" -var "m_axis_uci_*"
public_flat_rw -module "kal_top" -var "i_slot_tick"
public_flat_rw -module "kal_top" -var "o_irq"

// The two-port macro model writes its array from both port clocks, as the macro does.
lint_off -rule MULTIDRIVEN -file "*/dv/sim_models/*"
