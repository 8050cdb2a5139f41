/* Tacking-AM transaction-level reference model */
#ifndef TAK_MODEL_H
#define TAK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Fit alone */
typedef struct {
  int32_t  p[5];
  uint32_t chi2;
  int32_t  restored;
  int32_t  x_rest;
  uint32_t psat;
  uint32_t chi2_sat;
  uint32_t rest_sat;
} tak_fit_result;

void tak_fit_ref(const uint64_t cset[24], const int16_t x[8], unsigned layers,
                 int majority, int missing, tak_fit_result *out);

/* Whole block */
void tak_model_init(int num_banks, int bank_patterns);
void tak_model_load_beat(uint64_t data, int last);
/* CTRL[1] is not acted on here, so call tak_model_flush at the flush write */
void tak_model_reg_write(uint32_t addr, uint32_t data);
/* CTRL[2] alone. A driver that hands CTRL writes over at the handshake can strip the bit there
   and call this in the cycle the write takes effect, ahead of the words taken in that cycle. */
void tak_model_counter_clear(void);
/* Every word accepted on s_hit, with run set or clear. The model applies the joining rules. Once
   tak_model_cycle is called, the words of one cycle must come in layer order, because the newest
   pushed tag takes them as pushed together. */
void tak_model_hit(int layer, uint32_t data, int tag, int last);
void tak_model_timeout_layer(int layer);
/* The layer is closed by the timeout in the event with this tag after that many of its words of
   the event have been popped, whenever the event runs. tak_model_timeout_cancel takes back every
   such cut of a tag, for an event that the block ran without one, and returns how many. */
void tak_model_timeout_after(int layer, int tag, int words);
int tak_model_timeout_cancel(int tag);
void tak_model_flush(void);
int  tak_model_track_avail(void);
/* The sticky field and the counters are taken at the pop, so a W1C write of the same cycle
   must come first */
void tak_model_track_pop(uint32_t word[8], int *last);
int  tak_model_mon_avail(void);
void tak_model_mon_pop(uint32_t *word, int *last);

/* Flush with the beat each m_ port holds valid at the flush write (1 = held). After it m_mon may
   send more words of the events in flight, whole packets in an order the merge allows, before
   the closing word of a frame left open, and the m_mon checks accept every such continuation.
   tak_model_mon_pop gives the shortest one: the held beat, the rest of its packet and the closing
   word. */
void tak_model_flush_held(int track_held, int mon_held);
/* Flush in traffic. The ports send a prefix of the words the model predicts, and the closing word
   of a cut frame is predicted by these, which drop every queued word of the port and return 1
   when a closing word was queued. tak_model_flush at the end of the flush clears the ingress, and
   tak_model_flush_sync then takes the active generation and the COMMIT register that the block
   shows, because the event that took a commit may have been discarded. It returns 1 when a
   pending commit was applied, 0 when the set was already in force and -1 for an unknown
   generation. */
int tak_model_flush_close_track(void);
int tak_model_flush_close_mon(void);
int tak_model_flush_sync(int active_gen, uint32_t commit_read);
/* Commits under traffic. The block starts an event later than the model would, so the model
   cannot tell alone which event takes a commit. In mode 1 an event that could take a pending
   commit waits at its start until tak_model_resolve gives the generation that the block put in
   the event's end-event word, the model's current set or that of an eligible pending commit. In
   mode 2 every event waits so, which also covers commits written after the model would have
   started the event. Mode 2 does not suit tak_model_timeout_layer or tak_model_flush_held,
   which expect the event to be running. Mode 0 applies the newest commit at once.
   tak_model_resolve returns 1 when a commit was taken, 0 when none was, -1 for a generation that
   no rule allows (nothing is taken then) and -2 when no event is waiting. tak_model_blocked gives
   the tag of the waiting event, or -1. The mode stays across tak_model_init. */
void tak_model_resolve_external(int mode);
int tak_model_blocked(void);
int tak_model_resolve(int gen);
/* An end-event word that the model did not predict, such as one closing a frame cut by a flush,
   carries the generation of a pending commit: that commit was taken by the event with this tag.
   Returns 1 when a pending commit had that generation. */
int tak_model_commit_seen(int gen, int tag);
/* Register file after the calls so far, with counters that follow the popped end-event words */
uint32_t tak_model_reg_read(uint32_t addr);
int tak_model_irq(void);

/* Outcomes left open. With tak_model_fork_at_run(1), a CTRL write that sets run while the model
   has drained a stop (run clear, no layer in push mode, every FIFO empty, no event open) and still
   knows E forks a second instance that keeps E, for a block that still holds the stop's words.
   Instance 0 forgets E as before. From then on every call acts on every live instance, and
   instances whose states become equal merge. Pops return instance 0's word, tak_model_reg_read
   and tak_model_irq read instance 0, the avail counts are the largest over the instances, and
   tak_model_idle is 1 when some instance has no word left and no event waiting.
   The check calls compare what the block showed with every instance, drop the instances that
   predicted something else (an instance with no word left predicts none) and return how many
   matched. The expected value returned is that of the first instance that matched, or when none
   did, that of the first with a value, and every instance then stays. Sticky bits set in
   sticky_ignore are left out of end-event words. At most four instances live, and a fork beyond
   that is counted as refused. The mode stays across tak_model_init.
   In this mode a layer finished while run is clear, because the port dropped its words of the
   event, also forks an instance in which the layer is not yet finished. If run is set within 16
   cycles (from tak_model_cycle) the copy stays, and the layer's next word makes it ahead.
   Otherwise the copy goes when the 16 cycles have passed, or finishes the layer then if no other
   instance is left. */
