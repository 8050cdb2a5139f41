# tak_fit_prod from before its hit places became modules (old/) against the tree (new/), with the
# product store at its shipped 16 hits. run.py lays out both trees in the work folder.
#
# peepopt turns the indexed part-selects (the column select, the store's read ports) into word
# multiplexers. Left as shifts, the column select alone took sat over 5 GB.
#
# The names inside the constant store are hidden on both sides, because its ports alias nets of
# tak_fit_prod (rd_data is cst_rd_data, addr is cst_addr). eqy took a different alias on each side
# and reported the store's read data as different. The macros' inputs are still compared, as eqy
# checks every input of a black box.
[gold]
read_slang --blackboxed-module fakeram_256x64 +incdir+old/rtl old/rtl/tak_fit_prod.v old/rtl/lib/tak_ram_1p.v old/rtl/lib/tak_ram_1p_model.v old/rtl/lib/fakeram_256x64.v old/rtl/lib/fakeram7_2048x39.v old/rtl/lib/tak_macro_model.v --top tak_fit_prod
prep -top tak_fit_prod
flatten
peepopt
memory_map
rename -hide w:g_cst_ram*
opt_clean

[gate]
read_slang --blackboxed-module fakeram_256x64 -G SLOTS=16 +incdir+new/rtl new/rtl/tak_fit_prod.v new/rtl/tak_fit_prod_hit.v new/rtl/lib/tak_ram_1p.v new/rtl/lib/tak_ram_1p_model.v new/rtl/lib/fakeram_256x64.v new/rtl/lib/fakeram7_2048x39.v new/rtl/lib/tak_macro_model.v --top tak_fit_prod
prep -top tak_fit_prod
flatten
peepopt
memory_map
rename -hide w:g_cst_ram*
opt_clean
script new/dv/formal/tak_fit_prod_split/hit_places.ys

# The front end now registers its own copy of the flush from dp_flush_next, where the old one took
# the flush itself. That flop is taken out and its input given the old name, so that the rest is
# compared as before.
select -assert-count 1 w:dp_flush_reg %ci1 t:$dff %i
delete w:dp_flush_reg %ci1 t:$dff %i
connect -set dp_flush_reg dp_flush_next
cd tak_fit_prod
rename dp_flush_next dp_flush
cd ..
rename -hide w:dp_flush_reg
opt_clean

# One partition per matched name, so that every register is a cut point
[collect *]
group * \1

# Depth 2 lets the base case reach the cycle after a register loads, so that a real difference
# ends as a counterexample. At depth 1 only the induction step fails and the partition is unknown.
[strategy sat]
use sat
depth 2
timeout 60

# The multipliers and the store's read ports go to yices. sat ran out of time on the first and
# took 16 GB on the second (before peepopt) before we stopped it.
[strategy sby]
use sby
engine smtbmc yices
depth 2
timeout 1500
pin tak_fit_prod.f4_low_reg
pin tak_fit_prod.f4_high_reg
pin tak_fit_prod.prod_s2_reg
