rtl/lib/fakeram_256x64.v
rtl/lib/tak_macro_model.v
rtl/lib/tak_ram_1p.v
rtl/lib/tak_ram_1p_model.v
rtl/tak_spy_tap.v
rtl/tak_spy.v
dv/check/tak_spy_chk.sv
dv/check/tak_spy_tap_chk.sv
dv/unit/tak_spy/tb_tak_spy.sv
