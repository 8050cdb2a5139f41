/* Whole-block model on hand-worked events */
#include <stdio.h>
#include <string.h>
#include "tak_model.h"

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

/* Words and fields */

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

static uint32_t mon_parity(uint32_t w)
{
  w &= ~(1u << 29);
  return with_parity(w) != w ? w | (1u << 29) : w;
}

static uint32_t hit_word(int coord, int module)
{
  return with_parity(((uint32_t)coord & 0xFFFF) | ((uint32_t)module << 16));
}

static uint32_t end_word(int upstream)
{
  return with_parity((uint32_t)upstream & 0xFF);
}

typedef struct {
  int road, sector, p[5], chi2, bitmap, hidx[8], restored, missing, majority, tag;
  int psat, chi2_sat, rest_sat, road_hits, comb_cap;
} track_fields;

static void make_track(const track_fields *t, uint32_t w[8])
{
  int k;
  memset(w, 0, 8 * sizeof w[0]);
  put(w, 0, 12, (uint64_t)t->road);
  put(w, 12, 8, (uint64_t)t->sector);
  for (k = 0; k < 5; k++)
    put(w, 20 + 18 * k, 18, (uint64_t)(uint32_t)t->p[k]);
  put(w, 110, 24, (uint64_t)t->chi2);
  put(w, 134, 8, (uint64_t)t->bitmap);
  for (k = 0; k < 8; k++)
    put(w, 142 + 8 * k, 8, (uint64_t)t->hidx[k]);
  put(w, 206, 16, (uint64_t)(uint32_t)t->restored);
  put(w, 222, 3, (uint64_t)t->missing);
  put(w, 225, 1, (uint64_t)t->majority);
  put(w, 226, 8, (uint64_t)t->tag);
  put(w, 234, 5, (uint64_t)t->psat);
  put(w, 239, 1, (uint64_t)t->chi2_sat);
  put(w, 240, 1, (uint64_t)t->rest_sat);
  put(w, 241, 1, (uint64_t)t->road_hits);
  put(w, 242, 1, (uint64_t)t->comb_cap);
}

/* counts in the order dropped, hits, out_sector, fired, kept, unfit, combs, tracks */
static void make_end(int tag, int gen, uint32_t flags, uint32_t sticky, const int counts[8],
                     uint32_t w[8])
{
  memset(w, 0, 8 * sizeof w[0]);
  put(w, 0, 8, (uint64_t)tag);
  put(w, 8, 8, (uint64_t)gen);
  put(w, 16, 32, flags);
  put(w, 48, 32, sticky);
  put(w, 80, 16, (uint64_t)counts[0]);
  put(w, 96, 12, (uint64_t)counts[1]);
  put(w, 108, 12, (uint64_t)counts[2]);
  put(w, 120, 13, (uint64_t)counts[3]);
  put(w, 133, 13, (uint64_t)counts[4]);
  put(w, 146, 13, (uint64_t)counts[5]);
  put(w, 159, 16, (uint64_t)counts[6]);
  put(w, 175, 16, (uint64_t)counts[7]);
  put(w, 255, 1, 1);
}

static void expect_track_word(const char *name, const uint32_t want[8], int want_last)
{
  uint32_t got[8];
  int last, k;
  char what[400];
  if (!tak_model_track_avail()) {
    check(name, 0, "m_track word missing");
    return;
  }
  tak_model_track_pop(got, &last);
  for (k = 0; k < 8 && got[k] == want[k]; k++)
    ;
  snprintf(what, sizeof what, "m_track %s, word %d got %08x expected %08x (last %d/%d)",
           want_last ? "end-event word" : "track", k < 8 ? k : 0, got[k < 8 ? k : 0],
           want[k < 8 ? k : 0], last, want_last);
  check(name, k == 8 && last == want_last, what);
}

static void expect_track(const char *name, const track_fields *t)
{
  uint32_t w[8];
  make_track(t, w);
  expect_track_word(name, w, 0);
}

static void expect_end(const char *name, int tag, int gen, uint32_t flags, uint32_t sticky,
                       const int counts[8])
{
  uint32_t w[8];
  make_end(tag, gen, flags, sticky, counts, w);
  expect_track_word(name, w, 1);
}

static void expect_mon(const char *name, uint32_t want, int want_last)
{
  uint32_t got;
  int last;
  char what[200];
  if (!tak_model_mon_avail()) {
    check(name, 0, "m_mon word missing");
    return;
  }
  tak_model_mon_pop(&got, &last);
  snprintf(what, sizeof what, "m_mon got %08x/%d expected %08x/%d", got, last, want, want_last);
  check(name, got == want && last == want_last, what);
}

static void expect_idle(const char *name)
{
  char what[100];
  snprintf(what, sizeof what, "%d m_track and %d m_mon words left over",
           tak_model_track_avail(), tak_model_mon_avail());
  check(name, !tak_model_track_avail() && !tak_model_mon_avail(), what);
}

static void skip_track(void)
{
  uint32_t w[8];
  int last;
  tak_model_track_pop(w, &last);
}

static void expect_reg(const char *name, uint32_t addr, uint32_t want)
{
  char what[100];
  uint32_t got = tak_model_reg_read(addr);
  snprintf(what, sizeof what, "register %03x got %08x expected %08x", addr, got, want);
  check(name, got == want, what);
}

/* Stimulus */

static void load_module(int layer, int module, int origin, int shift, int base, int count,
                        int in_sector)
{
  uint64_t entry = ((uint64_t)(uint16_t)origin) | ((uint64_t)shift << 16) |
                   ((uint64_t)base << 20) | ((uint64_t)count << 36) |
                   ((uint64_t)in_sector << 52) | (UINT64_C(1) << 53);
  tak_model_load_beat(1 | ((uint64_t)(layer * 256 + module) << 16) | (UINT64_C(1) << 32), 0);
  tak_model_load_beat(entry, 1);
}

static void load_pattern(int address, const int words[8])
{
  uint32_t bits[5] = {0, 0, 0, 0, 0};
  int l;
  for (l = 0; l < 8; l++)
    put(bits, 18 * (unsigned)l, 18, (uint64_t)words[l]);
  tak_model_load_beat(0 | ((uint64_t)address << 16) | (UINT64_C(1) << 32), 0);
  tak_model_load_beat(bits[0] | ((uint64_t)bits[1] << 32), 0);
  tak_model_load_beat(bits[2] | ((uint64_t)bits[3] << 32), 0);
  tak_model_load_beat(bits[4] & 0xFFFF, 1);
}

static void load_sector(int address, int sector)
{
  tak_model_load_beat(2 | ((uint64_t)address << 16) | (UINT64_C(1) << 32), 0);
  tak_model_load_beat((uint64_t)sector, 1);
}

typedef struct {
  int c[8][8], e[8], o[8], r[8], q[8];
} constants;

static void load_constants(int sector, const constants *k)
{
  uint32_t bits[48];
  int r, l, i;
  memset(bits, 0, sizeof bits);
  for (r = 0; r < 8; r++) {
    for (l = 0; l < 8; l++)
      put(bits, 18 * (unsigned)(8 * r + l), 18, (uint64_t)(uint32_t)k->c[r][l]);
    put(bits, 1152 + 5 * (unsigned)r, 5, (uint64_t)k->e[r]);
    put(bits, 1192 + 18 * (unsigned)r, 18, (uint64_t)(uint32_t)k->o[r]);
  }
  for (l = 0; l < 8; l++) {
    put(bits, 1336 + 18 * (unsigned)l, 18, (uint64_t)k->r[l]);
    put(bits, 1480 + 6 * (unsigned)l, 6, (uint64_t)k->q[l]);
  }
  tak_model_load_beat(3 | ((uint64_t)sector << 16) | (UINT64_C(1) << 32), 0);
  for (i = 0; i < 24; i++)
    tak_model_load_beat(bits[2 * i] | ((uint64_t)bits[2 * i + 1] << 32), i == 23);
}

static void commit(uint32_t mode0, uint32_t mode1, int by_tag, int tag)
{
  tak_model_reg_write(0x020, mode0);
  tak_model_reg_write(0x024, mode1);
  tak_model_reg_write(0x028, ((uint32_t)by_tag << 8) | (uint32_t)tag);
}

/* One layer's hits of an event and its end-event word */
static void send_layer(int layer, int tag, const int *coords, const int *modules, int count,
                       int upstream)
{
  int i;
  for (i = 0; i < count; i++)
    tak_model_hit(layer, hit_word(coords[i], modules ? modules[i] : 0), tag, 0);
  tak_model_hit(layer, end_word(upstream), tag, 1);
}

/* One hit per layer at coords[l] on module 0, or none where the coordinate is negative */
static void send_simple(int tag, const int coords[8], unsigned layers)
{
  int l;
  for (l = 0; l < 8; l++)
    if (layers & (1u << l))
      send_layer(l, tag, &coords[l], NULL, coords[l] >= 0, 0);
}

/* Module 0 of every layer maps x >= 0 to superstrip x. Sector 3 gives p0 = sum of x, p1 = x0
   and chi2 = x7^2, and sector 4 holds the worked fit of the interface document. */
static void setup_build(int banks, int patterns)
{
  constants k;
  int l;

  tak_model_init(banks, patterns);
  for (l = 0; l < 8; l++)
    load_module(l, 0, 0, 0, 0, 0x8000, 1);
  load_module(7, 1, 0, 1, 0x1000, 0x4000, 1);

  memset(&k, 0, sizeof k);
  k.c[0][7] = 1;
  k.e[0] = k.e[1] = k.e[2] = 6;
  for (l = 0; l < 8; l++)
    k.c[3][l] = 1;
  k.c[4][0] = 2;
  k.e[4] = 1;
  load_constants(3, &k);

  memset(&k, 0, sizeof k);
  k.c[0][0] = 1; k.c[0][1] = -2; k.c[0][2] = 1;
  k.c[1][3] = 1; k.c[1][4] = -2; k.c[1][5] = 1;
  k.c[2][5] = 1; k.c[2][6] = -2; k.c[2][7] = 1;
  k.e[0] = k.e[1] = k.e[2] = 6;
  for (l = 0; l < 8; l++) {
    k.c[3][l] = 32;
    k.c[4][l] = -28 + 8 * l;
  }
  k.e[3] = k.e[4] = 12;
  k.r[5] = 1 << 17;
  k.q[5] = 14;
  load_constants(4, &k);
}

static void setup(void)
{
  setup_build(1, 512);
}

static const int straight[8] = {10, 11, 12, 13, 14, 15, 16, 17};

