# Credits of the fitter's track FIFO, unbounded by k-induction with the stage lemma of the harness
[options]
mode prove
depth 3
timeout 300

# Boolector solves the induction step in under two minutes. Yices is sensitive to the order of the
# names in this model and has run past the time limit on it.
[engines]
smtbmc boolector

[script]
read_slang -D FORMAL +incdir+. --blackboxed-module tak_fit_prod --blackboxed-module tak_fit_slot --blackboxed-module tak_fit_delay tak_fit.v tak_fit_prod.v tak_fit_prod_hit.v tak_fit_slot.v tak_fit_delay.v tak_fit_trkfifo.v tak_ram_1p.v tak_ram_1p_model.v tak_ram_1r1w.v tak_ram_1r1w_model.v fakeram7_2048x39.v fakeram_256x64.v fakeregfile_128x64.v fakeregfile_32x46.v tak_macro_model.v tak_fit_credit_chk.sv tak_fit_credit_fv.sv --top tak_fit_credit_fv
cutpoint -blackbox
prep -top tak_fit_credit_fv

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_fit.v ../../../rtl/tak_fit.v
tak_fit_prod.v ../../../rtl/tak_fit_prod.v
tak_fit_prod_hit.v ../../../rtl/tak_fit_prod_hit.v
tak_fit_slot.v ../../../rtl/tak_fit_slot.v
tak_fit_delay.v ../../../rtl/tak_fit_delay.v
tak_fit_trkfifo.v ../../../rtl/tak_fit_trkfifo.v
tak_ram_1p.v ../../../rtl/lib/tak_ram_1p.v
tak_ram_1p_model.v ../../../rtl/lib/tak_ram_1p_model.v
tak_ram_1r1w.v ../../../rtl/lib/tak_ram_1r1w.v
tak_ram_1r1w_model.v ../../../rtl/lib/tak_ram_1r1w_model.v
fakeram7_2048x39.v ../../../rtl/lib/fakeram7_2048x39.v
fakeram_256x64.v ../../../rtl/lib/fakeram_256x64.v
fakeregfile_128x64.v ../../../rtl/lib/fakeregfile_128x64.v
fakeregfile_32x46.v ../../../rtl/lib/fakeregfile_32x46.v
tak_macro_model.v ../../../rtl/lib/tak_macro_model.v
tak_fit_credit_chk.sv ../../check/tak_fit_credit_chk.sv
tak_fit_credit_fv.sv tak_fit_credit_fv.sv
