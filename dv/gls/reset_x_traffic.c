/* Traffic of tb_reset_x and the words the reference model expects from it */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tak_model.h"

#define LAYERS 8
#define BURSTS 5
#define MAX_WORDS 128
#define MAX_TRACK 1024
#define MAX_MON 512
#define MAX_LOAD 256
#define MAX_CHECK 16

/* Marks file layout, shared with tb_reset_x */
#define MARK_MAGIC 0
#define MARK_HITS 8
#define MARK_TRACK 48
#define MARK_MON 56
#define MARK_LOAD 64
#define MARK_CHECK 72
#define MARK_SNAPSHOT 96
#define SNAPSHOT_WORDS 34
#define SNAPSHOTS 3
#define MARKS (MARK_SNAPSHOT + SNAPSHOTS * SNAPSHOT_WORDS)
#define MAGIC 0x54414B58u

/* Registers */
#define CTRL 0x008
#define STICKY 0x010
#define IRQ_MASK 0x014
#define MODE0 0x020
#define COMMIT 0x028
#define ACT_MODE0 0x038
#define COUNTER0 0x100
#define COUNTERS 31

/* Mode words of the bursts after the first */
#define MODE0_SHARE 0x0710F007u
#define MODE0_WIDE 0x0010F007u
#define UPSTREAM 0x40u
#define STICKY_ALL 0x01FF1FFFu

/* Tables */
#define SUPERSTRIP_BASE 0x100
#define ROAD_PLAIN 3
#define ROAD_WORKED 9
#define ROAD_LOADED 12
#define FAR_COORDINATE 77
#define MATCH_COORDINATE 5
#define OTHER_COORDINATE 40
#define BAD_MODULE 7
#define CHECK_MASK 0x0Fu

/* Coordinates of the worked fit of the specification, layer 5 missing */
static const int worked[LAYERS] = {100, 203, 298, 401, 502, 595, 695, 803};

static uint64_t hit_words[LAYERS][MAX_WORDS];
static int hit_count[LAYERS];
static uint32_t track_words[MAX_TRACK][9];
static int track_count;
static uint32_t mon_words[MAX_MON][2];
static int mon_count;
static uint64_t load_words[MAX_LOAD][2];
static int load_count;
static uint32_t marks[MARKS];

static void fail(const char *text)
{
  fprintf(stderr, "reset_x_traffic: %s\n", text);
  exit(1);
}

static uint32_t parity(uint32_t word)
{
  word ^= word >> 16;
  word ^= word >> 8;
  word ^= word >> 4;
  word ^= word >> 2;
  word ^= word >> 1;
  return word & 1u;
}

/* Hits and end-event words, even parity over the word */
static uint32_t hit_word(int module, int coordinate)
{
  uint32_t word = ((uint32_t)module << 16) | ((uint32_t)coordinate & 0xFFFFu);
  return word | (parity(word) << 31);
}

static uint32_t end_word(uint32_t flags)
{
  return flags | (parity(flags) << 31);
}

static void send(int layer, uint32_t data, int tag, int last)
{
  if (hit_count[layer] == MAX_WORDS)
    fail("too many hit words");
  hit_words[layer][hit_count[layer]++] = ((uint64_t)last << 40) | ((uint64_t)tag << 32) | data;
  tak_model_hit(layer, data, tag, last);
}

static void hit(int layer, int tag, int coordinate)
{
  send(layer, hit_word(0, coordinate), tag, 0);
}

static void close_event(int tag)
{
  int layer;
  for (layer = 0; layer < LAYERS; layer++)
    send(layer, end_word(0), tag, 1);
}

/* Loads */
static void beat(uint64_t data, int last)
{
  if (load_count == MAX_LOAD)
    fail("too many load beats");
  load_words[load_count][0] = data;
  load_words[load_count][1] = (uint64_t)last;
  load_count++;
  tak_model_load_beat(data, last);
}

static void header(int target, int address, int count)
{
  beat((uint64_t)target | ((uint64_t)address << 16) | ((uint64_t)count << 32), count == 0);
}

static void put_bits(uint64_t *words, int lsb, int width, int64_t value)
{
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    uint64_t mask = 1ull << (bit % 64);
    if ((value >> i) & 1)
      words[bit / 64] |= mask;
    else
      words[bit / 64] &= ~mask;
  }
}

