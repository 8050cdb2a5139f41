/* Tacking-AM whole-block reference model, one event at a time */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "tak_model.h"

#define LAYERS 8
#define PATTERNS 4096
#define MODULES 256
#define SECTORS 256
#define HITS_PER_LAYER 256
#define TAG_AHEAD_LIMIT 4
#define RW_WINDOW 63
#define DEDUP_WINDOW 31
#define ROAD_LAYER_HITS 8
#define ROAD_HITS 16

#define F_PARITY 0
#define F_TAG_AHEAD 1
#define F_TAG_BAD 2
#define F_TAG_BEHIND 3
#define F_TIMEOUT 4
#define F_HIT_CAP 5
#define F_UPSTREAM 6
#define F_JOIN_DROP 7
#define F_SS_RANGE 8
#define F_ROAD_HITS 9
#define F_COMB_CAP 10
#define F_FIT_SAT 11
#define F_FLUSHED 12
#define F_LOAD_HOLE 16
#define F_LOAD_FORMAT 17
#define F_SELFTEST_ERR 19
#define EVENT_FLAG_COUNT 13
#define RW_FLAGS 0x1FFu

#define COMMIT_QUEUE 64
#define CUT_QUEUE 64

/* Cycles after a layer is finished at a stop in which a run set may still find it unfinished in
   the block */
#define STOP_WINDOW 16

#define MODE0_RESET 0x00109008u
#define MODE1_RESET 0x01000000u
#define TIMEOUT_RESET 1024u
#define ID_VALUE 0x54414B12u

#define CHAIN_ID 0xFu
#define CHAIN_UP BIT(8)
#define CHAIN_DOWN BIT(9)
#define CHAIN_MASK (CHAIN_ID | CHAIN_UP | CHAIN_DOWN)
#define CHAIN_TIMEOUT_RESET 4096u
#define CHAIN_TIMEOUT_MASK 0xFFFFFu
#define CHAIN_FAULTS 5
#define CF_FORM 0
#define CF_TAG 1
#define CF_TIMEOUT 2
#define CF_COUNT 3
#define CF_LOST 4
#define F_CHAIN_LSB 20
#define C_CHAIN_DROPPED 23
#define C_CHAIN_IDLE_DROPS 24
#define C_CHAIN_ROADS 25
#define C_CHAIN_FLAG 26
#define COUNTERS 31
#define MON_ROADS_MAX 0x1FFFu
#define MON_PARITY 29
#define MON_CHIP_LSB 21
#define MON_BITMAP_FOLLOWS 25
#define MON_FLUSHED 21
#define MON_ERROR 22
#define MON_CHAIN_ERROR 23
#define MON_FAULTS_LSB 24

#define SELFTEST_FIFO 16
#define SELFTEST_COUNT_MAX 0xFFFFu

#define BIT(n) (1u << (n))

/* Growable queues */

typedef struct {
  uint32_t data;
  int tag;
  int last;
  int64_t cycle;
} in_word;

typedef struct {
  in_word *items;
  size_t head, tail, size;
} in_queue;

typedef struct {
  uint32_t word[8];
  int last;
  uint32_t flags;   /* event flags of an end-event word, ORed into sticky when popped */
  uint32_t counts[8];
  int tag, gen;
} track_entry;

typedef struct {
  track_entry *items;
  size_t head, tail, size;
} track_queue;

/* Local monitor words, each with the chain setting of its event, the cycle in which its event's
   first input word was pushed and the cycle in which the model produced the event */
typedef struct {
  uint32_t word;
  int last;
  int chain;
  int64_t born;
  int64_t ready;
} mon_entry;

typedef struct {
  mon_entry *items;
  size_t head, tail, size;
} mon_queue;

#define QUEUE_PUSH(q, type, value)                                                   \
  do {                                                                               \
    if ((q)->tail == (q)->size) {                                                    \
      if ((q)->head > 0) {                                                           \
        memmove((q)->items, (q)->items + (q)->head,                                  \
                ((q)->tail - (q)->head) * sizeof(type));                             \
        (q)->tail -= (q)->head;                                                      \
        (q)->head = 0;                                                               \
      }                                                                              \
      if ((q)->tail == (q)->size) {                                                  \
        (q)->size = (q)->size ? 2 * (q)->size : 64;                                  \
        (q)->items = (type *)realloc((q)->items, (q)->size * sizeof(type));          \
      }                                                                              \
    }                                                                                \
    (q)->items[(q)->tail++] = (value);                                               \
  } while (0)

#define QUEUE_COUNT(q) ((q)->tail - (q)->head)

/* Block state */

typedef struct {
  uint32_t mode0, mode1;
  int gen;
} mode_set;

typedef struct {
  mode_set mode;
  int by_tag, tag;
} commit_entry;

/* A layer that the timeout closes after a given number of its words of the event */
typedef struct {
  int layer, tag, words;
} cut_entry;

typedef struct {
  int in_event;
  int first_tag;  /* first word of the current event, as the port took it */
  int push;
  int passed;     /* took the tlast of S or a later word while run was clear */
  int pushed_any;
  int last_tag;   /* last pushed word, and the first tag of its event */
  int last_own_end;  /* the newest pushed word is a tlast, by its own tag */
  int last_first_end;  /* and by its first tag */
  int last_first;
  int late;       /* closed by the timeout, late words of late_tag follow */
  int late_tag;
  int quiet_count;  /* six-layer events in a row, up to quiet_newest, that ended before its tlast */
  int quiet_newest;
  /* first tag of the event that the newest end-event word ended, pushed or dropped, until E
     passes it */
  int end_seen;
  int end_tag;
  int end_early;  /* taken while E was not known */
  in_queue fifo;
} layer_state;

typedef struct {
  int16_t coord;
  uint8_t module;
} kept_hit;

typedef struct {
  int16_t coord;
  uint16_t ss;
} stored_hit;

typedef struct {
  int started;
  int tag;
  mode_set mode;
  int chain;
  int64_t born;
  unsigned active;
  unsigned finished;
  unsigned inactive_done;
  uint32_t flags;
  uint32_t dropped;
  int popped[LAYERS];
  int kept_count[LAYERS];
  kept_hit kept[LAYERS][HITS_PER_LAYER];
} event_state;

typedef struct {
  int road;
  unsigned bitmap;
  int dropped;
} road;

typedef struct {
  uint32_t word[8];
  unsigned bitmap;
  int hit_index[LAYERS];
  uint32_t chi2;
  int sat;
} track;

typedef struct {
  int a, b, kind;
} selftest_record;

typedef struct {
  selftest_record *items;
  size_t head, tail, size;
} record_queue;

/* Self-test registers, and the run of the last accepted start: every record of its whole range in
   order, and how software has read them so far */
typedef struct {
  uint32_t first, count;
  int busy, done, pass, refused, aborted, lost;
  uint32_t current, errors;
  int refused_busy;
  int hold;
  int abort_requested;
  int started;
  uint32_t run_first, run_count;
  int checks, skips, fired_others;
  record_queue records;
  size_t ended_total;
  size_t next_read, reads_running;
  int drained;
} selftest_state;

/* Tables are written only by load packets and upsets, so every model instance of a chip shares
   them */
typedef struct {
  /* The bank matches with pattern and enabled, rw and comb read the copy. A load writes both, and
     only an injected upset makes them differ. */
  uint32_t pattern[PATTERNS][LAYERS];
  int enabled[PATTERNS];
  uint32_t copy[PATTERNS][LAYERS];
  uint64_t module_entry[LAYERS][MODULES];
  uint8_t sector_table[PATTERNS];
  uint64_t constants[SECTORS][24];
} table_set;

/* Road chaining */

#define HYPOTHESES 64
#define HISTORY 16
#define OUT_DEPTH 2
#define NEVER (-(INT64_C(1) << 60))
#define LATER (INT64_C(1) << 60)

/* A word accepted on s_chain, with what the model knew in its cycle: a frame left open at a flush
   drops it, and busy is 2 while run and the upstream enable of the active setting are set or an
   event whose setting has the upstream enable set is in the datapath, 1 while only an event
   without it is there, and 0 otherwise */
typedef struct {
  uint32_t word;
  int last;
  int flush_drop;
  int busy;
  size_t local_total;
  int64_t cycle;
} up_word;

typedef struct {
  up_word *items;
  size_t head, tail, size;
} up_queue;

typedef struct {
  int64_t cycle;
  uint32_t value;
} history_entry;

/* One way the merge can have gone so far. Upstream words below up_queued have been classified,
   and the merge has taken those below up_next. */
typedef struct {
  size_t up_next, up_queued;
  int64_t last_accept;
  int64_t limit;

  /* the open upstream frame: its tag or -1, dropped as behind, and form faults seen before its tag
     was known */
  int frame_tag;
  int dropping, drop_flag;
  int frame_form;

  int joined, lost;
  int64_t run_set_seen;

  /* the local event at the merge */
  int open, tag, chain;
  int64_t born, ready;
  int up_done, up_end_valid;
  uint32_t up_end;
  int64_t end_first, end_previous, taken_cycle, lost_cleared;
  int lost_at_open;
  uint32_t faults;
  uint32_t local_roads, up_roads;
  int packet;
  uint32_t pending_bitmap;
  int local_packets;
  int64_t last_local_cycle, last_up_cycle, local_floor;
  int64_t recent[OUT_DEPTH + 1];
  size_t local_next;
  int64_t last_end;
  int last_end_up;

  /* After a flush the outcome may go on sending words of the events in flight, whole packets of
     local words below flush_limit and of s_chain words below flush_up_total, as the merge had them
     before flush_cycle, and then closes a frame left open. flush_held is set while the beat held
     on m_mon at the flush has not been sent, and the outcome resumes at local word flush_resume. */
  int flushing, flush_held;
  int64_t flush_cycle;
  size_t flush_up_total, flush_limit, flush_resume;

  uint32_t dropped, idle_drops, either_drops, roads;
  uint32_t clear_slack;
} merge_state;

typedef struct {
  merge_state *items;
  int count, size;
} merge_set;

typedef struct {
  int num_banks, bank_patterns;

  /* registers */
  int run;
  uint32_t sticky, irq_mask, freeze_mask, timeout;
  uint32_t shadow0, shadow1;
  mode_set active, pending;
  int pending_valid, pending_by_tag, pending_tag;
  int last_commit_tag, last_commit_by_tag;
  int last_commit_taken, last_commit_taken_tag;
  int generation;

  /* Commits not yet taken, oldest first. With external resolution an event that could take one
     waits at its start until the testbench reports the generation the block gave it. */
  commit_entry waiting[COMMIT_QUEUE];
  int waiting_count;
  int blocked, blocked_tag;
  int decision;
  uint32_t counter[COUNTERS];

  /* chain registers */
  uint32_t chain, active_chain, chain_timeout;

  /* merge judge: s_chain words kept, the local words popped so far, the local words that flushes
     dropped while an outcome may still send them (the first has index flushed_first), the
     write-side frame bit, the register history that timing needs and the open outcomes */
  up_queue upstream;
  size_t up_popped, mon_popped;
  mon_queue flushed;
  size_t flushed_first;
  int frame_open, flush_drop;
  int64_t last_chain_word;
  history_entry timeouts[HISTORY];
  int timeout_count;
  history_entry run_sets[HISTORY];
  int run_set_count;
  history_entry busy_up[HISTORY];
  int busy_up_count;
  merge_set outcomes;

  /* ingress */
  layer_state layer[LAYERS];
  int expected_valid, expected_tag;
  int newest_valid, newest_tag;  /* newest pushed tag since the reset, flush or forget */
  int newest_base;  /* the same before the pushes of this cycle */
  int stop_valid, stop_tag;
  uint32_t join_drops;
  uint32_t late_drops;
  cut_entry cuts[CUT_QUEUE];
  int cut_count;
  event_state event;

  /* load parser */
  int load_state;  /* 0 header, 1 data, 2 drop to tlast */
  int load_target;
  uint32_t load_address, load_remaining;
  int load_beat;
  uint64_t load_buffer[24];

  /* outputs */
  track_queue tracks;
  mon_queue mon;
  int track_open, track_open_tag, track_open_gen;

  /* per instance, because a start is judged on the instance's own idle state */
  selftest_state st;

  /* run sets at which this instance kept the expected tag where it could have forgotten it */
  int kept_tags;

  /* An instance for a block that has not yet finished the held layers of event held_tag at a
     stop. It lasts until run is set, or STOP_WINDOW cycles from provisional_cycle. */
  int provisional;
  int64_t provisional_cycle;
  unsigned held;
  int held_tag;
} model_state;

#define INSTANCES 4
#define CHIPS 4

/* Each chip of a chain keeps its own tables and instances */
typedef struct {
  table_set tables;
  model_state state;
  model_state spare[INSTANCES - 1];
  int spares;
  int fork_at_run;
  int forks_refused;
  int merges;
  int resolve_external;
  int initialised;

  /* s_chain words and flushes by cycle, and a word accepted in the cycle a flush took effect */
  int64_t chain_word_cycle, flush_cycle, flush_word_cycle;

  /* s_hit words of one cycle come in layer order, once tak_model_cycle is called */
  int cycled;
  int64_t hit_cycle;
  int hit_layer;
} chip_state;

static chip_state chips[CHIPS];
static chip_state *chip = &chips[0];
static model_state *m = &chips[0].state;
static table_set *tables = &chips[0].tables;

/* Cycle of the calls, from tak_model_cycle */
static int64_t now;

static road roads[PATTERNS];
static track *tracks;
static size_t track_capacity;

/* Helpers */

static int popcount(unsigned v)
{
  int n = 0;
  for (; v; v &= v - 1)
    n++;
  return n;
}

static int parity_ok(uint32_t data)
{
  data ^= data >> 16;
  data ^= data >> 8;
  data ^= data >> 4;
  data ^= data >> 2;
  data ^= data >> 1;
  return (data & 1) == 0;
}

static void set_bits(uint32_t *word, unsigned lsb, unsigned width, uint64_t value)
{
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((value >> i) & 1)
      word[bit / 32] |= 1u << (bit % 32);
    else
      word[bit / 32] &= ~(1u << (bit % 32));
  }
}

static uint32_t saturate(uint32_t value, unsigned width)
{
  uint32_t top = (1u << width) - 1;
  return value > top ? top : value;
}

static unsigned active_layers(uint32_t mode0)
{
  return (mode0 & BIT(12)) ? 0xFFu : 0x3Fu;
}

static int dc_width(uint32_t mode1, int layer)
{
  int width = (int)((mode1 >> (2 * layer)) & 3);
  return width == 3 ? 2 : width;
}

static int layer_matches(uint32_t word, uint16_t ss, int dcw)
{
  uint32_t mask = (word >> 16) & ((1u << dcw) - 1);
  return (((uint32_t)ss ^ (word & 0xFFFFu)) & ~mask & 0xFFFFu) == 0;
}

static int pattern_hole(uint32_t address)
{
  return address >= (uint32_t)(m->num_banks * 512) ||
         (address % 512) >= (uint32_t)m->bank_patterns;
}

/* Outputs */

/* Bit 29 makes the XOR of the word 0 */
static uint32_t mon_parity(uint32_t word)
{
  word &= ~BIT(MON_PARITY);
  return parity_ok(word) ? word : word | BIT(MON_PARITY);
}

static void emit_mon(uint32_t word, int last, int chain, int64_t born)
{
  mon_entry entry;
  memset(&entry, 0, sizeof entry);
  entry.word = mon_parity(word);
  entry.last = last;
  entry.chain = chain;
  entry.born = born;
  entry.ready = now;
  QUEUE_PUSH(&m->mon, mon_entry, entry);
}

static void emit_track(const track *t, int gen)
{
  track_entry entry;
  memset(&entry, 0, sizeof entry);
  memcpy(entry.word, t->word, sizeof entry.word);
  entry.tag = (int)((t->word[7] >> 2) & 0xFF);
  entry.gen = gen;
  QUEUE_PUSH(&m->tracks, track_entry, entry);
}

static void emit_end(int tag, int gen, uint32_t flags, const uint32_t counts[8])
{
  track_entry entry;
  memset(&entry, 0, sizeof entry);
  entry.last = 1;
  entry.flags = flags;
  entry.tag = tag;
  entry.gen = gen;
  memcpy(entry.counts, counts, sizeof entry.counts);
  set_bits(entry.word, 0, 8, (uint64_t)tag);
  set_bits(entry.word, 8, 8, (uint64_t)gen);
  set_bits(entry.word, 16, 32, flags);
  set_bits(entry.word, 80, 16, counts[0]);
  set_bits(entry.word, 96, 12, counts[1]);
  set_bits(entry.word, 108, 12, counts[2]);
  set_bits(entry.word, 120, 13, counts[3]);
  set_bits(entry.word, 133, 13, counts[4]);
  set_bits(entry.word, 146, 13, counts[5]);
  set_bits(entry.word, 159, 16, counts[6]);
  set_bits(entry.word, 175, 16, counts[7]);
  set_bits(entry.word, 255, 1, 1);
  QUEUE_PUSH(&m->tracks, track_entry, entry);
}

/* Event processing after the ingress */

