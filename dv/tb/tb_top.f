-f rtl/rwb_pdcch_top.f
-f rtl/macros/fakeram_models.f
-f rtl/rwb_pdcch_assert.f
-f dv/bfm/rwb_bfm.f
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_cover.sv
dv/tb/tb_list_cover.sv
