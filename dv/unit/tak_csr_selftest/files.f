rtl/tak_csr_selftest.v
dv/check/tak_csr_selftest_chk.sv
dv/unit/tak_csr_selftest/tb_tak_csr_selftest.sv
dv/unit/tak_csr_selftest/tak_csr_selftest_cov.sv