static void process_event(const event_state *ev)
{
  static stored_hit stored[LAYERS][HITS_PER_LAYER];
  int stored_count[LAYERS];
  uint32_t mode0 = ev->mode.mode0, mode1 = ev->mode.mode1;
  unsigned active = ev->active;
  int threshold = (int)(mode0 & 0xF);
  unsigned required = ((mode0 >> 4) & 0xFF) & active;
  int bitmap_on = (mode0 >> 13) & 1, recovery = (mode0 >> 14) & 1, monitor = (mode0 >> 15) & 1;
  int cap = (int)((mode0 >> 16) & 0xFF);
  int share = (int)((mode0 >> 24) & 0xF);
  int dcw[LAYERS];
  uint32_t flags = ev->flags;
  uint32_t hits = 0, out_sector = 0, combs = 0, sent = 0, unfit = 0, kept_roads = 0;
  int road_count = 0, track_count = 0;
  int l, i, j, address;
  uint32_t counts[8];

  if (threshold == 0)
    threshold = 1;
  if (cap == 0)
    cap = 256;
  for (l = 0; l < LAYERS; l++)
    dcw[l] = dc_width(mode1, l);

  /* superstrip map */
  for (l = 0; l < LAYERS; l++) {
    stored_count[l] = 0;
    for (i = 0; i < ev->kept_count[l]; i++) {
      uint64_t entry = tables->module_entry[l][ev->kept[l][i].module];
      int32_t origin = (int16_t)(entry & 0xFFFF);
      int shift = (int)((entry >> 16) & 0xF);
      uint32_t base = (uint32_t)((entry >> 20) & 0xFFFF);
      uint32_t count = (uint32_t)((entry >> 36) & 0xFFFF);
      int32_t off = (int32_t)ev->kept[l][i].coord - origin;
      if (!((entry >> 53) & 1)) {
        flags |= BIT(F_SS_RANGE);
        continue;
      }
      if (!((entry >> 52) & 1)) {
        out_sector++;
        continue;
      }
      if (off < 0 || ((uint32_t)off >> shift) >= count) {
        flags |= BIT(F_SS_RANGE);
        continue;
      }
      stored[l][stored_count[l]].coord = ev->kept[l][i].coord;
      stored[l][stored_count[l]].ss = (uint16_t)((base + ((uint32_t)off >> shift)) & 0xFFFF);
      stored_count[l]++;
      hits++;
    }
  }

  /* fired patterns in ascending address */
  for (address = 0; address < PATTERNS; address++) {
    unsigned bitmap = 0;
    if (!tables->enabled[address])
      continue;
    for (l = 0; l < LAYERS; l++) {
      if (!(active & BIT(l)))
        continue;
      for (i = 0; i < stored_count[l]; i++)
        if (layer_matches(tables->pattern[address][l], stored[l][i].ss, dcw[l])) {
          bitmap |= BIT(l);
          break;
        }
    }
    if (threshold > 8 || popcount(bitmap) < threshold || (required & ~bitmap))
      continue;
    roads[road_count].road = address;
    roads[road_count].bitmap = bitmap;
    roads[road_count].dropped = 0;
    road_count++;
  }

  /* road warrior */
  for (i = 0; i < road_count; i++) {
    for (j = (i > RW_WINDOW ? i - RW_WINDOW : 0); j < road_count && j <= i + RW_WINDOW; j++) {
      unsigned bi = roads[i].bitmap, bj = roads[j].bitmap;
      int subset = 1;
      if (j == i || (bi & ~bj))
        continue;
      for (l = 0; l < LAYERS && subset; l++)
        if ((bi & BIT(l)) && tables->copy[roads[i].road][l] != tables->copy[roads[j].road][l])
          subset = 0;
      if (subset && (bi != bj || j < i)) {
        roads[i].dropped = 1;
        break;
      }
    }
    if (!roads[i].dropped)
      kept_roads++;
  }

  /* monitor stream, with an end-event word for every event of a chain */
  if (monitor) {
    for (i = 0; i < road_count; i++) {
      emit_mon((uint32_t)roads[i].road | ((uint32_t)roads[i].dropped << 12) | ((uint32_t)ev->tag << 13) |
                   ((ev->chain & CHAIN_ID) << MON_CHIP_LSB) | (bitmap_on ? BIT(MON_BITMAP_FOLLOWS) : 0),
               0, ev->chain, ev->born);
      if (bitmap_on)
        emit_mon((1u << 30) | roads[i].bitmap | ((uint32_t)ev->tag << 13), 0, ev->chain, ev->born);
    }
  }
  if (monitor || (ev->chain & (CHAIN_UP | CHAIN_DOWN)))
    emit_mon((2u << 30) | (uint32_t)ev->tag | (saturate(monitor ? (uint32_t)road_count : 0, 13) << 8) |
                 ((flags & RW_FLAGS) ? BIT(MON_ERROR) : 0),
             1, ev->chain, ev->born);

  /* combinations and fits */
  for (i = 0; i < road_count; i++) {
    int hit_list[LAYERS][ROAD_LAYER_HITS];
    int n[LAYERS], total = 1, fits, sector, missing = 0, majority, k;
    unsigned bitmap = roads[i].bitmap & active;
    uint32_t road_flags = 0;
    int fired = popcount(bitmap);

    if (roads[i].dropped)
      continue;
    if (bitmap == active)
      majority = 0;
    else if (fired == popcount(active) - 1 && recovery) {
      majority = 1;
      for (l = 0; l < LAYERS; l++)
        if ((active & ~bitmap) & BIT(l))
          missing = l;
    } else {
      unfit++;
      continue;
    }
    sector = tables->sector_table[roads[i].road];

    /* hit fetch, newest first, with the per-road limits */
    {
      int sum = 0, places;
      for (l = 0; l < LAYERS; l++) {
        n[l] = 0;
        if (!(bitmap & BIT(l)))
          continue;
        for (k = stored_count[l] - 1; k >= 0; k--)
          if (layer_matches(tables->copy[roads[i].road][l], stored[l][k].ss, dcw[l])) {
            if (n[l] == ROAD_LAYER_HITS) {
              road_flags |= BIT(F_ROAD_HITS);
              break;
            }
            hit_list[l][n[l]++] = k;
          }
        sum += n[l];
      }
      if (sum > ROAD_HITS) {
        road_flags |= BIT(F_ROAD_HITS);
        places = ROAD_HITS - fired;
        for (l = LAYERS - 1; l >= 0; l--) {
          int extra;
          if (!(bitmap & BIT(l)))
            continue;
          extra = n[l] - 1 < places ? n[l] - 1 : places;
          places -= extra;
          n[l] = 1 + extra;
        }
      }
      for (l = 0; l < LAYERS; l++)
        if (bitmap & BIT(l))
          total *= n[l];
    }

    fits = total;
    if (total > cap) {
      road_flags |= BIT(F_COMB_CAP);
      fits = cap;
    }
    flags |= road_flags;

    /* odometer, highest layer fastest */
    for (k = 0; k < fits; k++) {
      int digit[LAYERS], rest = k;
      int16_t x[LAYERS];
      tak_fit_result fit;
      track *t;

      if ((size_t)track_count == track_capacity) {
        track_capacity = track_capacity ? 2 * track_capacity : 1024;
        tracks = (track *)realloc(tracks, track_capacity * sizeof(track));
      }
      t = &tracks[track_count];

      for (l = LAYERS - 1; l >= 0; l--) {
        digit[l] = 0;
        x[l] = 0;
        if (!(bitmap & BIT(l)))
          continue;
        digit[l] = rest % n[l];
        rest /= n[l];
        x[l] = stored[l][hit_list[l][digit[l]]].coord;
      }
      tak_fit_ref(tables->constants[sector], x, bitmap, majority, missing, &fit);

      memset(t, 0, sizeof *t);
      t->bitmap = bitmap;
      t->chi2 = fit.chi2;
      set_bits(t->word, 0, 12, (uint64_t)roads[i].road);
      set_bits(t->word, 12, 8, (uint64_t)sector);
      for (j = 0; j < 5; j++)
        set_bits(t->word, 20 + 18 * j, 18, (uint64_t)(uint32_t)fit.p[j]);
      set_bits(t->word, 110, 24, fit.chi2);
      set_bits(t->word, 134, 8, bitmap);
      for (l = 0; l < LAYERS; l++) {
        t->hit_index[l] = (bitmap & BIT(l)) ? hit_list[l][digit[l]] : -1;
        if (bitmap & BIT(l))
          set_bits(t->word, 142 + 8 * l, 8, (uint64_t)hit_list[l][digit[l]]);
      }
      set_bits(t->word, 206, 16, (uint64_t)(uint32_t)fit.restored);
      set_bits(t->word, 222, 3, (uint64_t)missing);
      set_bits(t->word, 225, 1, (uint64_t)majority);
      set_bits(t->word, 226, 8, (uint64_t)ev->tag);
      set_bits(t->word, 234, 5, fit.psat);
      set_bits(t->word, 239, 1, fit.chi2_sat);
      set_bits(t->word, 240, 1, fit.rest_sat);
      set_bits(t->word, 241, 1, (road_flags >> F_ROAD_HITS) & 1);
      set_bits(t->word, 242, 1, (road_flags >> F_COMB_CAP) & 1);
      if (fit.psat || fit.chi2_sat || fit.rest_sat)
        flags |= BIT(F_FIT_SAT);
      track_count++;
      combs++;
    }
  }

  /* duplicate tracks */
  for (i = 0; i < track_count; i++) {
    int removed = 0;
    for (j = (i > DEDUP_WINDOW ? i - DEDUP_WINDOW : 0);
         share && !removed && j < track_count && j <= i + DEDUP_WINDOW; j++) {
      int shared = 0;
      if (j == i)
        continue;
      for (l = 0; l < LAYERS; l++)
        if (tracks[i].hit_index[l] >= 0 && tracks[i].hit_index[l] == tracks[j].hit_index[l])
          shared++;
      if (shared >= share &&
          (tracks[j].chi2 < tracks[i].chi2 || (tracks[j].chi2 == tracks[i].chi2 && j < i)))
        removed = 1;
    }
    if (!removed) {
      emit_track(&tracks[i], ev->mode.gen);
      sent++;
    }
  }

  counts[0] = saturate(ev->dropped, 16);
  counts[1] = hits;
  counts[2] = out_sector;
  counts[3] = (uint32_t)road_count;
  counts[4] = kept_roads;
  counts[5] = unfit;
  counts[6] = saturate(combs, 16);
  counts[7] = saturate(sent, 16);
  emit_end(ev->tag, ev->mode.gen, flags, counts);
}

/* Ingress */

static int commit_eligible(int index)
{
  return !m->waiting[index].by_tag || m->waiting[index].tag == m->expected_tag;
}

static void apply_commit(int index)
{
  int i;
  m->active = m->waiting[index].mode;
  if (index == m->waiting_count - 1) {
    m->last_commit_taken = 1;
    m->last_commit_taken_tag = m->expected_tag;
  }
  for (i = index + 1; i < m->waiting_count; i++)
    m->waiting[i - index - 1] = m->waiting[i];
  m->waiting_count -= index + 1;
  m->pending_valid = m->waiting_count > 0;
}

/* Mode set of the event about to start. Returns 0 while the event waits for a decision. */
static int take_commit(void)
{
  int i, eligible = 0;

  for (i = 0; i < m->waiting_count; i++)
    if (commit_eligible(i))
      eligible = 1;
  if (!eligible && chip->resolve_external < 2)
    return 1;

  /* Alone, the newest commit applies as soon as the event can start */
  if (chip->resolve_external == 0) {
    if (commit_eligible(m->waiting_count - 1))
      apply_commit(m->waiting_count - 1);
    return 1;
  }

  if (m->decision == -2) {
    m->blocked = 1;
    m->blocked_tag = m->expected_tag;
    return 0;
  }
  if (m->decision >= 0)
    apply_commit(m->decision);
  m->decision = -2;
  m->blocked = 0;
  return 1;
}

/* A remembered end tag that lies before E is dropped. The block does so a cycle later, and E moves
   one tag per event, so a tag is gone before E moves on and never reads as at or after E again. A
   tag 128 before E must go at once for the same reason. */
static void age_end_tags(void)
{
  int l;
  if (!m->expected_valid)
    return;
  for (l = 0; l < LAYERS; l++) {
    layer_state *ls = &m->layer[l];
    int lead = (ls->end_tag - m->expected_tag) & 0xFF;
    if (ls->end_seen && (lead >= 128 || (ls->end_early && lead > TAG_AHEAD_LIMIT))) {
      ls->end_seen = 0;
      ls->end_tag = 0;
    }
    ls->end_early = 0;
  }
}

/* Each tag of a pushed tlast stops counting once it lies before the newest tag, so it is not taken
   for the tlast of a later stop tag that comes round to it. The newest tag moves at most 127 tags
   at a time, so this is seen. The two go apart, as one corrupted tag may lie 128 from the other. */
static void age_last_ends(void)
{
  int l;
  if (!m->newest_valid)
    return;
  for (l = 0; l < LAYERS; l++) {
    layer_state *ls = &m->layer[l];
    if (((ls->last_tag - m->newest_tag) & 0xFF) >= 128)
      ls->last_own_end = 0;
    if (((ls->last_first - m->newest_tag) & 0xFF) >= 128)
      ls->last_first_end = 0;
  }
}

static int try_start(void)
{
  unsigned active = active_layers(m->active.mode0);
  int l, tag = -1;
  int64_t born;
  event_state *ev = &m->event;

  for (l = 0; l < LAYERS; l++)
    if ((active & BIT(l)) && QUEUE_COUNT(&m->layer[l].fifo) > 0) {
      layer_state *ls = &m->layer[l];
      tag = ls->fifo.items[ls->fifo.head].tag;
      break;
    }
  if (tag < 0)
    return 0;
  if (!m->expected_valid) {
    m->expected_valid = 1;
    m->expected_tag = tag;
    age_end_tags();
  }

  if (!take_commit())
    return 0;

  born = now;
  for (l = 0; l < LAYERS; l++)
    if (QUEUE_COUNT(&m->layer[l].fifo) > 0 && m->layer[l].fifo.items[m->layer[l].fifo.head].cycle < born)
      born = m->layer[l].fifo.items[m->layer[l].fifo.head].cycle;

  memset(ev, 0, sizeof *ev);
  ev->started = 1;
  ev->tag = m->expected_tag;
  ev->mode = m->active;
  ev->chain = (int)m->active_chain;
  ev->born = born;
  ev->active = active_layers(m->active.mode0);
  if (m->join_drops) {
    ev->flags |= BIT(F_JOIN_DROP);
    ev->dropped += m->join_drops;
    m->join_drops = 0;
  }
  ev->dropped += m->late_drops;
  m->late_drops = 0;
  return 1;
}

/* Words left behind by a timeout or by six-layer events, dropped at the head of their layer up to
   their tlast. Late words are counted, the others are not. Layers 6 and 7 keep the six-layer events
   that ended in a row without their tlast, as Active layers gives it, apart from the cut. */
static int drop_leftover(layer_state *ls, const in_word *w, uint32_t *dropped)
{
  if (ls->late) {
    int later = (w->tag - ls->late_tag) & 0xFF;
    if (later == 0) {
      if (w->last)
        ls->late = 0;
      ls->fifo.head++;
      (*dropped)++;
      return 1;
    }

    /* a word behind the cut tag leaves the cut in place */
    if (later < 128)
      ls->late = 0;
  }
  if (ls->quiet_count > 0) {
    int back = (ls->quiet_newest - w->tag) & 0xFF;
    int ahead = (w->tag - ls->quiet_newest) & 0xFF;
    if (back < ls->quiet_count) {
      if (w->last)
        ls->quiet_count = back;
      ls->fifo.head++;
      return 1;
    }
    if (ahead >= 1 && ahead <= 127)
      ls->quiet_count = 0;
  }
  return 0;
}

/* Between events, leftover words go before an event can start, and late words are counted in the
   next event started */
static void drop_idle_leftovers(void)
{
  int l;
  for (l = 0; l < LAYERS; l++) {
    layer_state *ls = &m->layer[l];
    while (QUEUE_COUNT(&ls->fifo) > 0 &&
           drop_leftover(ls, &ls->fifo.items[ls->fifo.head], &m->late_drops))
      ;
  }
}

static int cut_find(int layer, int tag)
{
  int i;
  for (i = 0; i < m->cut_count; i++)
    if (m->cuts[i].layer == layer && m->cuts[i].tag == tag)
      return i;
  return -1;
}

static void cut_remove(int index)
{
  int i;
  for (i = index + 1; i < m->cut_count; i++)
    m->cuts[i - 1] = m->cuts[i];
  m->cut_count--;
}

static void close_layer(int l)
{
  event_state *ev = &m->event;
  ev->finished |= BIT(l);
  ev->flags |= BIT(F_TIMEOUT);
  m->layer[l].late = 1;
  m->layer[l].late_tag = ev->tag;
  m->layer[l].quiet_count = 0;
}

