/* Bank self-test and upsets in the model, on hand-worked cases */
#include <stdio.h>
#include <string.h>
#include "tak_model.h"

#define SELFTEST_CTRL 0x0E0
#define SELFTEST_STATUS 0x0E4
#define SELFTEST_ERRORS 0x0E8
#define SELFTEST_RECORD 0x0EC
#define STICKY 0x010

#define DONE (1u << 17)
#define PASS (1u << 18)
#define REFUSED (1u << 19)
#define ABORTED (1u << 20)
#define LOST (1u << 21)
#define BUSY (1u << 16)

static int passes, failures;

static void check(const char *name, int ok, const char *what)
{
  if (ok) {
    passes++;
  } else {
    failures++;
    printf("FAIL %s: %s\n", name, what);
  }
}

static void expect_value(const char *name, const char *what, uint32_t got, uint32_t want)
{
  char text[200];
  snprintf(text, sizeof text, "%s %08x, expected %08x", what, (unsigned)got, (unsigned)want);
  check(name, got == want, text);
}

/* A call that the model must accept, and one it must reject */
static void expect_allowed(const char *name, int result)
{
  char text[500];
  snprintf(text, sizeof text, "rejected: %s", tak_model_selftest_message());
  check(name, result == 1, text);
}

static void expect_rejected(const char *name, int result)
{
  check(name, result == 0, "a wrong value was accepted");
}

/* Stimulus */

static void put(uint32_t *w, unsigned lsb, unsigned width, uint64_t value)
{
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((value >> i) & 1)
      w[bit / 32] |= 1u << (bit % 32);
    else
      w[bit / 32] &= ~(1u << (bit % 32));
  }
}

static void load_pattern(int address, const uint32_t words[8])
{
  uint32_t bits[5] = {0, 0, 0, 0, 0};
  int l;
  for (l = 0; l < 8; l++)
    put(bits, 18 * (unsigned)l, 18, words[l]);
  tak_model_load_beat(0 | ((uint64_t)address << 16) | (UINT64_C(1) << 32), 0);
  tak_model_load_beat(bits[0] | ((uint64_t)bits[1] << 32), 0);
  tak_model_load_beat(bits[2] | ((uint64_t)bits[3] << 32), 0);
  tak_model_load_beat(bits[4] & 0xFFFF, 1);
}

/* Eight superstrips from a seed, with don't-care bits dc on every layer */
static void make_word(uint32_t words[8], int seed, uint32_t dc)
{
  int l;
  for (l = 0; l < 8; l++)
    words[l] = ((uint32_t)(0x100 * (l + 1) + seed) & 0xFFFFu) | (dc << 16);
}

static uint32_t with_parity(uint32_t w)
{
  uint32_t x = w;
  x ^= x >> 16;
  x ^= x >> 8;
  x ^= x >> 4;
  x ^= x >> 2;
  x ^= x >> 1;
  return (x & 1) ? w ^ 0x80000000u : w;
}

static uint32_t start_word(uint32_t first, uint32_t count)
{
  return (1u << 31) | (count << 16) | first;
}

static uint32_t record_word(int kind, int a, int b)
{
  return (1u << 31) | ((uint32_t)kind << 24) | ((uint32_t)b << 12) | (uint32_t)a;
}

static void start(uint32_t first, uint32_t count)
{
  tak_model_reg_write(SELFTEST_CTRL, start_word(first, count));
}

/* Every record read against a list, then the empty read */
static void expect_records(const char *name, const uint32_t *words, int count)
{
  int i;
  for (i = 0; i < count; i++)
    expect_allowed(name, tak_model_selftest_record(words[i]));
  expect_allowed(name, tak_model_selftest_record(0));
}

/* The example of the interface specification, Bank self-test, Example */
static void setup_example(uint32_t *s_words, uint32_t *t_words)
{
  uint32_t words[8];
  int i;

  tak_model_init(1, 512);
  make_word(s_words, 0x11, 0);
  make_word(t_words, 0x22, 1);
  load_pattern(100, s_words);
  for (i = 0; i < 8; i++)
    words[i] = s_words[i] | (2u << 16);
  load_pattern(102, words);
  load_pattern(103, t_words);
  memcpy(words, s_words, sizeof words);
  words[5] ^= 0x40;
  load_pattern(250, words);

  /* Pattern 103 takes one superstrip bit upset, pattern 250 one that makes it equal S */
  memcpy(words, t_words, sizeof words);
  words[2] ^= 0x1;
  tak_model_set_pattern(103, words, 1);
  tak_model_set_pattern(250, s_words, 1);
}

