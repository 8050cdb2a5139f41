# Sequential equivalence of a partition's routed netlist with its RTL, as an AIGER miter for ABC
yosys -import
set top $::env(CHECK_TOP)
set out $::env(CHECK_OUT)
file delete $out/macros.txt

# RAM macros stay black boxes on both sides
set macros {}
set blackboxes {}
foreach lib $::env(CHECK_MACRO_LIBS) {
  set name [file rootname [file tail $lib]]
  lappend macros $name
  lappend blackboxes --blackboxed-module $name
}

# Top parameters of a partition at reduced size
set params {}
foreach {name value} $::env(CHECK_PARAMS) {
  lappend params -G $name=$value
}

# Each macro instance becomes ports of its module, its outputs free inputs and its inputs
# compared outputs, named after the instance on both sides
proc cut_macros {module} {
  foreach name $::macros {
    tee -a $::out/macros.txt select -count $module/t:$name
    expose -evert $module/t:$name
  }
}

# RTL
read_slang -D SYNTHESIS --ignore-assertions --top $top {*}$params -f $::env(CHECK_FILES) \
  {*}$::env(CHECK_WRAPPERS) {*}$blackboxes
hierarchy -top $top
yosys proc
flatten -noscopeinfo
memory
opt_clean
cut_macros $top
yosys rename $top gold

# Netlist on the functions of the standard cells. The flow keeps hierarchy by attribute.
foreach lib $::env(CHECK_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog $::env(CHECK_NETLIST)
yosys proc
setattr -mod -unset keep_hierarchy
flatten -noscopeinfo $top
cut_macros $top
yosys rename $top gate

# Miter from a zero state on both sides, since neither has an initial value
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
techmap
opt -fast
setundef -zero -init
dffunmap
async2sync
aigmap
opt_clean
tee -o $out/miter_stat.txt stat
write_aiger -zinit $out/miter.aig