static void consume_active(int l)
{
  event_state *ev = &m->event;
  layer_state *ls = &m->layer[l];
  int hit_cap = (int)((ev->mode.mode1 >> 16) & 0x1FF);

  if (hit_cap > HITS_PER_LAYER)
    hit_cap = HITS_PER_LAYER;

  for (;;) {
    in_word w;
    int d, cut = cut_find(l, ev->tag);

    if (ev->finished & BIT(l))
      break;
    if (cut >= 0 && ev->popped[l] >= m->cuts[cut].words) {
      cut_remove(cut);
      close_layer(l);
      break;
    }
    if (QUEUE_COUNT(&ls->fifo) == 0)
      break;
    w = ls->fifo.items[ls->fifo.head];
    d = (w.tag - ev->tag) & 0xFF;
    if (drop_leftover(ls, &w, &ev->dropped))
      continue;
    if (d >= 1 && d <= TAG_AHEAD_LIMIT) {
      ev->flags |= BIT(F_TAG_AHEAD);
      ev->finished |= BIT(l);
      if (cut >= 0)
        cut_remove(cut);
      break;
    }
    ls->fifo.head++;
    ev->popped[l]++;
    if (d != 0) {
      ev->flags |= BIT(d < 128 ? F_TAG_BAD : F_TAG_BEHIND);
      ev->dropped++;
      continue;
    }
    if (w.last) {
      if (!parity_ok(w.data))
        ev->flags |= BIT(F_PARITY);
      else if (w.data & 0xFF)
        ev->flags |= BIT(F_UPSTREAM);
      ev->finished |= BIT(l);
      if (cut >= 0)
        cut_remove(cut);
      break;
    }
    if (!parity_ok(w.data)) {
      ev->flags |= BIT(F_PARITY);
      ev->dropped++;
    } else if (ev->kept_count[l] >= hit_cap) {
      ev->flags |= BIT(F_HIT_CAP);
      ev->dropped++;
    } else {
      kept_hit *hit = &ev->kept[l][ev->kept_count[l]++];
      hit->coord = (int16_t)(w.data & 0xFFFF);
      hit->module = (uint8_t)((w.data >> 16) & 0xFF);
    }
  }
}

static void consume_inactive(int l)
{
  event_state *ev = &m->event;
  layer_state *ls = &m->layer[l];

  while (QUEUE_COUNT(&ls->fifo) > 0) {
    in_word w = ls->fifo.items[ls->fifo.head];
    int d = (w.tag - ev->tag) & 0xFF;
    if (drop_leftover(ls, &w, &ev->dropped))
      continue;
    if (d == 0 && !(ev->inactive_done & BIT(l))) {
      ls->fifo.head++;
      if (w.last)
        ev->inactive_done |= BIT(l);
    } else if (d > TAG_AHEAD_LIMIT) {
      ls->fifo.head++;
    } else {
      break;
    }
  }
}

static model_state *add_instance(void);

/* While run is clear, a layer whose words of the event the port has already dropped is finished
   at once, without a word counted. With forks at run, a copy holds the layer for a block that
   finishes it a few cycles later, so that a run set in those cycles finds it unfinished. */
static void finish_dropped_layers(void)
{
  event_state *ev = &m->event;
  unsigned layers = 0;
  int l, cut;

  for (l = 0; l < LAYERS; l++) {
    layer_state *ls = &m->layer[l];
    if ((ev->active & ~ev->finished & BIT(l)) && !ls->push && QUEUE_COUNT(&ls->fifo) == 0 && ls->end_seen &&
        ((ls->end_tag - ev->tag) & 0xFF) < 128)
      layers |= BIT(l);
  }
  if (m->held_tag != ev->tag)
    m->held = 0;
  layers &= ~m->held;
  if (!layers)
    return;

  if (m->provisional) {
    m->held |= layers;
    m->held_tag = ev->tag;
    return;
  }
  if (chip->fork_at_run) {
    model_state *copy = add_instance();
    if (copy) {
      copy->provisional = 1;
      copy->provisional_cycle = now;
      copy->held = layers;
      copy->held_tag = ev->tag;
    }
  }

  ev->finished |= layers;
  ev->flags |= BIT(F_JOIN_DROP);
  for (l = 0; l < LAYERS; l++)
    if ((layers & BIT(l)) && (cut = cut_find(l, ev->tag)) >= 0)
      cut_remove(cut);
}

static void advance(void)
{
  for (;;) {
    int l;
    if (!m->event.started) {
      drop_idle_leftovers();
      if (!try_start())
        return;
    }
    for (l = 0; l < LAYERS; l++) {
      if (m->event.active & BIT(l))
        consume_active(l);
      else
        consume_inactive(l);
    }
    if (!m->run)
      finish_dropped_layers();
    if ((m->event.finished & m->event.active) != m->event.active)
      return;
    for (l = 0; l < LAYERS; l++)
      if (!(m->event.active & BIT(l)) && !(m->event.inactive_done & BIT(l))) {
        layer_state *ls = &m->layer[l];
        if (ls->quiet_count > 0 && m->event.tag == ((ls->quiet_newest + 1) & 0xFF))
          ls->quiet_count = ls->quiet_count < 127 ? ls->quiet_count + 1 : 127;
        else
          ls->quiet_count = 1;
        ls->quiet_newest = m->event.tag;
      }
    m->event.started = 0;
    m->expected_tag = (m->expected_tag + 1) & 0xFF;
    age_end_tags();
    process_event(&m->event);
  }
}

/* Run clear with no layer pushing, every FIFO empty and no event open */
static int stop_drained(void)
{
  int l;
  if (m->event.started)
    return 0;
  for (l = 0; l < LAYERS; l++)
    if (m->layer[l].push || QUEUE_COUNT(&m->layer[l].fifo) > 0)
      return 0;
  return 1;
}

/* Run clear stops at the newest tag pushed since the reset, the flush or the forget */
static void stop_run(void)
{
  int l, stop;

  if (!m->newest_valid) {
    for (l = 0; l < LAYERS; l++) {
      m->layer[l].push = 0;
      m->layer[l].passed = 0;
    }
    m->stop_valid = 0;
    return;
  }
  stop = m->newest_tag;

  /* passing counts until S moves, so a run pulse that pushes nothing keeps it */
  if (!m->stop_valid || stop != m->stop_tag)
    for (l = 0; l < LAYERS; l++)
      m->layer[l].passed = 0;
  m->stop_valid = 1;
  m->stop_tag = stop;

  /* A layer whose newest pushed word is the tlast of S is done. The other layers in push mode go on
     to that tlast, and those out of it may still join (see take_hit). */
  for (l = 0; l < LAYERS; l++) {
    layer_state *ls = &m->layer[l];
    if (ls->push && ((ls->last_own_end && ls->last_tag == stop) ||
                     (ls->last_first_end && ls->last_first == stop))) {
      ls->push = 0;
      ls->passed = 1;
    }
  }
}

/* Load packets */

static void load_entry(void)
{
  uint32_t address = m->load_address;
  int hole = 0, l;

  switch (m->load_target) {
  case 0:
    hole = pattern_hole(address);
    if (!hole) {
      uint64_t low = m->load_buffer[0], mid = m->load_buffer[1], high = m->load_buffer[2] & 0xFFFF;
      for (l = 0; l < LAYERS; l++) {
        unsigned lsb = 18 * (unsigned)l;
        uint32_t word = 0;
        unsigned b;
        for (b = 0; b < 18; b++) {
          unsigned bit = lsb + b;
          uint64_t v = bit < 64 ? low >> bit : bit < 128 ? mid >> (bit - 64) : high >> (bit - 128);
          word |= (uint32_t)(v & 1) << b;
        }
        tables->pattern[address][l] = word;
        tables->copy[address][l] = word;
      }
      tables->enabled[address] = (low | mid | high) != 0;
    }
    break;
  case 1:
    hole = address >= 2048;
    if (!hole)
      tables->module_entry[address / MODULES][address % MODULES] =
          m->load_buffer[0] & ((UINT64_C(1) << 54) - 1);
    break;
  case 2:
    hole = address >= PATTERNS;
    if (!hole)
      tables->sector_table[address] = (uint8_t)(m->load_buffer[0] & 0xFF);
    break;
  default:
    /* Constant sets are written beat by beat as they arrive */
    hole = address >= SECTORS;
    break;
  }
  if (hole)
    m->sticky |= BIT(F_LOAD_HOLE);
  m->load_address = (m->load_address + 1) & 0xFFFF;
}

static void take_load_beat(uint64_t data, int last)
{
  static const int beats_per_entry[4] = {3, 1, 1, 24};

  if (m->load_state == 2) {
    if (last)
      m->load_state = 0;
    return;
  }
  if (m->load_state == 0) {
    m->load_target = (int)(data & 0xFF);
    m->load_address = (uint32_t)((data >> 16) & 0xFFFF);
    m->load_remaining = (uint32_t)((data >> 32) & 0xFFFF);
    m->load_beat = 0;
    if (m->load_target > 3) {
      m->sticky |= BIT(F_LOAD_FORMAT);
      m->load_state = last ? 0 : 2;
    } else if (m->load_remaining == 0) {
      if (!last) {
        m->sticky |= BIT(F_LOAD_FORMAT);
        m->load_state = 2;
      }
    } else if (last) {
      m->sticky |= BIT(F_LOAD_FORMAT);
    } else {
      m->load_state = 1;
    }
    return;
  }

  if (m->load_target == 3 && m->load_address < SECTORS)
    tables->constants[m->load_address][m->load_beat] = data;
  m->load_buffer[m->load_beat++] = data;
  if (m->load_beat == beats_per_entry[m->load_target]) {
    load_entry();
    m->load_beat = 0;
    m->load_remaining--;
    if (m->load_remaining == 0) {
      if (last) {
        m->load_state = 0;
      } else {
        m->sticky |= BIT(F_LOAD_FORMAT);
        m->load_state = 2;
      }
      return;
    }
  }
  if (last) {
    m->sticky |= BIT(F_LOAD_FORMAT);
    m->load_state = 0;
  }
}

/* Bank self-test */

static char selftest_message[400];

static int built_patterns(void)
{
  return m->num_banks * m->bank_patterns;
}

static int copy_zero(int address)
{
  int l;
  for (l = 0; l < LAYERS; l++)
    if (tables->copy[address][l] & 0x3FFFFu)
      return 0;
  return 1;
}

/* Eight superstrips of pattern b in the bank against the copy word of a */
static int bank_equals_copy(int b, int a)
{
  int l;
  for (l = 0; l < LAYERS; l++)
    if ((tables->pattern[b][l] & 0xFFFFu) != (tables->copy[a][l] & 0xFFFFu))
      return 0;
  return 1;
}

static int copy_duplicate(int b, int a)
{
  int l;
  if (copy_zero(b))
    return 0;
  for (l = 0; l < LAYERS; l++)
    if ((tables->copy[b][l] & 0xFFFFu) != (tables->copy[a][l] & 0xFFFFu))
      return 0;
  return 1;
}

static void selftest_push(int a, int b, int kind)
{
  selftest_record record;
  record.a = a;
  record.b = b;
  record.kind = kind;
  QUEUE_PUSH(&m->st.records, selftest_record, record);
}

/* Records of the whole range, check after check. Within a check they go in ascending order of
   the address they concern, b for kind 2 and a for kind 1. */
static void selftest_compute(void)
{
  int n = built_patterns();
  uint32_t a;
  int b;

  m->st.records.head = m->st.records.tail = 0;
  m->st.checks = 0;
  m->st.skips = 0;
  m->st.fired_others = 0;
  for (a = m->st.run_first; a < m->st.run_first + m->st.run_count; a++) {
    if (copy_zero((int)a)) {
      m->st.skips++;
      continue;
    }
    m->st.checks++;
    for (b = 0; b < n; b++) {
      int fires = tables->enabled[b] && bank_equals_copy(b, (int)a);
      if (b == (int)a) {
        if (!fires)
          selftest_push((int)a, 0, 1);
      } else if (fires) {
        m->st.fired_others++;
        if (!copy_duplicate(b, (int)a))
          selftest_push((int)a, b, 2);
      }
    }
  }
}

static uint32_t selftest_word(const selftest_record *r)
{
  return BIT(31) | ((uint32_t)r->kind << 24) | ((uint32_t)r->b << 12) | (uint32_t)r->a;
}

/* Records of the addresses below the given one */
static size_t selftest_before(uint32_t address)
{
  size_t count = 0;
  while (count < QUEUE_COUNT(&m->st.records) && (uint32_t)m->st.records.items[count].a < address)
    count++;
  return count;
}

static uint32_t selftest_saturate(size_t count)
{
  return count > SELFTEST_COUNT_MAX ? SELFTEST_COUNT_MAX : (uint32_t)count;
}

/* Events, queued words or an open packet in the model mean that the block is not idle either */
static int model_idle(void)
{
  int l;
  if (m->event.started || m->load_state != 0)
    return 0;
  for (l = 0; l < LAYERS; l++)
    if (QUEUE_COUNT(&m->layer[l].fifo) > 0)
      return 0;
  return 1;
}

static void selftest_write(uint32_t data)
{
  uint32_t first = data & 0xFFFu, count = (data >> 16) & 0x1FFFu;
  int accepted;

  if (!(data & BIT(31))) {
    m->st.first = first;
    m->st.count = count;
    return;
  }
  accepted = !m->run && model_idle() && !m->st.busy && !m->st.hold && count >= 1 &&
             first + count <= (uint32_t)built_patterns();
  m->st.done = 0;
  m->st.pass = 0;
  m->st.aborted = 0;
  if (!accepted) {
    m->st.refused = 1;
    m->st.refused_busy |= m->st.busy;
    return;
  }
  m->st.refused = 0;
  m->st.refused_busy = 0;
  m->st.busy = 1;
  m->st.lost = 0;
  m->st.errors = 0;
  m->st.first = first;
  m->st.count = count;
  m->st.current = first;
  m->st.started = 1;
  m->st.run_first = first;
  m->st.run_count = count;
  m->st.abort_requested = 0;
  m->st.ended_total = 0;
  m->st.next_read = 0;
  m->st.reads_running = 0;
  m->st.drained = 0;
  selftest_compute();
}

static void selftest_abort(void)
{
  if (m->st.busy)
    m->st.abort_requested = 1;
}

static void hold_selftest(int hold)
{
  m->st.hold = hold != 0;
}

/* A reason for rejecting a value, appended to the message. The expected value is shown only where
   there is one. */
static int selftest_note(const char *text)
{
  size_t used = strlen(selftest_message);
  snprintf(selftest_message + used, sizeof selftest_message - used, "%s%s", used ? "; " : "", text);
  return 0;
}

static int selftest_fail(const char *text, uint32_t got, uint32_t expected)
{
  char line[160];
  snprintf(line, sizeof line, "%s %u, expected %u", text, (unsigned)got, (unsigned)expected);
  return selftest_note(line);
}

/* SELFTEST_STATUS and SELFTEST_ERRORS as read once busy has cleared. The outcome is checked
   against what the specification allows, and the model then takes the block's current address. */
static int end_selftest(uint32_t status, uint32_t errors)
{
  uint32_t current = status & 0x1FFFu, end;
  int busy = (int)((status >> 16) & 1), done = (int)((status >> 17) & 1);
  int pass = (int)((status >> 18) & 1), refused = (int)((status >> 19) & 1);
  int aborted = (int)((status >> 20) & 1), lost = (int)((status >> 21) & 1);
  int ok = 1, cleared;
  size_t kept;

  selftest_message[0] = 0;
  if (!m->st.busy)
    return selftest_note("no self-test was started in the model");
  end = m->st.run_first + m->st.run_count;
  if (busy)
    ok = selftest_note("busy still set");
  if (status & 0xFFC0E000u)
    ok = selftest_note("reserved bits set");

  /* A start refused while busy may take effect after the end and clear done, pass and aborted.
     The current address then tells the two ends apart, since an abort leaves it below F + K. */
  cleared = m->st.refused_busy && refused && !done && !aborted && !pass;
  if (cleared) {
    done = current == end;
    aborted = !done;
  } else if (done == aborted)
    ok = selftest_note("not exactly one of done and aborted set");
  if (aborted && !m->st.abort_requested)
    ok = selftest_note("aborted with no flush or run write");
  if (done && current != end)
    ok = selftest_fail("current address after done", current, end);
  if (aborted && (current < m->st.run_first || current >= end))
    ok = selftest_note("current address after an abort outside the range");
  if (current < m->st.run_first || current > end)
    current = done ? end : m->st.run_first;
  kept = selftest_before(done ? end : current);
  if (errors != selftest_saturate(kept))
    ok = selftest_fail("error count", errors, selftest_saturate(kept));
  if (!cleared && pass != (done && kept == 0))
    ok = selftest_fail("pass", (uint32_t)pass, (uint32_t)(done && kept == 0));
  if (refused != m->st.refused)
    ok = selftest_fail("refused", (uint32_t)refused, (uint32_t)m->st.refused);
  if (m->st.next_read > kept)
    ok = selftest_fail("records read while busy, beyond the records below the current address",
                       (uint32_t)m->st.next_read, (uint32_t)kept);
  if (m->st.reads_running == 0 || kept <= SELFTEST_FIFO) {
    if (lost != (kept > SELFTEST_FIFO))
      ok = selftest_fail("lost", (uint32_t)lost, (uint32_t)(kept > SELFTEST_FIFO));
  }

  m->st.busy = 0;
  m->st.done = done && !cleared;
  m->st.aborted = !done && !cleared;
  m->st.pass = done && kept == 0 && !cleared;
  m->st.current = done ? end : current;
  m->st.errors = selftest_saturate(kept);
  m->st.lost = lost;
  m->st.ended_total = kept;
  if (kept > 0)
    m->sticky |= BIT(F_SELFTEST_ERR);
  return ok;
}

