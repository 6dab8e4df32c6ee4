/* Floating-point chain model */
#include <math.h>
#include <string.h>

#include "wp_model.h"
#include "wp_sinc.h"

#define STATES 16
#define BRANCHES 32
#define WINDOW 512
#define WARMUP 32
#define SEAM_BITS 4
#define MEMORY_MAX (64 + 2)
#define CERTAIN 1e30
#define PAD_LLR 1e6
#define PHASES 64
#define INTERP_TAPS 8
#define PI 3.14159265358979323846
#define HB_STEP 24576
#define BASE_WAIT_CYCLES 200
#define BASE_WINDOW 4.0

/* ---- Sample paths with known bit instants ---- */

static long long floor_shift_ll(long long value, int shift)
{
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static long long sat_ll(long long value, int width)
{
  long long high = (1LL << (width - 1)) - 1, low = -(1LL << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

int wp_path_samples(const wp_path_t *path, const char *adc, const double *analog, int count,
                    int first_bit, int n_bits, char *fixed_out, double *float_out)
{
  static int cond[4 * 65536];
  static double cond_real[4 * 65536];
  static int ip[65536], eq_in_fixed[65536];
  static double ip_real[65536];
  long long dc[4] = {0, 0, 0, 0};
  double dc_real[4] = {0.0, 0.0, 0.0, 0.0};
  int cycles = count / 4, bits = first_bit + n_bits + path->eq_delay + 1, n, i, k;

  if (count > 4 * 65536 || bits > 65536)
    return -1;

  /* Condition each ADC cycle, the DC estimate lagging by four cycles */
  for (n = 0; n < cycles; n++) {
    long long s = 0, old = dc[n % 4], prev = dc[(n + 3) % 4];
    double s_real = 0.0, old_real = dc_real[n % 4], prev_real = dc_real[(n + 3) % 4];
    for (i = 0; i < 4; i++) {
      int b = (int)sat_ll(4 * adc[4 * n + i] - floor_shift_ll(old, 16), 8);
      double b_real = 4.0 * analog[4 * n + i] - old_real;
      cond[4 * n + i] = b;
      cond_real[4 * n + i] = b_real;
      s += b;
      s_real += b_real;
    }
    if (path->dc_shift != 0) {
      dc[n % 4] = sat_ll(prev + floor_shift_ll(s << 12, path->dc_shift), 24);
      dc_real[n % 4] = prev_real + s_real * ldexp(1.0, -4 - path->dc_shift);
    } else {
      dc[n % 4] = prev;
      dc_real[n % 4] = prev_real;
    }
  }

  /* Interpolate at the centre of every bit, then apply the fixed gain */
  for (k = 0; k < bits; k++) {
    double position = (k + 0.5) * path->bit_period - path->phase, weight[INTERP_TAPS];
    long long nco = (long long)floor(position * (double)(1 << 21));
    long long m = nco >> 21, m_real = (long long)floor(position), acc = 0;
    int phi = (int)((nco >> 15) & 63), q, y;
    double y_real = 0.0;
    wp_sinc_weights(position - (double)m_real, 1.0, weight);
    for (q = 0; q < INTERP_TAPS; q++) {
      long long index = m - 3 + q, index_real = m_real - 3 + q;
      if (index >= 0 && index < count)
        acc += (long long)wp_fe_coef(phi, q) * cond[index];
      if (index_real >= 0 && index_real < count)
        y_real += weight[q] * cond_real[index_real];
    }
    y = (int)sat_ll(floor_shift_ll(acc + 128, 8), 8);
    ip[k] = (int)sat_ll(floor_shift_ll((long long)y * path->agc_gain + 128, 8), 8);
    ip_real[k] = y_real * path->agc_gain / 256.0;
  }

  /* Equalize, with the output for bit k at eq index k + delay */
  for (k = 0; k < bits; k++)
    eq_in_fixed[k] = ip[k];
  for (i = 0; i < n_bits; i++) {
    long long at = first_bit + i + path->eq_delay, acc = 0;
    double y_real = 0.0;
    for (k = 0; k < WP_FP_EQ_TAPS; k++) {
      if (at - k < 0)
        continue;
      acc += (long long)path->eq_w[k] * eq_in_fixed[at - k];
      y_real += path->eq_gains[k] * ip_real[at - k];
    }
    acc = floor_shift_ll(acc + 64, 7);
    fixed_out[i] = (char)(acc > 127 ? 127 : (acc < -128 ? -128 : acc));
    float_out[i] = y_real;
  }
  return 0;
}

/* ---- Detector ---- */

typedef struct {
  double metric[STATES];
  unsigned char valid[STATES];
  unsigned char decision[STATES];
  unsigned char bits[STATES][MEMORY_MAX];
  double rel[STATES][MEMORY_MAX];
} float_trellis_t;

double wp_float_apriori(double ext, int sdec)
{
  return ext * sdec / 8.0;
}

/* Branch metric with the DDNP set of the three newest bits, unclipped */
static double branch_metric(const int *cfg, const double *ddnp, int j, int z, double y_now,
                            double y_before, int erased, double apriori)
{
  int set = j & 7, jp = (z << 4) | (j >> 1);
  double e1 = y_now - (double)wp_det_ideal(cfg, j), e0 = y_before - (double)wp_det_ideal(cfg, jp);
  double v = (e1 - ddnp[3 * set] * e0) * ddnp[3 * set + 1] / 16.0;
  double noise = erased ? 0.0 : v * v / 16.0 + ddnp[3 * set + 2];

  return wp_det_label(cfg, j & 1, (j >> 1) & 1) ? noise + 4.0 * apriori : noise;
}

static int best_state(const float_trellis_t *tr)
{
  int best = -1, t;

  for (t = 0; t < STATES; t++)
    if (tr->valid[t] && (best < 0 || tr->metric[t] < tr->metric[best]))
      best = t;
  return best < 0 ? 0 : best;
}

static void acs_step(const int *cfg, float_trellis_t *tr, unsigned int enables, const double *bm0,
                     const double *bm1, int depth)
{
  static float_trellis_t next;
  int t, m;

  for (t = 0; t < STATES; t++) {
    int a = t >> 1, b = (t >> 1) + 8;
    double ca = tr->metric[a] + (tr->decision[a] ? bm1[t] : bm0[t]);
    double cb = tr->metric[b] + (tr->decision[b] ? bm1[t + 16] : bm0[t + 16]);
    int va = tr->valid[a] && ((enables >> t) & 1);
    int vb = tr->valid[b] && ((enables >> (t + 16)) & 1);
    double s = cb - ca;
    int d = vb && (!va || s < 0.0);
    double dm = va && vb ? fabs(s) : CERTAIN;
    int from = d ? b : a, other = d ? a : b;

    next.decision[t] = (unsigned char)d;
    next.metric[t] = d ? cb : ca;
    next.valid[t] = (unsigned char)(va || vb);

    /* Append the new bit to the chosen survivor */
    next.bits[t][0] = (unsigned char)(t & 1);
    next.rel[t][0] = CERTAIN;
    for (m = 1; m <= depth + 1; m++) {
      next.bits[t][m] = tr->bits[from][m - 1];
      next.rel[t][m] = tr->rel[from][m - 1];
    }

    /* Lower the reliability of bits whose labels differ between the candidates */
    if (va && vb) {
      for (m = 0; m <= depth; m++) {
        int mine = wp_det_label(cfg, next.bits[t][m], next.bits[t][m + 1]);
        int bit_other = m == 0 ? (t & 1) : tr->bits[other][m - 1];
        int theirs = wp_det_label(cfg, bit_other, tr->bits[other][m]);
        if (mine != theirs && next.rel[t][m] > dm)
          next.rel[t][m] = dm;
      }
    }
  }
  memcpy(tr, &next, sizeof(next));
}

static double output_llr(const int *cfg, int label, double rel, double apriori, int erased)
{
  double p = label ? -rel : rel;

  return erased ? 0.0 : (p - 4.0 * apriori) * cfg[WP_DC_SDET] / 32.0;
}

/* One window, the same schedule as the fixed-point detector */
static int float_window(const int *cfg, const double *ddnp, const double *samples,
                        const char *erase, const double *ext, int window, int sigma_in,
                        double *llr_out, char *nrz_out, int *seam_out)
{
  static float_trellis_t tr;
  static int sys[WP_CW_BITS_MAX];
  int n = cfg[WP_DC_NB] * WP_Z, depth = cfg[WP_DC_PMEM];
  int out_first = window * WINDOW;
  int last = (out_first + WINDOW < n ? out_first + WINDOW : n) - 1;
  int first = window == 0 ? 0 : out_first - WARMUP;
  int emit_first = window == 0 ? 0 : out_first - SEAM_BITS;
  int pref_hist[2] = {0, 0};
  int seam = 0, conflict = 0, sigma, k, t, j, m;

  if (depth < 16 || depth > 64 || out_first >= n || window < 0)
    return -1;
  wp_det_systematic_index(cfg, sys);

  /* Start from START alone in window 0, from every state elsewhere */
  memset(&tr, 0, sizeof(tr));
  for (t = 0; t < STATES; t++) {
    tr.valid[t] = (unsigned char)(window != 0 || t == (cfg[WP_DC_START] & 15));
    for (m = 0; m <= depth + 1; m++) {
      tr.bits[t][m] = (unsigned char)(m < 4 ? (t >> m) & 1 : 0);
      tr.rel[t][m] = CERTAIN;
    }
  }

  for (k = first; k <= last; k++) {
    double bm0[BRANCHES], bm1[BRANCHES];
    double y_before = k == first ? 0.0 : samples[k - 1];
    double apriori = cfg[WP_DC_FIRST] ? 0.0 : wp_float_apriori(ext[k], cfg[WP_DC_SDEC]);
    int i = k - depth;

    for (j = 0; j < BRANCHES; j++) {
      bm0[j] = branch_metric(cfg, ddnp, j, 0, samples[k], y_before, erase[k] & 1, apriori);
      bm1[j] = branch_metric(cfg, ddnp, j, 1, samples[k], y_before, erase[k] & 1, apriori);
    }
    acs_step(cfg, &tr, wp_det_step_enables(cfg, sys, k), bm0, bm1, depth);

    /* Emission rule */
    if (i >= emit_first) {
      int pref = pref_hist[0], agree = 0, bit, best;
      for (t = 0; t < STATES; t++)
        if (tr.valid[t] && tr.bits[t][depth] == pref)
          agree = 1;
      bit = agree ? pref : !pref;
      for (t = 0; t < STATES; t++)
        if (tr.bits[t][depth] != bit)
          tr.valid[t] = 0;
      best = best_state(&tr);
      if (i >= out_first) {
        int lab = wp_det_label(cfg, tr.bits[best][depth], tr.bits[best][depth + 1]);
        double apr_i = cfg[WP_DC_FIRST] ? 0.0 : wp_float_apriori(ext[i], cfg[WP_DC_SDEC]);
        llr_out[i] = output_llr(cfg, lab, tr.rel[best][depth], apr_i, erase[i] & 1);
        if (nrz_out)
          nrz_out[i] = (char)tr.bits[best][depth];
      } else {
        seam = (seam << 1 | bit) & 15;
      }
    }
    pref_hist[0] = pref_hist[1];
    pref_hist[1] = tr.bits[best_state(&tr)][depth - 2];
  }

  /* Fix the end state and flush the last bits from its survivor */
  sigma = sigma_in;
  if (sigma < 0 || sigma >= STATES || !tr.valid[sigma]) {
    conflict = sigma >= 0;
    sigma = best_state(&tr);
  }
  for (m = depth - 1; m >= 0; m--) {
    int i = last - m;
    int lab = wp_det_label(cfg, tr.bits[sigma][m], tr.bits[sigma][m + 1]);
    double rel = tr.rel[sigma][m];
    double apr_i;
    if (i < out_first)
      continue;
    apr_i = cfg[WP_DC_FIRST] ? 0.0 : wp_float_apriori(ext[i], cfg[WP_DC_SDEC]);
    for (t = 0; t < STATES; t++) {
      if (t == sigma || !tr.valid[t])
        continue;
      if (wp_det_label(cfg, tr.bits[t][m], tr.bits[t][m + 1]) != lab) {
        double gap = tr.metric[t] - tr.metric[sigma];
        if (gap < 0.0)
          gap = 0.0;
        if (gap < rel)
          rel = gap;
      }
    }
    llr_out[i] = output_llr(cfg, lab, rel, apr_i, erase[i] & 1);
    if (nrz_out)
      nrz_out[i] = (char)tr.bits[sigma][m];
  }
  if (seam_out)
    *seam_out = window == 0 ? -1 : seam;
  return conflict;
}

int wp_float_det_pass(const int *cfg, const double *ddnp, const double *samples,
                      const char *erase, const double *ext, double *llr_out, char *nrz_out)
{
  int n = cfg[WP_DC_NB] * WP_Z;
  int windows = (n + WINDOW - 1) / WINDOW, sigma = -1, conflicts = 0, w;

  for (w = windows - 1; w >= 0; w--) {
    int seam = -1;
    int result = float_window(cfg, ddnp, samples, erase, ext, w, sigma, llr_out, nrz_out, &seam);
    if (result < 0)
      return -1;
    conflicts += result;
    sigma = seam;
  }
  return conflicts;
}

/* ---- LDPC decoder ---- */

void wp_float_ldpc_decode(const wp_code_t *code, int coded_bits, int lbud,
                          const double *llr_media, double *ext_media, unsigned char *hard_media,
                          wp_ldpc_result_t *res)
{
  static double app[WP_NB_MAX][WP_Z], input[WP_NB_MAX][WP_Z];
  static double msg[WP_EDGE_MAX][WP_Z], t_val[WP_LAYER_EDGE_MAX][WP_Z];
  static unsigned char flip[WP_CW_BITS_MAX];
  static unsigned char hard_cols[WP_CW_BITS_MAX], zero_cols[WP_CW_BITS_MAX];
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int ksys = code->nb - code->mb, iter, b, r;

  /* Load APP, with pad bits as near-certain zeros and patterned parity lanes negated */
  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  wp_parity_pattern_media(code, flip);
  for (b = 0; b < code->nb; b++) {
    int c = media_col[b];
    for (r = 0; r < WP_Z; r++) {
      double v = flip[b * WP_Z + r] ? -llr_media[b * WP_Z + r] : llr_media[b * WP_Z + r];
      if (c < ksys && c * WP_Z + r >= coded_bits)
        v = PAD_LLR;
      app[c][r] = input[c][r] = v;
    }
  }
  memset(msg, 0, sizeof(msg));

  for (iter = 0; iter < lbud;) {
    int converged = 1, first = 0;

    while (first < code->n_edges) {
      int last = first, count, k;
      while (!code->layer_end[last])
        last++;
      count = last - first + 1;

      for (r = 0; r < WP_Z; r++) {
        double min1 = HUGE_VAL, min2 = HUGE_VAL;
        int idx = 0, sign = 0, parity = 0;

        /* Read the layer and find its two smallest magnitudes */
        for (k = 0; k < count; k++) {
          int edge = first + k;
          double q = app[code->col[edge]][(r + code->shift[edge]) % WP_Z];
          double t = q - msg[edge][r];
          double mag = fabs(t);
          t_val[k][r] = t;
          parity ^= q < 0.0;
          sign ^= t < 0.0;
          if (mag < min1) {
            min2 = min1;
            min1 = mag;
            idx = k;
          } else if (mag < min2) {
            min2 = mag;
          }
        }
        /* A zero q counts as a 0, as in the bit-true decoder */
        if (parity)
          converged = 0;
        if (count == 1)
          min2 = PAD_LLR;

        /* Write the new messages and APP values back */
        for (k = 0; k < count; k++) {
          int edge = first + k;
          double t = t_val[k][r];
          double mag = 0.75 * (k == idx ? min2 : min1);
          double new_msg = (sign ^ (t < 0.0)) ? -mag : mag;
          double *slot = &app[code->col[edge]][(r + code->shift[edge]) % WP_Z];
          double updated = t + new_msg;
          if ((updated < 0.0) != (*slot < 0.0) || updated == 0.0)
            converged = 0;
          msg[edge][r] = new_msg;
          *slot = updated;
        }
      }
      first = last + 1;
    }
    iter++;
    if (converged)
      break;
  }

  /* Final pass: extrinsic of the written bits and codeword decisions in media order */
  for (b = 0; b < code->nb; b++) {
    int c = media_col[b];
    for (r = 0; r < WP_Z; r++) {
      int pad = c < ksys && c * WP_Z + r >= coded_bits;
      double ext = flip[b * WP_Z + r] ? input[c][r] - app[c][r] : app[c][r] - input[c][r];
      ext_media[b * WP_Z + r] = pad ? PAD_LLR : ext;
      hard_media[b * WP_Z + r] = app[c][r] < 0.0;
      hard_cols[c * WP_Z + r] = app[c][r] < 0.0;
      zero_cols[c * WP_Z + r] = app[c][r] == 0.0;
    }
  }

  /* Count the unsatisfied rows, and the columns outside every row that hold a zero */
  res->iters = iter;
  res->unsat = wp_ldpc_unsat_rows(code, hard_cols, zero_cols) +
               wp_ldpc_unsat_columns(code, zero_cols);
  res->converged = res->unsat == 0;
}

/* ---- Front end with timing recovery, AGC and LMS ---- */

#define FE_BITS_MAX 65536
#define FE_EQ_TAPS 10
#define ZPS_FIRST_A 1
#define ZPS_FIRST_B 17
#define ZPS_BEATS 8
#define ZPS_CENTRE 83.5
#define ZPS_SPAN 64.0
#define MARK_BITS 16

static double last_jump;
static wp_fe_trace_t *fe_trace;

double wp_float_fe_jump(void)
{
  return last_jump;
}

void wp_float_fe_trace(wp_fe_trace_t *trace)
{
  fe_trace = trace;
}

/* Sample of the conditioned stream at time t, in ADC sample periods, band-limited to half
   the ADC band when the stretch is 2 */
static double interp_band(const double *x, int count, double t, double stretch)
{
  double weight[INTERP_TAPS], y = 0.0;
  long long m = (long long)floor(t);
  int q;

  wp_sinc_weights(t - (double)m, stretch, weight);
  for (q = 0; q < INTERP_TAPS; q++) {
    long long index = m - 3 + q;
    if (index >= 0 && index < count)
      y += weight[q] * x[index];
  }
  return y;
}

/* Rotation of 1100 whose ideal response correlates best with the 16 samples ending at y[k],
   the smallest on a tie, as the preamble training of the equalizer chapter */
static int preamble_rotation(const double *g, const double *y, int k)
{
  double best = 0.0;
  int rotation = 0, r, s, m;

  for (r = 0; r < 4; r++) {
    double c = 0.0;
    for (s = k - 15; s <= k; s++) {
      double ideal = 0.0;
      for (m = 0; m < 5; m++)
        ideal += g[m] * ((((s - m + r) % 4 + 4) % 4) < 2 ? 1.0 : -1.0);
      c += (s >= 0 ? y[s] : 0.0) * ideal;
    }
    if (r == 0 || c > best) {
      best = c;
      rotation = r;
    }
  }
  return rotation;
}

/* Angle of a vector in bits of the period-4 tone, reduced to one bit */
static double tone_angle(double i, double q)
{
  return atan2(q, i) * 2.0 / PI;
}

static double wrap_bit(double v)
{
  return v - floor(v + 0.5);
}

/* Fixed-delay tree search: decision of sample k from y[k..k+2] and four older decisions */
static int float_fdts(const double *g, const double *a, double y0, double y1, double y2)
{
  double r0 = y0 - (g[1] * a[0] + g[2] * a[1] + g[3] * a[2] + g[4] * a[3]);
  double r1 = y1 - (g[2] * a[0] + g[3] * a[1] + g[4] * a[2]);
  double r2 = y2 - (g[3] * a[0] + g[4] * a[1]);
  double best[2] = {HUGE_VAL, HUGE_VAL};
  int h;

  for (h = 0; h < 8; h++) {
    double b0 = (h & 4) ? 1.0 : -1.0, b1 = (h & 2) ? 1.0 : -1.0, b2 = (h & 1) ? 1.0 : -1.0;
    double s0 = g[0] * b0, s1 = g[1] * b0 + g[0] * b1, s2 = g[2] * b0 + g[1] * b1 + g[0] * b2;
    double d = (r0 - s0) * (r0 - s0) + (r1 - s1) * (r1 - s1) + (r2 - s2) * (r2 - s2);
    if (d < best[h >> 2])
      best[h >> 2] = d;
  }
  return best[1] < best[0];
}

/* Mark reference: target response of the mark after its four written predecessors */
static void mark_reference(const double *g, int mark, int before, double *ref, double *energy)
{
  int a[MARK_BITS + 4], i, j;

  for (i = 0; i < 4; i++)
    a[i] = 2 * ((before >> (3 - i)) & 1) - 1;
  for (i = 0; i < MARK_BITS; i++)
    a[4 + i] = 2 * ((mark >> (MARK_BITS - 1 - i)) & 1) - 1;
  *energy = 0.0;
  for (i = 0; i < MARK_BITS; i++) {
    ref[i] = 0.0;
    for (j = 0; j < 5; j++)
      ref[i] += g[j] * a[4 + i - j];
    *energy += ref[i] * ref[i];
  }
}

static double mark_score(const double *y, int bits, const double *ref, int p)
{
  double s = 0.0;
  int i;

  if (p < MARK_BITS - 1 || p >= bits)
    return 0.0;
  for (i = 0; i < MARK_BITS; i++) {
    double v = y[p - MARK_BITS + 1 + i];
    s += 2.0 * ref[i] * v - v * v;
  }
  return s;
}

/* The backup mark fits better one or two bits away from its expected end e */
static int marks_disagree(const double *y, int bits, const double *ref, double energy, int tol,
                          int e)
{
  double expected = mark_score(y, bits, ref, e);
  int d;

  for (d = -2; d <= 2; d++) {
    double s = mark_score(y, bits, ref, e + d);
    if (d != 0 && 8.0 * s >= (8 - tol) * energy && s > expected)
      return 1;
  }
  return 0;
}

/* First position of a window where the mark fits and its score is a clear local maximum */
static int mark_search(const double *y, int bits, const double *ref, double energy, int tol,
                       int first, int last)
{
  int p;

  for (p = first; p <= last && p + 2 < bits; p++) {
    double s = mark_score(y, bits, ref, p);
    if (8.0 * s >= (8 - tol) * energy && s > mark_score(y, bits, ref, p - 1) &&
        s > mark_score(y, bits, ref, p - 2) && s >= mark_score(y, bits, ref, p + 1) &&
        s >= mark_score(y, bits, ref, p + 2))
      return p;
  }
  return -1;
}

int wp_float_front_end(const int *cfg, const wp_float_fe_t *lat, const double *analog, int count,
                       int gate_cycle, int n_bits, double *out)
{
  static double cond[4 * 65536], y[FE_BITS_MAX], ag[FE_BITS_MAX], z[FE_BITS_MAX];
  static double f_state[FE_BITS_MAX], r_state[FE_BITS_MAX], gain_step[FE_BITS_MAX];
  static double base_step[FE_BITS_MAX];
  static double trace_t[FE_BITS_MAX], trace_gain[FE_BITS_MAX], trace_base[FE_BITS_MAX];
  static double trace_w[FE_BITS_MAX][FE_EQ_TAPS];
  static signed char a[FE_BITS_MAX];
  double g[5], w[FE_EQ_TAPS], dc[4] = {0.0, 0.0, 0.0, 0.0}, ref[MARK_BITS], energy;
  double period = cfg[WP_FC_STEP] / 16384.0, t, f = 0.0, gain = 1.0, jump = 0.0, base = 0.0;
  double bits_per_cycle = 4.0 / period, lms_step = ldexp(1.0, cfg[WP_FC_EQ_MU] - 21);
  int loop_delay = (int)lrint(lat->loop_cycles * bits_per_cycle);
  int acq_delay = (int)lrint(lat->agc_acq_cycles * bits_per_cycle);
  int trk_delay = (int)lrint(lat->agc_trk_cycles * bits_per_cycle);
  int base_delay = (int)lrint(lat->base_cycles * bits_per_cycle);
  double loop_scale = (double)(cfg[WP_FC_STEP] >> 10);
  double stretch = cfg[WP_FC_STEP] >= HB_STEP ? 2.0 : 1.0;
  int base_wait = (int)lrint(BASE_WAIT_CYCLES * bits_per_cycle);
  int s0 = 4 * gate_cycle, lock_bit = lat->zps_bit, acq_beats = cfg[WP_FC_ACQ_LEN] >> 2;
  int agc_shift = cfg[WP_FC_AGC_SHIFT];
  int bits, n, i, j, k, p, qual, start, quiet, beat, first, trained_beat, rotation = 0;
  int trained = cfg[WP_FC_G0] - cfg[WP_FC_G0 + 2] + cfg[WP_FC_G0 + 4] != 0 ||
                cfg[WP_FC_G0 + 3] - cfg[WP_FC_G0 + 1] != 0;

  if (count > 4 * 65536 || gate_cycle < 0 || s0 >= count)
    return -1;
  for (i = 0; i < 5; i++)
    g[i] = cfg[WP_FC_G0 + i];
  for (i = 0; i < FE_EQ_TAPS; i++)
    w[i] = cfg[WP_FC_EQ_TAP0 + i] / 32.0;

  /* Condition the stream, the DC estimate lagging by four cycles */
  for (n = 0; n < count / 4; n++) {
    double s = 0.0, old = dc[n % 4], prev = dc[(n + 3) % 4];
    for (i = 0; i < 4; i++) {
      cond[4 * n + i] = 4.0 * analog[4 * n + i] - old;
      s += cond[4 * n + i];
    }
    dc[n % 4] = cfg[WP_FC_DC_SHIFT] != 0 ? prev + s * ldexp(1.0, -4 - cfg[WP_FC_DC_SHIFT]) : prev;
  }

  /* Zero-phase start from the preamble tone at the nominal instants */
  {
    double ia = 0.0, qa = 0.0, ib = 0.0, qb = 0.0, hr = g[0] - g[2] + g[4], hi = g[3] - g[1];
    double nt, nd, u;
    int b;
    for (b = 0; b < ZPS_BEATS; b++) {
      double ya[4], yb[4];
      for (i = 0; i < 4; i++) {
        ya[i] = interp_band(cond, count, s0 + (4 * (ZPS_FIRST_A + b) + i) * period, stretch);
        yb[i] = interp_band(cond, count, s0 + (4 * (ZPS_FIRST_B + b) + i) * period, stretch);
      }
      ia += ya[0] - ya[2];
      qa += ya[3] - ya[1];
      ib += yb[0] - yb[2];
      qb += yb[3] - yb[1];
    }
    nt = wrap_bit(tone_angle(hr + hi, hi - hr) - tone_angle(ib, qb));
    nd = wrap_bit(tone_angle(ia, qa) - tone_angle(ib, qb));
    f = period * nd / ZPS_SPAN;
    u = nt + nd * (lock_bit - ZPS_CENTRE) / ZPS_SPAN;
    jump = (u - floor(u)) * period;
    last_jump = u - floor(u);
  }

  /* Main path: NCO, interpolator, AGC, equalizer, decisions and both loops, bit by bit */
  bits = (int)((count - s0) / period) - 8;
  if (bits > FE_BITS_MAX)
    bits = FE_BITS_MAX;
  memset(gain_step, 0, sizeof(double) * (size_t)bits);
  memset(base_step, 0, sizeof(double) * (size_t)bits);
  t = s0;
  for (k = 0; k < bits; k++) {
    double step = period;

    /* Loop and gain registers as they reach the NCO and the gain stage */
    if (k > lock_bit) {
      int used = k - loop_delay > lock_bit ? k - loop_delay : lock_bit;
      step += f_state[used] + r_state[used];
    }
    gain += gain_step[k];
    gain = gain < 0.25 ? 0.25 : (gain > 16.0 ? 16.0 : gain);
    if (!(base >= BASE_WINDOW && base_step[k] > 0.0) && !(base < -BASE_WINDOW && base_step[k] < 0.0))
      base += base_step[k];
    ag[k] = (interp_band(cond, count, t, stretch) - base) * gain;
    t += step + (k == lock_bit ? jump : 0.0);
    if (k == lock_bit) {
      f_state[k] = f;
      r_state[k] = 0.0;
    } else if (k > lock_bit) {
      f_state[k] = f_state[k - 1];
      r_state[k] = r_state[k - 1];
    }

    /* Equalizer output of sample k */
    y[k] = 0.0;
    for (i = 0; i < FE_EQ_TAPS && i <= k; i++)
      y[k] += w[i] * ag[k - i];
    if (fe_trace) {
      trace_t[k] = t - step - (k == lock_bit ? jump : 0.0);
      trace_gain[k] = gain;
      trace_base[k] = base;
      memcpy(trace_w[k], w, sizeof(w));
    }
    if (k % 4 != 3)
      continue;
    beat = k / 4;
    first = k - 5;

    /* Gain acquisition on the mean square of each beat of four gain-corrected samples */
    if (beat < acq_beats) {
      double power = 0.0, tgt = cfg[WP_FC_AGC_TGT];
      for (i = 0; i < 4; i++)
        power += ag[k - i] * ag[k - i];
      if (k + acq_delay < bits)
        gain_step[k + acq_delay] += (4.0 * tgt * tgt - power) * ldexp(1.0, -agc_shift - 16);
    }

    /* Decide output beat n, samples 4n-2 .. 4n+1, once input beat n is in. Over the
       acquisition beats the decisions follow the preamble pattern, its rotation fitted to
       samples 4n-12 .. 4n+3 as the equalizer chapter prescribes. */
    trained_beat = trained && beat >= 4 && 4 * beat < cfg[WP_FC_ACQ_LEN];
    if (trained_beat)
      rotation = preamble_rotation(g, y, k);
    for (j = 0; j < 4; j++) {
      int s = first + j;
      double hist[4];
      if (s < 0)
        continue;
      for (i = 0; i < 4; i++)
        hist[i] = s - 1 - i >= 0 ? a[s - 1 - i] : -1.0;
      if (trained_beat)
        a[s] = (s + rotation) % 4 < 2 ? 1 : -1;
      else
        a[s] = float_fdts(g, hist, y[s], y[s + 1], y[s + 2]) ? 1 : -1;
      z[s] = g[0] * a[s] + g[1] * hist[0] + g[2] * hist[1] + g[3] * hist[2] + g[4] * hist[3];
    }
    if (first < 1)
      continue;

    /* Detector error and gain error of the output beat */
    {
      double e = 0.0, err = 0.0, adapt[FE_EQ_TAPS];

      for (j = 0; j < 4; j++) {
        int s = first + j;
        e += y[s] * z[s - 1] - y[s - 1] * z[s];
        err += z[s] * (z[s] - y[s]);
      }

      /* Quiet beat: the 16 decisions up to the end of this beat are equal, decisions before
         the gate counting as 0, as in the equalizer chapter */
      quiet = 1;
      for (j = first - 12; j <= first + 3; j++)
        if ((j >= 0 ? a[j] : -1) != (first - 12 >= 0 ? a[first - 12] : -1))
          quiet = 0;

      /* Timing loop from the beat whose first position (sample + 2) is 12 past the first
         bit after the jump, with the gear of that position */
      if (k > lock_bit && first + 2 >= lock_bit + 1 + 12) {
        int acq = 4 * beat < cfg[WP_FC_ACQ_LEN];
        int mark = !acq && 4 * beat < cfg[WP_FC_ACQ_LEN] + 64 * cfg[WP_FC_MRK_LEN];
        int kp = acq ? cfg[WP_FC_KP_ACQ]
                     : (mark ? (cfg[WP_FC_KP_TRK] > 1 ? cfg[WP_FC_KP_TRK] - 1 : 0) : cfg[WP_FC_KP_TRK]);
        int ki = acq ? cfg[WP_FC_KI_ACQ]
                     : (mark ? (cfg[WP_FC_KI_TRK] > 2 ? cfg[WP_FC_KI_TRK] - 2 : 0) : cfg[WP_FC_KI_TRK]);
        r_state[k] = quiet ? 0.0 : e * loop_scale * ldexp(1.0, 4 - kp - 21);
        if (!quiet)
          f_state[k] += e * loop_scale * ldexp(1.0, -ki - 21);
      }

      /* Gain tracking from the equalized error */
      if (beat >= acq_beats + 1 && !quiet && k + trk_delay < bits)
        gain_step[k + trk_delay] += err * ldexp(1.0, -agc_shift - 16);

      /* Decision-directed baseline loop on the beat's summed error, from samples about 200
         cycles into the gate */
      if (cfg[WP_FC_BLC_SHIFT] != 0 && !quiet && 4 * beat >= cfg[WP_FC_ACQ_LEN] &&
          first >= base_wait && k + base_delay < bits) {
        double sum = 0.0;
        for (j = 0; j < 4; j++)
          sum += y[first + j] - z[first + j];
        base_step[k + base_delay] += sum * ldexp(1.0, -cfg[WP_FC_BLC_SHIFT] - 4);
      }

      /* Sign-error LMS toward the target, its step geared down once the beat tracks */
      if (!cfg[WP_FC_EQ_FREEZE] && !quiet) {
        double mu = beat >= 32 * cfg[WP_FC_EQ_GLEN] ? ldexp(lms_step, -cfg[WP_FC_EQ_GEAR])
                                                    : lms_step;
        for (i = 0; i < FE_EQ_TAPS; i++)
          adapt[i] = 0.0;
        for (j = 0; j < 4; j++) {
          int s = first + j;
          double e_lms = y[s] - z[s], sgn = e_lms > 0.0 ? 1.0 : (e_lms < 0.0 ? -1.0 : 0.0);
          for (i = 0; i < FE_EQ_TAPS && i <= s; i++)
            adapt[i] += sgn * ag[s - i];
        }
        for (i = 0; i < FE_EQ_TAPS; i++)
          w[i] -= adapt[i] * mu;
      }
    }
  }

  /* Find the primary mark, else the backup, and cut the codeword out */
  qual = 4 * (cfg[WP_FC_PRE_LEN] >> 5) + 11 - 2;
  mark_reference(g, cfg[WP_FC_SYNC_PRI], 0xc, ref, &energy);
  p = mark_search(y, bits, ref, energy, cfg[WP_FC_SYNC_TOL], qual + 1, qual + cfg[WP_FC_SYNC_WIN]);
  if (p >= 0) {
    start = p + cfg[WP_FC_BAK_OFF] + 1;
    mark_reference(g, cfg[WP_FC_SYNC_BAK], 0x0, ref, &energy);
    if (marks_disagree(y, bits, ref, energy, cfg[WP_FC_SYNC_TOL], start - 1))
      return 1;
  } else {
    mark_reference(g, cfg[WP_FC_SYNC_BAK], 0x0, ref, &energy);
    p = mark_search(y, bits, ref, energy, cfg[WP_FC_SYNC_TOL], qual + cfg[WP_FC_BAK_OFF] + 1,
                    qual + cfg[WP_FC_BAK_OFF] + cfg[WP_FC_SYNC_WIN]);
    if (p < 0)
      return 1;
    start = p + 1;
  }
  if (start + n_bits > bits)
    return 1;
  for (i = 0; i < n_bits; i++)
    out[i] = y[start + i];

  /* Copy the trace of the delivered samples */
  if (fe_trace)
    for (i = 0; i < n_bits; i++) {
      fe_trace->instant[i] = trace_t[start + i];
      fe_trace->gain[i] = trace_gain[start + i];
      fe_trace->dc[i] = trace_base[start + i];
      memcpy(fe_trace->taps[i], trace_w[start + i], sizeof(trace_w[0]));
    }
  return 0;
}
