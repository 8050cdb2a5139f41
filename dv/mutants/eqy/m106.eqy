[gold]
read_verilog -I @GOLD@/rtl @GOLD@/rtl/tak_ingress_newest.v
prep -top tak_ingress_newest

[gate]
read_verilog -I @GATE@/rtl @GATE@/rtl/tak_ingress_newest.v
prep -top tak_ingress_newest

# One partition, as the per-bit partitions cost seconds each
[collect *]
group *

[strategy sat]
use sat
depth 5
