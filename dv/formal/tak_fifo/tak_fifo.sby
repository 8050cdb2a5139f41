# Library FIFO, unbounded by k-induction (depth 3, with the pointer and store lemmas of the
# harness) at every depth the RTL instantiates (2, 3, 5, 7, 8, 15).
# The FIFO never looks at its data, so a 1-bit word and one tracked word of free value cover order and data.
[tasks]
d2
d3
d5
d7
d8
d15

[options]
mode prove
timeout 120
depth 3

[engines]
smtbmc yices

[script]
d2: read_slang -D FORMAL -G DEPTH=2 -G COUNT_W=2 tak_fifo.v tak_fifo_chk.sv tak_fifo_fv.sv --top tak_fifo_fv
d3: read_slang -D FORMAL -G DEPTH=3 -G COUNT_W=2 tak_fifo.v tak_fifo_chk.sv tak_fifo_fv.sv --top tak_fifo_fv
d5: read_slang -D FORMAL -G DEPTH=5 -G COUNT_W=3 tak_fifo.v tak_fifo_chk.sv tak_fifo_fv.sv --top tak_fifo_fv
d7: read_slang -D FORMAL -G DEPTH=7 -G COUNT_W=3 tak_fifo.v tak_fifo_chk.sv tak_fifo_fv.sv --top tak_fifo_fv
d8: read_slang -D FORMAL -G DEPTH=8 -G COUNT_W=4 tak_fifo.v tak_fifo_chk.sv tak_fifo_fv.sv --top tak_fifo_fv
d15: read_slang -D FORMAL -G DEPTH=15 -G COUNT_W=4 tak_fifo.v tak_fifo_chk.sv tak_fifo_fv.sv --top tak_fifo_fv
prep -top tak_fifo_fv

[files]
tak_fifo.v ../../../rtl/lib/tak_fifo.v
tak_fifo_chk.sv ../../check/tak_fifo_chk.sv
tak_fifo_fv.sv tak_fifo_fv.sv
