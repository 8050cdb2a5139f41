/* Bit-exact linearized track fit */
#include "tak_model.h"

typedef __int128 wide;

static uint64_t cset_field(const uint64_t cset[24], unsigned lsb, unsigned width)
{
  unsigned word = lsb / 64, shift = lsb % 64;
  uint64_t value = cset[word] >> shift;
  if (shift + width > 64)
    value |= cset[word + 1] << (64 - shift);
  return width == 64 ? value : value & ((UINT64_C(1) << width) - 1);
}

static int64_t sign_extend(uint64_t value, unsigned width)
{
  uint64_t sign = UINT64_C(1) << (width - 1);
  return (int64_t)((value ^ sign) - sign);
}

/* floor((v + 2^(s-1)) / 2^s), round half up */
static wide rhu(wide v, unsigned s)
{
  if (s == 0)
    return v;
  return (v + ((wide)1 << (s - 1))) >> s;
}

/* v / 2^s rounded to nearest, ties to even */
static wide rne(wide v, unsigned s)
{
  wide q, r, half;
  if (s == 0)
    return v;
  q = v >> s;
  r = v - (q << s);
  half = (wide)1 << (s - 1);
  if (r > half || (r == half && (q & 1)))
    q += 1;
  return q;
}

static int64_t sat(wide v, unsigned width, int *clamped)
{
  wide hi = ((wide)1 << (width - 1)) - 1, lo = -((wide)1 << (width - 1));
  if (v > hi) { *clamped = 1; return (int64_t)hi; }
  if (v < lo) { *clamped = 1; return (int64_t)lo; }
  return (int64_t)v;
}

void tak_fit_ref(const uint64_t cset[24], const int16_t x[8], unsigned layers,
                 int majority, int missing, tak_fit_result *out)
{
  int64_t c[8][8], offset[8], recip[8];
  unsigned expo[8], rshift[8], h[3];
  wide a[8], b[8], x_rest = 0;
  uint64_t chi2 = 0;
  int r, l, clamped, m = majority ? (missing & 7) : 0;

  /* unpack constants */
  for (r = 0; r < 8; r++) {
    for (l = 0; l < 8; l++)
      c[r][l] = sign_extend(cset_field(cset, 18 * (8 * r + l), 18), 18);
    expo[r] = (unsigned)cset_field(cset, 1152 + 5 * r, 5);
    offset[r] = sign_extend(cset_field(cset, 1192 + 18 * r, 18), 18);
  }
  for (l = 0; l < 8; l++) {
    recip[l] = (int64_t)cset_field(cset, 1336 + 18 * l, 18);
    rshift[l] = (unsigned)cset_field(cset, 1480 + 6 * l, 6);
  }

  if (majority)
    layers &= ~(1u << m);

  out->psat = 0;
  out->chi2_sat = 0;
  out->rest_sat = 0;

  /* row sums */
  for (r = 0; r < 8; r++) {
    a[r] = 0;
    for (l = 0; l < 8; l++)
      if (layers & (1u << l))
        a[r] += (wide)c[r][l] * x[l];
  }

  /* residuals for recovery */
  for (r = 0; r < 3; r++)
    h[r] = expo[r] > 6 ? expo[r] - 6 : 0;

  if (majority) {
    wide d = 0, t;
    /* a restoration from a clamped residual is flagged */
    for (r = 0; r < 3; r++) {
      clamped = 0;
      d += (wide)c[r][m] * sat(rhu(a[r], h[r]) + offset[r], 18, &clamped);
      out->rest_sat |= clamped;
    }
    t = d * recip[m];
    clamped = 0;
    x_rest = sat(-rhu(t, rshift[m]), 22, &clamped);
    out->rest_sat |= clamped;
  }

  /* corrected rows */
  for (r = 0; r < 8; r++)
    b[r] = a[r] * 16 + (wide)c[r][m] * x_rest;

  /* chi-square */
  for (r = 0; r < 3; r++) {
    int64_t s;
    clamped = 0;
    s = sat(rhu(b[r], h[r] + 4) + offset[r], 18, &clamped);
    chi2 += (uint64_t)(s * s);
  }
  if (chi2 > 0xFFFFFFu) {
    chi2 = 0xFFFFFFu;
    out->chi2_sat = 1;
  }
  out->chi2 = (uint32_t)chi2;

  /* parameters */
  for (r = 0; r < 5; r++) {
    clamped = 0;
    out->p[r] = (int32_t)sat(rne(b[3 + r], expo[3 + r] + 4) + offset[3 + r], 18, &clamped);
    if (clamped)
      out->psat |= 1u << r;
  }

  /* restored coordinate */
  out->x_rest = (int32_t)x_rest;
  out->restored = 0;
  if (majority) {
    clamped = 0;
    out->restored = (int32_t)sat(rne(x_rest, 4), 16, &clamped);
    out->rest_sat |= clamped;
  }
}
