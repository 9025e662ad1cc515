rtl/rwb_pkg.sv
rtl/rwb_ram_1r1w.sv
rtl/macros/rwb_fakeregfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/rwb_construct_rom.sv
rtl/rwb_node_classify.sv
rtl/rwb_position_store.sv
rtl/rwb_osd_table_build.sv
rtl/rwb_construct_walk.sv
rtl/rwb_construct_interleave.sv
rtl/rwb_code_construct.sv
rtl/rwb_rate_recovery.sv
rtl/assert/rwb_ram_1r1w_chk.sv
rtl/assert/rwb_code_construct_chk.sv
rtl/assert/rwb_construct_walk_chk.sv
rtl/assert/rwb_construct_interleave_chk.sv
rtl/assert/rwb_node_classify_chk.sv
rtl/assert/rwb_rate_recovery_chk.sv
dv/unit/construct/tb_construct.sv
