/* Fit driver: hand-worked vectors, or combinations from stdin against a constants file */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "tak_model.h"

#define MAX_SECTORS 256

typedef struct {
  int64_t c[8][8], e[8], o[8], r[8], q[8];
} constants;

static void put(uint64_t w[24], unsigned lsb, unsigned width, int64_t value)
{
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if (((uint64_t)value >> i) & 1)
      w[bit / 64] |= UINT64_C(1) << (bit % 64);
  }
}

static void pack(const constants *k, uint64_t w[24])
{
  int r, l;
  memset(w, 0, 24 * sizeof w[0]);
  for (r = 0; r < 8; r++) {
    for (l = 0; l < 8; l++)
      put(w, 18 * (8 * r + l), 18, k->c[r][l]);
    put(w, 1152 + 5 * r, 5, k->e[r]);
    put(w, 1192 + 18 * r, 18, k->o[r]);
  }
  for (l = 0; l < 8; l++) {
    put(w, 1336 + 18 * l, 18, k->r[l]);
    put(w, 1480 + 6 * l, 6, k->q[l]);
  }
}

typedef struct {
  const char *name;
  int x0, x1;
  unsigned layers;
  int majority, missing;
  int p0, chi2, restored, x_rest, psat, chi2_sat, rest_sat;
} vector;

/* Rounding of parameters: C[3][0] = 1, e3 = 1, so p0 = rne(x0 / 2) + O3 */
static const vector param_ties[] = {
  {"p ties -3", -3, 0, 1, 0, 0, -2, 0, 0, 0, 0, 0, 0},
  {"p ties -1", -1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"p ties 1", 1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"p ties 3", 3, 0, 1, 0, 0, 2, 0, 0, 0, 0, 0, 0},
  {"p ties 5", 5, 0, 1, 0, 0, 2, 0, 0, 0, 0, 0, 0},
  {"p ties 7", 7, 0, 1, 0, 0, 4, 0, 0, 0, 0, 0, 0},
  {"p ties -5", -5, 0, 1, 0, 0, -2, 0, 0, 0, 0, 0, 0},
};

