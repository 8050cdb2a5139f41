# tak_ingress at product sizes, its ports, event logic and tag tracker black boxes because the row
# changes only the generate loop of tak_ingress. The ninth port of the mutant drives only bits past
# the ends of its vectors, which slang drops with the two warnings turned off, so opt_clean removes it.
[gold]
read_slang -Wno-range-oob -Wno-index-oob --blackboxed-module tak_ingress_port --blackboxed-module tak_ingress_event --blackboxed-module tak_ingress_newest +incdir+@GOLD@/rtl @GOLD@/rtl/tak_ingress.v @GOLD@/rtl/tak_ingress_port.v @GOLD@/rtl/tak_ingress_event.v @GOLD@/rtl/tak_ingress_newest.v @GOLD@/rtl/tak_ingress_fifo.v @GOLD@/rtl/lib/tak_fifo.v @GOLD@/rtl/lib/tak_ram_1r1w.v @GOLD@/rtl/lib/tak_ram_1r1w_model.v @GOLD@/rtl/lib/fakeregfile_128x64.v @GOLD@/rtl/lib/fakeregfile_32x46.v @GOLD@/rtl/lib/tak_macro_model.v --top tak_ingress
prep -top tak_ingress
opt_clean

[gate]
read_slang -Wno-range-oob -Wno-index-oob --blackboxed-module tak_ingress_port --blackboxed-module tak_ingress_event --blackboxed-module tak_ingress_newest +incdir+@GATE@/rtl @GATE@/rtl/tak_ingress.v @GATE@/rtl/tak_ingress_port.v @GATE@/rtl/tak_ingress_event.v @GATE@/rtl/tak_ingress_newest.v @GATE@/rtl/tak_ingress_fifo.v @GATE@/rtl/lib/tak_fifo.v @GATE@/rtl/lib/tak_ram_1r1w.v @GATE@/rtl/lib/tak_ram_1r1w_model.v @GATE@/rtl/lib/fakeregfile_128x64.v @GATE@/rtl/lib/fakeregfile_32x46.v @GATE@/rtl/lib/tak_macro_model.v --top tak_ingress
prep -top tak_ingress
opt_clean

[collect *]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 2
