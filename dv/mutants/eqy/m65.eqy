[gold]
read_verilog -I @GOLD@/rtl @GOLD@/rtl/tak_comb_gather.v
prep -top tak_comb_gather

[gate]
read_verilog -I @GATE@/rtl @GATE@/rtl/tak_comb_gather.v
prep -top tak_comb_gather

# One partition, as the per-bit partitions cost seconds each
[collect *]
group *

[strategy sat]
use sat
depth 1
