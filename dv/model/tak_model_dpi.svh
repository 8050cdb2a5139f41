// DPI-C imports of the reference model
`ifndef TAK_MODEL_DPI_SVH
`define TAK_MODEL_DPI_SVH

import "DPI-C" function void tak_dpi_fit(input bit [1535:0] cset, input bit [127:0] coords,
    input int layers, input int majority, input int missing, output bit [255:0] track_fields);

import "DPI-C" function void tak_model_init(input int num_banks, input int bank_patterns);
import "DPI-C" function void tak_model_load_beat(input longint unsigned data, input int last);
import "DPI-C" function void tak_model_reg_write(input int unsigned addr, input int unsigned data);
import "DPI-C" function void tak_model_counter_clear();
import "DPI-C" function void tak_model_hit(input int layer, input int unsigned data, input int tag,
    input int last);
import "DPI-C" function void tak_model_timeout_layer(input int layer);
import "DPI-C" function void tak_model_timeout_after(input int layer, input int tag, input int words);
import "DPI-C" function int tak_model_timeout_cancel(input int tag);
import "DPI-C" function int tak_model_flush_close_track();
import "DPI-C" function int tak_model_flush_close_mon();
import "DPI-C" function int tak_model_flush_sync(input int active_gen, input int unsigned commit_read);
import "DPI-C" function void tak_model_flush();
import "DPI-C" function void tak_model_flush_held(input int track_held, input int mon_held);
import "DPI-C" function int tak_model_track_avail();
import "DPI-C" function void tak_model_track_pop(output bit [255:0] word, output int last);
import "DPI-C" function int tak_model_mon_avail();
import "DPI-C" function void tak_model_mon_pop(output int unsigned word, output int last);
import "DPI-C" function void tak_model_resolve_external(input int mode);
import "DPI-C" function int tak_model_blocked();
import "DPI-C" function int tak_model_resolve(input int gen);
import "DPI-C" function int tak_model_commit_seen(input int gen, input int tag);
import "DPI-C" function int unsigned tak_model_reg_read(input int unsigned addr);
import "DPI-C" function int tak_model_irq();
import "DPI-C" function void tak_model_fork_at_run(input int enable);
import "DPI-C" function int tak_model_instances();
import "DPI-C" function int tak_model_forks_refused();
import "DPI-C" function int tak_model_kept_tags();
import "DPI-C" function int tak_model_merges();
import "DPI-C" function int tak_model_idle();
import "DPI-C" function int tak_model_track_check(input bit [255:0] got, input int last,
    input int unsigned sticky_ignore, output bit [255:0] expected, output int expected_last);
import "DPI-C" function int tak_model_mon_check(input int unsigned got, input int last,
    output int unsigned expected, output int expected_last);
// CHAIN_LEVEL is not modelled and reads 0, so mask it. The chain counters and CHAIN_STATUS[18:16]
// match every value that the cycles reported so far allow, and expected is the lowest of them.
import "DPI-C" function int tak_model_reg_check(input int unsigned addr, input int unsigned value,
    input int unsigned mask, output int unsigned expected);

import "DPI-C" function void tak_dpi_set_pattern(input int address, input bit [143:0] word, input int enable);
import "DPI-C" function void tak_dpi_set_copy(input int address, input bit [143:0] word);
import "DPI-C" function int tak_dpi_copy(input int address, output bit [143:0] word);
import "DPI-C" function void tak_model_selftest_hold(input int hold);
import "DPI-C" function int tak_model_selftest_busy();
import "DPI-C" function int tak_model_selftest_end(input int unsigned status, input int unsigned errors);
import "DPI-C" function int tak_model_selftest_record(input int unsigned value);
import "DPI-C" function string tak_model_selftest_message();
import "DPI-C" function int tak_model_selftest_total();
import "DPI-C" function int tak_model_selftest_before(input int address);
import "DPI-C" function int unsigned tak_model_selftest_record_word(input int index);
import "DPI-C" function int tak_model_selftest_checks();
import "DPI-C" function int tak_model_selftest_skips();
import "DPI-C" function int tak_model_selftest_fired_others();

// Chip 0 to 3 that every later call applies to, chip 0 until called; each chip has its own state
import "DPI-C" function void tak_model_chip(input int chip);
// Clock cycle of the calls that follow, for every chip, never decreasing
import "DPI-C" function void tak_model_cycle(input longint cycle);
// Word accepted on the selected chip's s_chain in that cycle, reported in cycle order. A word in
// the cycle of a flush call makes the next m_mon check return 0 once, with the reason.
import "DPI-C" function void tak_model_chain_word(input int unsigned word, input int last,
    input longint cycle);
// Word accepted on m_mon in that cycle, against every merge allowed so far: outcomes left, 0 refused
import "DPI-C" function int tak_model_mon_check_chain(input int unsigned got, input int last,
    input longint cycle, output int unsigned expected, output int expected_last);
// Reason for the last refusal of tak_model_mon_check_chain or tak_model_mon_check
import "DPI-C" function string tak_model_chain_message();

`endif
