rtl/kal_regarray.sv
