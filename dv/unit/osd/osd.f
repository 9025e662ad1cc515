rtl/rwb_pkg.sv
rtl/rwb_reliability_sort.sv
rtl/rwb_osd_columns.sv
rtl/rwb_osd_basis.sv
rtl/rwb_osd_score.sv
rtl/rwb_osd.sv
rtl/assert/rwb_reliability_sort_chk.sv
rtl/assert/rwb_osd_basis_chk.sv
rtl/assert/rwb_osd_chk.sv
dv/unit/osd/tb_osd.sv