static void pattern(int address, const int superstrip[LAYERS])
{
  uint64_t words[3] = {0, 0, 0};
  int layer;
  for (layer = 0; layer < LAYERS; layer++)
    put_bits(words, 18 * layer, 18, superstrip[layer]);
  header(0, address, 1);
  beat(words[0], 0);
  beat(words[1], 0);
  beat(words[2], 1);
}

/* Constant set of the worked fit, with offset + r on row r */
static void constants(uint64_t words[24], int offset)
{
  static const int residual[3][LAYERS] = {
      {1, -2, 1, 0, 0, 0, 0, 0}, {0, 0, 0, 1, -2, 1, 0, 0}, {0, 0, 0, 0, 0, 1, -2, 1}};
  int row, layer;

  memset(words, 0, 24 * sizeof words[0]);
  for (row = 0; row < 3; row++) {
    for (layer = 0; layer < LAYERS; layer++)
      put_bits(words, 18 * (8 * row + layer), 18, residual[row][layer]);
    put_bits(words, 1152 + 5 * row, 5, 6);
  }
  for (layer = 0; layer < LAYERS; layer++) {
    put_bits(words, 18 * (8 * 3 + layer), 18, 32);
    put_bits(words, 18 * (8 * 4 + layer), 18, -28 + 8 * layer);
  }
  put_bits(words, 1152 + 5 * 3, 5, 12);
  put_bits(words, 1152 + 5 * 4, 5, 12);
  for (row = 0; row < 8; row++)
    put_bits(words, 1192 + 18 * row, 18, offset ? offset + row : 0);
  put_bits(words, 1336 + 18 * 5, 18, 1 << 17);
  put_bits(words, 1480 + 6 * 5, 6, 14);
}

static void load_tables(void)
{
  int layer, sector, i;
  int superstrip[LAYERS];
  uint64_t words[24];

  /* module 0 of every layer maps x to SUPERSTRIP_BASE + x for x from 0 to 1023 */
  for (layer = 0; layer < LAYERS; layer++) {
    header(1, layer * 256, 1);
    beat(((uint64_t)1 << 53) | ((uint64_t)1 << 52) | ((uint64_t)1024 << 36) |
             ((uint64_t)SUPERSTRIP_BASE << 20),
         1);
  }

  /* sectors of addresses 3 to 12: 0 for the plain road, 1 for the others */
  header(2, ROAD_PLAIN, ROAD_LOADED - ROAD_PLAIN + 1);
  for (i = ROAD_PLAIN; i <= ROAD_LOADED; i++)
    beat(i == ROAD_PLAIN ? 0 : 1, i == ROAD_LOADED);

  header(3, 0, 2);
  for (sector = 0; sector < 2; sector++) {
    constants(words, sector == 0 ? 7 : 0);
    for (i = 0; i < 24; i++)
      beat(words[i], sector == 1 && i == 23);
  }

  for (layer = 0; layer < LAYERS; layer++)
    superstrip[layer] = SUPERSTRIP_BASE + MATCH_COORDINATE;
  pattern(ROAD_PLAIN, superstrip);
  for (layer = 0; layer < LAYERS; layer++)
    superstrip[layer] = SUPERSTRIP_BASE + worked[layer];
  pattern(ROAD_WORKED, superstrip);
}

static void load_late_pattern(void)
{
  int layer;
  int superstrip[LAYERS];
  for (layer = 0; layer < LAYERS; layer++)
    superstrip[layer] = SUPERSTRIP_BASE + (layer < 4 ? MATCH_COORDINATE : FAR_COORDINATE);
  pattern(ROAD_LOADED, superstrip);
}

/* Expected words, taken from the model once the burst is in */
static void collect(int burst)
{
  int layer;
  while (tak_model_track_avail()) {
    int last;
    if (track_count == MAX_TRACK)
      fail("too many m_track words");
    tak_model_track_pop(track_words[track_count], &last);
    track_words[track_count][8] = (uint32_t)last;
    track_count++;
  }
  while (tak_model_mon_avail()) {
    int last;
    if (mon_count == MAX_MON)
      fail("too many m_mon words");
    tak_model_mon_pop(&mon_words[mon_count][0], &last);
    mon_words[mon_count][1] = (uint32_t)last;
    mon_count++;
  }
  for (layer = 0; layer < LAYERS; layer++)
    marks[MARK_HITS + burst * LAYERS + layer] = (uint32_t)hit_count[layer];
  marks[MARK_TRACK + burst] = (uint32_t)track_count;
  marks[MARK_MON + burst] = (uint32_t)mon_count;
}

