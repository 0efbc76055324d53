rtl/kal_pkg.sv
rtl/kal_regs_pkg.sv
rtl/kal_regs.sv