static void test_example(void)
{
  const char *name = "example";
  static const uint32_t records[3] = {0x820FA064u, 0x820FA066u, 0x81000067u};
  uint32_t s_words[8], t_words[8];

  setup_example(s_words, t_words);
  start(100, 4);
  expect_value(name, "status after the start", tak_model_reg_read(SELFTEST_STATUS), BUSY | 100);
  expect_value(name, "records in the range", (uint32_t)tak_model_selftest_total(), 3);
  expect_value(name, "checked addresses", (uint32_t)tak_model_selftest_checks(), 3);
  expect_value(name, "skipped addresses", (uint32_t)tak_model_selftest_skips(), 1);
  expect_value(name, "first record", tak_model_selftest_record_word(0), records[0]);
  expect_value(name, "second record", tak_model_selftest_record_word(1), records[1]);
  expect_value(name, "third record", tak_model_selftest_record_word(2), records[2]);

  expect_allowed(name, tak_model_selftest_end(DONE | 104, 3));
  expect_value(name, "status", tak_model_reg_read(SELFTEST_STATUS), DONE | 104);
  expect_value(name, "errors", tak_model_reg_read(SELFTEST_ERRORS), 3);
  expect_value(name, "STICKY", tak_model_reg_read(STICKY), 1u << 19);
  expect_records(name, records, 3);
  expect_allowed(name, tak_model_selftest_record(0));
  expect_rejected(name, tak_model_selftest_record(records[0]));

  /* The same run against outcomes that the specification does not allow */
  setup_example(s_words, t_words);
  start(100, 4);
  expect_rejected(name, tak_model_selftest_end(DONE | PASS | 104, 3));
  setup_example(s_words, t_words);
  start(100, 4);
  expect_rejected(name, tak_model_selftest_end(DONE | 103, 3));
  setup_example(s_words, t_words);
  start(100, 4);
  expect_rejected(name, tak_model_selftest_end(DONE | 104, 2));
  setup_example(s_words, t_words);
  start(100, 4);
  expect_rejected(name, tak_model_selftest_end(ABORTED | 102, 1));
  setup_example(s_words, t_words);
  start(100, 4);
  expect_allowed(name, tak_model_selftest_end(DONE | 104, 3));
  expect_allowed(name, tak_model_selftest_record(records[0]));
  expect_rejected(name, tak_model_selftest_record(records[2]));
}

/* The order of the records of one check: a = 300 fires 120 and 400, and not itself */
static void test_record_order(void)
{
  const char *name = "record order";
  uint32_t s_words[8], words[8];
  uint32_t records[3];

  tak_model_init(1, 512);
  make_word(s_words, 0x33, 0);
  load_pattern(300, s_words);
  make_word(words, 0x44, 0);
  load_pattern(120, words);
  make_word(words, 0x55, 3);
  load_pattern(400, words);
  tak_model_set_pattern(120, s_words, 1);
  tak_model_set_pattern(400, s_words, 1);
  tak_model_set_pattern(300, s_words, 0);

  records[0] = record_word(2, 300, 120);
  records[1] = record_word(1, 300, 0);
  records[2] = record_word(2, 300, 400);
  expect_value(name, "first word", records[0], 0x8207812Cu);
  start(300, 1);
  expect_allowed(name, tak_model_selftest_end(DONE | 301, 3));
  expect_records(name, records, 3);

  /* A check that finds a wrong order */
  tak_model_init(1, 512);
  load_pattern(300, s_words);
  tak_model_set_pattern(120, s_words, 1);
  tak_model_set_pattern(300, s_words, 0);
  start(300, 1);
  expect_allowed(name, tak_model_selftest_end(DONE | 301, 2));
  expect_rejected(name, tak_model_selftest_record(record_word(1, 300, 0)));
}