static void snapshot(int index)
{
  uint32_t *words = &marks[MARK_SNAPSHOT + index * SNAPSHOT_WORDS];
  int k;
  for (k = 0; k < COUNTERS; k++)
    words[k] = tak_model_reg_read(COUNTER0 + 4 * k);
  words[COUNTERS] = tak_model_reg_read(STICKY);
  words[COUNTERS + 1] = tak_model_reg_read(COMMIT);
  words[COUNTERS + 2] = tak_model_reg_read(ACT_MODE0);
}

/* First burst, reset modes: two tracks per event but for the empty one, a parity and a module
   error, upstream flags on layer 2 */
static void first_burst(int tag)
{
  int event, layer;
  for (event = 0; event < 5; event++, tag = (tag + 1) & 0xFF) {
    for (layer = 0; layer < LAYERS && event != 2; layer++) {
      hit(layer, tag, MATCH_COORDINATE);
      if (layer == event)
        hit(layer, tag, MATCH_COORDINATE);
      if (layer == 1)
        hit(layer, tag, OTHER_COORDINATE);
      if (event == 3 && layer == 4)
        send(layer, hit_word(BAD_MODULE, MATCH_COORDINATE), tag, 0);
      if (event == 3 && layer == 5)
        send(layer, hit_word(0, MATCH_COORDINATE) ^ 0x80000000u, tag, 0);
    }
    for (layer = 0; layer < LAYERS; layer++)
      send(layer, end_word(event == 4 && layer == 2 ? 0x01 : 0), tag, 1);
  }
}

/* Worked fit as a majority road, with a stray hit on layer 5 */
static void worked_hits(int tag)
{
  int layer;
  for (layer = 0; layer < LAYERS; layer++)
    hit(layer, tag, layer == 5 ? OTHER_COORDINATE : worked[layer]);
}

/* Second burst after a commit with threshold 7, recovery, bitmap words and a share of 7 */
static void second_burst(int tag)
{
  int layer;

  for (layer = 0; layer < LAYERS; layer++) {
    hit(layer, tag, MATCH_COORDINATE);
    if (layer == 5)
      hit(layer, tag, MATCH_COORDINATE);
  }
  close_event(tag);

  worked_hits((tag + 1) & 0xFF);
  close_event((tag + 1) & 0xFF);

  for (layer = 0; layer < LAYERS; layer++)
    hit(layer, (tag + 2) & 0xFF, MATCH_COORDINATE);
  worked_hits((tag + 2) & 0xFF);
  close_event((tag + 2) & 0xFF);
}

/* Events cut by the flush: eight tracks each, without flags */
static void flushed_burst(int tag)
{
  int event, layer;
  for (event = 0; event < 6; event++, tag = (tag + 1) & 0xFF) {
    for (layer = 0; layer < LAYERS; layer++) {
      hit(layer, tag, MATCH_COORDINATE);
      if (layer < 3)
        hit(layer, tag, MATCH_COORDINATE);
      if (layer == event)
        hit(layer, tag, OTHER_COORDINATE);
    }
    close_event(tag);
  }
}

/* After the flush, at a new tag */
static void restart_burst(int tag)
{
  int layer;
  worked_hits(tag);
  close_event(tag);
  for (layer = 0; layer < LAYERS; layer++) {
    hit(layer, (tag + 1) & 0xFF, MATCH_COORDINATE);
    hit(layer, (tag + 1) & 0xFF, worked[layer]);
  }
  close_event((tag + 1) & 0xFF);
}

/* Last event, on the pattern loaded after the stall and on the plain road */
static void last_burst(int tag)
{
  int layer;
  for (layer = 0; layer < LAYERS; layer++) {
    hit(layer, tag, MATCH_COORDINATE);
    if (layer >= 4)
      hit(layer, tag, FAR_COORDINATE);
  }
  close_event(tag);
}

