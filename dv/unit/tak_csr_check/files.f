rtl/lib/tak_fifo.v
rtl/tak_csr_check.v
dv/check/tak_csr_check_chk.sv
dv/unit/tak_csr_check/tb_tak_csr_check.sv