/* Duplicates pass, disabled addresses are skipped, and upsets in the copy are found */
static void test_duplicates_and_copy(void)
{
  const char *name = "duplicates";
  uint32_t words[8], other[8], zero[8];
  int a;

  tak_model_init(1, 512);
  make_word(words, 0x66, 0);
  for (a = 10; a < 20; a += 3) {
    uint32_t dc[8];
    int l;
    for (l = 0; l < 8; l++)
      dc[l] = words[l] | ((uint32_t)(a & 3) << 16);
    load_pattern(a, dc);
  }
  make_word(other, 0x77, 0);
  load_pattern(15, other);
  start(0, 512);
  expect_value(name, "checked", (uint32_t)tak_model_selftest_checks(), 5);
  expect_value(name, "skipped", (uint32_t)tak_model_selftest_skips(), 507);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | 512, 0));
  expect_records(name, NULL, 0);
  expect_value(name, "STICKY", tak_model_reg_read(STICKY), 0);

  /* A zero copy word of a fired duplicate makes it an error in every check of its superstrips,
     and the address itself is skipped */
  name = "copy upsets";
  memset(zero, 0, sizeof zero);
  tak_model_set_copy(13, zero);
  start(10, 10);
  {
    uint32_t records[3];
    records[0] = record_word(2, 10, 13);
    records[1] = record_word(2, 16, 13);
    records[2] = record_word(2, 19, 13);
    expect_value(name, "checked", (uint32_t)tak_model_selftest_checks(), 4);
    expect_allowed(name, tak_model_selftest_end(DONE | 20, 3));
    expect_records(name, records, 3);
  }

  /* A copy superstrip upset: the checked address does not fire, and its own pattern fires in the
     checks of the others without being a duplicate */
  make_word(other, 0x66, 0);
  other[4] ^= 0x8;
  tak_model_set_copy(16, other);
  start(10, 10);
  {
    uint32_t records[5];
    records[0] = record_word(2, 10, 13);
    records[1] = record_word(2, 10, 16);
    records[2] = record_word(1, 16, 0);
    records[3] = record_word(2, 19, 13);
    records[4] = record_word(2, 19, 16);
    expect_allowed(name, tak_model_selftest_end(DONE | 20, 5));
    expect_records(name, records, 5);
  }

  /* An enable upset to 0 gives kind 1 only */
  name = "enable upset";
  tak_model_init(1, 512);
  load_pattern(7, words);
  tak_model_set_pattern(7, words, 0);
  start(7, 1);
  expect_allowed(name, tak_model_selftest_end(DONE | 8, 1));
  expect_records(name, (uint32_t[]){record_word(1, 7, 0)}, 1);

  /* An enable upset to 1 on a zero copy word shows only in a check with equal superstrips */
  tak_model_init(1, 512);
  load_pattern(7, words);
  tak_model_set_pattern(9, words, 1);
  start(0, 512);
  expect_allowed(name, tak_model_selftest_end(DONE | 512, 1));
  expect_records(name, (uint32_t[]){record_word(2, 7, 9)}, 1);
  tak_model_set_pattern(9, other, 1);
  start(0, 512);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | 512, 0));
}

/* Starts that are refused, and what they change */
static void test_refusals(void)
{
  const char *name = "refusals";
  uint32_t words[8];

  tak_model_init(1, 512);
  make_word(words, 0x12, 0);
  load_pattern(3, words);
  start(0, 512);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | 512, 0));

  start(5, 0);
  expect_value(name, "count 0", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 512);
  expect_value(name, "fields after a refused start", tak_model_reg_read(SELFTEST_CTRL),
               512u << 16);
  start(500, 13);
  expect_value(name, "range past N", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 512);
  start(511, 1);
  expect_value(name, "last address", tak_model_reg_read(SELFTEST_STATUS), BUSY | 511);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | 512, 0));
  start(500, 12);
  expect_value(name, "range ending at N", tak_model_reg_read(SELFTEST_STATUS), BUSY | 500);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | 512, 0));

  /* Run set, an open packet and the block held busy */
  tak_model_reg_write(0x008, 1);
  start(0, 4);
  expect_value(name, "run set", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 512);
  tak_model_reg_write(0x008, 0);
  tak_model_load_beat(0 | (UINT64_C(1) << 32), 0);
  start(0, 4);
  expect_value(name, "open packet", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 512);
  tak_model_load_beat(0, 0);
  tak_model_load_beat(0, 0);
  tak_model_load_beat(0, 1);
  tak_model_selftest_hold(1);
  start(0, 4);
  expect_value(name, "held", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 512);
  tak_model_selftest_hold(0);

  /* A write without the start bit sets the fields only */
  tak_model_reg_write(SELFTEST_CTRL, (7u << 16) | 33);
  expect_value(name, "fields", tak_model_reg_read(SELFTEST_CTRL), (7u << 16) | 33);
  expect_value(name, "status after a field write", tak_model_reg_read(SELFTEST_STATUS),
               REFUSED | 512);

  /* A refused start while busy: refused stays set beside the done of the running run */
  start(0, 8);
  start(0, 8);
  expect_value(name, "refused while busy", tak_model_reg_read(SELFTEST_STATUS), BUSY | REFUSED);
  expect_rejected(name, tak_model_selftest_end(DONE | PASS | 8, 0));
  tak_model_init(1, 512);
  start(0, 8);
  start(0, 8);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | REFUSED | 8, 0));
}

