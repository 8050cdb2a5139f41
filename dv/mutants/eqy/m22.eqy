# tak_mon at product sizes, its input held to headers until the first is taken
# Every flop starts at zero in both copies. The sby strategy would leave the product's power-up
# state as x, and the induction cannot pair an x state with the mutant's.
[gold]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/tak_mon.v @GOLD@/dv/mutants/eqy/tak_mon_first_header.sv --top tak_mon_first_header
prep -top tak_mon_first_header
flatten
setundef -zero -init

[gate]
read_slang +incdir+@GATE@/rtl @GATE@/rtl/tak_mon.v @GOLD@/dv/mutants/eqy/tak_mon_first_header.sv --top tak_mon_first_header
prep -top tak_mon_first_header
flatten
setundef -zero -init

[match *]
gold-nomatch u_mon.mon_en_reg

[collect *]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 3
