# tak_ingress_event at product sizes, finished_reg compared only while an event or its timer runs
# Every flop starts at zero in both copies. The sby strategy would leave the product's power-up
# state as x, and the induction cannot pair an x state with the mutant's.
[gold]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/tak_ingress_event.v @GOLD@/dv/mutants/eqy/tak_ingress_event_open.sv --top tak_ingress_event_open
prep -top tak_ingress_event_open
flatten
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang +incdir+@GATE@/rtl @GATE@/rtl/tak_ingress_event.v @GOLD@/dv/mutants/eqy/tak_ingress_event_open.sv --top tak_ingress_event_open
prep -top tak_ingress_event_open
flatten
memory_map
opt_clean
setundef -zero -init

[match *]
# finished_reg and the wires that read it whether or not an event is open
gold-nomatch u_event.finished_reg,u_event.all_done,u_event.closing,u_event.holding
# Auto-named wires need not name the same logic in both copies
gold-nomatch /\$.*/

[collect *]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 3