void tak_model_fork_at_run(int enable);
int tak_model_instances(void);
int tak_model_forks_refused(void);
/* Run sets at which instance 0 kept E where it could have forgotten it, and merges since the
   last tak_model_init */
int tak_model_kept_tags(void);
int tak_model_merges(void);
int tak_model_idle(void);
int tak_model_track_check(const uint32_t got[8], int last, uint32_t sticky_ignore, uint32_t expected[8],
                          int *expected_last);
int tak_model_mon_check(uint32_t got, int last, uint32_t *expected, int *expected_last);
/* CHAIN_LEVEL is not modelled and reads 0, so callers mask it. The chain counters and
   CHAIN_STATUS[18:16] match every value that the cycles reported so far allow, and expected is the
   lowest of them. */
int tak_model_reg_check(uint32_t addr, uint32_t value, uint32_t mask, uint32_t *expected);

/* Stored layer words of a pattern, returns its enable */
int tak_model_pattern(int address, uint32_t words[8]);

/* Upsets. A pattern of the bank (layer words and enable) or a copy word set to what the testbench
   deposited. tak_model_copy returns 1 when the copy word is not all zero. */
void tak_model_set_pattern(int address, const uint32_t words[8], int enable);
void tak_model_set_copy(int address, const uint32_t words[8]);
int tak_model_copy(int address, uint32_t words[8]);

/* Bank self-test. A SELFTEST_CTRL write goes through tak_model_reg_write, which judges a start on
   run, the open packet, the model's own events and the range. The block's idle state and the copy
   walk are timing, so a testbench that starts while it knows the block busy holds the model.
   An accepted start lists every record of the range at once. tak_model_selftest_end takes
   SELFTEST_STATUS and SELFTEST_ERRORS once busy has cleared, and tak_model_selftest_record every
   SELFTEST_RECORD read. Both return 1 when the value is one that the specification allows, and
   otherwise 0 with the reason in tak_model_selftest_message. Every instance keeps its own
   self-test, the two checks drop the instances that do not allow the value, and the calls below
   read instance 0. */
void tak_model_selftest_hold(int hold);
int tak_model_selftest_busy(void);
int tak_model_selftest_end(uint32_t status, uint32_t errors);
int tak_model_selftest_record(uint32_t value);
const char *tak_model_selftest_message(void);
/* The run of the last accepted start: records of the whole range, records of the addresses below
   a given one, the record word at an index, the addresses checked and skipped, and the fired
   addresses other than the checked one, summed over the checks */
int tak_model_selftest_total(void);
int tak_model_selftest_before(int address);
uint32_t tak_model_selftest_record_word(int index);
int tak_model_selftest_checks(void);
int tak_model_selftest_skips(void);
int tak_model_selftest_fired_others(void);

/* Road chaining. tak_model_chip selects the chip (0 to 3) that every later call applies to, and
   chip 0 is selected until it is called. Every chip has its own tables, registers, queues and
   instances. tak_model_cycle gives the clock cycle of the calls that follow, for every chip, and
   the cycles given must not decrease. tak_model_chain_word takes a word accepted on the selected
   chip's s_chain in the given cycle. tak_model_mon_check_chain checks a word accepted on m_mon in
   the given cycle against every merge that the specification allows from the words and cycles
   reported so far, and returns how many outcomes are still open, or 0 with the reason in
   tak_model_chain_message. A refused word changes nothing. tak_model_mon_check does the same in
   the cycle of tak_model_cycle and returns the instances kept, as the other checks do. The bounds
   in cycles that decide timing are given with the judge in tak_model.c.

   An event takes the active setting when the model starts it, which is as soon as its first input
   word is pushed, so a testbench that rewrites CHAIN should let the events pushed before the CTRL
   write that sets run start in the block first. After a flush the closing word counts the road
   words of both sources. tak_model_mon_avail counts one word while an outcome may still send
   words of the events in flight, and tak_model_idle is 1 once some outcome owes none. The flush
   calls also drop the s_chain words accepted so far and start joining, so they belong in the
   cycle the flush takes effect. The block accepts no s_chain word in that cycle. A word reported
   in it makes the next m_mon check return 0 with the reason, and that check alone takes its m_mon
   word although it returns 0, so the error is reported once. */
void tak_model_chip(int chip);
void tak_model_cycle(int64_t cycle);
void tak_model_chain_word(uint32_t word, int last, int64_t cycle);
int tak_model_mon_check_chain(uint32_t got, int last, int64_t cycle, uint32_t *expected, int *expected_last);
const char *tak_model_chain_message(void);

/* Check-pattern: fired addresses in ascending order, returns the fired count */
int tak_check_ref(const uint32_t check_words[8], unsigned mask, int *addresses, int max);

#ifdef __cplusplus
}
#endif

#endif
