rtl/kal_ram_1p.sv
