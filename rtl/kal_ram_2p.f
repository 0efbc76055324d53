rtl/kal_ram_2p.sv
