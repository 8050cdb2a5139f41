# tak_comb_emit at product sizes, its CC queue held to headers until the first is sent
# Every flop starts at zero in both copies. The sby strategy would leave the product's power-up
# state as x, and the induction cannot pair an x state with the mutant's.
[gold]
read_slang +incdir+@GOLD@/rtl @GOLD@/rtl/tak_comb_emit.v @GOLD@/dv/mutants/eqy/tak_comb_emit_first_header.sv --top tak_comb_emit_first_header
prep -top tak_comb_emit_first_header
flatten
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang +incdir+@GATE@/rtl @GATE@/rtl/tak_comb_emit.v @GOLD@/dv/mutants/eqy/tak_comb_emit_first_header.sv --top tak_comb_emit_first_header
prep -top tak_comb_emit_first_header
flatten
memory_map
opt_clean
setundef -zero -init

[match *]
gold-nomatch u_emit.page_reg
# Auto-named wires need not name the same logic in both copies
gold-nomatch /\$.*/

[collect *]
group *

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 3
