rtl/rwb_pkg.sv
rtl/rwb_ram_1r1w.sv
rtl/rwb_node_sequencer.sv
rtl/rwb_node_prep.sv
rtl/rwb_node_end.sv
rtl/rwb_list_decoder.sv
rtl/rwb_list_manager.sv
rtl/rwb_crc_check.sv
rtl/rwb_decode_path.sv
rtl/assert/rwb_ram_1r1w_chk.sv
rtl/assert/rwb_node_sequencer_chk.sv
rtl/assert/rwb_node_prep_chk.sv
rtl/assert/rwb_node_end_chk.sv
rtl/assert/rwb_list_decoder_chk.sv
rtl/assert/rwb_list_manager_chk.sv
rtl/assert/rwb_crc_check_chk.sv
dv/unit/decode/tb_decode.sv
