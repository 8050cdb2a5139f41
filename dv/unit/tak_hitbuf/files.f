rtl/lib/tak_ram_1r1w.v
rtl/lib/tak_ram_1r1w_model.v
rtl/tak_hitbuf.v
rtl/tak_hitbuf_layer.v
dv/check/tak_hitbuf_chk.sv
dv/check/tak_hitbuf_layer_chk.sv
dv/unit/tak_hitbuf/tb_tak_hitbuf.sv
