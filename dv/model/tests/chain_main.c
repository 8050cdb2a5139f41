/* Road chaining in the model on hand-worked merges */
#include <stdio.h>
#include <string.h>
#include "tak_model.h"

static int passes, failures;
static int64_t base;

static void check(const char *name, int ok, const char *what)
{
  if (ok) {
    passes++;
  } else {
    failures++;
    printf("FAIL %s: %s\n", name, what);
  }
}

/* Words */

static uint32_t odd(uint32_t w)
{
  w ^= w >> 16;
  w ^= w >> 8;
  w ^= w >> 4;
  w ^= w >> 2;
  w ^= w >> 1;
  return w & 1;
}

static uint32_t hit_word(int coord)
{
  uint32_t w = (uint32_t)coord & 0xFFFF;
  return odd(w) ? w | 0x80000000u : w;
}

static uint32_t mon_parity(uint32_t w)
{
  w &= ~(1u << 29);
  return odd(w) ? w | (1u << 29) : w;
}

static uint32_t road(int address, int tag, int chip, int follows)
{
  return mon_parity((uint32_t)address | ((uint32_t)tag << 13) | ((uint32_t)chip << 21) |
                    ((uint32_t)follows << 25));
}

static uint32_t bitmap(int layers, int tag)
{
  return mon_parity((1u << 30) | (uint32_t)layers | ((uint32_t)tag << 13));
}

/* bits is [28:21]: flushed 0x1, error 0x2, chain error 0x4, faults from 0x8 */
static uint32_t end(int tag, int count, uint32_t bits)
{
  return mon_parity((2u << 30) | (uint32_t)tag | ((uint32_t)count << 8) | (bits << 21));
}

#define FLUSHED 0x1u
#define ERROR 0x2u
#define CHAIN_ERROR 0x4u
#define FORM (0x8u | CHAIN_ERROR)
#define TAG (0x10u | CHAIN_ERROR)
#define TIMEOUT (0x20u | CHAIN_ERROR)
#define COUNT (0x40u | CHAIN_ERROR)
#define LOST (0x80u | CHAIN_ERROR)

/* Chip 2 finds road 5 (bitmap 0xFF) in every event and takes s_chain from chip 1, which sends
   road 9 (bitmap 0x7F). R, B and E are the local road, bitmap and end-event words of event t,
   U and V the upstream road and bitmap words, and W the upstream end word. */
#define R(t) road(5, t, 2, 1)
#define B(t) bitmap(0xFF, t)
#define E(t) end(t, 1, 0)
#define U(t) road(9, t, 1, 1)
#define V(t) bitmap(0x7F, t)
#define W(t, n) end(t, n, 0)

static void load_module(int layer)
{
  uint64_t entry = ((uint64_t)0x8000 << 36) | (UINT64_C(1) << 52) | (UINT64_C(1) << 53);
  tak_model_load_beat(1 | ((uint64_t)(layer * 256) << 16) | (UINT64_C(1) << 32), 0);
  tak_model_load_beat(entry, 1);
}

static void load_road_pattern(void)
{
  uint32_t bits[5] = {0, 0, 0, 0, 0};
  int l;
  for (l = 0; l < 8; l++) {
    unsigned lsb = 18 * (unsigned)l, b;
    for (b = 0; b < 18; b++)
      if (((uint32_t)(10 + l) >> b) & 1)
        bits[(lsb + b) / 32] |= 1u << ((lsb + b) % 32);
  }
  tak_model_load_beat(0 | ((uint64_t)5 << 16) | (UINT64_C(1) << 32), 0);
  tak_model_load_beat(bits[0] | ((uint64_t)bits[1] << 32), 0);
  tak_model_load_beat(bits[2] | ((uint64_t)bits[3] << 32), 0);
  tak_model_load_beat(bits[4] & 0xFFFF, 1);
}

/* Copies of the road pattern at addresses 5 and on, so an event finds one road per copy */
static void load_copies(int copies)
{
  int address, l;
  for (address = 5; address < 5 + copies; address++) {
    uint32_t bits[5] = {0, 0, 0, 0, 0};
    for (l = 0; l < 8; l++) {
      unsigned lsb = 18 * (unsigned)l, b;
      for (b = 0; b < 18; b++)
        if (((uint32_t)(10 + l) >> b) & 1)
          bits[(lsb + b) / 32] |= 1u << ((lsb + b) % 32);
    }
    tak_model_load_beat(0 | ((uint64_t)address << 16) | (UINT64_C(1) << 32), 0);
    tak_model_load_beat(bits[0] | ((uint64_t)bits[1] << 32), 0);
    tak_model_load_beat(bits[2] | ((uint64_t)bits[3] << 32), 0);
    tak_model_load_beat(bits[4] & 0xFFFF, 1);
  }
}

/* One chip, run set at the base cycle with the given CHAIN and MODE0 */
static void chip_setup(int chip, uint32_t chain, uint32_t mode0)
{
  int l;
  base += 100000;
  tak_model_cycle(base);
  tak_model_chip(chip);
  tak_model_init(1, 512);
  for (l = 0; l < 8; l++)
    load_module(l);
  load_road_pattern();
  tak_model_reg_write(0x020, mode0);
  tak_model_reg_write(0x024, 0x01000000);
  tak_model_reg_write(0x028, 0);
  tak_model_reg_write(0x040, chain);
  tak_model_reg_write(0x008, 1);
}

static void chained(void)
{
  chip_setup(0, 0x102, 0x0010B008);
}

/* The hits of event t, whose last word is accepted in the given cycle */
static void local_event(int tag, int64_t cycle)
{
  int l;
  tak_model_cycle(base + cycle);
  for (l = 0; l < 8; l++) {
    tak_model_hit(l, hit_word(10 + l), tag, 0);
    tak_model_hit(l, 0, tag, 1);
  }
}

static void up(uint32_t word, int last, int64_t cycle)
{
  tak_model_cycle(base + cycle);
  tak_model_chain_word(word, last, base + cycle);
}

static int offer(uint32_t word, int last, int64_t cycle)
{
  uint32_t expected;
  int expected_last;
  tak_model_cycle(base + cycle);
  return tak_model_mon_check_chain(word, last, base + cycle, &expected, &expected_last);
}

static void accept(const char *name, uint32_t word, int last, int64_t cycle)
{
  char what[600];
  int outcomes = offer(word, last, cycle);
  snprintf(what, sizeof what, "m_mon %08x/%d at %lld refused: %s", (unsigned)word, last, (long long)cycle,
           tak_model_chain_message());
  check(name, outcomes > 0, what);
}

static void refuse(const char *name, uint32_t word, int last, int64_t cycle, const char *why)
{
  char what[300];
  snprintf(what, sizeof what, "m_mon %08x/%d at %lld allowed, %s", (unsigned)word, last, (long long)cycle,
           why);
  check(name, offer(word, last, cycle) == 0, what);
}

static void expect_reg(const char *name, uint32_t addr, uint32_t want, int64_t cycle)
{
  char what[160];
  uint32_t expected;
  tak_model_cycle(base + cycle);
  snprintf(what, sizeof what, "register %03x does not allow %08x, model %08x", (unsigned)addr, (unsigned)want,
           (unsigned)tak_model_reg_read(addr));
  check(name, tak_model_reg_check(addr, want, 0xFFFFFFFFu, &expected) > 0, what);
}