/* Addresses 20 to 25 give six records: the bank at 21 and 24 holds the superstrips of 20 and 22 */
static void setup_upsets(void)
{
  uint32_t words[8], other[8];

  tak_model_init(1, 512);
  make_word(words, 0x40, 0);
  make_word(other, 0x41, 0);
  load_pattern(20, words);
  load_pattern(21, other);
  load_pattern(22, words);
  load_pattern(24, other);
  tak_model_set_pattern(21, words, 1);
  tak_model_set_pattern(24, words, 1);
}

/* Aborts keep the records of the addresses below the current address */
static void test_aborts(void)
{
  const char *name = "aborts";
  uint32_t words[8], other[8];
  int a;

  make_word(words, 0x40, 0);
  make_word(other, 0x41, 0);
  for (a = 0; a < 4; a++) {
    setup_upsets();
    start(20, 6);
    expect_value(name, "records", (uint32_t)tak_model_selftest_total(), 6);
    switch (a) {
    case 0:
      tak_model_reg_write(0x008, 1);
      expect_allowed(name, tak_model_selftest_end(ABORTED | 20, 0));
      expect_records(name, NULL, 0);
      break;
    case 1:
      tak_model_flush();
      expect_allowed(name, tak_model_selftest_end(ABORTED | 21, 2));
      expect_records(name, (uint32_t[]){record_word(2, 20, 21), record_word(2, 20, 24)}, 2);
      break;
    case 2:
      tak_model_reg_write(0x008, 3);
      expect_rejected(name, tak_model_selftest_end(ABORTED | 26, 6));
      break;
    default:
      /* The last check finished in the cycle of the abort */
      tak_model_reg_write(0x008, 1);
      expect_allowed(name, tak_model_selftest_end(DONE | 26, 6));
      break;
    }
  }
  tak_model_init(1, 512);
  load_pattern(20, words);
  start(20, 6);
  expect_rejected(name, tak_model_selftest_end(ABORTED | 21, 0));

  /* A record read while busy must belong to a check that the abort keeps */
  tak_model_init(1, 512);
  load_pattern(20, words);
  load_pattern(21, other);
  tak_model_set_pattern(21, words, 1);
  start(20, 2);
  expect_allowed(name, tak_model_selftest_record(record_word(2, 20, 21)));
  tak_model_reg_write(0x008, 1);
  expect_rejected(name, tak_model_selftest_end(ABORTED | 20, 0));

  /* A flush or run while no self-test is busy changes nothing */
  tak_model_init(1, 512);
  load_pattern(20, words);
  start(20, 1);
  expect_allowed(name, tak_model_selftest_end(DONE | PASS | 21, 0));
  tak_model_reg_write(0x008, 3);
  tak_model_flush();
  expect_value(name, "status after a late flush", tak_model_reg_read(SELFTEST_STATUS),
               DONE | PASS | 21);
}

