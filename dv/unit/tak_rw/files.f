rtl/lib/tak_fifo.v
rtl/lib/tak_ram_1r1w.v
rtl/lib/tak_ram_1r1w_model.v
rtl/tak_rw.v
dv/check/tak_rw_chk.sv
dv/unit/tak_rw/tb_tak_rw.sv