static void refuse_reg(const char *name, uint32_t addr, uint32_t value, int64_t cycle)
{
  char what[160];
  uint32_t expected;
  tak_model_cycle(base + cycle);
  snprintf(what, sizeof what, "register %03x allows %08x", (unsigned)addr, (unsigned)value);
  check(name, tak_model_reg_check(addr, value, 0xFFFFFFFFu, &expected) == 0, what);
}

static void expect_done(const char *name)
{
  char what[100];
  snprintf(what, sizeof what, "%d m_mon words left", tak_model_mon_avail());
  check(name, tak_model_mon_avail() == 0, what);
}

/* Counters: dropped, idle drops, upstream roads, then the five chain flag counters */
static void expect_counts(const char *name, uint32_t dropped, uint32_t idle, uint32_t roads, uint32_t faults,
                          int64_t cycle)
{
  int c;
  expect_reg(name, 0x15C, dropped, cycle);
  expect_reg(name, 0x160, idle, cycle);
  expect_reg(name, 0x164, roads, cycle);
  for (c = 0; c < 5; c++)
    expect_reg(name, 0x168 + 4 * (uint32_t)c, (faults >> (4 * c)) & 0xF, cycle);
}

/* Registers and the local stream */

/* ID, CHAIN and CHAIN_TIMEOUT, the active setting taken at run set, and a chip on its own with
   road 0x2A5 of the interface example */
static void test_registers(void)
{
  const char *name = "chain registers";

  chip_setup(0, 0x302, 0x0010B008);
  expect_reg(name, 0x000, 0x54414B12, 0);
  expect_reg(name, 0x040, 0x302, 0);
  expect_reg(name, 0x044, 4096, 0);
  expect_reg(name, 0x048, 0x302, 0);
  expect_reg(name, 0x04C, 0, 0);
  tak_model_reg_write(0x040, 0xFFFFFFFF);
  tak_model_reg_write(0x044, 0xFFFFFFFF);
  expect_reg(name, 0x040, 0x30F, 1);
  expect_reg(name, 0x044, 0xFFFFF, 1);
  expect_reg(name, 0x048, 0x302, 1);
  refuse_reg(name, 0x048, 0x30F, 1);

  /* the write takes effect at the next run set only */
  tak_model_reg_write(0x008, 0);
  expect_reg(name, 0x048, 0x302, 2);
  tak_model_reg_write(0x008, 1);
  expect_reg(name, 0x048, 0x30F, 3);

  /* STICKY 20 to 24 are W1C, and an unmapped chain offset reads 0 */
  tak_model_reg_write(0x010, 0xFFFFFFFF);
  expect_reg(name, 0x010, 0, 4);
  expect_reg(name, 0x050, 0, 4);

  check(name, road(0x2A5, 0x31, 3, 1) == 0x226622A5u, "road word of the interface example");
}

/* Local words: chip ID, bitmap follows and tags, an end-event word for every chained event, and
   road counts saturating at 0x1FFF */
static void test_local_words(void)
{
  const char *name = "local words";

  /* on its own, monitor and bitmap on: R, B, E with chip ID 7 */
  chip_setup(0, 0x007, 0x0010B008);
  local_event(3, 10);
  accept(name, road(5, 3, 7, 1), 0, 20);
  accept(name, bitmap(0xFF, 3), 0, 21);
  refuse(name, end(3, 1, CHAIN_ERROR), 1, 22, "chain error on a chip on its own");
  accept(name, end(3, 1, 0), 1, 22);
  expect_done(name);

  /* monitor off and both enables clear: nothing */
  chip_setup(0, 0x007, 0x00101008);
  local_event(3, 10);
  expect_done(name);

  /* monitor off, downstream set: an end-event word with count 0 */
  chip_setup(0, 0x207, 0x00101008);
  local_event(3, 10);
  refuse(name, end(3, 1, 0), 1, 20, "count 1 with the monitor off");
  accept(name, end(3, 0, 0), 1, 20);
  expect_done(name);

  /* monitor on, bitmap off: the road word has bitmap follows clear */
  chip_setup(0, 0x207, 0x00109008);
  local_event(4, 10);
  refuse(name, road(5, 4, 7, 1), 0, 20, "bitmap follows without a bitmap word");
  accept(name, road(5, 4, 7, 0), 0, 20);
  accept(name, end(4, 1, 0), 1, 21);
  expect_done(name);

  /* a chip on its own with a bad parity bit in the end-event word */
  chip_setup(0, 0x000, 0x0010B008);
  local_event(5, 10);
  accept(name, road(5, 5, 0, 1), 0, 20);
  accept(name, bitmap(0xFF, 5), 0, 21);
  refuse(name, end(5, 1, 0) ^ (1u << 29), 1, 22, "bad parity");
  accept(name, end(5, 1, 0), 1, 22);
}

/* Two chips with their own state: chip 1 sees nothing of chip 0 */
static void test_chips(void)
{
  const char *name = "chips";

  chip_setup(0, 0x201, 0x0010B008);
  local_event(1, 10);
  chip_setup(1, 0x102, 0x00109008);
  expect_done(name);
  local_event(1, 10);
  accept(name, road(5, 1, 2, 0), 0, 20);
  tak_model_chip(0);
  expect_reg(name, 0x040, 0x201, 20);
  accept(name, road(5, 1, 1, 1), 0, 20);
  accept(name, bitmap(0xFF, 1), 0, 21);
  accept(name, end(1, 1, 0), 1, 22);
  expect_done(name);
  tak_model_chip(1);
  expect_reg(name, 0x040, 0x102, 30);

  /* chip 1 merges what chip 0 sent */
  up(road(5, 1, 1, 1), 0, 20);
  up(bitmap(0xFF, 1), 0, 21);
  up(end(1, 1, 0), 1, 22);
  accept(name, road(5, 1, 1, 1), 0, 30);
  accept(name, bitmap(0xFF, 1), 0, 31);
  accept(name, end(1, 2, 0), 1, 32);
  expect_done(name);
  expect_counts(name, 0, 0, 1, 0, 40);
  tak_model_chip(0);
}

/* Merges without faults */

/* Event 7. Upstream: U V W(7,1) at cycles 20 to 22. Local event at 10. Either source may go first,
   and the end-event word counts both: R B U V E(7,2) or U V R B E(7,2). */
static void test_merge(void)
{
  const char *name = "merge";

  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  accept(name, end(7, 2, 0), 1, 34);
  expect_done(name);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 40);
  expect_counts(name, 0, 0, 1, 0, 40);

  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1), 1, 22);
  accept(name, U(7), 0, 30);
  accept(name, V(7), 0, 31);
  accept(name, R(7), 0, 32);
  accept(name, B(7), 0, 33);
  accept(name, end(7, 2, 0), 1, 34);
  expect_done(name);

  /* an upstream word reaches m_mon at the earliest in the cycle after it was accepted */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  refuse(name, U(7), 0, 21, "packet not whole before its bitmap word was accepted");
  accept(name, U(7), 0, 22);
  accept(name, V(7), 0, 23);

  /* the upstream end word carries error and chain error into the merged word */
  up(end(7, 1, ERROR | CHAIN_ERROR), 1, 24);
  accept(name, R(7), 0, 25);
  accept(name, B(7), 0, 26);
  refuse(name, end(7, 2, 0), 1, 27, "upstream error and chain error left out");
  accept(name, end(7, 2, ERROR | CHAIN_ERROR), 1, 27);
}

