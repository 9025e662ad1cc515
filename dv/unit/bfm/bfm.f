-f dv/bfm/rwb_bfm.f
dv/tb/tb_pkg.sv
dv/unit/bfm/tb_bfm.sv
