dv/bfm/rwb_bfm_pkg.sv
dv/bfm/rwb_axil_master_bfm.sv
dv/bfm/rwb_axis_source_bfm.sv
dv/bfm/rwb_axi_mem_bfm.sv