/* Refusals in a merge of event 7 with two upstream packets, U V and road 10 of chip 1 with bitmap
   0x3F, then W(7,2). The stream R B U V, road 10, bitmap, E(7,3) is accepted, and every word that
   would split a packet, reorder a source, move a word to event 8, or send the end word early, late
   or with a wrong field is refused where it is offered. */
static void test_refusals(void)
{
  const char *name = "refusals";
  uint32_t second = road(10, 7, 1, 1), second_bitmap = bitmap(0x3F, 7);
  uint32_t wrong[] = {end(7, 3, 0), end(8, 3, 0), end(7, 3, FLUSHED), end(7, 3, ERROR),
                      end(7, 3, CHAIN_ERROR), end(7, 3, FORM), end(7, 3, TAG), end(7, 3, TIMEOUT),
                      end(7, 3, COUNT), end(7, 3, LOST)};
  unsigned i;

  chained();
  local_event(7, 10);
  local_event(8, 12);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(second, 0, 22);
  up(second_bitmap, 0, 23);
  up(W(7, 2), 1, 24);

  refuse(name, end(7, 3, 0), 1, 30, "end word before any packet");
  refuse(name, second, 0, 30, "upstream packets reordered");
  refuse(name, R(8), 0, 30, "word of event 8 in event 7");
  refuse(name, B(7), 0, 30, "bitmap word before its road word");
  accept(name, R(7), 0, 30);
  refuse(name, U(7), 0, 31, "packet split");
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  refuse(name, R(8), 0, 33, "packet split by the next event");
  accept(name, V(7), 0, 33);
  refuse(name, end(7, 2, 0), 1, 34, "end word before the second upstream packet");
  accept(name, second, 0, 34);
  accept(name, second_bitmap, 0, 35);
  refuse(name, R(8), 0, 36, "next event before the end word");
  refuse(name, end(7, 3, 0), 0, 36, "end word without tlast");
  for (i = 0; i < 9; i++)
    refuse(name, wrong[i + 1], 1, 36, "wrong field in the end word");
  refuse(name, end(7, 3, 0) ^ (1u << 29), 1, 36, "bad parity in the end word");
  accept(name, wrong[0], 1, 36);
  refuse(name, end(8, 1, 0), 1, 37, "end word of event 8 without its words");
  refuse(name, U(8), 0, 37, "upstream word never accepted");
}

/* Form faults */

/* Event 7, upstream: bad word, then W(7,n). Each has R B on m_mon and an end word with CHAIN_FORM,
   and CHAIN_COUNT where W counts a road that was not forwarded. */
static void test_parity(void)
{
  const char *name = "parity faults";

  /* bad parity on the road word: road and orphan bitmap dropped, W counts 1 */
  chained();
  local_event(7, 10);
  up(U(7) ^ (1u << 29), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  refuse(name, end(7, 1, FORM), 1, 32, "CHAIN_COUNT left out");
  accept(name, end(7, 1, FORM | COUNT), 1, 32);
  expect_counts(name, 2, 0, 0, 0x01001, 40);
  expect_reg(name, 0x010, (1u << 20) | (1u << 23), 40);

  /* bad parity on the bitmap word: the road word goes with it */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7) ^ 1u, 0, 21);
  up(W(7, 0), 1, 22);
  refuse(name, U(7), 0, 30, "broken packet forwarded");
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, end(7, 1, FORM), 1, 32);
  expect_counts(name, 2, 0, 0, 0x00001, 40);

  /* bad parity on the end word: packets forwarded, the end word counted as dropped and its fields
     not used */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(end(7, 5, ERROR) ^ (1u << 29), 1, 22);
  accept(name, U(7), 0, 30);
  accept(name, V(7), 0, 31);
  accept(name, R(7), 0, 32);
  accept(name, B(7), 0, 33);
  refuse(name, end(7, 2, FORM | ERROR), 1, 34, "fields of a bad end word used");
  accept(name, end(7, 2, FORM), 1, 34);
  refuse_reg(name, 0x15C, 0, 40);
  expect_counts(name, 1, 0, 1, 0x00001, 40);

  /* bitmap follows flipped, so bad parity: as a bad road word */
  chained();
  local_event(7, 10);
  up(U(7) ^ (1u << 25), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1), 1, 22);
  refuse(name, U(7) ^ (1u << 25), 0, 30, "bad word forwarded");
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, end(7, 1, FORM | COUNT), 1, 32);

  /* bitmap follows cleared with good parity: a packet of one word, then an orphan bitmap word */
  chained();
  local_event(7, 10);
  up(road(9, 7, 1, 0), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1), 1, 22);
  accept(name, road(9, 7, 1, 0), 0, 30);
  refuse(name, V(7), 0, 31, "orphan bitmap word forwarded");
  accept(name, R(7), 0, 31);
  accept(name, B(7), 0, 32);
  accept(name, end(7, 2, FORM), 1, 33);
  expect_counts(name, 1, 0, 1, 0x00001, 40);
}

/* Broken packets, an orphan bitmap and words of a bad kind before W(7,n). The words that complete a
   packet are forwarded, the rest are dropped and counted, and the end word has CHAIN_FORM. */
static void test_form(void)
{
  const char *name = "form faults";

  /* U followed by another road word: both dropped, then U V of road 10 forwarded */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(road(10, 7, 1, 0), 0, 21);
  up(road(11, 7, 1, 1), 0, 22);
  up(bitmap(0x3F, 7), 0, 23);
  up(W(7, 1), 1, 24);
  accept(name, road(11, 7, 1, 1), 0, 30);
  accept(name, bitmap(0x3F, 7), 0, 31);
  accept(name, R(7), 0, 32);
  accept(name, B(7), 0, 33);
  accept(name, end(7, 2, FORM), 1, 34);
  expect_counts(name, 2, 0, 1, 0x00001, 40);

  /* bitmap word of another tag breaks the packet */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(6), 0, 21);
  up(W(7, 0), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, end(7, 1, FORM), 1, 32);

  /* an orphan bitmap word, a word of kind 3 and an end word without tlast */
  chained();
  local_event(7, 10);
  up(V(7), 0, 20);
  up(mon_parity(3u << 30), 0, 21);
  up(end(7, 0, 0), 0, 22);
  up(W(7, 0), 1, 23);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, end(7, 1, FORM), 1, 32);
  expect_counts(name, 3, 0, 0, 0x00001, 40);

  /* road word with bitmap follows, then tlast: the road word is dropped and W still ends the frame */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(W(7, 1), 1, 21);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, end(7, 1, FORM | COUNT), 1, 32);
  expect_counts(name, 1, 0, 0, 0x01001, 40);
}

/* Events 7 and 8. Upstream: W(8,0) with bad parity, then U(8) V(8) W(8,1). The bad end word has
   no packet before it, so it has no tag and ends the upstream side of 7, although its tag field
   reads 8. Stream: R B E(7,1) with CHAIN_FORM, then R B U V E(8,2). */
static void test_tagless_end(void)
{
  const char *name = "tagless end word";

  chained();
  local_event(7, 10);
  local_event(8, 12);
  up(W(8, 0) ^ (1u << 29), 1, 20);
  up(U(8), 0, 21);
  up(V(8), 0, 22);
  up(W(8, 1), 1, 23);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  refuse(name, U(8), 0, 32, "frame 8 in event 7");
  refuse(name, end(7, 1, 0), 1, 32, "tagless end word not flagged");
  refuse(name, end(7, 1, TAG), 1, 32, "tagless end word taken as a frame ahead");
  accept(name, end(7, 1, FORM), 1, 32);
  accept(name, R(8), 0, 33);
  accept(name, B(8), 0, 34);
  accept(name, U(8), 0, 35);
  accept(name, V(8), 0, 36);
  accept(name, end(8, 2, 0), 1, 37);
  expect_counts(name, 1, 0, 1, 0x00001, 50);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 50);
}