/* One SELFTEST_RECORD read. While the run goes on a read gives the next record or 0. After the
   end the FIFO gives the next kept record until the first 0, and that read settles how many were
   kept. */
static int read_record(uint32_t value)
{
  int valid = (int)(value >> 31);
  uint32_t expected;

  selftest_message[0] = 0;
  if (valid && (value & 0x7C000000u))
    return selftest_note("reserved bits set");
  if (!m->st.started || m->st.drained) {
    if (value != 0)
      return selftest_note(m->st.started ? "a record after the FIFO read empty" : "a record with no run");
    return 1;
  }
  if (!valid) {
    size_t least = m->st.ended_total < SELFTEST_FIFO ? m->st.ended_total : SELFTEST_FIFO;
    int ok = 1;
    if (value != 0)
      return selftest_note("bit 31 clear but the word is not 0");
    if (m->st.busy)
      return 1;
    m->st.drained = 1;
    if (m->st.next_read < least)
      ok = selftest_fail("records kept", (uint32_t)m->st.next_read, (uint32_t)least);
    if (m->st.lost != (m->st.next_read < m->st.ended_total))
      ok = selftest_fail("lost against the records kept", (uint32_t)m->st.lost,
                         (uint32_t)(m->st.next_read < m->st.ended_total));
    return ok;
  }
  if (m->st.next_read >= QUEUE_COUNT(&m->st.records))
    return selftest_note("a record beyond every record of the range");
  expected = selftest_word(&m->st.records.items[m->st.next_read]);
  if (!m->st.busy) {
    if (m->st.next_read >= m->st.ended_total)
      return selftest_note("a record of an address at or above the current address");
    if (m->st.next_read >= m->st.reads_running + SELFTEST_FIFO)
      return selftest_note("more records kept than reads while busy and the FIFO allow");
  }
  if (value != expected) {
    char line[80];
    snprintf(line, sizeof line, "record %08x, expected %08x", (unsigned)value, (unsigned)expected);
    return selftest_note(line);
  }
  m->st.next_read++;
  if (m->st.busy)
    m->st.reads_running++;
  return 1;
}

static void pop_mon(uint32_t *word, int *last);

/* Road chaining: the merge judge

   The block merges its local monitor words with the words accepted on s_chain, and how far each
   source has come depends on timing that the model does not see. So the model keeps every way the
   merge can have gone (an outcome, merge_state) that agrees with the m_mon words and the cycles
   reported so far, and a word on m_mon keeps the outcomes that allow it. Timing enters through
   bounds in cycles:

   * an s_chain word reaches m_mon at the earliest in the cycle after it was accepted,
   * the m_mon output holds at most OUT_DEPTH words, so a word left the merge no earlier than the
     m_mon word OUT_DEPTH places before it was accepted,
   * the local end-event word of event t reaches the merge no earlier than L, the later of the
     cycle the model produced t and the cycle its last local word (or, without one, the previous
     merged end-event word) left the merge by that bound,
   * and no later than U, the last local word of t on m_mon plus END_HOP, which is known only when
     t has local words.

   A CHAIN_TIMEOUT close of t at cycle f needs a nonzero timeout T in f, no s_chain word accepted
   from f - T + 1 to f, f at or after L + T - 1 and at or before the merged end-event word, and
   every upstream item accepted before f taken. A lost close at cycle p needs the lost mark, p from
   L to U and no item of t (with local words, nor an item ahead of t) accepted before p. A close by
   an upstream item is refused when a timeout or a lost close must have come first, that is when
   the gap before the item, counted from U, exceeds T by more than MUST_SLACK, or the item that
   cleared the lost mark came more than MUST_SLACK after U.

   A flush does not reset the output stage, so words that left the merge before it can still come.
   An outcome with a frame open or a beat held at the flush therefore goes on with the local words
   that the flush dropped and the s_chain words taken before it, judged as at the flush cycle,
   until it sends the closing word between two packets or ends the frame with its own end-event
   word. */

#define UP_LATENCY 1
#define IDLE_SLACK 2
#define END_HOP 4
#define MUST_SLACK 8
#define STATUS_SLACK 2

enum { UP_QUEUED, UP_IDLE, UP_EITHER, UP_DROP };
enum { ITEM_PACKET, ITEM_END, ITEM_FORM };

typedef struct {
  int kind;
  int words;
  int tag;
  int good;
  uint32_t first, second;
  int64_t first_cycle, done_cycle;
} up_item;

static char chain_message[400];

static int mon_kind(uint32_t word)
{
  return (int)((word >> 30) & 3);
}

static int mon_tag(uint32_t word)
{
  return mon_kind(word) == 2 ? (int)(word & 0xFF) : (int)((word >> 13) & 0xFF);
}

static int word_good(uint32_t word)
{
  return parity_ok(word) && mon_kind(word) != 3;
}

static int64_t later_of(int64_t a, int64_t b)
{
  return a > b ? a : b;
}

static int64_t earlier_of(int64_t a, int64_t b)
{
  return a < b ? a : b;
}

static void chain_note(const char *format, uint32_t a, uint32_t b)
{
  if (!chain_message[0])
    snprintf(chain_message, sizeof chain_message, format, (unsigned)a, (unsigned)b);
}

/* Register history */

static void history_add(history_entry *list, int *count, int64_t cycle, uint32_t value)
{
  if (*count == HISTORY) {
    memmove(list, list + 1, (HISTORY - 1) * sizeof list[0]);
    (*count)--;
  }
  list[*count].cycle = cycle;
  list[*count].value = value;
  (*count)++;
}

/* Value in force in a cycle: a change takes effect in the cycle after it is written */
static uint32_t history_at(const history_entry *list, int count, int64_t cycle, uint32_t before)
{
  int i;
  uint32_t value = before;
  for (i = 0; i < count && list[i].cycle < cycle; i++)
    value = list[i].value;
  return value;
}

static uint32_t busy_up_now(void)
{
  return m->run && (m->active_chain & CHAIN_UP);
}

static void note_busy_up(void)
{
  uint32_t value = busy_up_now();
  if (m->busy_up_count == 0 || m->busy_up[m->busy_up_count - 1].value != value)
    history_add(m->busy_up, &m->busy_up_count, now, value);
}

/* Local and upstream words by their index since the port reset */

static const mon_entry *local_word(size_t index)
{
  size_t offset;
  if (index < m->mon_popped)
    return NULL;
  offset = index - m->mon_popped;
  if (offset >= QUEUE_COUNT(&m->mon))
    return NULL;
  return &m->mon.items[m->mon.head + offset];
}

static size_t local_total(void)
{
  return m->mon_popped + QUEUE_COUNT(&m->mon);
}

/* A flushing outcome reads the words that the flush dropped, up to its own limit */
static const mon_entry *outcome_word(const merge_state *h, size_t index)
{
  size_t offset;
  if (!h->flushing)
    return local_word(index);
  if (index < m->flushed_first || index >= h->flush_limit)
    return NULL;
  offset = index - m->flushed_first;
  if (offset >= QUEUE_COUNT(&m->flushed))
    return NULL;
  return &m->flushed.items[m->flushed.head + offset];
}

static const up_word *up_at(size_t index)
{
  size_t offset;
  if (index < m->up_popped)
    return NULL;
  offset = index - m->up_popped;
  if (offset >= QUEUE_COUNT(&m->upstream))
    return NULL;
  return &m->upstream.items[m->upstream.head + offset];
}

static size_t up_total(void)
{
  return m->up_popped + QUEUE_COUNT(&m->upstream);
}

/* An event in the datapath before the merge, or run with the upstream enable set */
static int events_waiting(void)
{
  int l;
  if (m->event.started)
    return 1;
  for (l = 0; l < LAYERS; l++)
    if (QUEUE_COUNT(&m->layer[l].fifo) > 0)
      return 1;
  return 0;
}

static int datapath_busy(void)
{
  if (busy_up_now())
    return 2;
  if (!events_waiting())
    return 0;
  if (m->event.started)
    return (m->event.chain & CHAIN_UP) ? 2 : 1;
  return (m->active_chain & CHAIN_UP) ? 2 : 1;
}

/* Outcomes */

static void reset_frame(merge_state *h)
{
  h->frame_tag = -1;
  h->dropping = 0;
  h->drop_flag = 0;
  h->frame_form = 0;
}

static void start_outcomes(void)
{
  merge_state *h;
  int i;
  m->outcomes.count = 0;
  if (m->outcomes.size == 0) {
    m->outcomes.size = 8;
    m->outcomes.items = (merge_state *)malloc((size_t)m->outcomes.size * sizeof(merge_state));
  }
  h = &m->outcomes.items[0];
  memset(h, 0, sizeof *h);
  reset_frame(h);
  h->last_accept = NEVER;
  h->limit = NEVER;
  h->run_set_seen = NEVER;
  h->last_end = NEVER;
  for (i = 0; i <= OUT_DEPTH; i++)
    h->recent[i] = NEVER;
  h->local_next = m->mon_popped;
  h->up_next = h->up_queued = m->up_popped;
  m->outcomes.count = 1;
}

static void add_outcome(merge_set *set, const merge_state *h)
{
  int i;
  for (i = 0; i < set->count; i++)
    if (memcmp(&set->items[i], h, sizeof *h) == 0)
      return;
  if (set->count == HYPOTHESES) {
    chain_note("more than %u outcomes of the merge, the rest are dropped", HYPOTHESES, 0);
    return;
  }
  if (set->count == set->size) {
    set->size = set->size ? 2 * set->size : 8;
    set->items = (merge_state *)realloc(set->items, (size_t)set->size * sizeof(merge_state));
  }
  set->items[set->count++] = *h;
}

/* Run sets restart joining */
static void apply_run_sets(merge_state *h, int64_t cycle)
{
  int i;
  for (i = 0; i < m->run_set_count; i++)
    if (m->run_sets[i].cycle > h->run_set_seen && m->run_sets[i].cycle <= cycle) {
      h->joined = 0;
      h->run_set_seen = m->run_sets[i].cycle;
    }
}

/* Idle side: an s_chain word dropped at once while the upstream side is idle. EITHER is a word that
   is dropped whatever the timing, either at once or later from the queue. */
static int classify(const merge_state *h, const up_word *w)
{
  int idle;
  if (h->open) {
    idle = (h->chain & CHAIN_UP) ? 0 : 1;
  } else if (h->local_next < w->local_total) {
    const mon_entry *next = outcome_word(h, h->local_next);
    idle = next && (next->chain & CHAIN_UP) ? 0 : 2;
  } else if (w->busy == 2) {
    idle = 0;
  } else if (w->busy == 1) {
    idle = 2;
  } else if (!h->last_end_up || w->cycle > h->last_end + IDLE_SLACK) {
    idle = 1;
  } else {
    idle = 2;
  }
  if (idle == 1)
    return UP_IDLE;
  if (idle == 2)
    return UP_EITHER;
  return w->flush_drop ? UP_DROP : UP_QUEUED;
}

static void empty_queue(merge_state *h)
{
  h->dropped += (uint32_t)(h->up_queued - h->up_next);
  h->up_next = h->up_queued;
  reset_frame(h);
}

static void classify_words(merge_state *h, int64_t limit)
{
  size_t end = up_total();
  if (h->flushing)
    end = h->flush_up_total;
  while (h->up_queued < end) {
    const up_word *w = up_at(h->up_queued);
    int kind;
    if (w->cycle >= limit)
      break;
    kind = classify(h, w);
    h->last_accept = w->cycle;
    if (kind == UP_QUEUED) {
      h->up_queued++;
      continue;
    }
    empty_queue(h);
    h->up_queued++;
    h->up_next = h->up_queued;
    if (kind == UP_IDLE)
      h->idle_drops++;
    else if (kind == UP_EITHER)
      h->either_drops++;
    else
      h->dropped++;
  }
}

/* The next item of the queue, or 0 while it is not complete */
static int peek_item(const merge_state *h, up_item *item)
{
  const up_word *first, *second;
  memset(item, 0, sizeof *item);
  if (h->up_next >= h->up_queued)
    return 0;
  first = up_at(h->up_next);
  item->first = first->word;
  item->first_cycle = item->done_cycle = first->cycle;
  item->words = 1;
  item->tag = mon_tag(first->word);
  item->kind = ITEM_FORM;
  if (first->last) {
    item->kind = ITEM_END;
    item->good = word_good(first->word) && mon_kind(first->word) == 2;
    return 1;
  }
  if (!word_good(first->word) || mon_kind(first->word) != 0)
    return 1;
  if (!(first->word & BIT(MON_BITMAP_FOLLOWS))) {
    item->kind = ITEM_PACKET;
    return 1;
  }
  if (h->up_next + 1 >= h->up_queued)
    return 0;
  second = up_at(h->up_next + 1);
  if (second->last)
    return 1;
  item->words = 2;
  item->second = second->word;
  item->done_cycle = second->cycle;
  if (word_good(second->word) && mon_kind(second->word) == 1 && mon_tag(second->word) == item->tag)
    item->kind = ITEM_PACKET;
  return 1;
}

static void consume(merge_state *h, const up_item *item)
{
  h->up_next += (size_t)item->words;
  h->taken_cycle = item->done_cycle;
}

static void clear_lost(merge_state *h, int64_t cycle)
{
  if (h->lost) {
    h->lost = 0;
    h->lost_cleared = cycle;
  }
}

static void end_upstream(merge_state *h, const up_item *item)
{
  const up_word *before = up_at(h->up_next - 1);
  h->up_done = 1;
  h->end_first = item->first_cycle;
  h->end_previous = h->up_next > 0 && before ? before->cycle : NEVER;
}

/* Form faults of a frame whose tag was not known yet go to the event that merges or drops it */
static void settle_frame_form(merge_state *h)
{
  if (h->frame_form)
    h->faults |= BIT(CF_FORM);
  h->frame_form = 0;
}

/* One item for the event at the merge. Returns 1 when the merge took it and goes on, 0 when it
   stops: a packet of t waits to be sent, or the upstream side of t has ended. */
static int take_item(merge_state *h, const up_item *item)
{
  int t = h->tag;
  int d;

  apply_run_sets(h, item->done_cycle);

  if (item->kind == ITEM_FORM) {
    h->dropped += (uint32_t)item->words;
    if (h->dropping || h->frame_tag == t)
      h->faults |= BIT(CF_FORM);
    else
      h->frame_form = 1;
    consume(h, item);
    return 1;
  }

  /* a packet of another tag cuts the open frame, and an end word always ends it */
  if (item->kind == ITEM_PACKET && h->frame_tag >= 0 && item->tag != h->frame_tag) {
    if (h->dropping) {
      reset_frame(h);
    } else {
      if (h->joined)
        h->faults |= BIT(CF_TAG);
      h->frame_tag = -1;
      end_upstream(h, item);
      return 0;
    }
  }

  if (item->kind == ITEM_END) {
    if (h->dropping) {
      h->dropped++;
      if (!item->good)
        h->faults |= BIT(CF_FORM);
      consume(h, item);
      reset_frame(h);
      return 1;
    }
    if (h->frame_tag == t || !item->good) {
      /* the end of the frame of t, or a tagless bad end word of a frame without packets */
      settle_frame_form(h);
      if (!item->good) {
        h->faults |= BIT(CF_FORM);
        h->dropped++;
      } else if (item->tag != t) {
        h->faults |= BIT(CF_TAG);
      } else {
        uint32_t count = (item->first >> 8) & MON_ROADS_MAX;
        h->up_end_valid = 1;
        h->up_end = item->first;
        if (count != MON_ROADS_MAX && count != h->up_roads)
          h->faults |= BIT(CF_COUNT);
      }
      end_upstream(h, item);
      consume(h, item);
      reset_frame(h);
      return 0;
    }
  }

  if (h->frame_tag < 0) {
    d = (item->tag - t) & 0xFF;
    if (d == 0) {
      h->joined = 1;
      clear_lost(h, item->done_cycle);
      settle_frame_form(h);
      if (item->kind == ITEM_END) {
        h->up_end_valid = 1;
        h->up_end = item->first;
        if (((item->first >> 8) & MON_ROADS_MAX) != MON_ROADS_MAX &&
            ((item->first >> 8) & MON_ROADS_MAX) != h->up_roads)
          h->faults |= BIT(CF_COUNT);
        end_upstream(h, item);
        consume(h, item);
        reset_frame(h);
        return 0;
      }
      h->frame_tag = t;
      return 0;
    }
    if (d < 128) {
      /* ahead, so t is missing and the item waits for its own event */
      if (h->lost)
        h->faults |= BIT(CF_LOST);
      else if (h->joined)
        h->faults |= BIT(CF_TAG);
      clear_lost(h, item->done_cycle);
      end_upstream(h, item);
      return 0;
    }
    h->frame_tag = item->tag;
    h->dropping = 1;
    h->drop_flag = 1;
    settle_frame_form(h);
    if (item->kind == ITEM_END)
      h->frame_tag = -1;
  }

  if (h->dropping || item->kind == ITEM_END) {
    if (h->drop_flag && h->joined && !h->lost)
      h->faults |= BIT(CF_TAG);
    h->drop_flag = 0;
    h->dropped += (uint32_t)item->words;
    consume(h, item);
    if (item->kind == ITEM_END)
      reset_frame(h);
    return 1;
  }
  return 0;
}