/* A road fires and gives one track */
static void test_road_fires(void)
{
  const char *name = "road fires";
  static const int noise = 300;
  track_fields t;
  static const int counts[8] = {0, 9, 0, 1, 1, 0, 1, 1};

  setup();
  load_pattern(5, straight);
  load_sector(5, 3);
  commit(0x0010B008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(7, straight, 0xF7);
  tak_model_hit(3, hit_word(13, 0), 7, 0);
  tak_model_hit(3, hit_word(noise, 0), 7, 0);
  tak_model_hit(3, end_word(0), 7, 1);

  expect_mon(name, 0x0200E005, 0);
  expect_mon(name, 0x4000E0FF, 0);
  expect_mon(name, 0xA0000107, 1);
  memset(&t, 0, sizeof t);
  t.road = 5; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF; t.tag = 7;
  expect_track(name, &t);
  expect_end(name, 7, 1, 0, 0, counts);
  expect_idle(name);
  expect_reg(name, 0x100, 1);
  expect_reg(name, 0x108, 9);
  expect_reg(name, 0x120, 1);
}

/* The road warrior drops a subset road and a later equal road */
static void test_road_warrior(void)
{
  const char *name = "road warrior";
  int subset[8], equal[8], l;
  track_fields t;
  static const int counts[8] = {0, 8, 0, 3, 1, 0, 1, 1};

  setup();
  for (l = 0; l < 8; l++)
    subset[l] = equal[l] = straight[l];
  subset[7] = 999;
  load_pattern(5, straight);
  load_pattern(9, subset);
  load_pattern(12, equal);
  load_sector(5, 3);
  commit(0x0010B007, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(20, straight, 0xFF);

  expect_mon(name, 0x22028005, 0);
  expect_mon(name, 0x600280FF, 0);
  expect_mon(name, 0x02029009, 0);
  expect_mon(name, 0x4002807F, 0);
  expect_mon(name, 0x0202900C, 0);
  expect_mon(name, 0x600280FF, 0);
  expect_mon(name, 0xA0000314, 1);
  memset(&t, 0, sizeof t);
  t.road = 5; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF;
  t.tag = 20;
  expect_track(name, &t);
  expect_end(name, 20, 1, 0, 0, counts);
  expect_idle(name);
}

/* Two combinations share seven hits, and the one with the larger chi-square is removed */
static void test_dedup(void)
{
  const char *name = "dedup";
  int words[8], l;
  static const int layer7[2] = {16, 17}, module7[2] = {1, 1};
  track_fields t;
  static const int counts[8] = {0, 9, 0, 1, 1, 0, 2, 1};

  setup();
  for (l = 0; l < 8; l++)
    words[l] = straight[l];
  words[7] = 0x1008;
  load_pattern(40, words);
  load_sector(40, 3);
  commit(0x07101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(100, straight, 0x7F);
  send_layer(7, 100, layer7, module7, 2, 0);

  memset(&t, 0, sizeof t);
  t.road = 40; t.sector = 3; t.p[0] = 107; t.p[1] = 10; t.chi2 = 256; t.bitmap = 0xFF;
  t.tag = 100;
  expect_track(name, &t);
  expect_end(name, 100, 1, 0, 0, counts);
  expect_idle(name);
}

/* Six-layer road, odometer order and the combination cap */
static void test_combination_order(void)
{
  const char *name = "combination order";
  static const int layer1[5] = {50, 51, 11, 52, 11};
  static const int layer4[8] = {60, 14, 61, 62, 63, 14, 64, 14};
  static const int order[4][2] = {{4, 7}, {4, 5}, {4, 1}, {2, 7}};
  static const int counts[8] = {0, 17, 0, 1, 1, 0, 4, 4};
  track_fields t;
  int i;

  setup();
  load_pattern(30, straight);
  load_sector(30, 3);
  commit(0x00048006, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(50, straight, 0xED);
  send_layer(1, 50, layer1, NULL, 5, 0);
  send_layer(4, 50, layer4, NULL, 8, 0);

  expect_mon(name, 0x2006401E, 0);
  expect_mon(name, 0xA0000132, 1);
  for (i = 0; i < 4; i++) {
    memset(&t, 0, sizeof t);
    t.road = 30; t.sector = 3; t.p[0] = 75; t.p[1] = 10; t.chi2 = 0; t.bitmap = 0x3F;
    t.hidx[1] = order[i][0];
    t.hidx[4] = order[i][1];
    t.tag = 50;
    t.comb_cap = 1;
    expect_track(name, &t);
  }
  expect_end(name, 50, 1, 1u << 10, 1u << 10, counts);
  expect_idle(name);
}

/* Majority road with recovery, then the same road unfit after a commit by tag */
static void test_majority(void)
{
  const char *name = "majority";
  static const int coords[8] = {100, 203, 298, 401, 502, -1, 695, 803};
  static const int words[8] = {100, 203, 298, 401, 502, 595, 695, 803};
  static const int counts_fit[8] = {0, 7, 0, 1, 1, 0, 1, 1};
  static const int counts_unfit[8] = {0, 7, 0, 1, 1, 1, 0, 0};
  track_fields t;

  setup();
  load_pattern(20, words);
  load_sector(20, 4);
  commit(0x00105007, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  /* the second commit waits for tag 0 while event 255 runs */
  send_simple(255, coords, 0xFF);
  commit(0x00101007, 0x01000000, 1, 0);
  send_simple(0, coords, 0xFF);

  memset(&t, 0, sizeof t);
  t.road = 20; t.sector = 4; t.p[0] = 28; t.p[1] = 8; t.chi2 = 192; t.bitmap = 0xDF;
  t.restored = 595; t.missing = 5; t.majority = 1; t.tag = 255;
  expect_track(name, &t);
  expect_end(name, 255, 1, 0, 0, counts_fit);
  expect_end(name, 0, 2, 0, 0, counts_unfit);
  expect_idle(name);
}

/* Ingress flags, counts, sticky bits and a W1C write */
static void test_ingress_flags(void)
{
  const char *name = "ingress flags";
  static const int one[1] = {10}, cap[3] = {15, 16, 17};
  static const int counts10[8] = {4, 6, 0, 0, 0, 0, 0, 0};
  static const int counts11[8] = {0, 1, 0, 0, 0, 0, 0, 0};
  static const int counts12[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int l;

  setup();
  commit(0x00109008, 0x00020000, 0, 0);
  tak_model_reg_write(0x008, 1);

  /* event 10 */
  tak_model_hit(0, hit_word(10, 0) ^ 0x80000000u, 10, 0);
  tak_model_hit(0, end_word(0), 10, 1);
  send_layer(1, 10, one, NULL, 1, 0x05);
  tak_model_hit(2, hit_word(99, 0), 20, 0);
  send_layer(2, 10, one, NULL, 1, 0);
  tak_model_hit(3, end_word(0), 9, 1);
  send_layer(3, 10, NULL, NULL, 0, 0);
  send_layer(4, 11, one, NULL, 1, 0);
  send_layer(5, 10, cap, NULL, 3, 0);
  send_layer(6, 10, one, NULL, 1, 0);
  send_layer(7, 10, one, NULL, 1, 0);

  /* event 11, layer 4 already queued */
  for (l = 0; l < 8; l++)
    if (l != 4)
      send_layer(l, 11, NULL, NULL, 0, 0);

  expect_mon(name, 0x8040000A, 1);
  expect_mon(name, 0x8000000B, 1);
  expect_end(name, 10, 1, 0x6F, 0x6F, counts10);
  expect_end(name, 11, 1, 0, 0x6F, counts11);

  tak_model_reg_write(0x010, 0x0F);
  for (l = 0; l < 8; l++)
    send_layer(l, 12, NULL, NULL, 0, 0);
  expect_mon(name, 0xA000000C, 1);
  expect_end(name, 12, 1, 0, 0x60, counts12);
  expect_idle(name);

  expect_reg(name, 0x100, 3);
  expect_reg(name, 0x104, 4);
  expect_reg(name, 0x128, 1);
  expect_reg(name, 0x12C, 1);
  expect_reg(name, 0x010, 0x60);
}

/* Superstrip map outcomes, and a road with one layer is unfit */
static void test_ssmap(void)
{
  const char *name = "ssmap";
  static const int coords0[4] = {5, 6, -4, 10}, modules0[4] = {2, 3, 0, 0};
  static const int coords1[2] = {11, 12}, modules1[2] = {4, 4};
  static const int words[8] = {0xFFFF, 0x22, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF, 0xFFFF};
  static const int counts[8] = {0, 2, 1, 1, 1, 1, 0, 0};
  int l;

  setup();
  load_module(0, 2, 0, 0, 0, 0x8000, 0);
  load_module(1, 4, 0, 2, 0x20, 3, 1);
  load_pattern(7, words);
  commit(0x0010B001, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_layer(0, 33, coords0, modules0, 4, 0);
  send_layer(1, 33, coords1, modules1, 2, 0);
  for (l = 2; l < 8; l++)
    send_layer(l, 33, NULL, NULL, 0, 0);

  expect_mon(name, 0x02042007, 0);
  expect_mon(name, 0x40042002, 0);
  expect_mon(name, 0xA0400121, 1);
  expect_end(name, 33, 1, 1u << 8, 1u << 8, counts);
  expect_idle(name);
}

/* Load holes and format errors reach the sticky field */
static void test_loads(void)
{
  const char *name = "loads";
  int words[8], l;
  uint32_t bits[5];
  static const int counts[8] = {0, 8, 0, 1, 1, 0, 1, 1};
  track_fields t;

  setup();
  for (l = 0; l < 8; l++)
    words[l] = straight[l];
  load_pattern(600, words);
  tak_model_load_beat(9 | (UINT64_C(1) << 32), 0);
  tak_model_load_beat(0x1234, 1);

  /* two patterns announced, tlast in the second */
  memset(bits, 0, sizeof bits);
  for (l = 0; l < 8; l++)
    put(bits, 18 * (unsigned)l, 18, (uint64_t)straight[l]);
  tak_model_load_beat(0 | (UINT64_C(100) << 16) | (UINT64_C(2) << 32), 0);
  tak_model_load_beat(bits[0] | ((uint64_t)bits[1] << 32), 0);
  tak_model_load_beat(bits[2] | ((uint64_t)bits[3] << 32), 0);
  tak_model_load_beat(bits[4] & 0xFFFF, 0);
  tak_model_load_beat(bits[0] | ((uint64_t)bits[1] << 32), 1);
  load_sector(100, 3);
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(1, straight, 0xFF);

  memset(&t, 0, sizeof t);
  t.road = 100; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF;
  t.tag = 1;
  expect_track(name, &t);
  expect_end(name, 1, 1, 0, 0x30000, counts);
  expect_idle(name);
}

/* Flush closes open frames, and a cut event gives JOIN_DROP after the layers join again */
static void test_flush(void)
{
  const char *name = "flush";
  uint32_t word;
  int last;
  track_fields t;
  static const int zero[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int counts[8] = {1, 8, 0, 1, 1, 0, 1, 1};

  setup();
  load_pattern(5, straight);
  load_sector(5, 3);
  commit(0x0010B008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  /* m_mon cut after its road word, m_track not started. The bitmap word completes the packet
     before the closing word. */
  send_simple(7, straight, 0xFF);
  tak_model_mon_pop(&word, &last);
  check(name, word == 0x0200E005, "first road word");
  tak_model_flush();
  expect_mon(name, 0x4000E0FF, 0);
  expect_mon(name, 0x80200107, 1);
  expect_idle(name);

  /* m_track cut after its track, m_mon holding its road word */
  send_simple(8, straight, 0xFF);
  memset(&t, 0, sizeof t);
  t.road = 5; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF; t.tag = 8;
  expect_track(name, &t);
  tak_model_flush_held(0, 1);
  expect_end(name, 8, 1, 1u << 12, 1u << 12, zero);
  expect_mon(name, 0x02010005, 0);
  expect_mon(name, 0x400100FF, 0);
  expect_mon(name, 0x80200108, 1);
  expect_idle(name);

  /* layer 0 is cut inside event 9, and the first event after the flush is 10 */
  tak_model_hit(0, hit_word(10, 0), 9, 0);
  tak_model_flush();
  tak_model_hit(0, end_word(0), 9, 1);
  send_simple(10, straight, 0xFF);
  expect_mon(name, 0x22014005, 0);
  expect_mon(name, 0x600140FF, 0);
  expect_mon(name, 0xA040010A, 1);
  t.tag = 10;
  expect_track(name, &t);
  expect_end(name, 10, 1, 1u << 7, (1u << 12) | (1u << 7), counts);
  expect_idle(name);
}

/* Run clear stops every layer after the newest pushed event */
static void test_run_stop(void)
{
  const char *name = "run stop";
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int counts3[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts4[8] = {0, 1, 0, 0, 0, 0, 0, 0};
  static const int one[1] = {10};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(3, straight, 0xFF);
  tak_model_hit(0, hit_word(10, 0), 4, 0);
  tak_model_reg_write(0x008, 0);
  tak_model_hit(0, end_word(0), 4, 1);
  for (l = 1; l < 8; l++)
    send_layer(l, 4, NULL, NULL, 0, 0);
  for (l = 0; l < 8; l++)
    send_layer(l, 5, one, NULL, 1, 0);

  expect_end(name, 3, 1, 0, 0, counts3);
  expect_end(name, 4, 1, 0, 0, counts4);
  expect_idle(name);
  expect_reg(name, 0x124, 16);

  /* the stop drained every layer, so the expected tag is taken again from event 6 */
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 6, NULL, NULL, 0, 0);
  expect_end(name, 6, 1, 0, 0, counts_empty);
  expect_idle(name);
}

/* A layer that has sent nothing when run is cleared still delivers its words up to the stop tag,
   at once or after a pause, and the words after the stop tag are idle drops */
static void test_run_stop_unjoined(void)
{
  const char *name = "run stop, layer not joined";
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int one[1] = {10};
  int l, late;

  for (late = 0; late < 8; late += 7) {
    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++)
      if (l != late) {
        send_layer(l, 20, one, NULL, 1, 0);
        send_layer(l, 21, NULL, NULL, 0, 0);
      }
    tak_model_reg_write(0x008, 0);
    check(name, !tak_model_track_avail(), "event 20 waits for the late layer");
    send_layer(late, 20, one, NULL, 1, 0);
    expect_end(name, 20, 1, 0, 0, counts_full);
    expect_reg(name, 0x00C, (20u + 1u) << 24 | (1u << 16) | (1u << 8));
    send_layer(late, 21, NULL, NULL, 0, 0);
    send_layer(late, 22, NULL, NULL, 0, 0);
    expect_end(name, 21, 1, 0, 0, counts_empty);
    expect_idle(name);
    expect_reg(name, 0x124, 1);
    expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
  }

  /* run set again before the late layer comes: it joins as usual */
  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 1; l < 8; l++)
    send_layer(l, 30, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  tak_model_reg_write(0x008, 1);
  send_layer(0, 30, NULL, NULL, 0, 0);
  expect_end(name, 30, 1, 0, 0, counts_empty);
  expect_idle(name);
  expect_reg(name, 0x124, 0);

  /* with six layers the events end without layer 6, so the stop drains and forgets S before
     layer 6 comes, and its words are idle drops */
  setup();
  commit(0x00100008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    if (l != 6)
      send_layer(l, 40, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  expect_end(name, 40, 1, 0, 0, counts_empty);
  send_layer(6, 40, one, NULL, 1, 0);
  expect_idle(name);
  expect_reg(name, 0x124, 2);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
}

/* Tags pushed before a drained stop are forgotten with the expected tag. Run 1 ends at tag 101 and
   run 2 starts at tag 40, so a stale 101 would make the stop tag 101 and push event 41. */
static void test_run_stop_stale(void)
{
  const char *name = "run stop after a restart";
  static const int counts_one[8] = {0, 1, 0, 0, 0, 0, 0, 0};
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int one[1] = {10};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 100, NULL, NULL, 0, 0);
  for (l = 0; l < 8; l++)
    send_layer(l, 101, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  expect_end(name, 100, 1, 0, 0, counts_empty);
  expect_end(name, 101, 1, 0, 0, counts_empty);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));

  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 7; l++)
    send_layer(l, 40, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  for (l = 0; l < 7; l++)
    send_layer(l, 41, NULL, NULL, 0, 0);
  send_layer(7, 40, one, NULL, 1, 0);
  send_layer(7, 41, NULL, NULL, 0, 0);
  expect_end(name, 40, 1, 0, 0, counts_one);
  expect_idle(name);
  expect_reg(name, 0x124, 8);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));

  /* and the next run is taken at its own tag */
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 200, NULL, NULL, 0, 0);
  expect_end(name, 200, 1, 0, 0, counts_empty);
  expect_idle(name);
}

/* A layer in push mode at the stop drops a later word, hit or end-event word, at its boundary or
   inside the stop event, and goes on to its tlast of S. A later end-event word inside the stop
   event is the tlast of S, so it ends push mode and the layer is finished at the stop. A layer
   that was not in push mode takes the later word as having passed S. */
static void test_stop_later_word(void)
{
  const char *name = "stop, later word";
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_ahead[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int one[1] = {10};
  static const int offsets[3] = {1, 127, 60};
  int l, k, variant;

  for (variant = 0; variant < 6; variant++) {
    int tag = 30 + variant, stop = tag + 1, later = (stop + offsets[variant % 3]) & 0xFF;
    int inside = variant >= 4;
    uint32_t word = variant & 1 ? end_word(0) : hit_word(99, 0);
    k = variant % 2 ? 7 : 2;

    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++) {
      send_layer(l, tag, one, NULL, 1, 0);
      if (l != k)
        send_layer(l, stop, one, NULL, 1, 0);
    }
    tak_model_reg_write(0x008, 0);
    if (inside)
      tak_model_hit(k, hit_word(10, 0), stop, 0);
    tak_model_hit(k, word, later, variant & 1);
    if (!inside)
      tak_model_hit(k, hit_word(10, 0), stop, 0);
    tak_model_hit(k, end_word(0), stop, 1);
    expect_end(name, tag, 1, 0, 0, counts_full);
    if (inside && (variant & 1)) {
      expect_end(name, stop, 1, 1u << 7, 1u << 7, counts_full);
      expect_reg(name, 0x124, 2);
    } else {
      expect_end(name, stop, 1, 0, 0, counts_full);
      expect_reg(name, 0x124, 1);
    }
    expect_idle(name);
    expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
  }

  /* Not in push mode, the later word ends joining. The event waits for the layer until its tlast
     of S is dropped, and then ends without it. */
  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 7; l++)
    send_layer(l, 40, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 0);
  tak_model_hit(7, hit_word(99, 0), 42, 0);
  tak_model_hit(7, hit_word(10, 0), 40, 0);
  check(name, !tak_model_track_avail(), "event 40 waits for layer 7");
  tak_model_hit(7, end_word(0), 40, 1);
  expect_end(name, 40, 1, 1u << 7, 1u << 7, counts_ahead);
  expect_idle(name);
  expect_reg(name, 0x124, 3);
}

/* The tlast of S corrupted to a later or an earlier tag, after the layer's hits of S. It still
   ends push mode by the first tag of its event, pushed and behind when earlier, dropped at the port
   when later, and the layer is then finished at the stop. Without a timeout the block goes idle. */
static void test_stop_corrupted_tlast(void)
{
  const char *name = "stop, corrupted tlast";
  static const int two[2] = {10, 11};
  static const int one[1] = {10};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  const uint32_t join = 1u << 7, behind = 1u << 3;
  int l, k, later, stop = 50;

  for (later = 0; later < 2; later++) {
    int corrupted = later ? stop + 20 : stop - 7;
    int counts_stop[8] = {0, 9, 0, 0, 0, 0, 0, 0};
    uint32_t flags = later ? join : join | behind;
    k = later ? 6 : 1;
    counts_stop[0] = !later;

    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x01C, 0);
    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++)
      send_layer(l, stop - 1, one, NULL, 1, 0);
    for (l = 0; l < 8; l++)
      if (l != k)
        send_layer(l, stop, one, NULL, 1, 0);
    tak_model_hit(k, hit_word(two[0], 0), stop, 0);
    tak_model_hit(k, hit_word(two[1], 0), stop, 0);
    tak_model_reg_write(0x008, 0);
    expect_end(name, stop - 1, 1, 0, 0, counts_full);
    check(name, !tak_model_track_avail(), "event S waits for its tlast on the layer");
    tak_model_hit(k, end_word(0), corrupted, 1);
    expect_end(name, stop, 1, flags, flags, counts_stop);
    expect_idle(name);
    expect_reg(name, 0x124, (uint32_t)later);
    expect_reg(name, 0x00C, (1u << 16) | (1u << 8));

    /* no layer is left in push mode, so a restart at another tag is whole */
    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++)
      send_layer(l, 7, NULL, NULL, 0, 0);
    expect_end(name, 7, 1, 0, flags, counts_empty);
    expect_idle(name);
  }
}

/* Only words taken while run is clear count as passing S. A layer cut by a flush inside event T
   drops the rest of T, with a hit corrupted to T+9, and run is then cleared with S = T+2. Taken
   while run is set, that hit does not count, and the layer joins for T+1 and T+2. Taken after the
   clear, it does, and the layer is finished at the stop in each event instead. */
static void test_stop_passed(void)
{
  const char *name = "stop, passed";
  static const int one[1] = {10};
  static const int counts_cut[8] = {3, 7, 0, 0, 0, 0, 0, 0};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_short[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  const uint32_t join = 1u << 7;
  int l, tag, clear_first, t = 60, k = 5;

  for (clear_first = 0; clear_first < 2; clear_first++) {
    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x008, 1);
    tak_model_hit(k, hit_word(10, 0), t, 0);
    tak_model_flush();
    if (!clear_first) {
      tak_model_hit(k, hit_word(10, 0), t, 0);
      tak_model_hit(k, hit_word(11, 0), t + 9, 0);
      tak_model_hit(k, end_word(0), t, 1);
    }
    for (tag = t; tag <= t + 2; tag++)
      for (l = 0; l < 8; l++)
        if (l != k)
          send_layer(l, tag, one, NULL, 1, 0);
    tak_model_reg_write(0x008, 0);
    if (clear_first) {
      tak_model_hit(k, hit_word(10, 0), t, 0);
      tak_model_hit(k, hit_word(11, 0), t + 9, 0);
      tak_model_hit(k, end_word(0), t, 1);
    } else {
      expect_end(name, t, 1, join, join, counts_cut);
      check(name, !tak_model_track_avail(), "event T+1 waits for the layer");
    }
    for (tag = t + 1; tag <= t + 2; tag++)
      send_layer(k, tag, one, NULL, 1, 0);
    if (clear_first) {
      for (tag = t; tag <= t + 2; tag++)
        expect_end(name, tag, 1, join, join, counts_short);
      expect_reg(name, 0x124, 7);
    } else {
      expect_end(name, t + 1, 1, 0, join, counts_full);
      expect_end(name, t + 2, 1, 0, join, counts_full);
      expect_reg(name, 0x124, 0);
    }
    expect_idle(name);
    expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
  }

  /* Passing survives a run pulse that moves nothing. Layer 7 has sent nothing, passes S = 20 and
     is finished at the stop, layer 0 still owes its tlast of 20, and after the pulse layer 7's word
     of tag 20 is still an idle drop. */
  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 7; l++)
    send_layer(l, 19, one, NULL, 1, 0);
  for (l = 1; l < 7; l++)
    send_layer(l, 20, one, NULL, 1, 0);
  tak_model_hit(0, hit_word(10, 0), 20, 0);
  tak_model_reg_write(0x008, 0);
  send_layer(7, 22, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 1);
  tak_model_reg_write(0x008, 0);
  tak_model_hit(7, end_word(0), 20, 1);
  expect_end(name, 19, 1, join, join, counts_short);
  check(name, !tak_model_track_avail(), "event 20 waits for layer 0");
  tak_model_hit(0, end_word(0), 20, 1);
  expect_end(name, 20, 1, join, join, counts_short);
  expect_idle(name);
  expect_reg(name, 0x124, 3);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
}

