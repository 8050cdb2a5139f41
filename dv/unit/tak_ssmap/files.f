rtl/lib/fakeram7_2048x39.v
rtl/lib/fakeram_256x64.v
rtl/lib/fakeregfile_128x64.v
rtl/lib/fakeregfile_32x46.v
rtl/lib/tak_macro_model.v
rtl/lib/tak_ram_1r1w.v
rtl/lib/tak_ram_1r1w_model.v
rtl/tak_ssmap.v
dv/check/tak_ssmap_chk.sv
dv/unit/tak_ssmap/tb_tak_ssmap.sv
