# Road chain merge with 4-word queues
[tasks]
prove
cover

[options]
# Unbounded by k-induction with the lemmas of the harness
prove: mode prove
prove: depth 1
prove: timeout 600
# Two merged events with words of both chips are first reached at step 13
cover: mode cover
cover: depth 16
cover: timeout 600

[engines]
# yices had not finished the induction step after 10 minutes
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D LEMMAS +incdir+. tak_ram_1r1w.v tak_ram_1r1w_model.v tak_chain_queue.v tak_chain_up.v tak_chain_merge.v tak_chain_out.v tak_chain.v tak_chain_fv.sv --top tak_chain_fv
cover: read_slang -D FORMAL +incdir+. tak_ram_1r1w.v tak_ram_1r1w_model.v tak_chain_queue.v tak_chain_up.v tak_chain_merge.v tak_chain_out.v tak_chain.v tak_chain_fv.sv --top tak_chain_fv
prep -top tak_chain_fv
memory_map
opt -fast

[files]
tak_defs.vh ../../../rtl/tak_defs.vh
tak_ram_1r1w.v ../../../rtl/lib/tak_ram_1r1w.v
tak_ram_1r1w_model.v ../../../rtl/lib/tak_ram_1r1w_model.v
tak_chain_queue.v ../../../rtl/tak_chain_queue.v
tak_chain_up.v ../../../rtl/tak_chain_up.v
tak_chain_merge.v ../../../rtl/tak_chain_merge.v
tak_chain_out.v ../../../rtl/tak_chain_out.v
tak_chain.v ../../../rtl/tak_chain.v
tak_chain_fv.sv tak_chain_fv.sv