/* A layer whose words of event T were dropped at the port, after an idle drop at its first hit or
   a flush inside T, is finished once run is clear and the event ends with JOIN_DROP. Run set again
   first lets its next word in, which is ahead. */
enum { DROPPED_IDLE, DROPPED_FLUSH, DROPPED_RESUMED, DROPPED_LATE_TLAST };

static void dropped_stimulus(int variant, int k, int tag)
{
  static const int one[1] = {10};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  if (variant != DROPPED_FLUSH)
    tak_model_hit(k, hit_word(10, 0), tag, 0);
  tak_model_reg_write(0x008, 1);
  if (variant == DROPPED_FLUSH) {
    tak_model_hit(k, hit_word(10, 0), tag, 0);
    tak_model_flush();
  }
  if (variant != DROPPED_LATE_TLAST) {
    tak_model_hit(k, hit_word(10, 0), tag, 0);
    tak_model_hit(k, end_word(0), tag, 1);
  }
  for (l = 0; l < 8; l++)
    if (l != k)
      send_layer(l, tag, one, NULL, 1, 0);
}

static void test_stop_dropped_layer(void)
{
  const char *name = "stop, dropped layer";
  static const int counts_joined[8] = {2, 7, 0, 0, 0, 0, 0, 0};
  static const int counts_late[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int one[1] = {10};
  const uint32_t join = 1u << 7, ahead = 1u << 1;
  int l, k, after, variant, tag = 90;

  for (variant = DROPPED_IDLE; variant <= DROPPED_FLUSH; variant++)
    for (k = 0; k < 8; k += 7)
      for (after = 0; after < 2; after++) {
        dropped_stimulus(variant, k, tag);
        check(name, !tak_model_track_avail(), "event waits for the dropped layer while run is set");
        tak_model_reg_write(0x008, 0);
        if (after)
          for (l = 0; l < 8; l++)
            send_layer(l, tag + 1, one, NULL, 1, 0);
        expect_end(name, tag, 1, join, join, counts_joined);
        expect_idle(name);
        expect_reg(name, 0x124, (variant == DROPPED_IDLE) + (after ? 16u : 0u));
        expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
      }

  /* run set again before the clear: the layer's next word is pushed and ahead */
  dropped_stimulus(DROPPED_RESUMED, 3, tag);
  for (l = 0; l < 8; l++)
    send_layer(l, tag + 1, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 0);
  expect_end(name, tag, 1, join | ahead, join | ahead, counts_joined);
  expect_end(name, tag + 1, 1, 0, join | ahead, counts_full);
  expect_idle(name);

  /* the dropped tlast carries an earlier tag, and the layer remembers its first word's tag */
  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  tak_model_hit(4, hit_word(10, 0), tag, 0);
  tak_model_flush();
  tak_model_hit(4, hit_word(10, 0), tag, 0);
  tak_model_hit(4, end_word(0), tag - 5, 1);
  for (l = 0; l < 8; l++)
    if (l != 4)
      send_layer(l, tag, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 0);
  expect_end(name, tag, 1, join, join, counts_joined);
  expect_idle(name);
  expect_reg(name, 0x124, 0);

  /* the tlast comes after the clear, as an idle drop, and finishes the layer then */
  dropped_stimulus(DROPPED_LATE_TLAST, 5, tag);
  tak_model_reg_write(0x008, 0);
  tak_model_hit(5, hit_word(10, 0), tag, 0);
  check(name, !tak_model_track_avail(), "event waits for the tlast of the dropped layer");
  tak_model_hit(5, end_word(0), tag, 1);
  expect_end(name, tag, 1, join, join, counts_late);
  expect_idle(name);
  expect_reg(name, 0x124, 3);
}

/* A layer finished at the stop is not closed by a timeout that expires then. Alone it leaves the
   event with JOIN_DROP only. Beside layer 6, which owes its tlast, the timeout closes layer 6 and
   the event carries TIMEOUT as well. */
static void test_stop_dropped_timeout(void)
{
  const char *name = "stop, dropped layer and timeout";
  static const int one[1] = {10};
  static const int counts_joined[8] = {2, 7, 0, 0, 0, 0, 0, 0};
  const uint32_t join = 1u << 7, timeout = 1u << 4;
  int l, tag = 90;

  dropped_stimulus(DROPPED_FLUSH, 3, tag);
  tak_model_reg_write(0x008, 0);
  tak_model_timeout_layer(3);
  expect_end(name, tag, 1, join, join, counts_joined);
  expect_idle(name);

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  tak_model_hit(3, hit_word(10, 0), tag, 0);
  tak_model_flush();
  tak_model_hit(3, hit_word(10, 0), tag, 0);
  tak_model_hit(3, end_word(0), tag, 1);
  for (l = 0; l < 8; l++)
    if (l != 3 && l != 6)
      send_layer(l, tag, one, NULL, 1, 0);
  tak_model_hit(6, hit_word(10, 0), tag, 0);
  tak_model_reg_write(0x008, 0);
  check(name, !tak_model_track_avail(), "event waits for the tlast of layer 6");
  tak_model_timeout_layer(3);
  tak_model_timeout_layer(6);
  expect_end(name, tag, 1, join | timeout, join | timeout, counts_joined);
  tak_model_hit(6, end_word(0), tag, 1);
  expect_idle(name);
  expect_reg(name, 0x124, 0);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
}

/* While no word has been pushed since a flush or a forget, no layer pushes until run is set. A
   flush at a stop leaves layer 7's words of S as idle drops, and so does a run pulse after a
   forget that pushes nothing. */
static void test_stop_nothing_pushed(void)
{
  const char *name = "stop, nothing pushed";
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 7; l++)
    send_layer(l, 5, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  tak_model_flush();
  send_layer(7, 5, NULL, NULL, 0, 0);
  for (l = 0; l < 8; l++)
    send_layer(l, 6, NULL, NULL, 0, 0);
  expect_idle(name);
  expect_reg(name, 0x124, 9);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));

  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 7, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  expect_end(name, 7, 1, 0, 0, counts_empty);
  tak_model_reg_write(0x008, 1);
  tak_model_reg_write(0x008, 0);
  for (l = 0; l < 8; l++)
    send_layer(l, 8, NULL, NULL, 0, 0);
  expect_idle(name);
  expect_reg(name, 0x124, 17);

  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 9, NULL, NULL, 0, 0);
  expect_end(name, 9, 1, 0, 0, counts_empty);
  expect_idle(name);
}

