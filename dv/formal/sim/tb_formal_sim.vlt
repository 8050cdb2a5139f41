`verilator_config
// These harnesses wrap pointers and compare counts in 32-bit integer arithmetic, which is how
// SystemVerilog extends their operands and how Yosys reads them for the proofs. Only their WIDTH
// warnings are waived, so the RTL and the checkers keep every width check.
lint_off -rule WIDTH -file "*dv/formal/tak_fifo/tak_fifo_fv.sv"
lint_off -rule WIDTH -file "*dv/formal/tak_ingress_fifo/tak_ingress_fifo_fv.sv"
lint_off -rule WIDTH -file "*dv/formal/tak_bank_fired/tak_bank_fired_fv.sv"
