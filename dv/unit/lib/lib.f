rtl/rwb_reset_sync.sv
rtl/rwb_fifo.sv
rtl/rwb_skid_buffer.sv
rtl/rwb_ram_1p.sv
rtl/rwb_ram_1r1w.sv
rtl/macros/rwb_fakeram_model.sv
rtl/macros/rwb_fakeregfile_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/assert/rwb_reset_sync_chk.sv
rtl/assert/rwb_fifo_chk.sv
rtl/assert/rwb_skid_buffer_chk.sv
rtl/assert/rwb_ram_1p_chk.sv
rtl/assert/rwb_ram_1r1w_chk.sv
dv/unit/lib/lib_stream_test.sv
dv/unit/lib/lib_ram_1p_test.sv
dv/unit/lib/lib_ram_1r1w_test.sv
dv/unit/lib/tb_lib.sv
