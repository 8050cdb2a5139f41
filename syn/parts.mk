# Parts that are synthesized once each and linked as black boxes into the design above them, read
# by the Makefile and by syn/config.mk. A linked module must have the same parameters and ports in
# every instance, and those must be its defaults, because the part is synthesized with them.
# Repeated modules are linked so that each is synthesized once, and the fitter, comb, dedup, rw and
# spy so that they are synthesized beside the top instead of one after another inside it.
SYNTH_LINKS_tak_top = tak_bank_slice tak_fit tak_ingress_port tak_hitbuf_layer tak_comb tak_dedup tak_rw tak_spy
SYNTH_LINKS_tak_comb = tak_comb_fetch
SYNTH_LINKS_tak_bank_slice = tak_bank_group

# The design and every part below it, inner parts first
SYNTH_TREE = $(foreach part,$(SYNTH_LINKS_$(1)),$(call SYNTH_TREE,$(part))) $(1)
