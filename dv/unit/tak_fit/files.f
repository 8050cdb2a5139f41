rtl/lib/fakeram7_2048x39.v
rtl/lib/fakeram_256x64.v
rtl/lib/fakeregfile_128x64.v
rtl/lib/fakeregfile_32x46.v
rtl/lib/tak_macro_model.v
rtl/lib/tak_ram_1p_model.v
rtl/lib/tak_ram_1p.v
rtl/lib/tak_ram_1r1w_model.v
rtl/lib/tak_ram_1r1w.v
rtl/tak_fit_delay.v
rtl/tak_fit_trkfifo.v
rtl/tak_fit_slot.v
rtl/tak_fit_prod.v
rtl/tak_fit_prod_hit.v
rtl/tak_fit.v
dv/check/tak_fit_chk.sv
dv/check/tak_fit_prod_chk.sv
dv/check/tak_fit_prod_hit_chk.sv
dv/check/tak_fit_trkfifo_chk.sv
dv/unit/tak_fit/tb_tak_fit.sv
dv/unit/tak_fit/tb_tak_fit.c
dv/model/tak_fit_ref.c
dv/model/tak_dpi.c