/* Sixteen records are kept, the rest are counted and set lost, and the count saturates */
static void test_fifo(void)
{
  const char *name = "record FIFO";
  uint32_t words[8], other[8], zero[8];
  uint32_t expected[25];
  int a, i;

  tak_model_init(1, 512);
  make_word(words, 0x50, 0);
  make_word(other, 0x51, 0);
  for (a = 0; a < 5; a++)
    load_pattern(a, words);
  for (a = 5; a < 10; a++) {
    load_pattern(a, other);
    tak_model_set_pattern(a, words, 1);
  }
  start(0, 5);
  for (i = 0; i < 25; i++)
    expected[i] = record_word(2, i / 5, 5 + i % 5);
  expect_value(name, "records", (uint32_t)tak_model_selftest_total(), 25);
  expect_rejected(name, tak_model_selftest_end(DONE | 5, 25));
  start(0, 5);
  expect_allowed(name, tak_model_selftest_end(DONE | LOST | 5, 25));
  expect_records(name, expected, 16);

  /* Fewer than 16 kept is wrong */
  start(0, 5);
  expect_allowed(name, tak_model_selftest_end(DONE | LOST | 5, 25));
  for (i = 0; i < 15; i++)
    expect_allowed(name, tak_model_selftest_record(expected[i]));
  expect_rejected(name, tak_model_selftest_record(0));

  /* Reads during the run make room */
  start(0, 5);
  for (i = 0; i < 6; i++)
    expect_allowed(name, tak_model_selftest_record(i % 2 ? expected[i / 2] : 0));
  expect_allowed(name, tak_model_selftest_end(DONE | LOST | 5, 25));
  for (i = 3; i < 19; i++)
    expect_allowed(name, tak_model_selftest_record(expected[i]));
  expect_rejected(name, tak_model_selftest_record(expected[19]));
  start(0, 5);
  for (i = 0; i < 9; i++)
    expect_allowed(name, tak_model_selftest_record(expected[i]));
  expect_allowed(name, tak_model_selftest_end(DONE | 5, 25));
  for (i = 9; i < 25; i++)
    expect_allowed(name, tak_model_selftest_record(expected[i]));
  expect_allowed(name, tak_model_selftest_record(0));
  start(0, 5);
  for (i = 0; i < 9; i++)
    expect_allowed(name, tak_model_selftest_record(expected[i]));
  expect_allowed(name, tak_model_selftest_end(DONE | LOST | 5, 25));
  for (i = 9; i < 25; i++)
    expect_allowed(name, tak_model_selftest_record(expected[i]));
  expect_rejected(name, tak_model_selftest_record(0));

  /* 256 checked addresses each fire 256 enabled patterns whose copy words are zero: 65,536
     records, one more than the count holds */
  name = "saturation";
  tak_model_init(1, 512);
  memset(zero, 0, sizeof zero);
  for (a = 0; a < 512; a++) {
    load_pattern(a, words);
    if (a % 2)
      tak_model_set_copy(a, zero);
  }
  start(0, 512);
  expect_value(name, "records", (uint32_t)tak_model_selftest_total(), 65536);
  expect_rejected(name, tak_model_selftest_end(DONE | LOST | 512, 0));
  start(0, 512);
  expect_allowed(name, tak_model_selftest_end(DONE | LOST | 512, 0xFFFF));
  expect_value(name, "errors", tak_model_reg_read(SELFTEST_ERRORS), 0xFFFF);
  for (i = 0; i < 16; i++)
    expect_allowed(name, tak_model_selftest_record(record_word(2, 0, 2 * i + 1)));
  expect_allowed(name, tak_model_selftest_record(0));
  start(0, 510);
  expect_value(name, "records below 510", (uint32_t)tak_model_selftest_total(), 255 * 256);
  expect_allowed(name, tak_model_selftest_end(DONE | LOST | 510, 255 * 256));
}