/* Tags */

/* Events 6 and 7. Upstream frame 6 merges, then frame 6 is repeated (behind), then frame 7. The
   stream is R B U V E(6,2), then R B U V of 7 and E(7,2) with CHAIN_TAG for the dropped frame. */
static void test_repeated(void)
{
  const char *name = "repeated frame";

  chained();
  local_event(6, 10);
  local_event(7, 11);
  up(U(6), 0, 20);
  up(V(6), 0, 21);
  up(W(6, 1), 1, 22);
  up(U(6), 0, 23);
  up(V(6), 0, 24);
  up(W(6, 1), 1, 25);
  up(U(7), 0, 26);
  up(V(7), 0, 27);
  up(W(7, 1), 1, 28);
  accept(name, R(6), 0, 30);
  accept(name, B(6), 0, 31);
  accept(name, U(6), 0, 32);
  accept(name, V(6), 0, 33);
  accept(name, end(6, 2, 0), 1, 34);
  refuse(name, U(6), 0, 35, "repeated frame forwarded");
  accept(name, R(7), 0, 35);
  accept(name, B(7), 0, 36);
  accept(name, U(7), 0, 37);
  accept(name, V(7), 0, 38);
  refuse(name, end(7, 2, 0), 1, 39, "dropped behind frame not flagged");
  accept(name, end(7, 2, TAG), 1, 39);
  expect_counts(name, 3, 0, 2, 0x00010, 50);
}

/* Events 7 and 8. Upstream skips 7: frame 8 arrives while 7 is merged, so 7 ends with CHAIN_TAG
   and frame 8 waits for event 8. */
static void test_missing(void)
{
  const char *name = "missing frame";

  chained();
  local_event(6, 5);
  up(W(6, 0), 1, 8);
  accept(name, R(6), 0, 9);
  accept(name, B(6), 0, 10);
  accept(name, end(6, 1, 0), 1, 11);
  local_event(7, 12);
  local_event(8, 13);
  up(U(8), 0, 20);
  up(V(8), 0, 21);
  up(W(8, 1), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  refuse(name, U(8), 0, 32, "frame 8 in event 7");
  refuse(name, end(7, 1, 0), 1, 32, "missing frame not flagged");
  accept(name, end(7, 1, TAG), 1, 32);
  accept(name, U(8), 0, 33);
  accept(name, V(8), 0, 34);
  accept(name, R(8), 0, 35);
  accept(name, B(8), 0, 36);
  accept(name, end(8, 2, 0), 1, 37);
  expect_counts(name, 0, 0, 1, 0x00010, 50);
}

/* Frame 7 is cut by a packet of 8 without its end word: 7 ends with CHAIN_TAG, the count is not
   checked, and frame 8 merges in event 8. Then frame 9 ends with a good end word of tag 10, which
   ends it with CHAIN_TAG and without its error bit, and is not kept for event 10. Upstream:
   U(7) V(7) U(8) V(8) W(8,1), U(9) V(9) W(10,1) with error, U(10) V(10) W(10,1). Stream:
   U V R B E(7,2) TAG, R B U V E(8,2), U V R B E(9,2) TAG, R B U V E(10,2). */
static void test_cut(void)
{
  const char *name = "cut frame";

  chained();
  local_event(6, 5);
  up(W(6, 0), 1, 8);
  accept(name, R(6), 0, 9);
  accept(name, B(6), 0, 10);
  accept(name, end(6, 1, 0), 1, 11);
  local_event(7, 12);
  local_event(8, 13);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(U(8), 0, 22);
  up(V(8), 0, 23);
  up(W(8, 1), 1, 24);
  accept(name, U(7), 0, 30);
  accept(name, V(7), 0, 31);
  accept(name, R(7), 0, 32);
  accept(name, B(7), 0, 33);
  accept(name, end(7, 2, TAG), 1, 34);
  accept(name, R(8), 0, 35);
  accept(name, B(8), 0, 36);
  accept(name, U(8), 0, 37);
  accept(name, V(8), 0, 38);
  accept(name, end(8, 2, 0), 1, 39);

  /* an end word of another tag ends the frame without its fields */
  local_event(9, 40);
  up(U(9), 0, 41);
  up(V(9), 0, 42);
  up(end(10, 1, ERROR), 1, 43);
  accept(name, U(9), 0, 50);
  accept(name, V(9), 0, 51);
  accept(name, R(9), 0, 52);
  accept(name, B(9), 0, 53);
  refuse(name, end(9, 2, TAG | ERROR), 1, 54, "fields of an end word of another tag used");
  accept(name, end(9, 2, TAG), 1, 54);

  local_event(10, 60);
  up(U(10), 0, 61);
  up(V(10), 0, 62);
  up(W(10, 1), 1, 63);
  accept(name, R(10), 0, 70);
  accept(name, B(10), 0, 71);
  refuse(name, end(10, 1, ERROR | COUNT), 1, 72, "end word of frame 9 kept for event 10");
  accept(name, U(10), 0, 72);
  accept(name, V(10), 0, 73);
  accept(name, end(10, 2, 0), 1, 74);
  expect_counts(name, 0, 0, 4, 0x00020, 80);
}

/* Counts. Upstream U V and an end word whose count is wrong, saturated or flushed. The merged word
   counts both sources, and only an unsaturated count that differs gives CHAIN_COUNT. */
static void test_counts(void)
{
  const char *name = "count check";

  /* W counts 2 for one packet */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 2), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  refuse(name, end(7, 3, 0), 1, 34, "upstream count taken");
  refuse(name, end(7, 2, 0), 1, 34, "count mismatch not flagged");
  accept(name, end(7, 2, COUNT), 1, 34);

  /* a saturated upstream count is not checked */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 0x1FFF), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  refuse(name, end(7, 0x1FFF, 0), 1, 34, "merged count taken from upstream");
  accept(name, end(7, 2, 0), 1, 34);

  /* a flushed upstream end word counts the words its chip sent */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1) ^ (1u << 21) ^ (1u << 29), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  refuse(name, end(7, 2, 0), 1, 34, "upstream flushed left out");
  accept(name, end(7, 2, FLUSHED), 1, 34);
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(end(7, 0, FLUSHED), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  accept(name, end(7, 2, FLUSHED | COUNT), 1, 34);
}

/* Timeout, lost and rejoin, CHAIN_TIMEOUT = 100. Event 7 is produced at 10 and its last local word
   leaves m_mon at 30, so its local end word is at the merge from 10 on at the earliest and from 34
   on at the latest. With no s_chain word the timeout can fire from 109 on and must have fired by
   142. */