static FILE *open_file(const char *dir, const char *name)
{
  char path[4096];
  FILE *file;
  snprintf(path, sizeof path, "%s/%s", dir, name);
  file = fopen(path, "w");
  if (!file)
    fail("cannot write the output files");
  return file;
}

static void write_files(const char *dir)
{
  FILE *file;
  int layer, i, w;

  file = open_file(dir, "hits.hex");
  for (layer = 0; layer < LAYERS; layer++) {
    fprintf(file, "@%x\n", layer * MAX_WORDS);
    for (i = 0; i < hit_count[layer]; i++)
      fprintf(file, "%011llx\n", (unsigned long long)hit_words[layer][i]);
  }
  fclose(file);

  file = open_file(dir, "track.hex");
  for (i = 0; i < track_count; i++) {
    fprintf(file, "%x", track_words[i][8]);
    for (w = 7; w >= 0; w--)
      fprintf(file, "%08x", track_words[i][w]);
    fprintf(file, "\n");
  }
  fclose(file);

  file = open_file(dir, "mon.hex");
  for (i = 0; i < mon_count; i++)
    fprintf(file, "%x%08x\n", mon_words[i][1], mon_words[i][0]);
  fclose(file);

  file = open_file(dir, "load.hex");
  for (i = 0; i < load_count; i++)
    fprintf(file, "%x%016llx\n", (unsigned)load_words[i][1],
            (unsigned long long)load_words[i][0]);
  fclose(file);

  file = open_file(dir, "marks.hex");
  for (i = 0; i < MARKS; i++)
    fprintf(file, "%08x\n", marks[i]);
  fclose(file);
}

int main(int argc, char **argv)
{
  uint32_t check_words[LAYERS];
  int addresses[MAX_CHECK];
  int fired, layer, i;

  if (argc != 4) {
    fprintf(stderr, "usage: %s NUM_BANKS BANK_PATTERNS OUTPUT_DIR\n", argv[0]);
    return 2;
  }
  tak_model_init(atoi(argv[1]), atoi(argv[2]));
  marks[MARK_MAGIC] = MAGIC;

  load_tables();
  marks[MARK_LOAD] = (uint32_t)load_count;

  tak_model_reg_write(IRQ_MASK, UPSTREAM);
  tak_model_reg_write(CTRL, 1);
  first_burst(0xFC);
  collect(0);
  tak_model_reg_write(STICKY, UPSTREAM);

  tak_model_reg_write(MODE0, MODE0_SHARE);
  tak_model_reg_write(COMMIT, 0);
  second_burst(0x01);
  collect(1);
  snapshot(0);

  /* The flush comes once every word of the burst is in, so the model sees the whole burst, and
     the block sends a prefix of it. STICKY and the counters are cleared after it, so the cut
     point leaves no trace. */
  tak_model_reg_write(STICKY, STICKY_ALL);
  tak_model_reg_write(MODE0, MODE0_WIDE);
  tak_model_reg_write(COMMIT, 0);
  flushed_burst(0x04);
  collect(2);
  tak_model_reg_write(CTRL, 1);
  tak_model_flush();
  tak_model_reg_write(STICKY, STICKY_ALL);
  tak_model_counter_clear();

  restart_burst(0x40);
  collect(3);
  snapshot(1);

  /* Load offered with run set, taken after run is cleared */
  tak_model_reg_write(CTRL, 0);
  load_late_pattern();
  marks[MARK_LOAD + 1] = (uint32_t)load_count;

  for (layer = 0; layer < LAYERS; layer++)
    check_words[layer] = SUPERSTRIP_BASE + MATCH_COORDINATE;
  fired = tak_check_ref(check_words, CHECK_MASK, addresses, MAX_CHECK);
  if (fired > MAX_CHECK)
    fail("check fires too many patterns");
  marks[MARK_CHECK] = (uint32_t)fired;
  for (i = 0; i < fired; i++)
    marks[MARK_CHECK + 1 + i] = (uint32_t)addresses[i];

  tak_model_reg_write(CTRL, 1);
  last_burst(0x42);
  collect(4);
  snapshot(2);

  write_files(argv[3]);
  printf("reset_x_traffic: %d m_track words, %d m_mon words, %d load beats, %d check addresses\n",
         track_count, mon_count, load_count, fired);
  return 0;
}
