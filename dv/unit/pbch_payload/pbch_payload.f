rtl/rwb_pkg.sv
rtl/rwb_pbch_rom.sv
rtl/rwb_pbch_payload.sv
dv/unit/pbch_payload/tb_pbch_payload.sv
