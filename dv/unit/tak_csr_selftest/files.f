rtl/tak_csr_selftest.v
dv/unit/tak_csr_selftest/tb_tak_csr_selftest.sv
