+incdir+rtl
-GNUM_BANKS=1
-GBANK_PATTERNS=16
rtl/lib/fakeram7_2048x39.v
rtl/lib/fakeram_256x64.v
rtl/lib/fakeregfile_128x64.v
rtl/lib/fakeregfile_32x46.v
rtl/lib/tak_macro_model.v
rtl/lib/tak_fifo.v
rtl/lib/tak_ram_1p.v
rtl/lib/tak_ram_1p_model.v
rtl/lib/tak_ram_1r1w.v
rtl/lib/tak_ram_1r1w_model.v
rtl/tak_bank.v
rtl/tak_bank_group.v
rtl/tak_bank_leaf.v
rtl/tak_bank_pattern.v
rtl/tak_bank_slice.v
rtl/tak_bank_stage.v
rtl/tak_chain.v
rtl/tak_chain_merge.v
rtl/tak_chain_out.v
rtl/tak_chain_queue.v
rtl/tak_chain_up.v
rtl/tak_comb.v
rtl/tak_comb_emit.v
rtl/tak_comb_fetch.v
rtl/tak_comb_gather.v
rtl/tak_csr.v
rtl/tak_csr_chain.v
rtl/tak_csr_check.v
rtl/tak_csr_selftest.v
rtl/tak_dedup.v
rtl/tak_fit.v
rtl/tak_fit_delay.v
rtl/tak_fit_prod.v
rtl/tak_fit_prod_hit.v
rtl/tak_fit_slot.v
rtl/tak_fit_trkfifo.v
rtl/tak_hitbuf.v
rtl/tak_hitbuf_layer.v
rtl/tak_ingress.v
rtl/tak_ingress_event.v
rtl/tak_ingress_fifo.v
rtl/tak_ingress_newest.v
rtl/tak_ingress_port.v
rtl/tak_load.v
rtl/tak_mon.v
rtl/tak_penc.v
rtl/tak_rw.v
rtl/tak_spy.v
rtl/tak_spy_tap.v
rtl/tak_ssmap.v
rtl/tak_top.v
