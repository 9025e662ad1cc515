rtl/rwb_pkg.sv
rtl/rwb_ram_1p.sv
rtl/rwb_osd_table_store.sv
rtl/macros/rwb_fakeram_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_512x8.sv
rtl/assert/rwb_ram_1p_chk.sv
rtl/assert/rwb_osd_table_store_chk.sv
dv/unit/otab/tb_otab.sv
