[gold]
read_verilog -lib @GOLD@/rtl/lib/fakeram7_2048x39.v @GOLD@/rtl/lib/fakeram_256x64.v
read_verilog -I @GOLD@/rtl @GOLD@/rtl/lib/tak_ram_1p.v @GOLD@/rtl/lib/tak_ram_1p_model.v @GOLD@/dv/mutants/eqy/tak_ram_1p_builds.v
prep -top tak_ram_1p_builds

[gate]
read_verilog -lib @GATE@/rtl/lib/fakeram7_2048x39.v @GATE@/rtl/lib/fakeram_256x64.v
read_verilog -I @GATE@/rtl @GATE@/rtl/lib/tak_ram_1p.v @GATE@/rtl/lib/tak_ram_1p_model.v @GOLD@/dv/mutants/eqy/tak_ram_1p_builds.v
prep -top tak_ram_1p_builds

# One partition, because one per bit takes minutes here
[collect *]
group *

[strategy sat]
use sat
depth 5