static void test_timeout(void)
{
  const char *name = "timeout and lost";

  chained();
  tak_model_reg_write(0x044, 100);
  local_event(7, 10);
  local_event(8, 11);
  local_event(9, 12);
  accept(name, R(7), 0, 29);
  accept(name, B(7), 0, 30);
  refuse(name, end(7, 1, TIMEOUT), 1, 100, "timeout before 109");
  refuse(name, end(7, 1, 0), 1, 130, "end word without its upstream side");
  refuse(name, end(7, 1, LOST), 1, 130, "lost before a timeout");
  accept(name, end(7, 1, TIMEOUT), 1, 130);
  expect_reg(name, 0x048, 0x102 | (1u << 16), 140);

  /* frame 7 arrives late and is dropped without CHAIN_TAG, 8 closes at once as lost */
  up(U(7), 0, 140);
  up(V(7), 0, 141);
  up(W(7, 1), 1, 142);
  accept(name, R(8), 0, 150);
  accept(name, B(8), 0, 151);
  refuse(name, end(8, 1, LOST | TAG), 1, 155, "late frame flagged");
  accept(name, end(8, 1, LOST), 1, 155);

  /* frame 9 arrives before event 9's local end word: the lost mark clears and 9 merges */
  up(U(9), 0, 160);
  up(V(9), 0, 161);
  up(W(9, 1), 1, 162);
  accept(name, R(9), 0, 170);
  accept(name, B(9), 0, 171);
  refuse(name, end(9, 1, LOST), 1, 172, "lost close with frame 9 waiting");
  accept(name, U(9), 0, 172);
  accept(name, V(9), 0, 173);
  accept(name, end(9, 2, 0), 1, 174);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 180);
  expect_counts(name, 3, 0, 1, 0x10100, 180);
  expect_reg(name, 0x010, (1u << 22) | (1u << 24), 180);

  /* words accepted inside the window restart the count: frame 6 is behind and dropped while
     joining, and the timeout fires from 200 on */
  chained();
  tak_model_reg_write(0x044, 100);
  local_event(7, 10);
  accept(name, R(7), 0, 29);
  accept(name, B(7), 0, 30);
  up(U(6), 0, 99);
  up(V(6), 0, 100);
  refuse(name, end(7, 1, TIMEOUT), 1, 150, "timeout 50 cycles after a word");
  accept(name, end(7, 1, TIMEOUT), 1, 201);
  expect_reg(name, 0x048, 0x102 | (1u << 16) | (1u << 18), 210);
  refuse_reg(name, 0x048, 0x102 | (1u << 18), 210);
  expect_counts(name, 2, 0, 0, 0x00100, 210);

  /* the timeout must have fired: the end word comes 300 cycles after the local one */
  chained();
  tak_model_reg_write(0x044, 100);
  local_event(7, 10);
  accept(name, R(7), 0, 29);
  accept(name, B(7), 0, 30);
  up(W(7, 0), 1, 330);
  refuse(name, end(7, 1, 0), 1, 331, "timeout that must have fired missing");
  accept(name, end(7, 1, TIMEOUT), 1, 331);

  /* m_mon stalled: the local words of 7 wait in the output stage while the timeout runs, so a
     TIMEOUT end word right after them is allowed */
  chained();
  tak_model_reg_write(0x044, 100);
  local_event(6, 10);
  up(W(6, 0), 1, 12);
  accept(name, R(6), 0, 20);
  accept(name, B(6), 0, 21);
  accept(name, end(6, 1, 0), 1, 22);
  local_event(7, 30);
  accept(name, R(7), 0, 500);
  accept(name, B(7), 0, 501);
  accept(name, end(7, 1, TIMEOUT), 1, 502);

  /* a timeout of 0 never fires */
  chained();
  tak_model_reg_write(0x044, 0);
  local_event(7, 10);
  accept(name, R(7), 0, 29);
  accept(name, B(7), 0, 30);
  up(W(7, 0), 1, 5000);
  refuse(name, end(7, 1, TIMEOUT), 1, 5001, "timeout with CHAIN_TIMEOUT 0");
  accept(name, end(7, 1, 0), 1, 5001);
}

/* Joining after the run set and after a flush: frames behind are dropped and missing frames close
   without CHAIN_TAG, and the first frame of the local tag joins */
static void test_joining(void)
{
  const char *name = "joining";

  chained();
  local_event(7, 10);
  local_event(8, 11);
  expect_reg(name, 0x048, 0x102, 12);
  up(U(5), 0, 20);
  up(V(5), 0, 21);
  up(W(5, 1), 1, 22);
  up(U(8), 0, 23);
  up(V(8), 0, 24);
  up(W(8, 1), 1, 25);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  refuse(name, end(7, 1, TAG), 1, 32, "CHAIN_TAG while joining");
  accept(name, end(7, 1, 0), 1, 32);
  accept(name, R(8), 0, 33);
  accept(name, B(8), 0, 34);
  accept(name, U(8), 0, 35);
  accept(name, V(8), 0, 36);
  accept(name, end(8, 2, 0), 1, 37);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 40);
  expect_counts(name, 3, 0, 1, 0, 40);

  /* a flush mid-frame on s_chain: the rest of frame 9 is dropped without a flag, then joining */
  up(U(9), 0, 50);
  tak_model_cycle(base + 51);
  tak_model_flush();
  expect_reg(name, 0x048, 0x102 | (1u << 18), 52);
  up(V(9), 0, 60);
  up(W(9, 1), 1, 61);
  local_event(9, 62);
  up(U(8), 0, 63);
  up(V(8), 0, 64);
  up(W(8, 1), 1, 65);
  up(W(10, 0), 1, 66);
  accept(name, R(9), 0, 70);
  accept(name, B(9), 0, 71);
  accept(name, end(9, 1, 0), 1, 72);
  expect_reg(name, 0x048, 0x102, 80);
  local_event(10, 81);
  accept(name, R(10), 0, 90);
  accept(name, B(10), 0, 91);
  accept(name, end(10, 1, 0), 1, 92);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 100);
  expect_counts(name, 3 + 2 + 3, 0, 1, 0, 100);
  refuse_reg(name, 0x048, 0x102, 100);
}

/* Idle drops. With run clear, and on a chip with both enables clear, U V W are dropped as idle
   and m_mon is the local stream alone. Words queued while running with no event are dropped from
   the queue when run is cleared. */
static void test_idle(void)
{
  const char *name = "idle drops";

  /* run clear: every word dropped as idle */
  chained();
  tak_model_reg_write(0x008, 0);
  up(U(7), 0, 10);
  up(V(7), 0, 11);
  up(W(7, 1), 1, 12);
  expect_counts(name, 0, 3, 0, 0, 20);
  refuse_reg(name, 0x160, 2, 20);

  /* both enables clear: m_mon as on its own, s_chain dropped as idle */
  chip_setup(0, 0x002, 0x0010B008);
  up(U(7), 0, 5);
  local_event(7, 10);
  up(V(7), 0, 30);
  up(W(7, 1), 1, 31);
  accept(name, road(5, 7, 2, 1), 0, 20);
  accept(name, bitmap(0xFF, 7), 0, 21);
  accept(name, end(7, 1, 0), 1, 22);
  expect_done(name);
  expect_counts(name, 0, 3, 0, 0, 40);

  /* words queued while the merge waits for an event are dropped when run is cleared */
  chained();
  up(U(9), 0, 10);
  up(V(9), 0, 11);
  expect_counts(name, 0, 0, 0, 0, 20);
  tak_model_cycle(base + 30);
  tak_model_reg_write(0x008, 0);
  up(W(9, 1), 1, 40);
  expect_counts(name, 2, 1, 0, 0, 50);
}

/* A flush while the merge has frame 7 open after R B U on m_mon and frame 7 of s_chain has no end
   word yet: the beat held on m_mon is V, then the closing word counts the two road words sent */
