rtl/lib/fakeregfile_128x64.v
rtl/lib/fakeregfile_32x46.v
rtl/lib/tak_macro_model.v
rtl/lib/tak_ram_1r1w.v
rtl/lib/tak_ram_1r1w_model.v
rtl/tak_chain_queue.v
rtl/tak_chain_up.v
rtl/tak_chain_merge.v
rtl/tak_chain_out.v
rtl/tak_chain.v
dv/check/tak_chain_chk.sv
dv/unit/tak_chain/tb_tak_chain.sv