/* Upsets reach events: the bank decides what fires, the copy what rw compares */
static void test_upsets_in_events(void)
{
  const char *name = "upsets in events";
  uint32_t words[8], subset[8], got;
  int l, last;

  tak_model_init(1, 512);
  for (l = 0; l < 8; l++) {
    tak_model_load_beat(1 | ((uint64_t)(l * 256) << 16) | (UINT64_C(1) << 32), 0);
    tak_model_load_beat((UINT64_C(0x8000) << 36) | (UINT64_C(1) << 52) | (UINT64_C(1) << 53), 1);
  }
  for (l = 0; l < 8; l++)
    words[l] = subset[l] = (uint32_t)(10 + l);
  subset[7] = 999;
  load_pattern(5, words);
  load_pattern(9, subset);
  tak_model_reg_write(0x020, 0x0010B007);
  tak_model_reg_write(0x024, 0x01000000);
  tak_model_reg_write(0x028, 0);
  tak_model_reg_write(0x008, 1);

  /* Copy of 9 upset in a don't-care bit of layer 0, so rw no longer finds it a subset of 5 */
  subset[0] |= 1u << 16;
  tak_model_set_copy(9, subset);
  for (l = 0; l < 8; l++) {
    tak_model_hit(l, with_parity((uint32_t)(10 + l)), 1, 0);
    tak_model_hit(l, 0, 1, 1);
  }
  tak_model_mon_pop(&got, &last);
  expect_value(name, "road 5", got, 0x02002005);
  tak_model_mon_pop(&got, &last);
  tak_model_mon_pop(&got, &last);
  expect_value(name, "road 9 kept", got, 0x02002009);

  /* Bank word of 5 upset on layer 3, so it fires on seven layers only */
  words[3] ^= 0x4;
  tak_model_set_pattern(5, words, 1);
  while (tak_model_mon_avail())
    tak_model_mon_pop(&got, &last);
  for (l = 0; l < 8; l++) {
    tak_model_hit(l, with_parity((uint32_t)(10 + l)), 2, 0);
    tak_model_hit(l, 0, 2, 1);
  }
  tak_model_mon_pop(&got, &last);
  expect_value(name, "road 5 after the bank upset", got, 0x02004005);
  tak_model_mon_pop(&got, &last);
  expect_value(name, "bitmap of road 5", got, 0x600040F7);
}

/* The port reset returns the self-test to its reset state */
static void test_port_reset(void)
{
  const char *name = "port reset";
  uint32_t words[8];

  tak_model_init(1, 512);
  make_word(words, 0x60, 0);
  load_pattern(1, words);
  start(0, 8);
  tak_model_init(1, 512);
  expect_value(name, "status", tak_model_reg_read(SELFTEST_STATUS), 0);
  expect_value(name, "fields", tak_model_reg_read(SELFTEST_CTRL), 0);
  expect_allowed(name, tak_model_selftest_record(0));
  expect_rejected(name, tak_model_selftest_record(record_word(1, 1, 0)));
  expect_rejected(name, tak_model_selftest_end(DONE | 8, 0));
  start(0, 8);
  expect_value(name, "checked after the reset", (uint32_t)tak_model_selftest_checks(), 0);

  /* Sixteen patterns in the formal build */
  tak_model_init(1, 16);
  start(0, 17);
  expect_value(name, "formal build, 17 addresses", tak_model_reg_read(SELFTEST_STATUS), REFUSED);
  start(0, 16);
  expect_value(name, "formal build, 16 addresses", tak_model_reg_read(SELFTEST_STATUS), BUSY);
}

/* A start refused while busy whose refusal takes effect after the end clears done, pass and
   aborted, and the current address shows how the run ended */
static void setup_refused(void)
{
  setup_upsets();
  start(20, 6);
  start(20, 6);
}

static void test_refused_at_end(void)
{
  const char *name = "refused at the end";

  setup_refused();
  expect_allowed(name, tak_model_selftest_end(REFUSED | 26, 6));
  expect_value(name, "status after the end", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 26);
  expect_value(name, "errors after the end", tak_model_reg_read(SELFTEST_ERRORS), 6);

  setup_refused();
  tak_model_reg_write(0x008, 1);
  expect_allowed(name, tak_model_selftest_end(REFUSED | 22, 3));
  expect_value(name, "status after the abort", tak_model_reg_read(SELFTEST_STATUS), REFUSED | 22);
  expect_records(name, (uint32_t[]){record_word(2, 20, 21), record_word(2, 20, 24), record_word(1, 21, 0)}, 3);

  setup_refused();
  expect_rejected(name, tak_model_selftest_end(REFUSED | 22, 3));
  setup_refused();
  expect_rejected(name, tak_model_selftest_end(REFUSED | PASS | 26, 6));

  tak_model_init(1, 512);
  start(20, 6);
  expect_rejected(name, tak_model_selftest_end(REFUSED | 26, 0));
  tak_model_init(1, 512);
}

int main(void)
{
  test_example();
  test_record_order();
  test_duplicates_and_copy();
  test_refusals();
  test_aborts();
  test_refused_at_end();
  test_fifo();
  test_upsets_in_events();
  test_port_reset();
  printf("bank self-test and upsets: %d checks passed, %d failed\n", passes, failures);
  return failures != 0;
}