static void test_flush(void)
{
  const char *name = "flush";

  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  tak_model_cycle(base + 33);
  tak_model_flush_held(0, 1);
  check(name, tak_model_mon_avail() > 0, "closing word owed");
  refuse(name, end(7, 2, FLUSHED), 1, 40, "closing word ahead of the held beat");
  accept(name, V(7), 0, 40);
  refuse(name, end(7, 2, 0), 1, 41, "closing word without flushed");
  refuse(name, end(7, 1, FLUSHED), 1, 41, "closing word counting the local roads only");
  refuse(name, end(7, 2, FLUSHED | ERROR), 1, 41, "closing word with the error bit");
  accept(name, end(7, 2, FLUSHED), 1, 41);
  refuse(name, end(7, 2, FLUSHED), 1, 42, "second closing word");
  expect_done(name);
  expect_counts(name, 0, 0, 1, 0, 50);

  /* the upstream end word came before the flush, so the merge may have closed the event */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(W(7, 1), 1, 22);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  tak_model_cycle(base + 33);
  tak_model_flush_held(0, 1);
  accept(name, V(7), 0, 40);
  accept(name, end(7, 2, 0), 1, 41);
  refuse(name, end(7, 2, FLUSHED), 1, 42, "closing word of a frame already ended");
  expect_done(name);

  /* no beat held, but the packet of R is whole only with B */
  chained();
  local_event(7, 10);
  accept(name, R(7), 0, 30);
  tak_model_cycle(base + 31);
  tak_model_flush_held(0, 0);
  refuse(name, end(7, 1, FLUSHED), 1, 40, "closing word splits the packet");
  check(name, strstr(tak_model_chain_message(), "splits a packet") != NULL, tak_model_chain_message());
  accept(name, B(7), 0, 40);
  accept(name, end(7, 1, FLUSHED), 1, 41);
  expect_done(name);
  local_event(8, 50);
  up(W(8, 0), 1, 55);
  accept(name, R(8), 0, 60);
  accept(name, B(8), 0, 61);
  accept(name, end(8, 1, 0), 1, 62);

  /* frame closed and nothing held: no word at all */
  chained();
  local_event(7, 10);
  up(W(7, 0), 1, 20);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, end(7, 1, 0), 1, 32);
  tak_model_cycle(base + 33);
  tak_model_flush_held(0, 0);
  expect_done(name);
  refuse(name, end(7, 1, FLUSHED), 1, 40, "closing word of a closed frame");
}

/* A chip that feeds another finds roads 5, 6 and 7 in event 7 and road 5 in event 8. P(r) and
   Q(r) are the road and bitmap words of road r of event 7, and m_mon holds the beat P(6) at the
   flush, whose bitmap follows. The block may send the rest of the event in flight by whole
   packets before the closing word, which counts every road word of the frame. */
#define P(r) mon_parity(road(r, 7, 1, 1) | ((r) > 5 ? 1u << 12 : 0))
#define Q(r) bitmap(0xFF, 7)

static void test_flush_continued(void)
{
  const char *name = "flush continued";

  chip_setup(0, 0x201, 0x0010B008);
  load_copies(3);
  local_event(7, 10);
  accept(name, P(5), 0, 30);
  accept(name, Q(5), 0, 31);
  tak_model_cycle(base + 32);
  tak_model_flush_held(0, 1);
  refuse(name, end(7, 1, FLUSHED), 1, 40, "closing word ahead of the held beat");
  accept(name, P(6), 0, 40);
  refuse(name, end(7, 2, FLUSHED), 1, 41, "closing word between a road word and its bitmap");
  accept(name, Q(6), 0, 41);
  refuse(name, road(9, 7, 1, 0), 0, 42, "road word that no event in flight has");
  refuse(name, Q(7), 0, 42, "bitmap word without its road word");
  accept(name, P(7), 0, 42);
  accept(name, Q(7), 0, 43);
  refuse(name, end(7, 2, FLUSHED), 1, 44, "closing word that leaves out the last packet");
  refuse(name, end(8, 3, FLUSHED), 1, 44, "closing word with another tag");
  accept(name, end(7, 3, FLUSHED), 1, 44);
  refuse(name, end(7, 3, FLUSHED), 1, 45, "second closing word");
  expect_done(name);
  local_event(8, 60);
  accept(name, mon_parity(road(5, 8, 1, 1)), 0, 70);
  accept(name, bitmap(0xFF, 8), 0, 71);
  accept(name, mon_parity(road(6, 8, 1, 1) | 1u << 12), 0, 72);
  accept(name, bitmap(0xFF, 8), 0, 73);
  accept(name, mon_parity(road(7, 8, 1, 1) | 1u << 12), 0, 74);
  accept(name, bitmap(0xFF, 8), 0, 75);
  accept(name, end(8, 3, 0), 1, 76);
  expect_done(name);

  /* the rest of event 7, then part of event 8 and its closing word */
  chip_setup(0, 0x201, 0x0010B008);
  local_event(7, 10);
  local_event(8, 11);
  accept(name, road(5, 7, 1, 1), 0, 30);
  tak_model_cycle(base + 31);
  tak_model_flush_held(0, 1);
  accept(name, bitmap(0xFF, 7), 0, 40);
  accept(name, end(7, 1, 0), 1, 41);
  check(name, tak_model_idle() == 1, "nothing owed once event 7 has ended");
  check(name, tak_model_mon_avail() > 0, "words of event 8 still allowed");
  refuse(name, end(7, 1, FLUSHED), 1, 42, "closing word of a frame already ended");
  accept(name, road(5, 8, 1, 1), 0, 42);
  check(name, tak_model_idle() == 0, "closing word of event 8 owed");
  refuse(name, end(8, 1, FLUSHED), 1, 43, "closing word splits the packet");
  accept(name, bitmap(0xFF, 8), 0, 43);
  refuse(name, end(8, 2, FLUSHED), 1, 44, "closing word counting event 7 too");
  accept(name, end(8, 1, FLUSHED), 1, 44);
  expect_done(name);

  /* the rest of event 7 sent whole, then the next event after the flush */
  chip_setup(0, 0x201, 0x0010B008);
  local_event(7, 10);
  local_event(8, 11);
  accept(name, road(5, 7, 1, 1), 0, 30);
  tak_model_cycle(base + 31);
  tak_model_flush_held(0, 1);
  accept(name, bitmap(0xFF, 7), 0, 40);
  accept(name, end(7, 1, 0), 1, 41);
  local_event(9, 50);
  accept(name, road(5, 9, 1, 1), 0, 60);
  accept(name, bitmap(0xFF, 9), 0, 61);
  accept(name, end(9, 1, 0), 1, 62);
  expect_done(name);
}

/* The merge of chip 2 after a flush: U V of frame 7 and S, road 11 without a bitmap, were accepted
   on s_chain before the flush, and m_mon holds V after U. The merge may go on with the local packet
   and S in either order, but not with T, road 12, which came after the flush. */
#define S(t) road(11, t, 1, 0)
#define T(t) road(12, t, 1, 0)

