rtl/kal_pkg.sv
rtl/kal_sort.sv
