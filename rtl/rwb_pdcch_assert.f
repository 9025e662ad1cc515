rtl/assert/rwb_scheduler_chk.sv
rtl/assert/rwb_record_once_chk.sv
rtl/assert/rwb_record_update_chk.sv
rtl/assert/rwb_sched_dispatch_chk.sv
rtl/assert/rwb_budget_origin_chk.sv
rtl/assert/rwb_fifo_chk.sv
rtl/assert/rwb_skid_buffer_chk.sv
rtl/assert/rwb_reset_sync_chk.sv
rtl/assert/rwb_ram_1p_chk.sv
rtl/assert/rwb_ram_1r1w_chk.sv
rtl/assert/rwb_code_construct_chk.sv
rtl/assert/rwb_construct_walk_chk.sv
rtl/assert/rwb_construct_interleave_chk.sv
rtl/assert/rwb_node_classify_chk.sv
rtl/assert/rwb_rate_recovery_chk.sv
rtl/assert/rwb_regs_chk.sv
rtl/assert/rwb_desc_check_chk.sv
rtl/assert/rwb_job_engine_chk.sv
rtl/assert/rwb_node_sequencer_chk.sv
rtl/assert/rwb_node_prep_chk.sv
rtl/assert/rwb_node_end_chk.sv
rtl/assert/rwb_list_decoder_chk.sv
rtl/assert/rwb_list_manager_chk.sv
rtl/assert/rwb_crc_check_chk.sv
rtl/assert/rwb_soft_buffer_chk.sv
rtl/assert/rwb_soft_gather_chk.sv
rtl/assert/rwb_result_buffer_chk.sv
rtl/assert/rwb_dup_filter_chk.sv
rtl/assert/rwb_osd_queue_chk.sv
rtl/assert/rwb_pbch_payload_chk.sv
rtl/assert/rwb_reliability_sort_chk.sv
rtl/assert/rwb_osd_basis_chk.sv
rtl/assert/rwb_osd_chk.sv
rtl/assert/rwb_result_writer_chk.sv
rtl/assert/rwb_osd_table_store_chk.sv