static void test_flush_merged(void)
{
  const char *name = "flush merged";

  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(S(7), 0, 22);
  accept(name, U(7), 0, 30);
  tak_model_cycle(base + 31);
  tak_model_flush_held(0, 1);
  up(T(7), 0, 35);
  accept(name, V(7), 0, 40);
  accept(name, R(7), 0, 41);
  refuse(name, S(7), 0, 42, "upstream packet inside the local packet");
  accept(name, B(7), 0, 42);
  refuse(name, T(7), 0, 43, "upstream word accepted after the flush");
  accept(name, S(7), 0, 43);
  refuse(name, end(7, 3, 0), 1, 44, "merged end-event word with frame 7 of s_chain still open");
  refuse(name, end(7, 2, FLUSHED), 1, 44, "closing word that leaves out S");
  accept(name, end(7, 3, FLUSHED), 1, 44);
  expect_done(name);

  /* the closing word straight after the held beat is allowed too */
  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  up(S(7), 0, 22);
  accept(name, U(7), 0, 30);
  tak_model_cycle(base + 31);
  tak_model_flush_held(0, 1);
  accept(name, V(7), 0, 40);
  accept(name, end(7, 1, FLUSHED), 1, 41);
  expect_done(name);
}

/* The block takes no s_chain word in the cycle a flush takes effect. U(7) at 20, flush at 21 and
   V(7) reported at 21, W(7,1) at 22, then event 8 at 30 with W(8,0) at 35. The first m_mon word
   after it, R(8), fails with the reason, and the stream R B E(8,1) then goes on as usual. The same
   holds with the word reported ahead of the flush in its cycle. */
static void test_flush_cycle(void)
{
  const char *name = "word in the flush cycle";
  int order;

  for (order = 0; order < 2; order++) {
    chained();
    local_event(7, 10);
    up(U(7), 0, 20);
    if (order)
      up(V(7), 0, 21);
    tak_model_cycle(base + 21);
    tak_model_flush();
    if (!order)
      up(V(7), 0, 21);
    up(W(7, 1), 1, 22);
    local_event(8, 30);
    up(W(8, 0), 1, 35);
    refuse(name, R(8), 0, 40, "s_chain word in the flush cycle not reported");
    check(name, strstr(tak_model_chain_message(), "in which a flush took effect") != NULL,
          tak_model_chain_message());
    accept(name, B(8), 0, 41);
    accept(name, end(8, 1, 0), 1, 42);
    expect_done(name);
  }
}

/* A run set while event 7 waits for its upstream side: the missing frame found after it is not
   flagged, because joining has started */
static void test_run_set_waiting(void)
{
  const char *name = "run set while waiting";

  chained();
  local_event(6, 5);
  up(W(6, 0), 1, 8);
  accept(name, R(6), 0, 9);
  accept(name, B(6), 0, 10);
  accept(name, end(6, 1, 0), 1, 11);
  local_event(7, 12);
  local_event(8, 13);
  accept(name, R(7), 0, 20);
  accept(name, B(7), 0, 21);
  tak_model_cycle(base + 40);
  tak_model_reg_write(0x008, 0);
  tak_model_cycle(base + 41);
  tak_model_reg_write(0x008, 1);
  up(W(8, 0), 1, 50);
  refuse(name, end(7, 1, TAG), 1, 51, "CHAIN_TAG after the run set");
  accept(name, end(7, 1, 0), 1, 51);
  accept(name, R(8), 0, 52);
  accept(name, B(8), 0, 53);
  accept(name, end(8, 1, 0), 1, 54);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 60);
}

/* While lost, an item ahead of t closes t with CHAIN_LOST, clears the mark, and waits for its own
   event. CHAIN_TIMEOUT = 100.

   Event 7 without local packets (monitor off) closes by the timeout, W(9,0) is accepted at 210 and
   event 8 is produced at 220. Event 8 closes as lost at once or at W(9), so E(8,0) has CHAIN_LOST
   either way, and E(9,0) follows clean.

   Then with local packets and joined from event 6: E(6,1), R B E(7,1) TIMEOUT, U(9) V(9) W(9,1) at
   150 to 152 and event 8 at 200. Frame 9 is queued before event 8 reaches the merge, so only the
   frame can close 8: R B E(8,1) with CHAIN_LOST and not CHAIN_TAG, lost clear and joined set after
   it, then R B U V E(9,2). */
static void test_lost_ahead(void)
{
  const char *name = "lost with a frame ahead";

  chip_setup(0, 0x102, 0x00101008);
  tak_model_reg_write(0x044, 100);
  local_event(7, 10);
  refuse(name, end(7, 0, TIMEOUT), 1, 100, "timeout before 109");
  accept(name, end(7, 0, TIMEOUT), 1, 110);
  up(W(9, 0), 1, 210);
  local_event(8, 220);
  refuse(name, end(8, 0, 0), 1, 230, "lost event closed by a frame ahead without CHAIN_LOST");
  refuse(name, end(8, 0, TAG), 1, 230, "CHAIN_TAG for a frame ahead while lost");
  refuse(name, end(8, 0, TAG | LOST), 1, 230, "CHAIN_TAG beside CHAIN_LOST");
  accept(name, end(8, 0, LOST), 1, 230);
  expect_reg(name, 0x048, 0x102, 235);
  local_event(9, 240);
  accept(name, end(9, 0, 0), 1, 250);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 260);
  expect_counts(name, 0, 0, 0, 0x10100, 260);

  chained();
  tak_model_reg_write(0x044, 100);
  local_event(6, 5);
  up(W(6, 0), 1, 8);
  accept(name, R(6), 0, 9);
  accept(name, B(6), 0, 10);
  accept(name, end(6, 1, 0), 1, 11);
  local_event(7, 12);
  accept(name, R(7), 0, 20);
  accept(name, B(7), 0, 21);
  accept(name, end(7, 1, TIMEOUT), 1, 130);
  expect_reg(name, 0x048, 0x102 | (1u << 16) | (1u << 17), 140);
  up(U(9), 0, 150);
  up(V(9), 0, 151);
  up(W(9, 1), 1, 152);
  local_event(8, 200);
  accept(name, R(8), 0, 210);
  accept(name, B(8), 0, 211);
  refuse(name, U(9), 0, 212, "frame 9 in event 8");
  refuse(name, end(8, 1, TAG), 1, 212, "CHAIN_TAG for a frame ahead while lost");
  refuse(name, end(8, 1, 0), 1, 212, "lost event closed by a frame ahead without CHAIN_LOST");
  accept(name, end(8, 1, LOST), 1, 212);
  expect_reg(name, 0x048, 0x102 | (1u << 17), 215);
  refuse_reg(name, 0x048, 0x102 | (1u << 16) | (1u << 17), 215);
  local_event(9, 220);
  accept(name, R(9), 0, 230);
  accept(name, B(9), 0, 231);
  accept(name, U(9), 0, 232);
  accept(name, V(9), 0, 233);
  accept(name, end(9, 2, 0), 1, 234);
  expect_counts(name, 0, 0, 1, 0x10100, 240);
}

/* Chips 1 and 2 both with ID 1 and the same road: the words of the two sources are equal, and
   both orders are kept until the end word */
static void test_same_words(void)
{
  const char *name = "equal words";

  chip_setup(0, 0x101, 0x0010B008);
  local_event(7, 10);
  up(road(5, 7, 1, 1), 0, 20);
  up(bitmap(0xFF, 7), 0, 21);
  up(W(7, 1), 1, 22);
  accept(name, road(5, 7, 1, 1), 0, 30);
  accept(name, bitmap(0xFF, 7), 0, 31);
  accept(name, road(5, 7, 1, 1), 0, 32);
  accept(name, bitmap(0xFF, 7), 0, 33);
  accept(name, end(7, 2, 0), 1, 34);
  expect_counts(name, 0, 0, 1, 0, 40);
}

/* A downstream-only chip: the two s_chain words accepted while event 7 is in the datapath are
   dropped, as idle or from the queue, so either counter may hold them, and the word after the
   event is an idle drop */
