rtl/rwb_pkg.sv
rtl/rwb_ram_1p.sv
rtl/rwb_result_buffer.sv
rtl/rwb_fifo.sv
rtl/rwb_pbch_rom.sv
rtl/rwb_pbch_payload.sv
rtl/rwb_osd_queue.sv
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
rtl/assert/rwb_result_buffer_chk.sv
rtl/assert/rwb_fifo_chk.sv
rtl/assert/rwb_osd_queue_chk.sv
dv/unit/osd_queue/tb_osd_queue.sv
