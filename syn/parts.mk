# Parts that are synthesized once each and linked as black boxes into the design above them, read
# by the Makefile and by syn/config.mk. A linked module must have the same parameters and ports in
# every instance, and those must be its defaults, because the part is synthesized with them. The
# exception is a part that takes parameters of the top (SYNTH_BUILD_PARAMS below).
# Repeated modules are linked so that each is synthesized once, and the fitter, comb, dedup, rw and
# spy so that they are synthesized beside the top instead of one after another inside it.
SYNTH_LINKS_tak_top = tak_bank_slice tak_fit tak_ingress_port tak_hitbuf_layer tak_comb tak_dedup tak_rw tak_spy
SYNTH_LINKS_tak_comb = tak_comb_fetch
SYNTH_LINKS_tak_bank_slice = tak_bank_group

# The design and every part below it, inner parts first
SYNTH_TREE = $(foreach part,$(SYNTH_LINKS_$(1)),$(call SYNTH_TREE,$(part))) $(1)

# The top passes its own NUM_BANKS and BANK_PATTERNS to rw, whose copy walk covers every pattern.
# In another build of the top (SYNTH_BUILD) rw is synthesized with the values of that build's file
# list, and in the full build with its defaults, which are the same as the full build's.
SYNTH_BUILD_PARAMS_tak_rw = NUM_BANKS BANK_PATTERNS
