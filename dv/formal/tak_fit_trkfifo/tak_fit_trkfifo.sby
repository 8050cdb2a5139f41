# Track FIFO of the fitter against the shadow ring of its checker, unbounded by k-induction with the
# lemmas of the harness, at the fitter's 64 entries and at 8. The banks are flops at these widths,
# and a 2-bit word of free value covers order and data.
[tasks]
d64
d8

[options]
mode prove
timeout 300
depth 3

[engines]
smtbmc yices

[script]
d64: read_slang -D FORMAL -G DEPTH=64 -G PTR_W=6 -G COUNT_W=7 tak_fit_trkfifo.v tak_ram_1r1w.v tak_ram_1r1w_model.v tak_fit_trkfifo_chk.sv tak_fit_trkfifo_fv.sv --top tak_fit_trkfifo_fv
d8: read_slang -D FORMAL -G DEPTH=8 -G PTR_W=3 -G COUNT_W=4 tak_fit_trkfifo.v tak_ram_1r1w.v tak_ram_1r1w_model.v tak_fit_trkfifo_chk.sv tak_fit_trkfifo_fv.sv --top tak_fit_trkfifo_fv
prep -top tak_fit_trkfifo_fv

[files]
tak_fit_trkfifo.v ../../../rtl/tak_fit_trkfifo.v
tak_ram_1r1w.v ../../../rtl/lib/tak_ram_1r1w.v
tak_ram_1r1w_model.v ../../../rtl/lib/tak_ram_1r1w_model.v
tak_fit_trkfifo_chk.sv ../../check/tak_fit_trkfifo_chk.sv
tak_fit_trkfifo_fv.sv tak_fit_trkfifo_fv.sv
