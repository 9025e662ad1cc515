rtl/rwb_pkg.sv
rtl/rwb_reliability_sort.sv
rtl/assert/rwb_reliability_sort_chk.sv
dv/unit/sort/tb_sort.sv
