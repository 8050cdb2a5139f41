rtl/lib/fakeram7_2048x39.v
rtl/lib/fakeram_256x64.v
rtl/lib/fakeregfile_128x64.v
rtl/lib/fakeregfile_32x46.v
rtl/lib/tak_macro_model.v
rtl/lib/tak_fifo.v
rtl/lib/tak_ram_1r1w.v
rtl/lib/tak_ram_1r1w_model.v
rtl/tak_ingress_fifo.v
rtl/tak_ingress_port.v
rtl/tak_ingress_newest.v
rtl/tak_ingress_event.v
rtl/tak_ingress.v
dv/check/tak_ingress_chk.sv
dv/check/tak_ingress_fifo_chk.sv
dv/check/tak_ingress_event_chk.sv
dv/unit/tak_ingress/tb_tak_ingress.sv