/* Residual rounding: C[0][0] = 1, e0 = 7, so s = rhu(x0, 1) */
static const vector residual_half_up[] = {
  {"rhu -5", -5, 0, 1, 0, 0, 0, 4, 0, 0, 0, 0, 0},
  {"rhu -3", -3, 0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0},
  {"rhu -1", -1, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  {"rhu 1", 1, 0, 1, 0, 0, 0, 1, 0, 0, 0, 0, 0},
  {"rhu 3", 3, 0, 1, 0, 0, 0, 4, 0, 0, 0, 0, 0},
};

/* Recovery: residual x0 - x1, e = 6, C[3][1] = 1, layer 1 missing, x1 ignored */
static const vector recovery_exact[] = {
  {"restore 100", 100, 555, 3, 1, 1, 100, 0, 100, 1600, 0, 0, 0},
  {"restore -7", -7, -1, 3, 1, 1, -7, 0, -7, -112, 0, 0, 0},
};

/* Same with R * 2^-q = 8, so x_rest = 8 x0 lands on ties */
static const vector recovery_ties[] = {
  {"restore tie 3", 3, 0, 3, 1, 1, 2, 4, 2, 24, 0, 0, 0},
  {"restore tie 1", 1, 0, 3, 1, 1, 0, 1, 0, 8, 0, 0, 0},
  {"restore tie -1", -1, 0, 3, 1, 1, 0, 0, 0, -8, 0, 0, 0},
  {"restore tie -3", -3, 0, 3, 1, 1, -2, 1, -2, -24, 0, 0, 0},
};

/* R * 2^-q = 1/2: x_rest = -rhu(-x0, 1), negated after rounding */
static const vector recovery_negate[] = {
  {"negate 3", 3, 0, 3, 1, 1, 0, 9, 0, 1, 0, 0, 0},
  {"negate 1", 1, 0, 3, 1, 1, 0, 1, 0, 0, 0, 0, 0},
  {"negate -1", -1, 0, 3, 1, 1, 0, 1, 0, -1, 0, 0, 0},
  {"negate -3", -3, 0, 3, 1, 1, 0, 9, 0, -2, 0, 0, 0},
};

/* Saturation: C[0][0] = 128, R * 2^-q = 32 */
static const vector saturation[] = {
  {"x_rest sat", 1000, 0, 3, 1, 1, 131071, 9437184, 32767, 2097151, 1, 0, 1},
  {"x_rest sat neg", -1000, 0, 3, 1, 1, -131072, 9437184, -32768, -2097152, 0, 0, 1},
  {"restored sat", 500, 0, 3, 1, 1, 128000, 16777215, 32767, 2048000, 0, 1, 1},
};

static int failures, passes;

static void check(const char *name, const char *field, long got, long want)
{
  if (got != want) {
    printf("FAIL %s: %s = %ld, expected %ld\n", name, field, got, want);
    failures++;
  } else {
    passes++;
  }
}

static void run_vectors(const constants *k, const vector *v, int count)
{
  uint64_t w[24];
  int i;
  pack(k, w);
  for (i = 0; i < count; i++) {
    int16_t x[8] = {0};
    tak_fit_result fit;
    x[0] = (int16_t)v[i].x0;
    x[1] = (int16_t)v[i].x1;
    tak_fit_ref(w, x, v[i].layers, v[i].majority, v[i].missing, &fit);
    check(v[i].name, "p0", fit.p[0], v[i].p0);
    check(v[i].name, "chi2", (long)fit.chi2, v[i].chi2);
    check(v[i].name, "restored", fit.restored, v[i].restored);
    check(v[i].name, "x_rest", fit.x_rest, v[i].x_rest);
    check(v[i].name, "psat", (long)fit.psat, v[i].psat);
    check(v[i].name, "chi2_sat", (long)fit.chi2_sat, v[i].chi2_sat);
    check(v[i].name, "rest_sat", (long)fit.rest_sat, v[i].rest_sat);
  }
}

#define RUN(k, v) run_vectors(&(k), (v), (int)(sizeof(v) / sizeof((v)[0])))

static int hand_vectors(void)
{
  constants k;
  uint64_t w[24];
  int16_t x[8] = {0};
  tak_fit_result fit;

  memset(&k, 0, sizeof k);
  k.c[3][0] = 1;
  k.e[3] = 1;
  RUN(k, param_ties);

  memset(&k, 0, sizeof k);
  k.c[0][0] = 1;
  k.e[0] = 7;
  RUN(k, residual_half_up);

  memset(&k, 0, sizeof k);
  k.c[0][0] = 1;
  k.c[0][1] = -1;
  k.e[0] = k.e[1] = k.e[2] = 6;
  k.r[1] = 1 << 17;
  k.q[1] = 13;
  k.c[3][1] = 1;
  RUN(k, recovery_exact);
  k.q[1] = 14;
  RUN(k, recovery_ties);
  k.q[1] = 18;
  RUN(k, recovery_negate);

  k.c[0][0] = 128;
  k.q[1] = 12;
  RUN(k, saturation);

  /* chi-square clamp */
  memset(&k, 0, sizeof k);
  k.c[0][0] = 1000;
  k.e[0] = 6;
  pack(&k, w);
  x[0] = 5000;
  tak_fit_ref(w, x, 0xFF, 0, 0, &fit);
  check("chi2 sat", "chi2", (long)fit.chi2, 0xFFFFFF);
  check("chi2 sat", "chi2_sat", (long)fit.chi2_sat, 1);

  /* parameter clamps, offsets and every parameter row */
  memset(&k, 0, sizeof k);
  k.c[3][0] = -131072;
  k.c[4][0] = 1;
  k.o[4] = 131071;
  k.c[5][0] = 3;
  k.e[5] = 2;
  k.o[5] = -10;
  k.c[6][7] = -1;
  k.e[6] = 31;
  k.c[7][0] = 1;
  k.c[7][7] = 1;
  k.o[7] = -131072;
  pack(&k, w);
  memset(x, 0, sizeof x);
  x[0] = 2;
  x[7] = -32768;
  tak_fit_ref(w, x, 0x81, 0, 0, &fit);
  check("param sat", "p0", fit.p[0], -131072);
  check("param sat", "p1", fit.p[1], 131071);
  check("param sat", "p2", fit.p[2], -8);
  check("param sat", "p3", fit.p[3], 0);
  check("param sat", "p4", fit.p[4], -131072);
  check("param sat", "psat", (long)fit.psat, 0x13);

  /* layers outside the mask do not count */
  tak_fit_ref(w, x, 0x01, 0, 0, &fit);
  check("layer mask", "p4", fit.p[4], -131070);
  check("layer mask", "psat", (long)fit.psat, 0x03);

  /* worked fit of the interface document */
  memset(&k, 0, sizeof k);
  {
    static const int64_t row4[8] = {-28, -20, -12, -4, 4, 12, 20, 28};
    static const int16_t worked[8] = {100, 203, 298, 401, 502, 0, 695, 803};
    int l;
    k.c[0][0] = 1; k.c[0][1] = -2; k.c[0][2] = 1;
    k.c[1][3] = 1; k.c[1][4] = -2; k.c[1][5] = 1;
    k.c[2][5] = 1; k.c[2][6] = -2; k.c[2][7] = 1;
    k.e[0] = k.e[1] = k.e[2] = 6;
    for (l = 0; l < 8; l++) {
      k.c[3][l] = 32;
      k.c[4][l] = row4[l];
    }
    k.e[3] = k.e[4] = 12;
    k.r[5] = 1 << 17;
    k.q[5] = 14;
    pack(&k, w);
    tak_fit_ref(w, worked, 0xFF, 1, 5, &fit);
    check("worked fit", "p0", fit.p[0], 28);
    check("worked fit", "p1", fit.p[1], 8);
    check("worked fit", "p2", fit.p[2], 0);
    check("worked fit", "chi2", (long)fit.chi2, 192);
    check("worked fit", "x_rest", fit.x_rest, 9520);
    check("worked fit", "restored", fit.restored, 595);
    check("worked fit", "flags", (long)(fit.psat | fit.chi2_sat | fit.rest_sat), 0);
  }

  printf("hand vectors: %d checks passed, %d failed\n", passes, failures);
  return failures != 0;
}

static int stream(const char *path)
{
  static uint64_t sets[MAX_SECTORS][24];
  int count = 0, sector, i, x_in[8];
  unsigned layers;
  int majority, missing;
  char line[2048];
  FILE *f = fopen(path, "r");

  if (!f) {
    perror(path);
    return 2;
  }
  while (fgets(line, sizeof line, f) && count < MAX_SECTORS) {
    char *p = line;
    if (line[0] == '#' || line[0] == '\n')
      continue;
    for (i = 0; i < 24; i++)
      sets[count][i] = strtoull(p, &p, 16);
    count++;
  }
  fclose(f);

  while (scanf("%d %d %d %d %d %d %d %d %d %u %d %d", &sector, &x_in[0], &x_in[1],
               &x_in[2], &x_in[3], &x_in[4], &x_in[5], &x_in[6], &x_in[7], &layers,
               &majority, &missing) == 12) {
    int16_t x[8];
    tak_fit_result fit;
    if (sector < 0 || sector >= count) {
      fprintf(stderr, "sector %d not loaded\n", sector);
      return 2;
    }
    for (i = 0; i < 8; i++)
      x[i] = (int16_t)x_in[i];
    tak_fit_ref(sets[sector], x, layers, majority, missing, &fit);
    printf("%d %d %d %d %d %u %d %d %u %u %u\n", fit.p[0], fit.p[1], fit.p[2], fit.p[3],
           fit.p[4], fit.chi2, fit.restored, fit.x_rest, fit.psat, fit.chi2_sat,
           fit.rest_sat);
  }
  return 0;
}

int main(int argc, char **argv)
{
  if (argc == 2 && strcmp(argv[1], "--vectors") == 0)
    return hand_vectors();
  if (argc == 2)
    return stream(argv[1]);
  fprintf(stderr, "usage: %s --vectors | CONSTANTS < combinations\n", argv[0]);
  return 2;
}
