# Read by synth_canonicalize.tcl after the sources
set top_params [env_var_or_empty VERILOG_TOP_PARAMS]
puts "Top parameters of $::env(DESIGN_NAME): [expr {$top_params eq {} ? {none} : $top_params}]"