/* The merge takes upstream items completed before the limit, until a packet of t waits or the
   upstream side of t has ended */
static void merge_upstream(merge_state *h, int64_t limit)
{
  up_item item;
  classify_words(h, limit);
  if (limit > h->limit)
    h->limit = limit;
  if (!h->open || !(h->chain & CHAIN_UP))
    return;
  while (!h->up_done && peek_item(h, &item) && item.done_cycle < limit)
    if (!take_item(h, &item))
      break;
}

/* A packet of the frame of t, complete before the limit, that the merge can send */
static int packet_ready(const merge_state *h, int64_t limit, up_item *item)
{
  if (!h->open || !(h->chain & CHAIN_UP) || h->up_done || h->dropping || h->frame_tag != h->tag)
    return 0;
  return peek_item(h, item) && item->kind == ITEM_PACKET && item->tag == h->tag && item->done_cycle < limit;
}

/* The newest cycle between the previous merged end-event word and the first input word of this
   event in which the upstream side was idle, or NEVER. The queue was emptied then. */
static int64_t idle_between(const merge_state *h, const mon_entry *e)
{
  int64_t from = h->last_end + IDLE_SLACK + 1, to = e->born - 1, newest = NEVER;
  int i;
  for (i = -1; i < m->busy_up_count; i++) {
    int64_t start = i < 0 ? NEVER : m->busy_up[i].cycle + 1;
    int64_t stop = i + 1 < m->busy_up_count ? m->busy_up[i + 1].cycle : LATER;
    uint32_t value = i < 0 ? 0 : m->busy_up[i].value;
    if (!value && later_of(start, from) <= earlier_of(stop, to))
      newest = earlier_of(stop, to);
  }
  return newest;
}

/* Queued words accepted up to a cycle are dropped */
static void drop_queued_until(merge_state *h, int64_t cycle)
{
  size_t first = h->up_next;
  while (h->up_next < h->up_queued && up_at(h->up_next)->cycle <= cycle)
    h->up_next++;
  if (h->up_next != first) {
    h->dropped += (uint32_t)(h->up_next - first);
    reset_frame(h);
  }
}

static int open_event(merge_state *h, const mon_entry *e, int64_t cycle)
{
  if (!e)
    return 0;
  if (!h->flushing)
    drop_queued_until(h, idle_between(h, e));
  h->open = 1;
  h->tag = mon_tag(e->word);
  h->chain = e->chain;
  h->born = e->born;
  h->ready = e->ready;
  h->up_done = !(e->chain & CHAIN_UP);
  h->up_end_valid = 0;
  h->up_end = 0;
  h->faults = 0;
  h->local_roads = 0;
  h->up_roads = 0;
  h->packet = 0;
  h->local_packets = 0;
  h->last_local_cycle = NEVER;
  h->local_floor = h->recent[OUT_DEPTH];
  h->last_up_cycle = NEVER;
  h->end_first = NEVER;
  h->end_previous = NEVER;
  h->taken_cycle = NEVER;
  h->lost_cleared = NEVER;
  h->lost_at_open = h->lost;
  apply_run_sets(h, cycle);
  if (!(e->chain & CHAIN_UP)) {
    empty_queue(h);
  } else if (h->frame_tag >= 0 && h->frame_tag != h->tag) {
    h->dropping = 1;
    h->drop_flag = 1;
  } else if (h->dropping) {
    h->drop_flag = 1;
  }
  return 1;
}

/* Timeout in force in a cycle */
static uint32_t timeout_at(int64_t cycle)
{
  return history_at(m->timeouts, m->timeout_count, cycle, CHAIN_TIMEOUT_RESET);
}

/* A CHAIN_TIMEOUT close at some cycle up to last, with the newest s_chain word accepted at
   quiet_from and the local end-event word at the merge from local_end on */
static int timeout_fits(int64_t quiet_from, int64_t local_end, int64_t last)
{
  int i;
  for (i = -1; i < m->timeout_count; i++) {
    int64_t from = i < 0 ? NEVER : m->timeouts[i].cycle + 1;
    int64_t to = i + 1 < m->timeout_count ? m->timeouts[i + 1].cycle : LATER;
    uint32_t value = i < 0 ? CHAIN_TIMEOUT_RESET : m->timeouts[i].value;
    int64_t first, final;
    if (value == 0)
      continue;
    first = later_of(later_of(quiet_from + (int64_t)value, local_end + (int64_t)value - 1), from);
    final = earlier_of(last, to);
    if (first <= final)
      return 1;
  }
  return 0;
}

/* Cycle of the first s_chain word after the outcome's queue that starts an item of t, or with
   local packets an item ahead of t */
static int64_t next_item_of(const merge_state *h, int ahead_too)
{
  size_t index;
  for (index = h->up_next; index < up_total(); index++) {
    const up_word *w = up_at(index);
    int d;
    if (!word_good(w->word) || mon_kind(w->word) == 1 || (mon_kind(w->word) == 2 && !w->last))
      continue;
    d = (mon_tag(w->word) - h->tag) & 0xFF;
    if (d == 0 || (ahead_too && d < 128)) {
      const up_word *next = up_at(index + 1);
      if (!w->last && (w->word & BIT(MON_BITMAP_FOLLOWS)) && next)
        return next->cycle;
      return w->cycle;
    }
  }
  return LATER;
}

/* Merged end-event word of an outcome whose upstream side of t has ended */
static uint32_t merged_end(const merge_state *h, uint32_t local_end, uint32_t faults)
{
  uint32_t count = saturate(h->local_roads + h->up_roads, 13);
  uint32_t word = (2u << 30) | (uint32_t)h->tag | (count << 8);
  word |= local_end & (BIT(MON_FLUSHED) | BIT(MON_ERROR));
  if (!(h->chain & CHAIN_UP))
    return local_end;
  if (h->up_end_valid)
    word |= h->up_end & (BIT(MON_FLUSHED) | BIT(MON_ERROR) | BIT(MON_CHAIN_ERROR));
  word |= faults << MON_FAULTS_LSB;
  if (faults)
    word |= BIT(MON_CHAIN_ERROR);
  return mon_parity(word);
}

static void close_event(merge_state *h, int64_t cycle)
{
  h->open = 0;
  h->local_next++;
  h->last_end = cycle;
  h->last_end_up = (h->chain & CHAIN_UP) != 0;
  h->packet = 0;
}

/* Cycle of the first s_chain word that the outcome has not yet taken into account, if it was
   accepted before the given cycle */
static int64_t next_word_cycle(const merge_state *s, int64_t before)
{
  const up_word *w = up_at(s->up_queued);
  if (!w || (s->flushing && s->up_queued >= s->flush_up_total))
    return LATER;
  return w->cycle < before ? w->cycle : LATER;
}

/* The merged end-event word of t, against every way the upstream side of t can have ended by then.
   The enumeration takes the upstream words one cycle at a time, so that a timeout or a lost close
   can come between any two of them. */
static void judge_end(const merge_state *h, const mon_entry *e, uint32_t got, int64_t cycle, merge_set *next)
{
  merge_state s = *h, option;
  int64_t local_end, local_late;

  if (!(h->chain & CHAIN_UP)) {
    if (got == e->word) {
      option = *h;
      close_event(&option, cycle);
      add_outcome(next, &option);
    }
    return;
  }

  local_end = later_of(e->ready, h->local_floor);
  local_late = h->local_packets ? earlier_of(h->last_local_cycle + END_HOP, cycle) : cycle;

  merge_upstream(&s, s.limit);
  for (;;) {
    up_item item;
    int64_t next_cycle;

    if (packet_ready(&s, s.limit, &item))
      return;

    if (s.up_done) {
      int64_t gap_from = later_of(local_late, later_of(s.end_previous, s.last_up_cycle + END_HOP));
      int64_t took = s.lost ? s.end_first : s.lost_cleared;
      uint32_t timeout = timeout_at(s.end_first);
      int forced = h->local_packets && timeout > 0 && s.end_first - gap_from > (int64_t)timeout + MUST_SLACK;
      int lost_late = h->local_packets && s.lost_at_open && took > local_late + MUST_SLACK;
      if (!forced && !lost_late && got == merged_end(&s, e->word, s.faults)) {
        option = s;
        close_event(&option, cycle);
        add_outcome(next, &option);
      }
      return;
    }

    next_cycle = next_word_cycle(&s, cycle);

    /* closed by the timeout before the next word */
    if (got == merged_end(&s, e->word, s.faults | BIT(CF_TIMEOUT)) &&
        timeout_fits(s.last_accept, local_end, earlier_of(next_cycle - 1, cycle))) {
      option = s;
      option.faults |= BIT(CF_TIMEOUT);
      option.lost = 1;
      close_event(&option, cycle);
      add_outcome(next, &option);
    }

    /* closed at once as lost */
    if (s.lost && got == merged_end(&s, e->word, s.faults | BIT(CF_LOST))) {
      int64_t from = later_of(local_end, s.taken_cycle);
      int64_t to = earlier_of(local_late, next_item_of(&s, h->local_packets));
      if (from <= to) {
        option = s;
        option.faults |= BIT(CF_LOST);
        close_event(&option, cycle);
        add_outcome(next, &option);
      }
    }

    if (next_cycle == LATER) {
      if (s.limit >= cycle)
        return;
      merge_upstream(&s, cycle);
    } else {
      merge_upstream(&s, next_cycle + 1);
    }
  }
}

static void judge_local(const merge_state *h, const mon_entry *e, uint32_t got, int last, int64_t cycle,
                        merge_set *next)
{
  merge_state option;
  if (!e || e->last || last || h->packet == 2 || got != e->word)
    return;
  if (h->packet == 1 && mon_kind(e->word) != 1)
    return;
  option = *h;
  merge_upstream(&option, cycle);
  option.local_next++;
  option.last_local_cycle = cycle;
  option.local_floor = h->recent[OUT_DEPTH - 1];
  option.local_packets = 1;
  if (mon_kind(e->word) == 0) {
    option.local_roads++;
    option.packet = (e->word & BIT(MON_BITMAP_FOLLOWS)) ? 1 : 0;
  } else {
    option.packet = 0;
  }
  add_outcome(next, &option);
}

/* An upstream packet taken once the local end-event word has certainly reached the merge: a
   timeout or a lost close must have come first when it came too late */
static int packet_too_late(const merge_state *h, const mon_entry *e, const up_item *item)
{
  const up_word *before = up_at(h->up_next - 1);
  int64_t local_late, gap_from;
  uint32_t timeout;
  if (!e || !e->last || !h->local_packets)
    return 0;
  local_late = h->last_local_cycle + END_HOP;
  if (h->lost_at_open && h->lost_cleared > local_late + MUST_SLACK)
    return 1;
  gap_from = later_of(local_late, h->last_up_cycle + END_HOP);
  if (h->up_next > 0 && before)
    gap_from = later_of(gap_from, before->cycle);
  timeout = timeout_at(item->first_cycle);
  return timeout > 0 && item->first_cycle - gap_from > (int64_t)timeout + MUST_SLACK;
}

static void judge_upstream(const merge_state *h, const mon_entry *e, uint32_t got, int last, int64_t cycle,
                           merge_set *next)
{
  merge_state option = *h;
  up_item item;
  int64_t limit = cycle - UP_LATENCY + 1;
  if (last || h->packet == 1)
    return;
  if (h->flushing && limit > h->flush_cycle)
    limit = h->flush_cycle;
  if (h->packet == 2) {
    if (got != h->pending_bitmap)
      return;
    merge_upstream(&option, limit);
    option.packet = 0;
    option.last_up_cycle = cycle;
    add_outcome(next, &option);
    return;
  }
  merge_upstream(&option, limit);
  if (!packet_ready(&option, limit, &item) || got != item.first || packet_too_late(&option, e, &item))
    return;
  consume(&option, &item);
  option.up_roads++;
  option.roads++;
  option.last_up_cycle = cycle;
  if (item.words == 2) {
    option.packet = 2;
    option.pending_bitmap = item.second;
  }
  add_outcome(next, &option);
}

/* End of a flush: the local words dropped by it are passed, and the merge starts over */
static void flush_reset(merge_state *h)
{
  h->flushing = 0;
  h->flush_held = 0;
  h->open = 0;
  h->packet = 0;
  h->up_next = h->up_queued = h->flush_up_total;
  reset_frame(h);
  h->joined = 0;
  h->lost = 0;
  h->local_next = h->flush_resume;
}

/* Some word is still owed after a flush: the held beat, the rest of a packet or the closing word */
static int flush_owes(const merge_state *h)
{
  return h->flushing && (h->flush_held || h->open);
}

static int chain_flushing(void)
{
  int i;
  for (i = 0; i < m->outcomes.count; i++)
    if (m->outcomes.items[i].flushing)
      return 1;
  return 0;
}

static uint32_t closing_word(const merge_state *h)
{
  return mon_parity((2u << 30) | (uint32_t)h->tag | (saturate(h->local_roads + h->up_roads, 13) << 8) |
                    BIT(MON_FLUSHED));
}

/* One word through the merge as it stood at the given cycle */
static void judge_merge(const merge_state *h, const mon_entry *e, uint32_t got, int last, int64_t cycle,
                        merge_set *next)
{
  merge_state start = *h;
  if (!start.open) {
    classify_words(&start, cycle - UP_LATENCY + 1);
    if (!open_event(&start, e, cycle))
      return;
  }
  judge_local(&start, e, got, last, cycle, next);
  judge_upstream(&start, e, got, last, cycle, next);
  if (last && start.packet == 0 && e && e->last)
    judge_end(&start, e, got, cycle, next);
}

/* After a flush: the closing word of an open frame between packets, or a word that the merge had
   sent by the flush cycle. A frame that such a word closes leaves two outcomes, one that has ended
   the flush and one that may still send words of the next event in flight. */
static void judge_flushed(const merge_state *h, uint32_t got, int last, int64_t cycle, merge_set *next)
{
  merge_set sent = {NULL, 0, 0};
  int i;

  if (h->open && h->packet == 0 && !h->flush_held && last && got == closing_word(h)) {
    merge_state option = *h;
    flush_reset(&option);
    option.last_end = cycle;
    add_outcome(next, &option);
  }

  judge_merge(h, outcome_word(h, h->local_next), got, last, earlier_of(cycle, h->flush_cycle), &sent);
  for (i = 0; i < sent.count; i++) {
    merge_state *option = &sent.items[i];
    option->flush_held = 0;
    if (!option->open) {
      merge_state ended = *option;
      flush_reset(&ended);
      ended.last_end = cycle;
      add_outcome(next, &ended);
      if (!outcome_word(option, option->local_next))
        continue;
    }
    add_outcome(next, option);
  }
  free(sent.items);
}

static void judge_word(const merge_state *h, uint32_t got, int last, int64_t cycle, merge_set *next)
{
  if (h->flushing)
    judge_flushed(h, got, last, cycle, next);
  else
    judge_merge(h, local_word(h->local_next), got, last, cycle, next);
}

/* Local words that every outcome has passed leave the queue, and so do upstream words */
static void trim_queues(void)
{
  size_t local_min = local_total(), up_min = up_total();
  int i;
  for (i = 0; i < m->outcomes.count; i++) {
    if (m->outcomes.items[i].local_next < local_min)
      local_min = m->outcomes.items[i].local_next;
    if (m->outcomes.items[i].up_next < up_min)
      up_min = m->outcomes.items[i].up_next;
    if (m->outcomes.items[i].flushing && m->outcomes.items[i].flush_up_total < up_min)
      up_min = m->outcomes.items[i].flush_up_total;
  }
  while (m->mon_popped < local_min && QUEUE_COUNT(&m->mon) > 0) {
    uint32_t word;
    int last;
    pop_mon(&word, &last);
  }
  while (m->up_popped < up_min && QUEUE_COUNT(&m->upstream) > 0) {
    m->upstream.head++;
    m->up_popped++;
  }
  if (!chain_flushing())
    m->flushed.head = m->flushed.tail = 0;
}

/* What the outcome would send next, for the message of a refusal and for a pop after a flush. A
   flushing outcome that owes nothing expects no word. */
