-f rtl/tak_one.f
dv/check/tak_bank_chk.sv
dv/check/tak_bank_slice_chk.sv
dv/check/tak_comb_chk.sv
dv/check/tak_comb_emit_chk.sv
dv/check/tak_comb_fetch_chk.sv
dv/check/tak_csr_check_chk.sv
dv/check/tak_csr_chk.sv
dv/check/tak_csr_selftest_chk.sv
dv/check/tak_dedup_chk.sv
dv/check/tak_fit_chk.sv
dv/check/tak_fit_prod_chk.sv
dv/check/tak_fit_prod_hit_chk.sv
dv/check/tak_fit_trkfifo_chk.sv
dv/check/tak_hitbuf_chk.sv
dv/check/tak_hitbuf_layer_chk.sv
dv/check/tak_ingress_chk.sv
dv/check/tak_ingress_event_chk.sv
dv/check/tak_ingress_fifo_chk.sv
dv/check/tak_mon_chk.sv
dv/check/tak_penc_chk.sv
dv/check/tak_rw_chk.sv
dv/check/tak_spy_chk.sv
dv/check/tak_spy_tap_chk.sv
dv/check/tak_ssmap_chk.sv
dv/check/tak_chain_chk.sv
dv/check/tak_top_chk.sv
+incdir+dv/top/tak_chain
dv/top/tak_top/tak_tb_pkg.sv
dv/top/tak_chain/tb_tak_chain.sv
dv/model/tak_fit_ref.c
dv/model/tak_model.c
dv/model/tak_dpi.c
dv/model/tak_pattern_dpi.c
dv/model/tak_check_ref.c
