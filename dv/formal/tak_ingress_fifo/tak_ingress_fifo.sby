# Layer FIFO of the ingress, unbounded by k-induction (depth 3, with the lemmas of the harness),
# at 8 and 16 words of RAM. The FIFO never looks at its data, so a 1-bit word and one tracked
# word of free value cover order and data.
[tasks]
w8
w16

[options]
mode prove
timeout 120
depth 3

[engines]
smtbmc yices

[script]
w8: read_slang -D FORMAL -G FIFO_DEPTH=8 -G ADDR_W=3 -G COUNT_W=4 tak_ingress_fifo_fv.sv tak_ingress_fifo_ref_chk.sv tak_ingress_fifo.v tak_fifo.v tak_ram_1r1w.v tak_ram_1r1w_model.v --top tak_ingress_fifo_fv
w16: read_slang -D FORMAL -G FIFO_DEPTH=16 -G ADDR_W=4 -G COUNT_W=5 tak_ingress_fifo_fv.sv tak_ingress_fifo_ref_chk.sv tak_ingress_fifo.v tak_fifo.v tak_ram_1r1w.v tak_ram_1r1w_model.v --top tak_ingress_fifo_fv
prep -top tak_ingress_fifo_fv

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_ingress_fifo.v ../../../rtl/tak_ingress_fifo.v
tak_fifo.v ../../../rtl/lib/tak_fifo.v
tak_ram_1r1w.v ../../../rtl/lib/tak_ram_1r1w.v
tak_ram_1r1w_model.v ../../../rtl/lib/tak_ram_1r1w_model.v
tak_ingress_fifo_ref_chk.sv ../../check/tak_ingress_fifo_ref_chk.sv
tak_ingress_fifo_fv.sv tak_ingress_fifo_fv.sv