static void test_downstream_only(void)
{
  const char *name = "downstream only";
  int l;

  chip_setup(0, 0x201, 0x0010B008);
  tak_model_cycle(base + 10);
  for (l = 0; l < 8; l++)
    tak_model_hit(l, hit_word(10 + l), 7, 0);
  for (l = 0; l < 7; l++)
    tak_model_hit(l, 0, 7, 1);
  up(U(7), 0, 11);
  up(V(7), 0, 12);
  tak_model_cycle(base + 13);
  tak_model_hit(7, 0, 7, 1);
  accept(name, road(5, 7, 1, 1), 0, 20);
  accept(name, bitmap(0xFF, 7), 0, 21);
  accept(name, end(7, 1, 0), 1, 22);
  up(W(7, 1), 1, 40);
  expect_done(name);
  expect_reg(name, 0x15C, 0, 50);
  expect_reg(name, 0x15C, 2, 50);
  refuse_reg(name, 0x15C, 3, 50);
  expect_reg(name, 0x160, 3, 50);
  expect_reg(name, 0x160, 1, 50);
  refuse_reg(name, 0x160, 0, 50);
}

/* While lost, a frame that comes long after the local end-event word of its event is late: the
   event must have closed as lost, and the frame is dropped in the next event */
static void test_lost_late(void)
{
  const char *name = "lost and late";

  chained();
  tak_model_reg_write(0x044, 100);
  local_event(7, 10);
  local_event(8, 11);
  accept(name, R(7), 0, 29);
  accept(name, B(7), 0, 30);
  accept(name, end(7, 1, TIMEOUT), 1, 130);
  accept(name, R(8), 0, 140);
  accept(name, B(8), 0, 141);
  up(U(8), 0, 200);
  up(V(8), 0, 201);
  up(W(8, 1), 1, 202);
  refuse(name, U(8), 0, 210, "frame 8 taken 60 cycles after the local end-event word while lost");
  accept(name, end(8, 1, LOST), 1, 210);
}

/* The closing word of a frame cut by a flush under traffic, as the testbench asks for it when it
   sees a flushed end-event word */
static void test_flush_close(void)
{
  const char *name = "flush close";

  chained();
  local_event(7, 10);
  up(U(7), 0, 20);
  up(V(7), 0, 21);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  tak_model_cycle(base + 34);
  check(name, tak_model_flush_close_mon() == 1, "closing word owed");
  refuse(name, end(7, 2, 0), 1, 40, "end word without flushed");
  accept(name, end(7, 2, FLUSHED), 1, 40);
  expect_done(name);
}

/* A counter clear restarts the chain counters */
static void test_counter_clear(void)
{
  const char *name = "counter clear";

  chained();
  local_event(7, 10);
  up(U(6), 0, 20);
  up(V(6), 0, 21);
  up(U(7), 0, 22);
  up(V(7), 0, 23);
  up(W(7, 1), 1, 24);
  accept(name, R(7), 0, 30);
  accept(name, B(7), 0, 31);
  accept(name, U(7), 0, 32);
  accept(name, V(7), 0, 33);
  accept(name, end(7, 2, 0), 1, 34);
  expect_counts(name, 2, 0, 1, 0, 40);
  tak_model_cycle(base + 41);
  tak_model_reg_write(0x008, 5);
  expect_counts(name, 0, 0, 0, 0, 50);
  refuse_reg(name, 0x164, 1, 50);
}

/* Random merges without faults: every interleaving that keeps each source in order and packets
   whole is accepted, and a word whose tag is changed is refused where it appears */
static uint32_t random_state;

static uint32_t random_below(uint32_t n)
{
  random_state = random_state * 1103515245u + 12345u;
  return (random_state >> 8) % n;
}

typedef struct {
  uint32_t word[8];
  int64_t ready[8];
  int words;
} packet_list;

/* Returns 1 when the run went as expected */
static int random_run(uint32_t seed, int events, int mutate_at)
{
  const int copies = 3;
  int64_t cycle = 10;
  int t, index = 0, ok = 1;

  random_state = seed;
  chained();
  load_copies(copies);
  for (t = 0; t < events && ok; t++) {
    int tag = t & 0xFF, i, up_packets = (int)random_below(4), local_next = 0, up_next = 0;
    uint32_t local[2 * 3], upstream[2 * 4];
    int64_t up_ready[2 * 4];
    int local_words = 0, up_words = 0;

    local_event(tag, cycle);
    for (i = 0; i < copies; i++) {
      local[local_words++] = mon_parity(road(5 + i, tag, 2, 1) | (i > 0 ? 1u << 12 : 0));
      local[local_words++] = B(tag);
    }
    for (i = 0; i < up_packets; i++) {
      int follows = (int)random_below(2);
      upstream[up_words] = road((int)random_below(4096), tag, 1, follows);
      up(upstream[up_words], 0, ++cycle);
      up_ready[up_words++] = cycle;
      if (follows) {
        upstream[up_words] = bitmap((int)random_below(256), tag);
        up(upstream[up_words], 0, ++cycle);
        up_ready[up_words++] = cycle;
      }
    }
    up(W(tag, up_packets), 1, ++cycle);
    cycle += 1 + random_below(3);

    /* one packet at a time from either source, upstream packets not before they are whole */
    while (local_next < local_words || up_next < up_words) {
      int from_local = up_next >= up_words || (local_next < local_words && random_below(2));
      uint32_t *list = from_local ? local : upstream;
      int *next = from_local ? &local_next : &up_next;
      int words = from_local ? 2 : ((list[*next] >> 25) & 1) + 1;
      if (!from_local && up_ready[up_next + words - 1] >= cycle)
        cycle = up_ready[up_next + words - 1] + 1;
      for (i = 0; i < words; i++) {
        uint32_t word = list[(*next)++];
        if (index == mutate_at)
          word = mon_parity(word ^ (1u << 20));
        if ((offer(word, 0, cycle) > 0) != (index != mutate_at))
          ok = 0;
        if (index++ == mutate_at)
          return ok;
        cycle += 1 + random_below(2);
      }
    }
    ok &= offer(end(tag, copies + up_packets, 0), 1, cycle) > 0;
    cycle += 1 + random_below(3);
  }
  return ok;
}

static void test_random(void)
{
  const char *name = "random merges";
  char what[100];
  uint32_t seed;
  for (seed = 1; seed <= 20; seed++) {
    snprintf(what, sizeof what, "seed %u refused a legal interleaving", (unsigned)seed);
    check(name, random_run(seed, 300, -1), what);
  }
  for (seed = 1; seed <= 20; seed++) {
    snprintf(what, sizeof what, "seed %u accepted a word of another tag", (unsigned)seed);
    check(name, random_run(seed, 300, (int)(seed * 37)), what);
  }
}

int main(void)
{
  test_registers();
  test_local_words();
  test_chips();
  test_merge();
  test_refusals();
  test_parity();
  test_form();
  test_repeated();
  test_missing();
  test_cut();
  test_counts();
  test_timeout();
  test_joining();
  test_idle();
  test_flush();
  test_flush_continued();
  test_flush_merged();
  test_run_set_waiting();
  test_lost_ahead();
  test_tagless_end();
  test_flush_cycle();
  test_same_words();
  test_downstream_only();
  test_counter_clear();
  test_lost_late();
  test_flush_close();
  test_random();
  printf("chain merge: %d checks passed, %d failed\n", passes, failures);
  return failures != 0;
}
