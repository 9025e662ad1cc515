rtl/rwb_pkg.sv
rtl/rwb_pbch_rom.sv
rtl/rwb_ram_1p.sv
rtl/rwb_ram_1r1w.sv
rtl/rwb_reset_sync.sv
rtl/rwb_fifo.sv
rtl/rwb_skid_buffer.sv
rtl/rwb_regs.sv
rtl/rwb_job_engine.sv
rtl/rwb_soft_buffer.sv
rtl/rwb_sched_dispatch.sv
rtl/rwb_budget_origin.sv
rtl/rwb_pbch_payload.sv
rtl/rwb_sched_collect.sv
rtl/rwb_scheduler.sv
rtl/rwb_construct_rom.sv
rtl/rwb_node_classify.sv
rtl/rwb_position_store.sv
rtl/rwb_osd_table_build.sv
rtl/rwb_construct_walk.sv
rtl/rwb_construct_interleave.sv
rtl/rwb_code_construct.sv
rtl/rwb_rate_recovery.sv
rtl/rwb_list_decoder.sv
rtl/rwb_list_manager.sv
rtl/rwb_crc_check.sv
rtl/rwb_decode_path.sv
rtl/rwb_result_buffer.sv
rtl/rwb_dup_filter.sv
rtl/rwb_osd_queue.sv
rtl/rwb_reliability_sort.sv
rtl/rwb_osd_columns.sv
rtl/rwb_osd_basis.sv
rtl/rwb_osd_score.sv
rtl/rwb_osd.sv
rtl/rwb_result_writer.sv
rtl/rwb_pdcch_top.sv
rtl/rwb_desc_check.sv
rtl/rwb_node_sequencer.sv
rtl/rwb_node_prep.sv
rtl/rwb_node_end.sv
rtl/rwb_soft_gather.sv
rtl/rwb_osd_table_store.sv