/* The remembered tags are forgotten with the expected tag, and a tlast taken with run clear after
   the stop has drained leaves none, so event 100 of the new run waits for layer 4 either way */
static void test_stop_dropped_forgotten(void)
{
  const char *name = "stop, dropped layer forgotten";
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int l, idle;

  for (idle = 0; idle < 2; idle++) {
    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++) {
      send_layer(l, 100, NULL, NULL, 0, 0);
      send_layer(l, 101, NULL, NULL, 0, 0);
    }
    tak_model_reg_write(0x008, 0);
    expect_end(name, 100, 1, 0, 0, counts_empty);
    expect_end(name, 101, 1, 0, 0, counts_empty);
    if (idle)
      send_layer(4, 100, NULL, NULL, 0, 0);

    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++)
      if (l != 4)
        send_layer(l, 100, NULL, NULL, 0, 0);
    tak_model_reg_write(0x008, 0);
    check(name, !tak_model_track_avail(), "layer 4 holds no tag, so event 100 waits");
    send_layer(4, 100, NULL, NULL, 0, 0);
    expect_end(name, 100, 1, 0, 0, counts_empty);
    expect_idle(name);
    expect_reg(name, 0x124, (uint32_t)idle);
  }
}

/* Idle traffic after a forget leaves no tag. Layer 6 runs on to tag 110 with run clear, after the
   forget or before it, and the next run restarts at tag 0. Layer 6 is late for the new run and
   must still deliver events 0 to 2, which a stale 110 would have finished without it. */
static void test_stop_stale_end_tag(void)
{
  const char *name = "stop, stale end tag";
  static const int one[1] = {10};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int l, tag, pulse;

  for (pulse = 0; pulse < 2; pulse++) {
    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x008, 1);
    for (l = 0; l < 8; l++) {
      send_layer(l, 100, NULL, NULL, 0, 0);
      send_layer(l, 101, NULL, NULL, 0, 0);
    }
    tak_model_reg_write(0x008, 0);
    expect_end(name, 100, 1, 0, 0, counts_empty);
    expect_end(name, 101, 1, 0, 0, counts_empty);
    if (pulse) {
      tak_model_reg_write(0x008, 1);
      tak_model_reg_write(0x008, 0);
    }
    for (tag = 102; tag <= 110; tag++)
      send_layer(6, tag, one, NULL, 1, 0);
    expect_reg(name, 0x124, 18);

    tak_model_reg_write(0x008, 1);
    for (tag = 0; tag <= 2; tag++)
      for (l = 0; l < 8; l++)
        if (l != 6)
          send_layer(l, tag, one, NULL, 1, 0);
    tak_model_reg_write(0x008, 0);
    check(name, !tak_model_track_avail(), "event 0 waits for layer 6");
    for (tag = 0; tag <= 2; tag++)
      send_layer(6, tag, one, NULL, 1, 0);
    for (tag = 0; tag <= 2; tag++)
      expect_end(name, tag, 1, 0, 0, counts_full);
    expect_idle(name);
    expect_reg(name, 0x124, 18);
    expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
  }
}

/* Layer 2 takes its tlast of tag 0 while run is set, as a join drop, so that the tag is remembered.
   E passes it at event 1, so 128 or 129 tags later the tag is gone and does not finish the layer. */