static void expected_word(const merge_state *h, int64_t cycle, uint32_t *expected, int *expected_last)
{
  merge_state s = *h;
  const mon_entry *e;
  up_item item;
  *expected = 0;
  *expected_last = 0;
  if (s.flushing) {
    if (!flush_owes(&s))
      return;
    if (s.open && s.packet == 0 && !s.flush_held) {
      *expected = closing_word(&s);
      *expected_last = 1;
      return;
    }
    cycle = earlier_of(cycle, s.flush_cycle);
  }
  if (s.packet == 2) {
    *expected = s.pending_bitmap;
    return;
  }
  e = outcome_word(&s, s.local_next);
  if (!s.open && !open_event(&s, e, cycle))
    return;
  if (e && (!e->last || !(s.chain & CHAIN_UP))) {
    *expected = e->word;
    *expected_last = e->last;
    return;
  }
  merge_upstream(&s, cycle);
  if (packet_ready(&s, cycle, &item)) {
    *expected = item.first;
    return;
  }
  if (e) {
    *expected = merged_end(&s, e->word, s.faults);
    *expected_last = 1;
  }
}

/* The fields of a refused end-event word that differ from those the first outcome expects */
static void end_note(uint32_t got, uint32_t expected)
{
  static const char *const names[] = {"tag", "count", "flushed", "error", "chain error", "CHAIN_FORM",
                                      "CHAIN_TAG", "CHAIN_TIMEOUT", "CHAIN_COUNT", "CHAIN_LOST", "parity"};
  static const int lsb[] = {0, 8, 21, 22, 23, 24, 25, 26, 27, 28, 29};
  static const int width[] = {8, 13, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  size_t used;
  int i;
  if (chain_message[0])
    return;
  snprintf(chain_message, sizeof chain_message,
           "end-event word %08x allowed by no outcome of the merge, the first of which differs in",
           (unsigned)got);
  for (i = 0; i < 11; i++) {
    uint32_t mask = (1u << width[i]) - 1;
    uint32_t seen = (got >> lsb[i]) & mask, want = (expected >> lsb[i]) & mask;
    used = strlen(chain_message);
    if (seen != want)
      snprintf(chain_message + used, sizeof chain_message - used, " %s %u (expected %u)", names[i],
               (unsigned)seen, (unsigned)want);
  }
}

/* One m_mon word against the outcomes of the working instance. Returns how many stay. */
static int judge_mon(uint32_t got, int last, int64_t cycle, uint32_t *expected, int *expected_last)
{
  merge_set next = {NULL, 0, 0};
  int i;

  now = later_of(now, cycle);
  if (m->outcomes.count == 0)
    start_outcomes();
  expected_word(&m->outcomes.items[0], cycle, expected, expected_last);
  for (i = 0; i < m->outcomes.count; i++)
    judge_word(&m->outcomes.items[i], got, last, cycle, &next);
  if (next.count == 0) {
    free(next.items);
    if (!local_word(m->outcomes.items[0].local_next) && !m->outcomes.items[0].flushing)
      chain_note("m_mon word %08x with no local word left in the model", got, 0);
    else if (m->outcomes.items[0].flushing && m->outcomes.items[0].packet != 0 && mon_kind(got) == 2)
      chain_note("end-event word %08x after a flush splits a packet, expected %08x", got, *expected);
    else if (mon_kind(got) == 2 && mon_kind(*expected) == 2)
      end_note(got, *expected);
    else
      chain_note("m_mon word %08x is allowed by no outcome of the merge, expected %08x", got, *expected);
    return 0;
  }
  free(m->outcomes.items);
  m->outcomes = next;

  /* A word sent after a flush left the merge before it, so it gives no bound on later words */
  for (i = 0; i < m->outcomes.count; i++) {
    merge_state *h = &m->outcomes.items[i];
    if (h->flushing)
      continue;
    memmove(h->recent + 1, h->recent, OUT_DEPTH * sizeof h->recent[0]);
    h->recent[0] = cycle;
  }

  /* a merged end-event word sets the chain flags */
  if (last && mon_kind(got) == 2) {
    uint32_t faults = (got >> MON_FAULTS_LSB) & 0x1F;
    int c;
    m->sticky |= faults << F_CHAIN_LSB;
    for (c = 0; c < CHAIN_FAULTS; c++)
      if (faults & BIT(c))
        m->counter[C_CHAIN_FLAG + c]++;
  }
  trim_queues();
  return m->outcomes.count;
}

/* A word accepted on s_chain */
static void take_chain_word(uint32_t word, int last, int64_t cycle)
{
  up_word w;
  now = later_of(now, cycle);
  memset(&w, 0, sizeof w);
  w.word = word;
  w.last = last;
  w.cycle = cycle;
  w.busy = datapath_busy();
  w.local_total = local_total();
  w.flush_drop = m->flush_drop;
  if (last)
    m->flush_drop = 0;
  m->frame_open = !last;
  m->last_chain_word = cycle;
  if (m->outcomes.count == 0)
    start_outcomes();
  QUEUE_PUSH(&m->upstream, up_word, w);
}

/* A flush empties the local queue and drops the s_chain words so far. The dropped local words are
   kept for the outcomes that go on after the flush, which are those with a frame open or a beat
   held on m_mon, and every other outcome starts over at once. An outcome still sending the words
   of an earlier flush goes on with them. With closing_only the port has already sent what it
   would, so an open frame can only be closed. Returns 1 when some outcome owes a word. */
static int flush_monitor(int mon_held, int closing_only)
{
  int i, owed = 0;
  size_t end;

  if (!chain_flushing() || m->flushed_first + QUEUE_COUNT(&m->flushed) != m->mon_popped) {
    m->flushed.head = m->flushed.tail = 0;
    m->flushed_first = m->mon_popped;
  }
  while (QUEUE_COUNT(&m->mon) > 0) {
    QUEUE_PUSH(&m->flushed, mon_entry, m->mon.items[m->mon.head]);
    m->mon.head++;
    m->mon_popped++;
  }
  end = m->mon_popped;

  for (i = 0; i < m->outcomes.count; i++) {
    merge_state *h = &m->outcomes.items[i];
    if (flush_owes(h)) {
      h->flush_resume = end;
      owed = 1;
      continue;
    }
    if (h->flushing)
      flush_reset(h);
    h->flush_held = mon_held && !closing_only;
    h->flush_cycle = now;
    h->flush_up_total = up_total();
    h->flush_limit = closing_only ? h->local_next : end;
    h->flush_resume = end;
    h->flushing = h->flush_held || h->open;
    owed |= h->flushing;
    if (!h->flushing)
      flush_reset(h);
  }
  m->flush_drop = m->frame_open;
  return owed;
}

/* A pop after a flush takes the shortest way through the words owed: the held beat, the rest of
   its packet and the closing word. When no outcome allows that word, every flush ends. */
static void pop_flushed(const merge_state *owing, uint32_t *word, int *last)
{
  merge_set next = {NULL, 0, 0}, kept = {NULL, 0, 0};
  int i;

  expected_word(owing, now, word, last);
  for (i = 0; i < m->outcomes.count; i++)
    judge_word(&m->outcomes.items[i], *word, *last, now, &next);
  if (next.count == 0) {
    for (i = 0; i < m->outcomes.count; i++)
      if (m->outcomes.items[i].flushing)
        flush_reset(&m->outcomes.items[i]);
    free(next.items);
    return;
  }

  /* a pop leaves no word for an outcome that owes nothing */
  for (i = 0; i < next.count; i++) {
    if (next.items[i].flushing && !flush_owes(&next.items[i]))
      flush_reset(&next.items[i]);
    add_outcome(&kept, &next.items[i]);
  }
  free(next.items);
  free(m->outcomes.items);
  m->outcomes = kept;
}

/* A pop outside the judge, which the outcomes follow, frame by frame. After a flush it gives the
   words owed first. */
static void pop_local(uint32_t *word, int *last)
{
  const mon_entry *e = local_word(m->mon_popped);
  int chain = e ? e->chain : 0;
  int i;

  for (i = 0; i < m->outcomes.count; i++)
    if (flush_owes(&m->outcomes.items[i])) {
      pop_flushed(&m->outcomes.items[i], word, last);
      if (!chain_flushing())
        m->flushed.head = m->flushed.tail = 0;
      return;
    }
  for (i = 0; i < m->outcomes.count; i++)
    if (m->outcomes.items[i].flushing)
      flush_reset(&m->outcomes.items[i]);
  m->flushed.head = m->flushed.tail = 0;

  pop_mon(word, last);
  for (i = 0; i < m->outcomes.count; i++) {
    merge_state *h = &m->outcomes.items[i];
    if (h->local_next >= m->mon_popped)
      continue;
    h->local_next = m->mon_popped;
    if (*last) {
      h->open = 0;
      h->packet = 0;
      continue;
    }
    if (!h->open) {
      h->open = 1;
      h->tag = mon_tag(*word);
      h->chain = chain;
      h->local_roads = 0;
      h->up_roads = 0;
    }
    h->packet = 0;
    if (mon_kind(*word) == 0) {
      h->local_roads++;
      h->packet = (*word & BIT(MON_BITMAP_FOLLOWS)) ? 1 : 0;
    }
  }
}

/* Outcomes after the words up to a read: the idle side drops its queue once no local event is
   left */
static void settle_outcome(merge_state *h, int64_t limit)
{
  merge_upstream(h, limit);
  if (!h->open && !h->flushing && h->local_next >= local_total() && !datapath_busy() &&
      limit > h->last_end + IDLE_SLACK + 1)
    empty_queue(h);
}

static int chain_register(uint32_t addr)
{
  addr &= 0xFFC;
  return addr == 0x048 || addr == 0x04C || addr == 0x100 + 4 * C_CHAIN_DROPPED ||
         addr == 0x100 + 4 * C_CHAIN_IDLE_DROPS || addr == 0x100 + 4 * C_CHAIN_ROADS;
}

/* A read sees the words accepted three or more cycles before it */
static void settled(merge_state *s, const merge_state *h, int64_t limit)
{
  *s = *h;
  apply_run_sets(s, limit);
  settle_outcome(s, limit);
}

static uint32_t chain_value(const merge_state *s, uint32_t addr)
{
  switch (addr & 0xFFC) {
  case 0x048:
    return m->active_chain | ((uint32_t)s->lost << 16) | ((uint32_t)s->joined << 17) |
           ((uint32_t)m->frame_open << 18);
  case 0x04C:
    return 0;
  case 0x100 + 4 * C_CHAIN_DROPPED:
    return s->dropped;
  case 0x100 + 4 * C_CHAIN_IDLE_DROPS:
    return s->idle_drops;
  default:
    return s->roads;
  }
}

/* CHAIN_LEVEL is not modelled and reads 0 */
static uint32_t chain_read(uint32_t addr)
{
  merge_state s;
  settled(&s, &m->outcomes.items[0], now - 2);
  return chain_value(&s, addr);
}

/* Some outcome allows the value within what the timing leaves open: the counters anywhere from
   what is certain at the read to what may have happened by then, and CHAIN_STATUS[17:16] while a
   merge may be in progress, [18] just after a word. Returns the lowest expected value. */
static int chain_allows(uint32_t addr, uint32_t value, uint32_t mask, uint32_t *expected)
{
  int i, allowed = 0;
  int busy = events_waiting() || QUEUE_COUNT(&m->mon) > 0;
  for (i = 0; i < m->outcomes.count; i++) {
    merge_state low, high;
    uint32_t floor, ceiling, queued;
    settled(&low, &m->outcomes.items[i], now - 2);
    settled(&high, &m->outcomes.items[i], now + 1);
    busy |= high.open || high.flushing;
    floor = chain_value(&low, addr);
    if (i == 0)
      *expected = floor;
    if ((addr & 0xFFC) != 0x048 && (addr & 0xFFC) != 0x04C)
      floor = floor > low.clear_slack ? floor - low.clear_slack : 0;
    queued = (uint32_t)(up_total() - high.up_next);
    switch (addr & 0xFFC) {
    case 0x048: {
      uint32_t care = mask;
      if (busy)
        care &= ~(BIT(16) | BIT(17));
      if (now - m->last_chain_word <= STATUS_SLACK)
        care &= ~BIT(18);
      allowed |= ((chain_value(&high, addr) ^ value) & care) == 0;
      continue;
    }
    case 0x04C:
      allowed |= ((floor ^ value) & mask) == 0;
      continue;
    case 0x100 + 4 * C_CHAIN_DROPPED:
      ceiling = high.dropped + high.either_drops + queued;
      break;
    case 0x100 + 4 * C_CHAIN_IDLE_DROPS:
      ceiling = high.idle_drops + high.either_drops + queued;
      break;
    default:
      ceiling = high.roads + queued;
      break;
    }
    if (mask != 0xFFFFFFFFu)
      allowed |= ((floor ^ value) & mask) == 0;
    else
      allowed |= value >= floor && value <= ceiling;
  }
  return allowed;
}

/* Calls on the working instance */

static int take_seen_commit(int gen, int tag)
{
  int i;
  for (i = 0; i < m->waiting_count; i++)
    if (m->waiting[i].mode.gen == (gen & 0xFF) &&
        (!m->waiting[i].by_tag || m->waiting[i].tag == (tag & 0xFF))) {
      int expected = m->expected_tag;
      m->expected_tag = tag & 0xFF;
      apply_commit(i);
      m->expected_tag = expected;
      return 1;
    }
  return 0;
}

static int resolve_event(int gen)
{
  int i, result = -1;

  if (!m->blocked)
    return -2;
  m->decision = -1;
  if ((gen & 0xFF) == m->active.gen) {
    result = 0;
  } else {
    for (i = 0; i < m->waiting_count; i++)
      if (commit_eligible(i) && m->waiting[i].mode.gen == (gen & 0xFF)) {
        m->decision = i;
        result = 1;
      }
  }
  m->blocked = 0;
  advance();
  return result;
}

/* The chain counters restart as well. Words accepted before the clear that the outcomes have not
   yet taken may have been counted before it, so they widen the range that a read allows. */
static void clear_counters(void)
{
  int i;
  memset(m->counter, 0, sizeof m->counter);
  for (i = 0; i < m->outcomes.count; i++) {
    merge_state *h = &m->outcomes.items[i];
    h->dropped = h->idle_drops = h->either_drops = h->roads = 0;
    h->clear_slack = (uint32_t)(up_total() - h->up_next);
  }
}

static void write_register(uint32_t addr, uint32_t data, int keep_tag)
{
  switch (addr & 0xFFC) {
  case 0x008: {
    int run = (int)(data & 1);
    int l;
    if (m->run && !run)
      stop_run();
    if (!m->run && run) {
      m->active_chain = m->chain;
      history_add(m->run_sets, &m->run_set_count, now, 0);
      /* A stop that drained every layer forgets the expected tag, and the copy made for the
         block that has not yet reached that state keeps it. The tags pushed before, the cut tags
         and the six-layer events of layers 6 and 7 are forgotten with it, so that the new run is
         judged on its own words. */
      if (stop_drained()) {
        if (keep_tag) {
          m->kept_tags++;
        } else {
          m->expected_valid = 0;
          m->newest_valid = 0;
          for (l = 0; l < LAYERS; l++) {
            layer_state *ls = &m->layer[l];
            ls->pushed_any = 0;
            ls->late = 0;
            ls->quiet_count = 0;
            ls->end_seen = 0;
            ls->end_tag = 0;
            ls->passed = 0;
          }
          m->stop_valid = 0;
        }
      }
      m->provisional = 0;
      m->held = 0;
    }
    m->run = run;
    note_busy_up();
    if (data & 3)
      selftest_abort();
    if (data & 4)
      clear_counters();
    break;
  }
  case 0x010:
    m->sticky &= ~data;
    break;
  case 0x014:
    m->irq_mask = data;
    break;
  case 0x040:
    m->chain = data & CHAIN_MASK;
    break;
  case 0x044:
    m->chain_timeout = data & CHAIN_TIMEOUT_MASK;
    history_add(m->timeouts, &m->timeout_count, now, m->chain_timeout);
    break;
  case 0x018:
    m->freeze_mask = data;
    break;
  case 0x01C:
    m->timeout = data & 0xFFFF;
    break;
  case 0x020:
    m->shadow0 = data & 0x0FFFFFFFu;
    break;
  case 0x024:
    m->shadow1 = data & 0x01FFFFFFu;
    break;
  case 0x0E0:
    selftest_write(data);
    break;
  case 0x028: {
    commit_entry entry;
    m->generation = (m->generation + 1) & 0xFF;
    m->pending.mode0 = m->shadow0;
    m->pending.mode1 = m->shadow1;
    m->pending.gen = m->generation;
    m->pending_valid = 1;
    m->pending_by_tag = (int)((data >> 8) & 1);
    m->pending_tag = (int)(data & 0xFF);
    m->last_commit_by_tag = m->pending_by_tag;
    m->last_commit_tag = m->pending_tag;
    m->last_commit_taken = 0;
    entry.mode = m->pending;
    entry.by_tag = m->pending_by_tag;
    entry.tag = m->pending_tag;
    /* Alone, a new commit replaces the pending one at once */
    if (!chip->resolve_external)
      m->waiting_count = 0;
    if (m->waiting_count == COMMIT_QUEUE) {
      memmove(m->waiting, m->waiting + 1, (COMMIT_QUEUE - 1) * sizeof m->waiting[0]);
      m->waiting_count--;
    }
    m->waiting[m->waiting_count++] = entry;
    break;
  }
  default:
    break;
  }
  advance();
}

static int pushed_since_forget(void)
{
  int l;
  for (l = 0; l < LAYERS; l++)
    if (m->layer[l].pushed_any)
      return 1;
  return 0;
}

static void take_hit(int layer, uint32_t data, int tag, int last, int new_cycle)
{
  layer_state *ls = &m->layer[layer & 7];
  int boundary = !ls->in_event;
  int stopped = !m->run && m->stop_valid && !stop_drained();
  int push = 0;
  in_word w;

  ls->in_event = !last;
  tag &= 0xFF;
  if (boundary)
    ls->first_tag = tag;
  if (new_cycle)
    m->newest_base = m->newest_tag;

  /* Idle traffic after a stop leaves no end tag. The model forgets E only at the next run set, and
     the end tags taken in between go with it. A tag that reads as before a known E is not taken,
     so a port far ahead of a waiting event keeps a tag at or after it. */
  if (last && (m->run || pushed_since_forget()) &&
      !(m->expected_valid && ((ls->first_tag - m->expected_tag) & 0xFF) >= 128)) {
    ls->end_seen = 1;
    ls->end_tag = ls->first_tag;
    ls->end_early = !m->expected_valid;
    age_end_tags();
  }

  if (m->run) {
    if (boundary)
      ls->push = 1;
    push = ls->push;
  } else if (stopped) {
    int d = (tag - m->stop_tag) & 0xFF;
    int before = d == 0 || d >= 128;
    int stop_last = last && (d == 0 || ls->first_tag == m->stop_tag);

    /* A layer out of push mode joins at a boundary word at or before S until it passes S */
    if (!ls->push && boundary && before && !ls->passed)
      ls->push = 1;

    /* A later word is dropped, and the layer stays in push mode up to the tlast of S. That tlast is
       dropped as well when its own tag is later. */
    if (ls->push) {
      push = before;
      if (stop_last) {
        ls->push = 0;
        ls->passed = 1;
      }
    } else if (stop_last || !before) {
      ls->passed = 1;
    }
  }

  if (!push) {
    if (m->run) {
      m->join_drops++;
    } else {
      m->counter[9]++;
      if (last)
        advance();
    }
    return;
  }

  /* A pushed word after S moves it, which undoes every layer's passing. S is taken again at the
     next clear. */
  if (m->stop_valid && ((tag - m->stop_tag) & 0xFF) >= 1 && ((tag - m->stop_tag) & 0xFF) < 128) {
    int l;
    for (l = 0; l < LAYERS; l++)
      m->layer[l].passed = 0;
    m->stop_valid = 0;
  }

  memset(&w, 0, sizeof w);
  w.data = data;
  w.tag = tag;
  w.last = last;
  w.cycle = now;
  QUEUE_PUSH(&ls->fifo, in_word, w);
  /* The newest tag moves only forward, so a restart behind a kept E leaves it in place. Every push
     of a cycle is measured from the newest tag before that cycle, or in the first cycle after a
     reset, flush or forget from the lowest pushing layer's tag, and the one furthest ahead wins. */
  if (!m->newest_valid) {
    m->newest_valid = 1;
    m->newest_tag = tag;
    m->newest_base = tag;
  } else {
    int lead = (tag - m->newest_base) & 0xFF;
    if (lead >= 1 && lead < 128 && lead > ((m->newest_tag - m->newest_base) & 0xFF))
      m->newest_tag = tag;
  }
  ls->pushed_any = 1;
  ls->last_tag = tag;
  ls->last_own_end = last;
  ls->last_first_end = last;
  ls->last_first = ls->first_tag;
  age_last_ends();
  advance();
}

static void close_by_timeout(int layer)
{
  event_state *ev = &m->event;
  layer &= 7;
  if (!ev->started || !(ev->active & BIT(layer)) || (ev->finished & BIT(layer)))
    return;
  close_layer(layer);
  advance();
}

static void plan_cut(int layer, int tag, int words)
{
  cut_entry entry;
  int index;
  layer &= 7;
  tag &= 0xFF;
  index = cut_find(layer, tag);
  if (index >= 0)
    cut_remove(index);
  if (m->cut_count == CUT_QUEUE)
    cut_remove(0);
  entry.layer = layer;
  entry.tag = tag;
  entry.words = words;
  m->cuts[m->cut_count++] = entry;
  advance();
}

static int cancel_cuts(int tag)
{
  int i, removed = 0;
  for (i = m->cut_count - 1; i >= 0; i--)
    if (m->cuts[i].tag == (tag & 0xFF)) {
      cut_remove(i);
      removed++;
    }
  return removed;
}

static void flush_stream_track(int held)
{
  int open = m->track_open, tag = m->track_open_tag, gen = m->track_open_gen;
  size_t keep = 0;
  if (held && QUEUE_COUNT(&m->tracks) > 0) {
    track_entry *e = &m->tracks.items[m->tracks.head];
    keep = 1;
    open = !e->last;
    tag = e->tag;
    gen = e->gen;
  }
  m->tracks.tail = m->tracks.head + keep;
  if (open) {
    uint32_t zero[8] = {0, 0, 0, 0, 0, 0, 0, 0};
    emit_end(tag, gen, BIT(F_FLUSHED), zero);
  }
}

static void flush_ingress(int track_held, int mon_held)
{
  int l;

  selftest_abort();
  flush_stream_track(track_held);
  flush_monitor(mon_held, 0);

  for (l = 0; l < LAYERS; l++) {
    layer_state *ls = &m->layer[l];
    ls->fifo.head = ls->fifo.tail = 0;
    ls->push = 0;
    ls->passed = 0;
    ls->pushed_any = 0;
    ls->late = 0;
    ls->quiet_count = 0;
    ls->end_seen = 0;
    ls->end_tag = 0;
  }
  memset(&m->event, 0, sizeof m->event);
  m->provisional = 0;
  m->held = 0;
  m->expected_valid = 0;
  m->newest_valid = 0;
  m->stop_valid = 0;
  m->join_drops = 0;
  m->late_drops = 0;
  m->cut_count = 0;
  m->blocked = 0;
  m->decision = -2;
}

static int close_track_frame(void)
{
  flush_stream_track(0);
  return QUEUE_COUNT(&m->tracks) > 0;
}

static int close_mon_frame(void)
{
  return flush_monitor(0, 1);
}

static int sync_after_flush(int active_gen, uint32_t commit_read)
{
  int i, result = -1;
  active_gen &= 0xFF;
  if (active_gen == m->active.gen)
    result = 0;
  for (i = 0; i < m->waiting_count && result < 0; i++)
    if (m->waiting[i].mode.gen == active_gen) {
      apply_commit(i);
      result = 1;
    }
  if (result == 1 && m->last_commit_taken && ((commit_read >> 10) & 1))
    m->last_commit_taken_tag = (int)((commit_read >> 24) & 0xFF);
  return result;
}

static void pop_track(uint32_t word[8], int *last)
{
  track_entry *e;
  int f;

  if (QUEUE_COUNT(&m->tracks) == 0) {
    memset(word, 0, 8 * sizeof word[0]);
    *last = 0;
    return;
  }
  e = &m->tracks.items[m->tracks.head++];
  if (e->last) {
    m->sticky |= e->flags;
    set_bits(e->word, 48, 32, m->sticky);
    m->counter[0]++;
    for (f = 0; f < 8; f++)
      m->counter[1 + f] += e->counts[f];
    for (f = 0; f < EVENT_FLAG_COUNT; f++)
      if (e->flags & BIT(f))
        m->counter[10 + f]++;
    m->track_open = 0;
  } else {
    if (!m->track_open) {
      m->track_open_tag = e->tag;
      m->track_open_gen = e->gen;
    }
    m->track_open = 1;
  }
  memcpy(word, e->word, 8 * sizeof word[0]);
  *last = e->last;
}

static void pop_mon(uint32_t *word, int *last)
{
  mon_entry *e;
  if (QUEUE_COUNT(&m->mon) == 0) {
    *word = 0;
    *last = 0;
    return;
  }
  e = &m->mon.items[m->mon.head++];
  m->mon_popped++;
  *word = e->word;
  *last = e->last;
}

static uint32_t read_register(uint32_t addr)
{
  addr &= 0xFFC;
  if (addr >= 0x100 && addr < 0x100 + 4 * COUNTERS && !chain_register(addr))
    return m->counter[(addr - 0x100) / 4];
  switch (addr) {
  case 0x000:
    return ID_VALUE;
  case 0x004:
    return (uint32_t)m->num_banks | ((uint32_t)m->bank_patterns << 8);
  case 0x008:
    return (uint32_t)m->run;
  case 0x00C: {
    /* E reads 0 while it is not known, and a drained stop has already forgotten it */
    int known = m->expected_valid && (m->run || !stop_drained());
    return ((uint32_t)m->pending_valid << 1) | ((uint32_t)m->st.busy << 7) | ((uint32_t)m->active.gen << 8) |
           ((uint32_t)m->generation << 16) | ((uint32_t)(known ? m->expected_tag : 0) << 24);
  }
  case 0x010:
    return m->sticky;
  case 0x014:
    return m->irq_mask;
  case 0x018:
    return m->freeze_mask;
  case 0x01C:
    return m->timeout;
  case 0x020:
    return m->shadow0;
  case 0x024:
    return m->shadow1;
  case 0x028:
    return (uint32_t)m->last_commit_tag | ((uint32_t)m->last_commit_by_tag << 8) |
           ((uint32_t)m->pending_valid << 9) | ((uint32_t)m->last_commit_taken << 10) |
           (m->last_commit_taken ? (uint32_t)m->last_commit_taken_tag << 24 : 0);
  case 0x030:
    return m->pending.mode0;
  case 0x034:
    return m->pending.mode1;
  case 0x038:
    return m->active.mode0;
  case 0x03C:
    return m->active.mode1;
  case 0x040:
    return m->chain;
  case 0x044:
    return m->chain_timeout;
  case 0x048:
  case 0x04C:
  case 0x15C:
  case 0x160:
  case 0x164:
    return chain_read(addr);
  case 0x0E0:
    return m->st.first | (m->st.count << 16);
  case 0x0E4:
    return m->st.current | ((uint32_t)m->st.busy << 16) | ((uint32_t)m->st.done << 17) |
           ((uint32_t)m->st.pass << 18) | ((uint32_t)m->st.refused << 19) | ((uint32_t)m->st.aborted << 20) |
           ((uint32_t)m->st.lost << 21);
  case 0x0E8:
    return m->st.errors;
  case 0x0EC:
    /* the next record only when it must still be kept */
    if (m->st.started && !m->st.busy && !m->st.drained && m->st.next_read < m->st.ended_total &&
        m->st.next_read < SELFTEST_FIFO)
      return selftest_word(&m->st.records.items[m->st.next_read]);
    return 0;
  default:
    return 0;
  }
}

static int irq_line(void)
{
  return (m->sticky & m->irq_mask) != 0;
}

/* Pattern bank as loaded and upset, for the check-pattern reference */

int tak_model_pattern(int address, uint32_t words[8])
{
  int l;
  if (address < 0 || address >= PATTERNS)
    return 0;
  for (l = 0; l < LAYERS; l++)
    words[l] = tables->pattern[address][l];
  return tables->enabled[address];
}

/* Model instances

   Where the specification leaves an outcome open, the model runs one instance per outcome. A run
   set after a stop whose words have all been taken is such a case: the block forgets the expected
   tag once those words have left its FIFOs and the event has closed, and no delay is given for
   that. Instance 0 is the working state m and the others wait in spare slots. Every call below acts
   on every live instance, and a word or register that the block shows drops the instances that
   predicted something else. */

static model_state swap_space;

static int instance_total(void)
{
  return chip->spares + 1;
}

static model_state *instance(int index)
{
  return index == 0 ? m : &chip->spare[index - 1];
}

/* Exchanges an instance with the working state, so a second call undoes the first */
static void swap_instance(int index)
{
  if (index == 0)
    return;
  memcpy(&swap_space, m, sizeof *m);
  memcpy(m, &chip->spare[index - 1], sizeof *m);
  memcpy(&chip->spare[index - 1], &swap_space, sizeof *m);
}

/* Runs the statement on every live instance, instance 0 last, so a value that the statement
   assigns is that of instance 0 */
#define EVERY_INSTANCE(statement)                                                    \
  do {                                                                               \
    int instance_index;                                                              \
    for (instance_index = instance_total() - 1; instance_index >= 0; instance_index--) { \
      swap_instance(instance_index);                                                 \
      statement;                                                                     \
      swap_instance(instance_index);                                                 \
    }                                                                                \
    merge_instances();                                                               \
  } while (0)

#define QUEUE_COPY(to, from, type)                                                   \
  do {                                                                               \
    (to)->head = 0;                                                                  \
    (to)->tail = (to)->size = QUEUE_COUNT(from);                                     \
    (to)->items = NULL;                                                              \
    if ((to)->size > 0) {                                                            \
      (to)->items = (type *)malloc((to)->size * sizeof(type));                       \
      memcpy((to)->items, (from)->items + (from)->head, (to)->size * sizeof(type));  \
    }                                                                                \
  } while (0)

#define QUEUE_SAME(a, b, type)                                                       \
  (QUEUE_COUNT(a) == QUEUE_COUNT(b) &&                                               \
   (QUEUE_COUNT(a) == 0 ||                                                           \
    memcmp((a)->items + (a)->head, (b)->items + (b)->head, QUEUE_COUNT(a) * sizeof(type)) == 0))

static void free_queues(model_state *state)
{
  int l;
  for (l = 0; l < LAYERS; l++)
    free(state->layer[l].fifo.items);
  free(state->tracks.items);
  free(state->mon.items);
  free(state->st.records.items);
  free(state->upstream.items);
  free(state->flushed.items);
  free(state->outcomes.items);
}

/* A copy of the working state with queues of its own, or NULL when no slot is free */
static model_state *add_instance(void)
{
  model_state *copy;
  int l;

  if (instance_total() == INSTANCES) {
    chip->forks_refused++;
    return NULL;
  }
  copy = &chip->spare[instance_total() - 1];
  memcpy(copy, m, sizeof *m);
  for (l = 0; l < LAYERS; l++)
    QUEUE_COPY(&copy->layer[l].fifo, &m->layer[l].fifo, in_word);
  QUEUE_COPY(&copy->tracks, &m->tracks, track_entry);
  QUEUE_COPY(&copy->mon, &m->mon, mon_entry);
  QUEUE_COPY(&copy->st.records, &m->st.records, selftest_record);
  QUEUE_COPY(&copy->upstream, &m->upstream, up_word);
  QUEUE_COPY(&copy->flushed, &m->flushed, mon_entry);
  copy->outcomes.size = copy->outcomes.count + 1;
  copy->outcomes.items = (merge_state *)malloc((size_t)(m->outcomes.count + 1) * sizeof(merge_state));
  memcpy(copy->outcomes.items, m->outcomes.items, (size_t)m->outcomes.count * sizeof(merge_state));
  chip->spares++;
  return copy;
}

/* The last instance takes the freed slot. Instance 0 goes only while another is live. */
static void drop_instance(int index)
{
  if (index == 0) {
    swap_instance(1);
    index = 1;
  }
  free_queues(&chip->spare[index - 1]);
  if (index < instance_total() - 1)
    memcpy(&chip->spare[index - 1], &chip->spare[instance_total() - 2], sizeof *m);
  chip->spares--;
}

/* Highest first, so a slot refilled by the last instance is never looked at again */
static void keep_instances(const int keep[INSTANCES])
{
  int index;
  for (index = instance_total() - 1; index >= 0; index--)
    if (!keep[index])
      drop_instance(index);
}

static void clear_queue_fields(model_state *state)
{
  int l;
  for (l = 0; l < LAYERS; l++)
    memset(&state->layer[l].fifo, 0, sizeof state->layer[l].fifo);
  memset(&state->tracks, 0, sizeof state->tracks);
  memset(&state->mon, 0, sizeof state->mon);
  memset(&state->st.records, 0, sizeof state->st.records);
  memset(&state->upstream, 0, sizeof state->upstream);
  memset(&state->flushed, 0, sizeof state->flushed);
  memset(&state->outcomes, 0, sizeof state->outcomes);
  state->kept_tags = 0;
}

/* Instances whose states are equal give equal outcomes from then on */
static int same_state(const model_state *a, const model_state *b)
{
  static model_state left, right;
  int l;

  for (l = 0; l < LAYERS; l++)
    if (!QUEUE_SAME(&a->layer[l].fifo, &b->layer[l].fifo, in_word))
      return 0;
  if (!QUEUE_SAME(&a->tracks, &b->tracks, track_entry) || !QUEUE_SAME(&a->mon, &b->mon, mon_entry) ||
      !QUEUE_SAME(&a->st.records, &b->st.records, selftest_record) ||
      !QUEUE_SAME(&a->upstream, &b->upstream, up_word) || !QUEUE_SAME(&a->flushed, &b->flushed, mon_entry) ||
      a->outcomes.count != b->outcomes.count ||
      (a->outcomes.count > 0 &&
       memcmp(a->outcomes.items, b->outcomes.items, (size_t)a->outcomes.count * sizeof(merge_state)) != 0))
    return 0;
  memcpy(&left, a, sizeof left);
  memcpy(&right, b, sizeof right);
  clear_queue_fields(&left);
  clear_queue_fields(&right);
  return memcmp(&left, &right, sizeof left) == 0;
}

static void merge_instances(void)
{
  int first, second;
  for (first = 0; first < instance_total(); first++)
    for (second = instance_total() - 1; second > first; second--)
      if (same_state(instance(first), instance(second))) {
        drop_instance(second);
        chip->merges++;
      }
}

void tak_model_init(int num_banks, int bank_patterns)
{
  if (chip->initialised) {
    while (instance_total() > 1)
      drop_instance(instance_total() - 1);
    free_queues(m);
  }
  chip->initialised = 1;
  chip->forks_refused = 0;
  chip->merges = 0;
  memset(tables, 0, sizeof *tables);
  memset(m, 0, sizeof *m);
  m->num_banks = num_banks;
  m->bank_patterns = bank_patterns;
  m->timeout = TIMEOUT_RESET;
  m->chain_timeout = CHAIN_TIMEOUT_RESET;
  m->shadow0 = MODE0_RESET;
  m->shadow1 = MODE1_RESET;
  m->active.mode0 = MODE0_RESET;
  m->active.mode1 = MODE1_RESET;
  m->pending = m->active;
  m->decision = -2;
  start_outcomes();
  chip->chain_word_cycle = NEVER;
  chip->flush_cycle = NEVER;
  chip->flush_word_cycle = NEVER;
  chip->cycled = 0;
  chip->hit_cycle = NEVER;
}

void tak_model_resolve_external(int mode)
{
  chip->resolve_external = mode;
}

void tak_model_fork_at_run(int enable)
{
  chip->fork_at_run = enable;
}

int tak_model_instances(void)
{
  return instance_total();
}

int tak_model_forks_refused(void)
{
  return chip->forks_refused;
}

int tak_model_kept_tags(void)
{
  return m->kept_tags;
}

int tak_model_merges(void)
{
  return chip->merges;
}

void tak_model_load_beat(uint64_t data, int last)
{
  EVERY_INSTANCE(take_load_beat(data, last));
}

void tak_model_reg_write(uint32_t addr, uint32_t data)
{
  int count = instance_total(), index;

  if (chip->fork_at_run && (addr & 0xFFC) == 0x008 && (data & 1))
    for (index = 0; index < count; index++) {
      swap_instance(index);
      if (!m->run && m->expected_valid && stop_drained())
        add_instance();
      swap_instance(index);
    }
  for (index = instance_total() - 1; index >= 0; index--) {
    swap_instance(index);
    write_register(addr, data, index >= count);
    swap_instance(index);
  }
  merge_instances();
}

void tak_model_counter_clear(void)
{
  EVERY_INSTANCE(clear_counters());
}

void tak_model_hit(int layer, uint32_t data, int tag, int last)
{
  int new_cycle = !(chip->cycled && chip->hit_cycle == now && layer > chip->hit_layer);
  chip->hit_cycle = now;
  chip->hit_layer = layer;
  EVERY_INSTANCE(take_hit(layer, data, tag, last, new_cycle));
}

void tak_model_timeout_layer(int layer)
{
  EVERY_INSTANCE(close_by_timeout(layer));
}

void tak_model_timeout_after(int layer, int tag, int words)
{
  EVERY_INSTANCE(plan_cut(layer, tag, words));
}

int tak_model_timeout_cancel(int tag)
{
  int removed = 0;
  EVERY_INSTANCE(removed = cancel_cuts(tag));
  return removed;
}

void tak_model_flush_held(int track_held, int mon_held)
{
  chip->flush_cycle = now;
  if (chip->chain_word_cycle == now)
    chip->flush_word_cycle = now;
  EVERY_INSTANCE(flush_ingress(track_held, mon_held));
}

void tak_model_flush(void)
{
  tak_model_flush_held(0, 0);
}

int tak_model_flush_close_track(void)
{
  int queued = 0;
  EVERY_INSTANCE(queued = close_track_frame());
  return queued;
}

int tak_model_flush_close_mon(void)
{
  int queued = 0;
  EVERY_INSTANCE(queued = close_mon_frame());
  return queued;
}

int tak_model_flush_sync(int active_gen, uint32_t commit_read)
{
  int result = 0;
  EVERY_INSTANCE(result = sync_after_flush(active_gen, commit_read));
  return result;
}

int tak_model_resolve(int gen)
{
  int result = 0;
  EVERY_INSTANCE(result = resolve_event(gen));
  return result;
}

int tak_model_commit_seen(int gen, int tag)
{
  int taken = 0;
  EVERY_INSTANCE(taken = take_seen_commit(gen, tag));
  return taken;
}

void tak_model_track_pop(uint32_t word[8], int *last)
{
  EVERY_INSTANCE(pop_track(word, last));
}

void tak_model_mon_pop(uint32_t *word, int *last)
{
  EVERY_INSTANCE(pop_local(word, last));
}

static size_t tracks_queued(const model_state *state)
{
  return QUEUE_COUNT(&state->tracks);
}

/* An outcome that may still send words after a flush counts one word */
static size_t mon_queued(const model_state *state)
{
  int i;
  for (i = 0; i < state->outcomes.count; i++)
    if (state->outcomes.items[i].flushing)
      return QUEUE_COUNT(&state->mon) + 1;
  return QUEUE_COUNT(&state->mon);
}

/* Only words that every outcome must still send keep the port busy */
static size_t mon_owed(const model_state *state)
{
  int i;
  for (i = 0; i < state->outcomes.count; i++)
    if (!flush_owes(&state->outcomes.items[i]))
      return QUEUE_COUNT(&state->mon);
  return QUEUE_COUNT(&state->mon) + (state->outcomes.count > 0);
}

/* Largest count over the instances */
static int most_queued(size_t (*queued)(const model_state *))
{
  int index, most = 0;
  for (index = 0; index < instance_total(); index++)
    if ((int)queued(instance(index)) > most)
      most = (int)queued(instance(index));
  return most;
}

int tak_model_track_avail(void)
{
  return most_queued(tracks_queued);
}

int tak_model_mon_avail(void)
{
  return most_queued(mon_queued);
}

int tak_model_blocked(void)
{
  int index;
  for (index = 0; index < instance_total(); index++)
    if (instance(index)->blocked)
      return instance(index)->blocked_tag;
  return -1;
}

int tak_model_idle(void)
{
  int index;
  for (index = 0; index < instance_total(); index++) {
    model_state *state = instance(index);
    if (!QUEUE_COUNT(&state->tracks) && !mon_owed(state) && !state->blocked)
      return 1;
  }
  return 0;
}

uint32_t tak_model_reg_read(uint32_t addr)
{
  return read_register(addr);
}

int tak_model_irq(void)
{
  return irq_line();
}

/* Checks against every instance */

/* The instances that matched stay, or every instance when none did */
static int keep_matched(const int keep[INSTANCES], int matched)
{
  if (matched > 0)
    keep_instances(keep);
  merge_instances();
  return matched;
}

#define CHAIN_STICKY (0x1Fu << F_CHAIN_LSB)

static uint32_t sticky_field(const uint32_t word[8])
{
  return (word[1] >> 16) | (word[2] << 16);
}

/* A merge of this chip may still set a chain flag */
static int merge_pending(void)
{
  int i;
  if (datapath_busy() == 2)
    return 1;
  for (i = 0; i < m->outcomes.count; i++) {
    const merge_state *h = &m->outcomes.items[i];
    if (h->flushing || (h->open && (h->chain & CHAIN_UP)))
      return 1;
  }
  for (i = 0; i < (int)QUEUE_COUNT(&m->mon); i++)
    if (m->mon.items[m->mon.head + (size_t)i].chain & CHAIN_UP)
      return 1;
  return 0;
}

static void clear_sticky(uint32_t word[8], uint32_t mask)
{
  int bit;
  for (bit = 0; bit < 32; bit++)
    if ((mask >> bit) & 1)
      word[(48 + bit) / 32] &= ~(1u << ((48 + bit) % 32));
}

int tak_model_track_check(const uint32_t got[8], int last, uint32_t sticky_ignore, uint32_t expected[8],
                          int *expected_last)
{
  int keep[INSTANCES];
  int index, matched = 0, shown = 0;

  memset(expected, 0, 8 * sizeof expected[0]);
  *expected_last = 0;
  for (index = 0; index < instance_total(); index++) {
    uint32_t word[8], seen[8], shown_word[8];
    int word_last, chain_ok;
    keep[index] = 0;
    swap_instance(index);
    if (QUEUE_COUNT(&m->tracks) > 0) {
      pop_track(word, &word_last);
      memcpy(seen, got, sizeof seen);
      memcpy(shown_word, word, sizeof word);
      chain_ok = 1;
      if (word[7] >> 31) {
        /* Chain flags reach STICKY when the merged end-event word leaves m_mon, which the model
           learns only from m_mon, so a chain flag may be missing and one that a merge in progress
           can set may be present */
        uint32_t allowed = (sticky_field(word) & CHAIN_STICKY) | (merge_pending() ? CHAIN_STICKY : 0);
        chain_ok = (sticky_field(seen) & CHAIN_STICKY & ~allowed) == 0;
        clear_sticky(word, sticky_ignore | CHAIN_STICKY);
        clear_sticky(seen, sticky_ignore | CHAIN_STICKY);
      }
      keep[index] = chain_ok && memcmp(seen, word, sizeof word) == 0 && (last != 0) == (word_last != 0);
      if (!shown || (keep[index] && !matched)) {
        memcpy(expected, shown_word, sizeof shown_word);
        *expected_last = word_last;
        shown = 1;
      }
    }
    swap_instance(index);
    matched += keep[index];
  }
  return keep_matched(keep, matched);
}

/* An instance stays while one of its outcomes of the merge allows the word. Returns the instances
   that stay, and their outcomes. */
static int check_mon(uint32_t got, int last, int64_t cycle, uint32_t *expected, int *expected_last, int *outcomes)
{
  int keep[INSTANCES];
  int index, matched = 0, shown = 0;

  chain_message[0] = 0;
  *expected = 0;
  *expected_last = 0;
  for (index = 0; index < instance_total(); index++) {
    uint32_t word;
    int word_last;
    swap_instance(index);
    keep[index] = judge_mon(got, last != 0, cycle, &word, &word_last) > 0;
    if (!shown || (keep[index] && !matched)) {
      *expected = word;
      *expected_last = word_last;
      shown = 1;
    }
    if (keep[index])
      *outcomes += m->outcomes.count;
    swap_instance(index);
    matched += keep[index];
  }
  return keep_matched(keep, matched);
}

/* The block takes no s_chain word in the cycle a flush takes effect. Such a word fails the next
   m_mon check once, and the merge keeps the word judged there, so that one error is reported
   rather than every word after it. */
static int flush_word_refused(int result)
{
  char reason[2 * sizeof chain_message];
  if (chip->flush_word_cycle == NEVER)
    return result;
  snprintf(reason, sizeof reason, "s_chain word accepted in cycle %lld, in which a flush took effect%s%s",
           (long long)chip->flush_word_cycle, chain_message[0] ? ", and " : "", chain_message);
  memcpy(chain_message, reason, sizeof chain_message - 1);
  chain_message[sizeof chain_message - 1] = 0;
  chip->flush_word_cycle = NEVER;
  return 0;
}

int tak_model_mon_check_chain(uint32_t got, int last, int64_t cycle, uint32_t *expected, int *expected_last)
{
  int outcomes = 0;
  check_mon(got, last, cycle, expected, expected_last, &outcomes);
  return flush_word_refused(outcomes);
}

int tak_model_mon_check(uint32_t got, int last, uint32_t *expected, int *expected_last)
{
  int outcomes = 0;
  return flush_word_refused(check_mon(got, last, now, expected, expected_last, &outcomes));
}

int tak_model_reg_check(uint32_t addr, uint32_t value, uint32_t mask, uint32_t *expected)
{
  int keep[INSTANCES];
  int index, matched = 0;

  for (index = 0; index < instance_total(); index++) {
    uint32_t model_value;
    swap_instance(index);
    if (chain_register(addr)) {
      keep[index] = chain_allows(addr, value, mask, &model_value);
    } else {
      model_value = read_register(addr);
      keep[index] = ((model_value ^ value) & mask) == 0;
    }
    swap_instance(index);
    if (index == 0)
      *expected = model_value;
    matched += keep[index];
  }
  if (matched > 0)
    keep_instances(keep);
  return matched;
}

/* Upsets */

void tak_model_set_pattern(int address, const uint32_t words[8], int enable)
{
  int l;
  if (address < 0 || address >= PATTERNS)
    return;
  for (l = 0; l < LAYERS; l++)
    tables->pattern[address][l] = words[l] & 0x3FFFFu;
  tables->enabled[address] = enable != 0;
}

void tak_model_set_copy(int address, const uint32_t words[8])
{
  int l;
  if (address < 0 || address >= PATTERNS)
    return;
  for (l = 0; l < LAYERS; l++)
    tables->copy[address][l] = words[l] & 0x3FFFFu;
}

int tak_model_copy(int address, uint32_t words[8])
{
  int l;
  if (address < 0 || address >= PATTERNS)
    return 0;
  for (l = 0; l < LAYERS; l++)
    words[l] = tables->copy[address][l];
  return !copy_zero(address);
}

/* Bank self-test */

void tak_model_selftest_hold(int hold)
{
  EVERY_INSTANCE(hold_selftest(hold));
}

int tak_model_selftest_busy(void)
{
  return m->st.busy;
}

int tak_model_selftest_total(void)
{
  return m->st.started ? (int)QUEUE_COUNT(&m->st.records) : 0;
}

int tak_model_selftest_checks(void)
{
  return m->st.started ? m->st.checks : 0;
}

int tak_model_selftest_skips(void)
{
  return m->st.started ? m->st.skips : 0;
}

int tak_model_selftest_fired_others(void)
{
  return m->st.started ? m->st.fired_others : 0;
}

int tak_model_selftest_before(int address)
{
  return m->st.started && address >= 0 ? (int)selftest_before((uint32_t)address) : 0;
}

uint32_t tak_model_selftest_record_word(int index)
{
  if (!m->st.started || index < 0 || (size_t)index >= QUEUE_COUNT(&m->st.records))
    return 0;
  return selftest_word(&m->st.records.items[index]);
}

const char *tak_model_selftest_message(void)
{
  return selftest_message;
}

/* Instance 0 is checked last, so when no instance allows the value the message is its own */
static int selftest_check(int (*check)(uint32_t, uint32_t), uint32_t first, uint32_t second)
{
  int keep[INSTANCES];
  int index, matched = 0;

  for (index = instance_total() - 1; index >= 0; index--) {
    swap_instance(index);
    keep[index] = check(first, second);
    swap_instance(index);
    matched += keep[index];
  }
  return keep_matched(keep, matched) > 0;
}

static int record_check(uint32_t value, uint32_t unused)
{
  (void)unused;
  return read_record(value);
}

int tak_model_selftest_end(uint32_t status, uint32_t errors)
{
  return selftest_check(end_selftest, status, errors);
}

int tak_model_selftest_record(uint32_t value)
{
  return selftest_check(record_check, value, 0);
}

/* Road chaining */

void tak_model_chip(int index)
{
  if (index < 0 || index >= CHIPS)
    return;
  chip = &chips[index];
  m = &chip->state;
  tables = &chip->tables;
}

/* A held layer is finished in the block once its window has passed with run clear, so the
   instance that holds it goes, or lets it finish when no other instance is left */
static void settle_stops(void)
{
  int index;
  for (index = instance_total() - 1; index >= 0; index--) {
    model_state *state = instance(index);
    if (!state->provisional || now - state->provisional_cycle < STOP_WINDOW)
      continue;
    if (instance_total() > 1) {
      drop_instance(index);
    } else {
      /* the layer finishes now, without another copy */
      int fork = chip->fork_at_run;
      m->provisional = 0;
      m->held = 0;
      chip->fork_at_run = 0;
      advance();
      chip->fork_at_run = fork;
    }
  }
}

void tak_model_cycle(int64_t cycle)
{
  chip_state *selected = chip;
  int index;

  now = cycle;
  for (index = 0; index < CHIPS; index++)
    if (chips[index].initialised) {
      chips[index].cycled = 1;
      tak_model_chip(index);
      settle_stops();
    }
  chip = selected;
  m = &chip->state;
  tables = &chip->tables;
}

void tak_model_chain_word(uint32_t word, int last, int64_t cycle)
{
  chip->chain_word_cycle = cycle;
  if (cycle == chip->flush_cycle)
    chip->flush_word_cycle = cycle;
  EVERY_INSTANCE(take_chain_word(word, last != 0, cycle));
}

const char *tak_model_chain_message(void)
{
  return chain_message;
}
