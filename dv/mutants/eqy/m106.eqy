[gold]
read_verilog -I @GOLD@/rtl @GOLD@/rtl/tak_ingress_newest.v
prep -top tak_ingress_newest

[gate]
read_verilog -I @GATE@/rtl @GATE@/rtl/tak_ingress_newest.v
prep -top tak_ingress_newest

# One partition, because one per bit takes minutes here
[collect *]
group *

[strategy sat]
use sat
depth 5