static void test_stop_dropped_wrap(void)
{
  const char *name = "stop, dropped layer wrap";
  static const int counts_cut[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  static const int counts_join[8] = {1, 0, 0, 0, 0, 0, 0, 0};
  const uint32_t join = 1u << 7, timeout = 1u << 4;
  int l, tag, distance;

  for (distance = 128; distance <= 129; distance++) {
    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_hit(2, hit_word(10, 0), 0, 0);
    tak_model_reg_write(0x008, 1);
    tak_model_hit(2, end_word(0), 0, 1);
    for (tag = 1; tag <= distance; tag++) {
      for (l = 0; l < 8; l++)
        if (l != 2)
          send_layer(l, tag, NULL, NULL, 0, 0);
      if (tag < distance)
        tak_model_timeout_layer(2);
    }
    tak_model_reg_write(0x008, 0);
    check(name, tak_model_track_avail() == distance - 1, "layer 2 holds no tag, so the event waits");
    tak_model_timeout_layer(2);
    expect_end(name, 1, 1, timeout | join, timeout | join, counts_join);
    for (tag = 2; tag <= distance; tag++)
      expect_end(name, tag, 1, timeout, timeout | join, counts_cut);
    expect_idle(name);
  }
}

/* Layer 6 takes its tlast of T-1 as a join drop while E is not yet known, then sends nothing while
   the 6-layer events T to T+129 run. The tag is dropped once E has passed it, so at the stop it
   does not come round to read as at or after T+130, and the event waits for layer 6's words. */
static void test_stop_aged_end_tag(void)
{
  const char *name = "stop, aged end tag";
  static const int counts_first[8] = {2, 6, 0, 0, 0, 0, 0, 0};
  static const int counts_six[8] = {0, 6, 0, 0, 0, 0, 0, 0};
  static const int counts_full[8] = {0, 8, 0, 1, 1, 0, 1, 1};
  const uint32_t join = 1u << 7;
  const int first = 200;
  track_fields t;
  int tag, last = (first + 130) & 0xFF;

  setup();
  load_pattern(5, straight);
  load_sector(5, 3);
  tak_model_hit(6, hit_word(straight[6], 0), first - 1, 0);
  commit(0x00100008, 0x01000000, 1, first);
  tak_model_reg_write(0x008, 1);
  tak_model_hit(6, hit_word(straight[6], 0), first - 1, 0);
  tak_model_hit(6, end_word(0), first - 1, 1);

  for (tag = first; tag < first + 130; tag++)
    send_simple(tag & 0xFF, straight, 0x3F);
  commit(0x00101008, 0x01000000, 1, last);
  send_simple(last, straight, 0xBF);
  tak_model_reg_write(0x008, 0);
  check(name, tak_model_track_avail() == 130, "event T+130 waits for layer 6");
  send_layer(6, last, &straight[6], NULL, 1, 0);

  expect_end(name, first, 1, join, join, counts_first);
  for (tag = first + 1; tag < first + 130; tag++)
    expect_end(name, tag & 0xFF, 1, 0, join, counts_six);
  memset(&t, 0, sizeof t);
  t.road = 5; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF; t.tag = last;
  expect_track(name, &t);
  expect_end(name, last, 2, 0, join, counts_full);
  expect_idle(name);
  expect_reg(name, 0x124, 1);
}

/* Timeout closes a layer; its late words are dropped and counted in the next event */
static void test_timeout(void)
{
  const char *name = "timeout";
  static const int counts40[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int counts41[8] = {2, 0, 0, 0, 0, 0, 0, 0};
  static const int late[1] = {17};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  send_simple(40, straight, 0x7F);
  check(name, !tak_model_track_avail(), "event waits for layer 7");
  tak_model_timeout_layer(7);
  expect_end(name, 40, 1, 1u << 4, 1u << 4, counts40);
  send_layer(7, 40, late, NULL, 1, 0);
  for (l = 0; l < 8; l++)
    send_layer(l, 41, NULL, NULL, 0, 0);
  expect_end(name, 41, 1, 0, 1u << 4, counts41);
  expect_idle(name);
}

/* A cut declared by word count, late words before the next event, and the words that a six-layer
   event leaves on layers 6 and 7, dropped without count inside and outside an event */
static void test_timeout_cut(void)
{
  const char *name = "timeout cut";
  static const int counts50[8] = {0, 9, 0, 0, 0, 0, 0, 0};
  static const int counts51[8] = {2, 8, 0, 0, 0, 0, 0, 0};
  static const int counts52[8] = {0, 6, 0, 0, 0, 0, 0, 0};
  static const int counts53[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts54[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int counts55[8] = {1, 8, 0, 0, 0, 0, 0, 0};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  tak_model_timeout_after(7, 50, 2);
  send_simple(50, straight, 0x7F);
  tak_model_hit(7, hit_word(17, 0), 50, 0);
  check(name, !tak_model_track_avail(), "event 50 waits for its second word on layer 7");
  tak_model_hit(7, hit_word(18, 0), 50, 0);
  expect_end(name, 50, 1, 1u << 4, 1u << 4, counts50);
  tak_model_hit(7, hit_word(19, 0), 50, 0);
  tak_model_hit(7, end_word(0), 50, 1);
  send_simple(51, straight, 0xFF);
  expect_end(name, 51, 1, 0, 1u << 4, counts51);

  /* a bad tag on layer 7 starts the six-layer event 52 */
  commit(0x00100006, 0x01000000, 1, 52);
  tak_model_hit(7, hit_word(3, 0), 52 + 78, 0);
  send_simple(52, straight, 0x3F);
  expect_end(name, 52, 2, 0, 1u << 4, counts52);
  commit(0x00101008, 0x01000000, 1, 53);
  send_simple(53, straight, 0x01);
  tak_model_hit(6, hit_word(16, 0), 52, 0);
  tak_model_hit(6, end_word(0), 52, 1);
  send_simple(53, straight, 0xFE);
  expect_end(name, 53, 3, 0, 1u << 4, counts53);

  /* a cut at the first word, whose late tlast arrives inside the next event */
  tak_model_timeout_after(2, 54, 0);
  send_simple(54, straight, 0xFB);
  expect_end(name, 54, 3, 1u << 4, 1u << 4, counts54);
  send_simple(55, straight, 0x03);
  tak_model_hit(2, end_word(0), 54, 1);
  for (l = 2; l < 8; l++)
    send_simple(55, straight, 1u << l);
  expect_end(name, 55, 3, 0, 1u << 4, counts55);
  expect_idle(name);
}

/* Layer 6 words of two six-layer events that arrive after both have ended */
static void test_six_leftovers(void)
{
  const char *name = "six leftovers";
  static const int counts6[8] = {0, 6, 0, 0, 0, 0, 0, 0};
  static const int counts8[8] = {0, 8, 0, 0, 0, 0, 0, 0};

  setup();
  commit(0x00100006, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  send_simple(70, straight, 0x3F);
  send_simple(71, straight, 0x3F);
  commit(0x00101008, 0x01000000, 1, 72);
  send_simple(72, straight, 0x01);
  send_simple(70, straight, 0x40);
  send_simple(71, straight, 0x40);
  send_simple(72, straight, 0xFE);
  expect_end(name, 70, 1, 0, 0, counts6);
  expect_end(name, 71, 1, 0, 0, counts6);
  expect_end(name, 72, 2, 0, 0, counts8);
  expect_idle(name);
}

/* Cut tags and the six-layer events of layers 6 and 7 are forgotten with the expected tag, so a
   run that restarts at one of those tags after a drained stop is whole. Layer 5 sends nothing and
   is cut in each event, or layers 6 and 7 send their words of the six-layer events while run is
   clear, and the new run starts by tag at the last of those events or one or two before it. */
static void test_stop_forgets_cuts(void)
{
  const char *name = "stop forgets cuts";
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  const uint32_t timeout = 1u << 4;
  int l, n, back, six, tag, first = 60;

  for (six = 0; six < 2; six++)
    for (n = six ? 2 : 1; n <= (six ? 5 : 3); n++)
      for (back = 0; back <= 2 && back < n; back++) {
        int start = first + n - 1 - back;

        setup();
        commit(six ? 0x00100006 : 0x00101008, 0x01000000, 0, 0);
        tak_model_reg_write(0x008, 1);
        for (tag = first; tag < first + n; tag++)
          for (l = 0; l < (six ? 6 : 8); l++)
            if (l != 5 || six)
              send_layer(l, tag, NULL, NULL, 0, 0);
        tak_model_reg_write(0x008, 0);
        for (tag = first; tag < first + n; tag++) {
          if (!six)
            tak_model_timeout_layer(5);
          expect_end(name, tag, 1, six ? 0 : timeout, six ? 0 : timeout, counts_empty);
        }
        if (six)
          for (tag = first; tag < first + n; tag++) {
            send_layer(6, tag, NULL, NULL, 0, 0);
            send_layer(7, tag, NULL, NULL, 0, 0);
          }
        expect_reg(name, 0x124, six ? 2u * (uint32_t)n : 0u);

        tak_model_reg_write(0x010, 0xFFFFFFFFu);
        commit(0x00101008, 0x01000000, 1, start);
        tak_model_reg_write(0x008, 1);
        for (tag = start; tag < start + 4; tag++)
          for (l = 0; l < 8; l++)
            send_layer(l, tag, NULL, NULL, 0, 0);
        for (tag = start; tag < start + 4; tag++)
          expect_end(name, tag, 2, 0, 0, counts_empty);
        expect_idle(name);
        expect_reg(name, 0x100, (uint32_t)n + 4u);
        expect_reg(name, 0x104, 0);
      }
}

/* Late words of a cut behind a word of an older tag, and a second cut of layer 7 before the late
   words of the first. Words of a tag before the cut are behind words and leave the cut in place,
   and a layer keeps its newest cut only. Each 6-layer event drops its layer 7 words without count,
   but counts the late words of the cut. */
static void test_cut_orders(void)
{
  const char *name = "cut orders";
  static const int counts_cut[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int counts_six[8] = {0, 6, 0, 0, 0, 0, 0, 0};
  static const int counts_six_late[8] = {2, 6, 0, 0, 0, 0, 0, 0};
  static const int counts_late[8] = {2, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_behind[8] = {3, 8, 0, 0, 0, 0, 0, 0};
  const uint32_t timeout = 1u << 4, behind = 1u << 3;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  /* a behind word ahead of the late words of 80 */
  tak_model_timeout_after(7, 80, 0);
  send_simple(80, straight, 0x7F);
  expect_end(name, 80, 1, timeout, timeout, counts_cut);
  commit(0x00100006, 0x01000000, 1, 81);
  tak_model_hit(7, hit_word(5, 0), 79, 0);
  send_layer(7, 80, &straight[7], NULL, 1, 0);
  send_simple(81, straight, 0x3F);
  expect_end(name, 81, 2, 0, timeout, counts_six_late);

  /* 82 and 83 cut, both late in the 6-layer event 84 */
  commit(0x00101008, 0x01000000, 1, 82);
  tak_model_timeout_after(7, 82, 0);
  send_simple(82, straight, 0x7F);
  tak_model_timeout_after(7, 83, 0);
  send_simple(83, straight, 0x7F);
  expect_end(name, 82, 3, timeout, timeout, counts_cut);
  expect_end(name, 83, 3, timeout, timeout, counts_cut);
  commit(0x00100006, 0x01000000, 1, 84);
  send_layer(7, 82, &straight[7], NULL, 1, 0);
  send_layer(7, 83, &straight[7], NULL, 1, 0);
  send_simple(84, straight, 0x3F);
  expect_end(name, 84, 4, 0, timeout, counts_six_late);

  /* 85 and 86 cut, the late words of 86 come after the 6-layer event 87 has ended */
  commit(0x00101008, 0x01000000, 1, 85);
  tak_model_timeout_after(7, 85, 0);
  send_simple(85, straight, 0x7F);
  tak_model_timeout_after(7, 86, 0);
  send_simple(86, straight, 0x7F);
  expect_end(name, 85, 5, timeout, timeout, counts_cut);
  expect_end(name, 86, 5, timeout, timeout, counts_cut);
  commit(0x00100006, 0x01000000, 1, 87);
  send_layer(7, 85, &straight[7], NULL, 1, 0);
  send_simple(87, straight, 0x3F);
  expect_end(name, 87, 6, 0, timeout, counts_six);
  commit(0x00101008, 0x01000000, 1, 88);
  send_layer(7, 86, &straight[7], NULL, 1, 0);
  send_simple(88, straight, 0xFF);
  expect_end(name, 88, 7, 0, timeout, counts_late);

  /* in an 8-layer event the behind word is counted and flagged, the late words are not flagged */
  tak_model_timeout_after(7, 89, 0);
  send_simple(89, straight, 0x7F);
  expect_end(name, 89, 7, timeout, timeout, counts_cut);
  tak_model_hit(7, hit_word(5, 0), 70, 0);
  send_layer(7, 89, &straight[7], NULL, 1, 0);
  send_simple(90, straight, 0xFF);
  expect_end(name, 90, 7, behind, timeout | behind, counts_behind);
  expect_idle(name);
}

/* Per-road hit limits: 24 matching hits keep the first 81 combinations */
static void test_road_limits(void)
{
  const char *name = "road limits";
  static const int counts24[8] = {0, 24, 0, 1, 1, 0, 81, 81};
  static const int counts10[8] = {0, 17, 0, 1, 1, 0, 8, 8};
  int coords[10], l, i, total = 0;
  track_fields t;

  setup();
  load_pattern(5, straight);
  load_sector(5, 3);
  commit(0x00001008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);

  /* three equal hits per layer, newest first gives indices 2, 1, 0 */
  for (l = 0; l < 8; l++) {
    coords[0] = coords[1] = coords[2] = straight[l];
    send_layer(l, 1, coords, NULL, 3, 0);
  }
  memset(&t, 0, sizeof t);
  t.road = 5; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF;
  t.tag = 1; t.road_hits = 1;
  for (l = 0; l < 8; l++)
    t.hidx[l] = 2;
  expect_track(name, &t);
  t.hidx[7] = 1;
  expect_track(name, &t);
  t.hidx[7] = 0;
  expect_track(name, &t);
  t.hidx[6] = 1;
  t.hidx[7] = 2;
  expect_track(name, &t);
  while (tak_model_track_avail() > 2) {
    skip_track();
    total++;
  }
  check(name, total == 76, "81 combinations");
  for (l = 4; l < 8; l++)
    t.hidx[l] = 0;
  expect_track(name, &t);
  expect_end(name, 1, 1, 1u << 9, 1u << 9, counts24);

  /* ten matching hits on layer 0 keep the newest eight */
  for (i = 0; i < 10; i++)
    coords[i] = straight[0];
  send_layer(0, 2, coords, NULL, 10, 0);
  send_simple(2, straight, 0xFE);
  memset(&t, 0, sizeof t);
  t.road = 5; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF;
  t.tag = 2; t.road_hits = 1;
  for (i = 9; i >= 2; i--) {
    t.hidx[0] = i;
    expect_track(name, &t);
  }
  expect_end(name, 2, 1, 1u << 9, 1u << 9, counts10);
  expect_idle(name);
}

/* Don't-care width per layer, with 3 acting as 2 */
static void test_dont_care(void)
{
  const char *name = "don't care";
  int words[8], l;
  static const int fired[8] = {0, 8, 0, 1, 1, 0, 1, 1};
  static const int none[8] = {0, 8, 0, 0, 0, 0, 0, 0};

  setup();
  for (l = 0; l < 8; l++)
    words[l] = straight[l];
  words[0] = (3 << 16) | 8;
  load_pattern(50, words);
  load_sector(50, 3);
  commit(0x00101008, 0x01000002, 0, 0);
  tak_model_reg_write(0x008, 1);
  send_simple(70, straight, 0xFF);
  commit(0x00101008, 0x01000001, 0, 0);
  send_simple(71, straight, 0xFF);
  commit(0x00101008, 0x01000003, 0, 0);
  send_simple(72, straight, 0xFF);

  skip_track();
  expect_end(name, 70, 1, 0, 0, fired);
  expect_end(name, 71, 2, 0, 0, none);
  skip_track();
  expect_end(name, 72, 3, 0, 0, fired);
  expect_idle(name);
}

/* A bad-parity input end-event word ends the layer, uncounted, upstream flags ignored */
static void test_end_parity(void)
{
  const char *name = "end-word parity";
  static const int counts[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  tak_model_hit(0, end_word(0x01) ^ 0x80000000u, 3, 1);
  for (l = 1; l < 8; l++)
    send_layer(l, 3, &straight[l], NULL, 1, 0);
  expect_end(name, 3, 1, 1u << 0, 1u << 0, counts);
  expect_idle(name);
}

/* Six-layer event drops layers 6 and 7 of its own tag and leaves the next event queued */
static void test_six_layers(void)
{
  const char *name = "six layers";
  static const int counts60[8] = {0, 6, 0, 0, 0, 0, 0, 0};
  static const int counts61[8] = {0, 8, 0, 0, 0, 0, 0, 0};

  setup();
  commit(0x00100006, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  send_simple(60, straight, 0xC0);
  commit(0x00101008, 0x01000000, 1, 61);
  send_simple(61, straight, 0xC0);
  send_simple(60, straight, 0x3F);
  check(name, tak_model_track_avail() == 1, "event 60 ends without layers 6 and 7");
  send_simple(61, straight, 0x3F);
  expect_end(name, 60, 1, 0, 0, counts60);
  expect_end(name, 61, 2, 0, 0, counts61);
  expect_idle(name);
}

/* Required layers, and road order across banks with holes */
static void test_required_and_order(void)
{
  const char *name = "required and order";
  static const int fired0[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int fired1[8] = {0, 7, 0, 1, 1, 1, 0, 0};
  static const int fired3[8] = {0, 8, 0, 3, 1, 0, 1, 1};
  static const int holes[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int no_layer7[8] = {10, 11, 12, 13, 14, 15, 16, -1};
  track_fields t;

  setup();
  load_pattern(5, straight);
  commit(0x00109807, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  send_simple(1, no_layer7, 0xFF);
  commit(0x00109017, 0x01000000, 0, 0);
  send_simple(2, no_layer7, 0xFF);
  expect_mon(name, 0x80000001, 1);
  expect_mon(name, 0x20004005, 0);
  expect_mon(name, 0xA0000102, 1);
  expect_end(name, 1, 1, 0, 0, fired0);
  expect_end(name, 2, 2, 0, 0, fired1);
  expect_idle(name);

  /* one bank of 16 patterns: 20 and 600 are holes */
  setup_build(1, 16);
  load_pattern(20, straight);
  load_pattern(600, straight);
  commit(0x00109008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  send_simple(1, straight, 0xFF);
  expect_mon(name, 0x80000001, 1);
  expect_end(name, 1, 1, 0, 1u << 16, holes);
  tak_model_reg_write(0x010, 0xFFFFFFFFu);
  expect_idle(name);

  /* eight banks: roads leave in ascending address */
  setup_build(8, 512);
  load_pattern(4095, straight);
  load_pattern(3, straight);
  load_pattern(600, straight);
  load_sector(3, 3);
  commit(0x00109008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  send_simple(9, straight, 0xFF);
  expect_mon(name, 0x00012003, 0);
  expect_mon(name, 0x20013258, 0);
  expect_mon(name, 0x20013FFF, 0);
  expect_mon(name, 0xA0000309, 1);
  memset(&t, 0, sizeof t);
  t.road = 3; t.sector = 3; t.p[0] = 108; t.p[1] = 10; t.chi2 = 289; t.bitmap = 0xFF; t.tag = 9;
  expect_track(name, &t);
  expect_end(name, 9, 1, 0, 0, fired3);
  expect_idle(name);
}

/* Commits resolved from the block's generations: an untagged commit taken one event late, two
   commits written while an event waits, and a generation that no commit allows */
static void test_commit_resolution(void)
{
  const char *name = "commit resolution";
  static const int six[8] = {0, 6, 0, 0, 0, 0, 0, 0};
  static const int eight[8] = {0, 8, 0, 0, 0, 0, 0, 0};

  setup();
  tak_model_resolve_external(1);
  tak_model_reg_write(0x008, 1);
  send_simple(20, straight, 0xFF);
  check(name, tak_model_blocked() == -1, "no commit pending, event 20 does not wait");
  expect_end(name, 20, 0, 0, 0, eight);

  commit(0x00100006, 0x01000000, 0, 0);
  send_simple(21, straight, 0xFF);
  check(name, tak_model_blocked() == 21 && !tak_model_track_avail(), "event 21 waits");
  check(name, tak_model_resolve(0) == 0, "event 21 keeps generation 0");
  expect_end(name, 21, 0, 0, 0, eight);
  send_simple(22, straight, 0xFF);
  check(name, tak_model_blocked() == 22, "event 22 waits");
  check(name, tak_model_resolve(1) == 1, "event 22 takes generation 1");
  expect_end(name, 22, 1, 0, 0, six);
  check(name, (tak_model_reg_read(0x028) & 0xFF000600u) == 0x16000400u,
        "COMMIT shows the commit taken by tag 22");

  commit(0x00101008, 0x01000000, 0, 0);
  commit(0x00101008, 0x01000000, 1, 24);
  send_simple(23, straight, 0xFF);
  check(name, tak_model_blocked() == 23, "event 23 waits with two commits written");
  check(name, tak_model_resolve(3) == -1, "a by-tag commit for tag 24 is refused for event 23");
  expect_end(name, 23, 1, 0, 0, six);
  send_simple(24, straight, 0xFF);
  check(name, tak_model_resolve(2) == 1, "event 24 takes the untagged commit");
  expect_end(name, 24, 2, 0, 0, eight);
  send_simple(25, straight, 0xFF);
  check(name, tak_model_blocked() == -1, "the commit for tag 24 has passed");
  expect_end(name, 25, 2, 0, 0, eight);
  check(name, (tak_model_reg_read(0x00C) & 0xFFFF02u) == 0x030202u, "commit for tag 24 still pending");
  while (tak_model_mon_avail()) {
    uint32_t word;
    int last;
    tak_model_mon_pop(&word, &last);
  }
  expect_idle(name);
  tak_model_resolve_external(0);
}

/* Run cleared while layer 7 is late with event 5 and set again once its tlast is in. The block may
   still hold that tlast and keep E = 6, or have closed event 5 and forget E. A kept E starts an
   empty event 6 that takes the join drop of layer 7, a forgotten E takes the drop into event 7. */
enum { RESUME_WINDOW, RESUME_EARLY, RESUME_BOUNDARY };

static void resume_stimulus(int variant)
{
  int l;

  setup();
  commit(0x00109008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 4, NULL, NULL, 0, 0);
  for (l = 0; l < 7; l++)
    send_layer(l, 5, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  for (l = 0; l < 7; l++)
    send_layer(l, 6, NULL, NULL, 0, 0);
  tak_model_fork_at_run(1);
  if (variant == RESUME_EARLY)
    tak_model_reg_write(0x008, 1);
  tak_model_hit(7, end_word(0), 5, 1);
  if (variant == RESUME_BOUNDARY) {
    tak_model_reg_write(0x008, 1);
    send_layer(7, 6, NULL, NULL, 0, 0);
  } else {
    tak_model_hit(7, hit_word(10, 0), 6, 0);
    if (variant == RESUME_WINDOW)
      tak_model_reg_write(0x008, 1);
    tak_model_hit(7, end_word(0), 6, 1);
  }
  for (l = 0; l < 8; l++)
    send_layer(l, 7, NULL, NULL, 0, 0);
  tak_model_fork_at_run(0);
}

static int offer_end(int tag, uint32_t flags, uint32_t sticky, int dropped, int hits)
{
  uint32_t word[8], expected[8];
  int counts[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int last;
  counts[0] = dropped;
  counts[1] = hits;
  make_end(tag, 1, flags, sticky, counts, word);
  return tak_model_track_check(word, 1, 0, expected, &last);
}

static int offer_mon_end(int tag, int error)
{
  uint32_t expected;
  int last;
  return tak_model_mon_check(mon_parity((2u << 30) | (uint32_t)tag | ((uint32_t)error << 22)), 1, &expected,
                             &last);
}

static int offer_reg(uint32_t addr, uint32_t value)
{
  uint32_t expected;
  return tak_model_reg_check(addr, value, 0xFFFFFFFFu, &expected);
}

static void test_resume_outcomes(void)
{
  const char *name = "resume outcomes";
  const uint32_t ahead = 1u << 1, join = 1u << 7;
  int events;

  /* kept, then forgotten, each whole */
  resume_stimulus(RESUME_WINDOW);
  check(name, tak_model_instances() == 2, "run set after the stop tag's tlast forks");
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 2, "event 5 is common to both outcomes");
  check(name, offer_mon_end(4, 0) == 2 && offer_mon_end(5, 0) == 2, "monitor ends of 4 and 5 common");
  check(name, offer_end(6, ahead | join, ahead | join, 1, 0) == 1, "kept E gives the empty event 6");
  check(name, tak_model_instances() == 1 && tak_model_kept_tags() == 1, "event 6 selects the kept outcome");
  check(name, offer_end(7, 0, ahead | join, 0, 0) == 1, "event 7 without drops");
  check(name, offer_mon_end(6, 1) == 1 && offer_mon_end(7, 0) == 1, "kept monitor ends");
  check(name, offer_reg(0x100, 4) == 1, "EVENTS counts the empty event");
  expect_idle(name);

  resume_stimulus(RESUME_WINDOW);
  check(name, offer_mon_end(4, 0) == 2 && offer_mon_end(5, 0) == 2, "monitor ends of 4 and 5 common");
  check(name, offer_mon_end(7, 1) == 1 && tak_model_kept_tags() == 0, "forgotten E selected on m_mon");
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 1, "event 5");
  check(name, offer_end(7, join, join, 1, 0) == 1, "event 7 takes the join drop");
  check(name, offer_reg(0x100, 3) == 1, "EVENTS without the empty event");
  expect_idle(name);

  /* mixed and third outcomes are refused */
  resume_stimulus(RESUME_WINDOW);
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 2, "event 5 again");
  check(name, offer_end(6, ahead | join, ahead | join, 1, 0) == 1, "kept outcome selected");
  check(name, offer_end(7, join, ahead | join, 1, 0) == 0, "forgotten event 7 after kept event 6 refused");

  resume_stimulus(RESUME_WINDOW);
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 2, "event 5 again");
  check(name, offer_end(7, join, join, 1, 0) == 1, "forgotten outcome selected on m_track");
  check(name, offer_mon_end(4, 0) == 1 && offer_mon_end(5, 0) == 1, "monitor ends of 4 and 5");
  check(name, offer_mon_end(6, 1) == 0, "kept monitor end after forgotten m_track refused");

  resume_stimulus(RESUME_WINDOW);
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 2, "event 5 again");
  check(name, offer_end(7, join, join, 1, 0) == 1, "forgotten outcome selected");
  events = (int)tak_model_reg_read(0x100);
  check(name, offer_reg(0x100, 4) == 0 && events == 3, "kept EVENTS after forgotten m_track refused");

  resume_stimulus(RESUME_WINDOW);
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 2, "event 5 again");
  check(name, offer_end(7, 0, 0, 0, 0) == 0 && tak_model_instances() == 2,
        "event 7 without the drop matches neither outcome");

  /* no choice before the tlast, and outcomes that meet merge */
  resume_stimulus(RESUME_EARLY);
  check(name, tak_model_instances() == 1, "run set before the stop tag's tlast keeps E alone");
  expect_end(name, 4, 1, 0, 0, (const int[8]){0});
  check(name, offer_end(5, 0, 0, 0, 0) == 1, "event 5");
  check(name, offer_end(6, ahead, ahead, 0, 1) == 1, "layer 7 stays in push mode and event 6 runs");

  resume_stimulus(RESUME_BOUNDARY);
  check(name, tak_model_instances() == 1 && tak_model_merges() == 1,
        "E taken from tag 6 equals the kept E, so the outcomes merge");
  check(name, tak_model_forks_refused() == 0, "no fork refused");
  tak_model_init(1, 512);
}

/* The stop tag is the newest tag pushed since the reset, the flush or the forget, not the newest of
   each layer's last word. In event 97 layer 0 pushes a hit corrupted to 98 and its tlast, and run is
   cleared while the other layers still owe their tlasts of 97, so S = 98 and event 98 is pushed
   whole. The corrupted hit is ahead in event 97 and current in event 98, where layer 0's tlast of
   97 is behind. */
static void test_stop_newest_corrupted(void)
{
  const char *name = "stop, newest corrupted tag";
  static const int one[1] = {10};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_stop[8] = {1, 9, 0, 0, 0, 0, 0, 0};
  const uint32_t ahead = 1u << 1, behind = 1u << 3;
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 96, one, NULL, 1, 0);
  tak_model_hit(0, hit_word(10, 0), 97, 0);
  tak_model_hit(0, hit_word(11, 0), 98, 0);
  tak_model_hit(0, end_word(0), 97, 1);
  for (l = 1; l < 8; l++)
    tak_model_hit(l, hit_word(10, 0), 97, 0);
  tak_model_reg_write(0x008, 0);
  for (l = 1; l < 8; l++)
    tak_model_hit(l, end_word(0), 97, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 98, one, NULL, 1, 0);

  expect_end(name, 96, 1, 0, 0, counts_full);
  expect_end(name, 97, 1, ahead, ahead, counts_full);
  expect_end(name, 98, 1, behind, ahead | behind, counts_stop);
  expect_idle(name);
  expect_reg(name, 0x124, 0);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));

  /* the next words are later than S */
  for (l = 0; l < 8; l++)
    send_layer(l, 99, one, NULL, 1, 0);
  expect_idle(name);
  expect_reg(name, 0x124, 16);
}

/* A pushed hit corrupted to a far later tag (166 in event 157, a bad tag) makes it S, so every layer
   stays in push mode after its tlast of 157 and E = 158 is kept. Event 158 is pushed with run clear,
   and only the flush forgets E. */
static void test_stop_newest_far(void)
{
  const char *name = "stop, newest far tag";
  static const int one[1] = {10};
  static const int counts_bad[8] = {1, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  const uint32_t bad = 1u << 2;
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  tak_model_hit(0, hit_word(11, 0), 157, 0);
  tak_model_hit(0, hit_word(12, 0), 166, 0);
  tak_model_hit(0, end_word(0), 157, 1);
  for (l = 1; l < 8; l++)
    send_layer(l, 157, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 0);
  expect_end(name, 157, 1, bad, bad, counts_bad);
  expect_idle(name);
  expect_reg(name, 0x00C, (158u << 24) | (1u << 16) | (1u << 8));

  for (l = 0; l < 8; l++)
    send_layer(l, 158, one, NULL, 1, 0);
  expect_end(name, 158, 1, 0, bad, counts_full);
  expect_idle(name);
  expect_reg(name, 0x124, 0);

  /* a run pulse finds the layers in push mode, so E stays */
  tak_model_reg_write(0x008, 1);
  tak_model_reg_write(0x008, 0);
  expect_reg(name, 0x00C, (159u << 24) | (1u << 16) | (1u << 8));

  tak_model_flush();
  for (l = 0; l < 8; l++)
    send_layer(l, 159, one, NULL, 1, 0);
  expect_idle(name);
  expect_reg(name, 0x124, 16);
  expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
}

/* Events 60 to 63 end a run, and run is set again at once. The block that still held the stop's
   words keeps E = 64 and the newest tag 63, and a restart at 61 does not move it. Run cleared after
   event 61 then stops at S = 63, so the layers push 62 and 63 behind E, and event 64 drops all
   three events and is finished at the stop by the dropped tlasts of 64. The block that forgot E
   takes 61 as E and S. */
static void newest_restart_stimulus(void)
{
  static const int one[1] = {10};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  int l, tag;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (tag = 60; tag <= 63; tag++)
    for (l = 0; l < 8; l++)
      send_layer(l, tag, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 0);
  for (tag = 60; tag <= 63; tag++)
    expect_end("stop, restart behind a kept tag", tag, 1, 0, 0, counts_full);

  tak_model_fork_at_run(1);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 61, one, NULL, 1, 0);
  tak_model_reg_write(0x008, 0);
  for (tag = 62; tag <= 64; tag++)
    for (l = 0; l < 8; l++)
      send_layer(l, tag, one, NULL, 1, 0);
  tak_model_fork_at_run(0);
}

static void test_stop_newest_restart(void)
{
  const char *name = "stop, restart behind a kept tag";
  const uint32_t behind = 1u << 3, join = 1u << 7;

  newest_restart_stimulus();
  check(name, tak_model_instances() >= 2, "run set after a drained stop forks");
  check(name, offer_end(64, join | behind, join | behind, 48, 0) == 1,
        "kept E drops 61 to 63 in event 64");
  check(name, tak_model_instances() == 1 && tak_model_kept_tags() == 1, "event 64 selects the kept outcome");
  check(name, offer_reg(0x124, 16) == 1, "only the words of 64 are idle drops");
  expect_idle(name);

  newest_restart_stimulus();
  check(name, offer_end(61, 0, 0, 0, 8) == 1 && tak_model_kept_tags() == 0, "forgotten E runs event 61");
  check(name, offer_reg(0x124, 48) == 1, "62 to 64 are idle drops");
  expect_idle(name);
  tak_model_init(1, 512);
}

/* Pushes of one cycle are each measured from the newest tag before that cycle. Layer 4's first word
   of event 47 is corrupted to 174, 128 after the newest tag 46 but 127 after the tag 47 pushed by
   the other layers in the same cycle, so it is not taken and the stop after event 48 drains. One
   cycle later it is 127 after the newest tag 47 and becomes S, so the layers stay in push mode. */
static void test_stop_newest_cycle(void)
{
  const char *name = "stop, newest tag by cycle";
  static const int counts_bad[8] = {1, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  const uint32_t bad = 1u << 2;
  int64_t cycle = 100;
  int l, tag, late;

  for (late = 0; late < 2; late++) {
    setup();
    commit(0x00101008, 0x01000000, 0, 0);
    tak_model_reg_write(0x008, 1);
    for (tag = 46; tag <= 48; tag++) {
      tak_model_cycle(cycle++);
      for (l = 0; l < 8; l++)
        tak_model_hit(l, hit_word(10, 0), l == 4 && tag == 47 && !late ? 174 : tag, 0);
      tak_model_cycle(cycle++);
      for (l = 0; l < 8; l++)
        if (l == 4 && tag == 47 && late)
          tak_model_hit(l, hit_word(11, 0), 174, 0);
        else
          tak_model_hit(l, end_word(0), tag, 1);
      if (tag == 47 && late) {
        tak_model_cycle(cycle++);
        tak_model_hit(4, end_word(0), 47, 1);
      }
    }
    tak_model_cycle(cycle++);
    tak_model_reg_write(0x008, 0);
    expect_end(name, 46, 1, 0, 0, counts_full);
    expect_end(name, 47, 1, bad, bad, late ? counts_bad : (const int[8]){1, 7, 0, 0, 0, 0, 0, 0});
    expect_end(name, 48, 1, 0, bad, counts_full);
    expect_idle(name);

    tak_model_cycle(cycle++);
    for (l = 0; l < 8; l++)
      tak_model_hit(l, end_word(0), 49, 1);
    if (late) {
      expect_end(name, 49, 1, 0, bad, (const int[8]){0});
      expect_reg(name, 0x124, 0);
      expect_reg(name, 0x00C, (50u << 24) | (1u << 16) | (1u << 8));
    } else {
      expect_reg(name, 0x124, 8);
      expect_reg(name, 0x00C, (1u << 16) | (1u << 8));
    }
    expect_idle(name);
  }

  /* In the first cycle after the reset the pushes are measured from the lowest pushing layer's tag,
     so layer 2's word corrupted to 59 is 110 after 205 and becomes S. Event 207 is then at or
     before S and is pushed with run clear. */
  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (tag = 205; tag <= 206; tag++) {
    tak_model_cycle(cycle++);
    for (l = 0; l < 8; l++)
      tak_model_hit(l, hit_word(10, 0), l == 2 && tag == 205 ? 59 : tag, 0);
    tak_model_cycle(cycle++);
    for (l = 0; l < 8; l++)
      tak_model_hit(l, end_word(0), tag, 1);
  }
  tak_model_cycle(cycle++);
  tak_model_reg_write(0x008, 0);
  tak_model_cycle(cycle++);
  for (l = 0; l < 8; l++)
    tak_model_hit(l, end_word(0), 207, 1);
  expect_end(name, 205, 1, bad, bad, (const int[8]){1, 7, 0, 0, 0, 0, 0, 0});
  expect_end(name, 206, 1, 0, bad, counts_full);
  expect_end(name, 207, 1, 0, bad, (const int[8]){0});
  expect_idle(name);
  expect_reg(name, 0x124, 0);
  expect_reg(name, 0x00C, (208u << 24) | (1u << 16) | (1u << 8));
  tak_model_cycle(0);
}

/* S taken from a corrupted first word. Layer 5 starts event 181 with a hit tagged 185 and ends it
   with its tlast of 181, which ends an event whose first word had tag S, so it is the tlast of S.
   Run cleared in the cycle in which the layers take their tlasts of 182 sends layer 5 out of push
   mode, and its tlast of 182 is an idle drop. The other layers push 182 and stay in push mode. The
   185 hit is ahead in events 181 and 182. */
static void test_stop_newest_first_word(void)
{
  const char *name = "stop, newest tag on a first word";
  static const int one[1] = {10};
  static const int counts_full[8] = {0, 8, 0, 0, 0, 0, 0, 0};
  static const int counts_ahead[8] = {0, 7, 0, 0, 0, 0, 0, 0};
  static const int counts_empty[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  const uint32_t ahead = 1u << 1;
  int l;

  setup();
  commit(0x00101008, 0x01000000, 0, 0);
  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 180, one, NULL, 1, 0);
  for (l = 0; l < 8; l++)
    if (l == 5) {
      tak_model_hit(l, hit_word(10, 0), 185, 0);
      tak_model_hit(l, end_word(0), 181, 1);
    } else {
      send_layer(l, 181, one, NULL, 1, 0);
    }
  tak_model_reg_write(0x008, 0);
  for (l = 0; l < 8; l++)
    tak_model_hit(l, end_word(0), 182, 1);

  expect_end(name, 180, 1, 0, 0, counts_full);
  expect_end(name, 181, 1, ahead, ahead, counts_ahead);
  expect_end(name, 182, 1, ahead, ahead, counts_empty);
  expect_idle(name);
  expect_reg(name, 0x124, 1);
  expect_reg(name, 0x00C, (183u << 24) | (1u << 16) | (1u << 8));
}

/* Run set again within a few cycles of the clear that finished a dropped layer may find the block
   without that finish, so the model forks at the finish. The copy goes when the window passes with
   run clear, and stays for a run set in the window, when the layer's next word gives TAG_AHEAD. */
static void test_stop_dropped_outcomes(void)
{
  const char *name = "stop, dropped layer outcomes";
  const uint32_t join = 1u << 7, ahead = 1u << 1;
  const int64_t clear = 1000;
  uint32_t status = (1u << 16) | (1u << 8);
  int l, tag = 90, kept;

  /* run set in the window, the block follows either outcome */
  for (kept = 0; kept < 2; kept++) {
    tak_model_fork_at_run(1);
    tak_model_cycle(clear - 10);
    dropped_stimulus(DROPPED_IDLE, 3, tag);
    tak_model_cycle(clear);
    tak_model_reg_write(0x008, 0);
    check(name, tak_model_instances() == 2, "the finish forks");
    tak_model_cycle(clear + 15);
    tak_model_reg_write(0x008, 1);
    check(name, tak_model_instances() == 3, "the held copy stays at the run set, the other forks for E");
    for (l = 0; l < 8; l++)
      send_layer(l, tag + 1, (const int[1]){10}, NULL, 1, 0);
    tak_model_fork_at_run(0);
    if (kept) {
      check(name, offer_end(tag, join | ahead, join | ahead, 2, 7) == 1, "held layer is ahead");
      check(name, offer_end(tag + 1, 0, join | ahead, 0, 8) == 1, "and the next event is whole");
    } else {
      check(name, offer_end(tag, join, join, 2, 7) >= 1 && tak_model_instances() == 1,
            "layer finished at the clear");
      check(name, offer_end(tag + 1, 0, join, 0, 8) == 1, "and the next event is whole");
    }
    expect_idle(name);
  }

  /* the window passes with run clear, and the copy goes */
  tak_model_fork_at_run(1);
  tak_model_cycle(clear - 10);
  dropped_stimulus(DROPPED_IDLE, 3, tag);
  tak_model_cycle(clear);
  tak_model_reg_write(0x008, 0);
  tak_model_cycle(clear + 16);
  check(name, tak_model_instances() == 1, "the held copy goes after 16 cycles");
  tak_model_reg_write(0x008, 1);
  tak_model_fork_at_run(0);
  check(name, offer_end(tag, join | ahead, join | ahead, 2, 7) == 0, "TAG_AHEAD after the window refused");

  /* a block that shows the event still open keeps the copy, which finishes when the window passes */
  tak_model_fork_at_run(1);
  tak_model_cycle(clear - 10);
  dropped_stimulus(DROPPED_IDLE, 3, tag);
  tak_model_cycle(clear);
  tak_model_reg_write(0x008, 0);
  check(name, offer_reg(0x00C, status | ((uint32_t)tag << 24)) == 1, "STATUS with E open selects the copy");
  check(name, !tak_model_track_avail(), "the copy holds the layer");
  tak_model_cycle(clear + 16);
  tak_model_fork_at_run(0);
  check(name, tak_model_instances() == 1, "no second copy at the finish");
  check(name, offer_end(tag, join, join, 2, 7) == 1, "the copy finishes the layer after the window");
  check(name, offer_reg(0x00C, status) == 1, "and E is forgotten");
  expect_idle(name);
  tak_model_cycle(0);
  tak_model_init(1, 512);
}

/* Self-test registers and records live in every outcome. A run before the fork is read after it,
   a second run goes on in both, and a flush that makes the outcomes equal merges them. */
static void test_selftest_outcomes(void)
{
  const char *name = "self-test in two outcomes";
  static const int words[8] = {20, 21, 22, 23, 24, 25, 26, 27};
  const uint32_t err = 1u << 19, missing = 0x81000028u;
  const uint32_t start40 = (1u << 31) | (2u << 16) | 40u, start40_one = (1u << 31) | (1u << 16) | 40u;
  uint32_t upset[8];
  int l;

  setup();
  commit(0x00109008, 0x01000000, 0, 0);
  load_pattern(40, words);
  for (l = 0; l < 8; l++)
    upset[l] = (uint32_t)words[l] + (l == 3);
  tak_model_set_pattern(40, upset, 1);
  tak_model_reg_write(0x0E0, start40);
  check(name, tak_model_selftest_total() == 1, "one record before the fork");
  check(name, tak_model_selftest_end((1u << 17) | 42u, 1) == 1, "first run ends");

  tak_model_reg_write(0x008, 1);
  for (l = 0; l < 8; l++)
    send_layer(l, 4, NULL, NULL, 0, 0);
  tak_model_reg_write(0x008, 0);
  tak_model_fork_at_run(1);
  tak_model_reg_write(0x008, 1);
  tak_model_fork_at_run(0);
  tak_model_reg_write(0x008, 0);
  check(name, tak_model_instances() == 2, "run set after a drained stop forks");
  check(name, offer_end(4, 0, err, 0, 0) == 2, "SELFTEST_ERR in the end-event word of both");
  check(name, tak_model_selftest_record(missing) == 1 && tak_model_selftest_record(0) == 1,
        "record of the first run read in both");
  check(name, tak_model_instances() == 2, "both outcomes kept by the record reads");
  check(name, tak_model_selftest_record(missing) == 0, "a second read of the record refused");

  tak_model_reg_write(0x010, err);
  tak_model_reg_write(0x0E0, start40_one);
  check(name, offer_reg(0x0E4, (1u << 16) | 40u) == 2, "second run busy in both");
  check(name, tak_model_selftest_end((1u << 17) | 41u, 1) == 1 && tak_model_instances() == 2,
        "second run ends in both");
  check(name, offer_reg(0x010, err) == 2, "STICKY of both");
  tak_model_flush();
  check(name, tak_model_instances() == 1, "equal after the flush, so merged");
  expect_reg(name, 0x0E4, (1u << 17) | 41u);
  expect_reg(name, 0x0E8, 1);
  check(name, tak_model_selftest_record(missing) == 1 && tak_model_selftest_record(0) == 1,
        "record of the second run");
  expect_idle(name);
  tak_model_init(1, 512);
}

int main(void)
{
  test_road_fires();
  test_road_warrior();
  test_dedup();
  test_combination_order();
  test_majority();
  test_ingress_flags();
  test_ssmap();
  test_loads();
  test_flush();
  test_run_stop();
  test_run_stop_unjoined();
  test_run_stop_stale();
  test_stop_later_word();
  test_stop_corrupted_tlast();
  test_stop_passed();
  test_stop_dropped_layer();
  test_stop_dropped_timeout();
  test_stop_nothing_pushed();
  test_stop_dropped_forgotten();
  test_stop_stale_end_tag();
  test_stop_dropped_wrap();
  test_stop_aged_end_tag();
  test_timeout();
  test_timeout_cut();
  test_six_leftovers();
  test_stop_forgets_cuts();
  test_cut_orders();
  test_road_limits();
  test_dont_care();
  test_end_parity();
  test_six_layers();
  test_required_and_order();
  test_commit_resolution();
  test_resume_outcomes();
  test_stop_dropped_outcomes();
  test_stop_newest_corrupted();
  test_stop_newest_far();
  test_stop_newest_restart();
  test_stop_newest_cycle();
  test_stop_newest_first_word();
  test_selftest_outcomes();
  printf("whole-block events: %d checks passed, %d failed\n", passes, failures);
  return failures != 0;
}
