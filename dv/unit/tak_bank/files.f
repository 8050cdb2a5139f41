rtl/lib/tak_fifo.v
rtl/tak_bank_pattern.v
rtl/tak_bank_leaf.v
rtl/tak_bank_group.v
rtl/tak_bank_slice.v
rtl/tak_bank_stage.v
rtl/tak_bank.v
rtl/tak_penc.v
dv/check/tak_bank_chk.sv
dv/check/tak_bank_slice_chk.sv
dv/check/tak_penc_chk.sv
dv/check/tak_bank_road_chk.sv
dv/unit/tak_bank/tb_tak_bank_env.sv
dv/unit/tak_bank/tb_tak_bank.sv
