rtl/sort/qae_sort_pkg.sv
rtl/sort/qae_sort_write.sv
rtl/sort/qae_sort_pass.sv
rtl/sort/qae_sort.sv
