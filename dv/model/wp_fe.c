/* Read front-end cycle model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"
#include "wp_sinc.h"

#define FE_HANDLES 8
#define RING 64
#define PHASES 64
#define TAPS 8
#define EQ_TAPS 10
#define NCO_ONE (1 << 21)
#define NCO_BEAT (4 * NCO_ONE)
#define HIST 256
#define PENDING 32
#define MAIN_DELAY 32
#define FIR_DELAY 7
#define FRAME_DELAY 7
#define ZPS_FREQ_BEAT 11
#define ZPS_JUMP_BEAT 14
#define ZPS_PULSE_CYCLE 17
#define PI 3.14159265358979323846
#define HB_STEP 24576
#define DC_BITS 21
#define BLC_WAIT 256
#define BLC_WINDOW (1LL << 18)

/* One NCO and FIR path of the interpolator */
typedef struct {
  int set[WP_FC_COUNT];
  int gate_prev;
  long long pos, bits;
  int queue[3], queue_erase[3], queued;
  double queue_instant[3], queue_dc[3];
  int beat_count, active;
} nco_path_t;

/* Delayed record of one cycle at a unit boundary */
typedef struct {
  int valid, gate;
  int data[4], erase[4];
  double instant[4], dc[4], gain;
} beat_t;

typedef struct {
  int cycle, effect;
  long long delta;
  double delta_real;
} gain_update_t;

typedef struct {
  int presented, effect;
  long long delta[EQ_TAPS];
} tap_update_t;

typedef struct {
  long long cycle;
  int cfg[RING][WP_FC_COUNT];

  /* Floating-point stages and trace of the accuracy sweep */
  int subst;
  wp_fe_trace_t *trace;
  double dc_real[RING], dc_start_real;
  double nt_real, nd_real;
  double gain_real;
  double tl_f_real, tl_r_real;
  double y_real_hist[HIST], x_instant[HIST], x_dc[HIST], x_gain[HIST];
  double eq_base_real[RING];
  double taps_out[RING][EQ_TAPS];
  double fr_instant[HIST], fr_dc[HIST], fr_gain[HIST], fr_taps[HIST][EQ_TAPS];

  /* Conditioning */
  int cond_set[WP_FC_COUNT];
  int gate_prev;
  int gate_hist[RING];
  int adc_hist[RING][4];
  long long dc[RING];
  long long dc_start;
  int gate_run;
  int ta_count;
  beat_t cnd[RING];

  /* Interpolator: preview path for the ZPS and the main path 32 cycles behind */
  nco_path_t preview, main;
  long long zi[2], zq[2];
  int zps_erased;
  long long w_cycle, n_f, n_j, zps_held;
  int zps_state;
  long long freq_f, jump;
  int nd, nt;
  long long bit_at_nf, zps_bit;
  int correction_on;
  long long correction_f;
  beat_t preview_out[RING];
  beat_t ip[RING];
  int zps_valid[RING], zps_bit_out[RING], zps_freq[RING];

  /* AGC */
  int agc_set[WP_FC_COUNT];
  int agc_gate_prev, ag_count;
  long long gain;
  gain_update_t gain_pending[PENDING];
  int gain_pending_n;
  beat_t ag[RING];
  int gain_out[RING];

  /* Equalizer */
  int eq_set_in[WP_FC_COUNT];
  int eq_gate_prev;
  long long acc[EQ_TAPS];
  tap_update_t tap_pending[PENDING];
  int tap_pending_n;
  int x_hist[HIST], e_hist[HIST], y_hist[HIST];
  int d_hist[HIST];
  long long in_count;
  beat_t eq[RING];
  int eq_ideal[RING][4], eq_dec[RING][4], eq_tone[RING], eq_quiet[RING];
  int eq_base_valid[RING], eq_base_error[RING];
  long long tone_i[4], tone_q[4], tone_e[4], tone_beats;

  /* Timing loop */
  int tl_set[WP_FC_COUNT];
  int tl_gate_prev, tl_locked, tl_beat;
  long long tl_f, tl_r, tl_b;
  int prev_y, prev_z, prev_e;
  int tl_adj[RING], tl_lock[RING], tl_freq_out[RING];
  int adj_pend[RING], adj_pend_valid[RING], freq_pend[RING], freq_pend_valid[RING];
  int tl_adj_now, tl_freq_now;

  /* Framer */
  int fr_set[WP_FC_COUNT];
  int fr_gate_prev, fr_active, fr_ended;
  long long fr_pos;
  int fr_run, fr_qual;
  long long fr_q, fr_start, fr_k, fr_bak_end;
  int fr_found, fr_backup, fr_mism, fr_ta, fr_beat, fr_bak_check;
  unsigned int fr_dec;
  int fr_y[HIST], fr_e[HIST];
  long long fr_score[2][HIST], fr_ref[2][16], fr_energy[2];
  int fr_out[RING][WP_FO_COUNT];
} fe_t;

static fe_t *fe_handle[FE_HANDLES];
static int coef[PHASES][TAPS], coef_hb[PHASES][TAPS];
static int coef_ready;

/* Arithmetic helpers */
static long long floor_shift(long long value, int shift)
{
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

static long long sat(long long value, int width)
{
  long long high = (1LL << (width - 1)) - 1, low = -(1LL << (width - 1));
  return value > high ? high : (value < low ? low : value);
}

static long long clampll(long long value, long long low, long long high)
{
  return value < low ? low : (value > high ? high : value);
}

static int low_bits(long long value, int width)
{
  return (int)(value & ((1LL << width) - 1));
}

/* Build a Hann-windowed sinc table, its sinc stretched by a factor */
static void build_table(int table[PHASES][TAPS], double stretch)
{
  int phi, q;

  for (phi = 0; phi < PHASES; phi++) {
    double w[TAPS], total = 0.0;
    int sum = 0;
    for (q = 0; q < TAPS; q++) {
      double d = q - 3 - phi / 64.0, x = d / stretch;
      double sinc = x == 0.0 ? 1.0 : sin(PI * x) / (PI * x);
      w[q] = sinc * (0.5 + 0.5 * cos(PI * d / 4.0));
      total += w[q];
    }
    for (q = 0; q < TAPS; q++) {
      double v = 256.0 * w[q] / total;
      table[phi][q] = (int)(v >= 0 ? floor(v + 0.5) : -floor(-v + 0.5));
      sum += table[phi][q];
    }
    table[phi][phi < 32 ? 3 : 4] += 256 - sum;
  }
}

/* The main table h and the band-limited preview table hb */
static void build_coef(void)
{
  build_table(coef, 1.0);
  build_table(coef_hb, 2.0);
  coef_ready = 1;
}

int wp_fe_coef(int phase, int tap)
{
  if (!coef_ready)
    build_coef();
  return coef[phase & 63][tap & 7];
}

int wp_fe_coef_hb(int phase, int tap)
{
  if (!coef_ready)
    build_coef();
  return coef_hb[phase & 63][tap & 7];
}

/* Unsigned and signed fields of a bit vector in 32-bit words */
static int field(const unsigned int *bits, int lsb, int width)
{
  int value = 0, i;

  for (i = width - 1; i >= 0; i--)
    value = (value << 1) | (int)((bits[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1);
  return value;
}

static int signed_field(const unsigned int *bits, int lsb, int width)
{
  int value = field(bits, lsb, width);
  return value >= (1 << (width - 1)) ? value - (1 << width) : value;
}

void wp_fe_cfg_from_words(const unsigned int *words, int *cfg)
{
  int i;

  cfg[WP_FC_DC_SHIFT] = field(words, 0, 4);
  cfg[WP_FC_MRA] = signed_field(words, 4, 6);
  cfg[WP_FC_TA_THR] = field(words, 10, 6);
  cfg[WP_FC_TA_EXT] = field(words, 16, 8);
  cfg[WP_FC_STEP] = field(words, 24, 16);
  cfg[WP_FC_KP_ACQ] = field(words, 40, 4);
  cfg[WP_FC_KI_ACQ] = field(words, 44, 4);
  cfg[WP_FC_KP_TRK] = field(words, 48, 4);
  cfg[WP_FC_KI_TRK] = field(words, 52, 4);
  cfg[WP_FC_ACQ_LEN] = field(words, 56, 8);
  cfg[WP_FC_AGC_TGT] = field(words, 64, 7);
  cfg[WP_FC_AGC_SHIFT] = field(words, 71, 4);
  cfg[WP_FC_EQ_MU] = field(words, 75, 4);
  cfg[WP_FC_EQ_FREEZE] = field(words, 79, 1);
  for (i = 0; i < EQ_TAPS; i++)
    cfg[WP_FC_EQ_TAP0 + i] = signed_field(words, 80 + 8 * i, 8);
  for (i = 0; i < 5; i++)
    cfg[WP_FC_G0 + i] = signed_field(words, 160 + 6 * i, 6);
  cfg[WP_FC_PRE_LEN] = field(words, 190, 8);
  cfg[WP_FC_SYNC_PRI] = field(words, 198, 16);
  cfg[WP_FC_SYNC_BAK] = field(words, 214, 16);
  cfg[WP_FC_SYNC_TOL] = field(words, 230, 3);
  cfg[WP_FC_SYNC_WIN] = field(words, 233, 8);
  cfg[WP_FC_BAK_OFF] = field(words, 241, 8);
  cfg[WP_FC_LEAD] = field(words, 249, 16);
  cfg[WP_FC_NB] = field(words, 265, 7);
  cfg[WP_FC_BLC_SHIFT] = field(words, 272, 4);
  cfg[WP_FC_EQ_GEAR] = field(words, 276, 2);
  cfg[WP_FC_EQ_GLEN] = field(words, 278, 6);
  cfg[WP_FC_MRK_LEN] = field(words, 284, 4);
}

int wp_fe_open(void)
{
  int h;

  if (!coef_ready)
    build_coef();
  for (h = 0; h < FE_HANDLES; h++)
    if (!fe_handle[h])
      break;
  if (h == FE_HANDLES)
    return -1;
  fe_handle[h] = (fe_t *)calloc(1, sizeof(fe_t));
  if (!fe_handle[h])
    return -1;
  fe_handle[h]->gain = 1 << 16;
  fe_handle[h]->gain_real = 1 << 16;
  return h;
}

void wp_fe_substitute(int h, int stages)
{
  if (h >= 0 && h < FE_HANDLES && fe_handle[h])
    fe_handle[h]->subst = stages;
}

void wp_fe_trace(int h, wp_fe_trace_t *trace)
{
  if (h >= 0 && h < FE_HANDLES && fe_handle[h])
    fe_handle[h]->trace = trace;
}

void wp_fe_close(int h)
{
  if (h < 0 || h >= FE_HANDLES)
    return;
  free(fe_handle[h]);
  fe_handle[h] = NULL;
}

static int slot(long long cycle)
{
  return (int)(((cycle % RING) + RING) % RING);
}

/* ---- Conditioning of port cycle n ---- */
static void cond_step(fe_t *fe, long long n)
{
  int *set = fe->cond_set;
  int gate = fe->gate_hist[slot(n)], gate_before = n > 0 ? fe->gate_hist[slot(n - 1)] : 0;
  long long dc_old = n >= 4 ? fe->dc[slot(n - 4)] : 0, dc_prev = n >= 1 ? fe->dc[slot(n - 1)] : 0;
  int real = (fe->subst & (WP_FS_COND | WP_FS_BASE)) != 0;
  double old_real = n >= 4 ? fe->dc_real[slot(n - 4)] : 0.0;
  double prev_real = n >= 1 ? fe->dc_real[slot(n - 1)] : 0.0;
  int b[4], s = 0, hit, hold = 0, i;
  long long mean_step = 0, base_step = 0;
  beat_t *out = &fe->cnd[slot(n + 5)];

  /* Take the settings and the window centre at the marked cycle */
  if (gate && !gate_before) {
    memcpy(set, fe->cfg[slot(n + 1)], sizeof(fe->cond_set));
    fe->dc_start = dc_prev;
    fe->dc_start_real = prev_real;
  }

  /* Count the cycles the gate has been high */
  fe->gate_run = gate ? (fe->gate_run < BLC_WAIT ? fe->gate_run + 1 : BLC_WAIT) : 0;

  for (i = 0; i < 4; i++) {
    long long a4 = 4LL * fe->adc_hist[slot(n)][i];
    if (!real)
      b[i] = (int)sat(a4 - floor_shift(dc_old, 16), 8);
    else if (fe->subst & WP_FS_COND)
      b[i] = (int)sat(llround((double)a4 - old_real / 65536.0), 8);
    else
      b[i] = (int)sat(a4 - (long long)floor(old_real / 65536.0), 8);
    out->dc[i] = (real ? old_real : (double)dc_old) / 65536.0;
    s += b[i];
  }

  /* Thermal asperity flags, the threshold in half ADC steps of the cycle mean */
  hit = set[WP_FC_TA_THR] != 0 && abs(s) > 8 * set[WP_FC_TA_THR];
  for (i = 0; i < 4; i++) {
    out->erase[i] = hit || i < fe->ta_count;
    hold |= out->erase[i];
  }
  fe->ta_count = hit ? set[WP_FC_TA_EXT] : (fe->ta_count > 4 ? fe->ta_count - 4 : 0);

  /* Mean loop and baseline loop, the baseline error from the output beat of cycle n + 2 */
  if (set[WP_FC_DC_SHIFT] != 0 && !hold)
    mean_step = floor_shift((long long)s << 12, set[WP_FC_DC_SHIFT]);
  if (set[WP_FC_BLC_SHIFT] != 0 && fe->eq_base_valid[slot(n + 2)] && fe->gate_run >= BLC_WAIT)
    base_step = floor_shift((long long)fe->eq_base_error[slot(n + 2)] << 12, set[WP_FC_BLC_SHIFT]);

  /* Hold a baseline step that leaves the window around the sector's start value */
  if ((dc_prev - fe->dc_start >= BLC_WINDOW && base_step > 0) ||
      (dc_prev - fe->dc_start < -BLC_WINDOW && base_step < 0))
    base_step = 0;
  fe->dc[slot(n)] = sat(dc_prev + mean_step + base_step, DC_BITS);

  /* Run both loops in double precision when either is substituted */
  if (real) {
    double mean_real = 0.0, base_real = 0.0, next;
    if (set[WP_FC_DC_SHIFT] != 0 && !hold)
      mean_real = fe->subst & WP_FS_COND ? ldexp((double)s, 12 - set[WP_FC_DC_SHIFT])
                                          : (double)mean_step;
    if (set[WP_FC_BLC_SHIFT] != 0 && fe->eq_base_valid[slot(n + 2)] && fe->gate_run >= BLC_WAIT)
      base_real = fe->subst & WP_FS_BASE
                      ? ldexp(fe->eq_base_real[slot(n + 2)], 12 - set[WP_FC_BLC_SHIFT])
                      : (double)floor_shift((long long)fe->eq_base_error[slot(n + 2)] << 12,
                                            set[WP_FC_BLC_SHIFT]);
    if ((prev_real - fe->dc_start_real >= BLC_WINDOW && base_real > 0.0) ||
        (prev_real - fe->dc_start_real < -BLC_WINDOW && base_real < 0.0))
      base_real = 0.0;
    next = prev_real + mean_real + base_real;
    if (!(fe->subst & WP_FS_COND))
      next = next > (1 << (DC_BITS - 1)) - 1 ? (1 << (DC_BITS - 1)) - 1
                                             : (next < -(1 << (DC_BITS - 1)) ? -(1 << (DC_BITS - 1)) : next);
    fe->dc_real[slot(n)] = next;
  }

  /* MR asymmetry */
  for (i = 0; i < 4; i++)
    if (fe->subst & WP_FS_COND)
      out->data[i] = (int)sat(llround(b[i] - set[WP_FC_MRA] * (double)b[i] * b[i] / 16384.0), 8);
    else
      out->data[i] = (int)sat(b[i] - floor_shift((long long)set[WP_FC_MRA] * b[i] * b[i], 14), 8);
  out->gate = gate;
  out->valid = 1;
}

/* Vectoring CORDIC to an angle in bits times 2^12 */
static int cordic(long long x, long long y)
{
  static const int angle[8] = {2048, 1209, 639, 324, 163, 81, 41, 20};
  long long z = 0, t;
  int i;

  if (x < 0) {
    if (y >= 0) {
      t = x;
      x = y;
      y = -t;
      z = 4096;
    } else {
      t = x;
      x = -y;
      y = t;
      z = -4096;
    }
  }
  for (i = 0; i < 8; i++) {
    long long nx, ny;
    if (y >= 0) {
      nx = x + floor_shift(y, i);
      ny = y - floor_shift(x, i);
      z += angle[i];
    } else {
      nx = x - floor_shift(y, i);
      ny = y + floor_shift(x, i);
      z -= angle[i];
    }
    x = nx;
    y = ny;
  }
  return (int)z;
}

static int wrap12(long long v)
{
  return low_bits(v + 2048, 12) - 2048;
}

/* Finish the ZPS measurement after preview beat 24 */
static void zps_measure(fe_t *fe)
{
  int *g = &fe->preview.set[WP_FC_G0];
  long long hr = g[0] - g[2] + g[4], hi = g[3] - g[1];
  int za = cordic(4 * fe->zi[0], 4 * fe->zq[0]);
  int zb = cordic(4 * fe->zi[1], 4 * fe->zq[1]);
  int zr = cordic(16 * (hr + hi), 16 * (hi - hr));

  fe->nt = wrap12((long long)zr - zb);
  fe->nd = wrap12((long long)za - zb);
  fe->freq_f = sat(floor_shift((long long)fe->nd * fe->preview.set[WP_FC_STEP], 11), 24);

  /* Take the angles with atan2 when the ZPS is substituted */
  if (fe->subst & WP_FS_ZPS) {
    double ar = atan2((double)(hi - hr), (double)(hr + hi)) * 8192.0 / PI;
    double aa = atan2((double)fe->zq[0], (double)fe->zi[0]) * 8192.0 / PI;
    double ab = atan2((double)fe->zq[1], (double)fe->zi[1]) * 8192.0 / PI;
    fe->nt_real = ar - ab - 4096.0 * floor((ar - ab + 2048.0) / 4096.0);
    fe->nd_real = aa - ab - 4096.0 * floor((aa - ab + 2048.0) / 4096.0);
    fe->freq_f = sat(llround(fe->nd_real * fe->preview.set[WP_FC_STEP] / 2048.0), 24);
  }
  if (fe->zps_erased) {
    fe->nt = fe->nd = 0;
    fe->nt_real = fe->nd_real = 0.0;
    fe->freq_f = 0;
  }
}

/* Add one sample to a path's packer, completing a beat every fourth */
static void pack_sample(nco_path_t *path, int y, int er, double instant, double dc,
                        beat_t *pending, int *have)
{
  int i;

  if (path->queued < 3) {
    path->queue[path->queued] = y;
    path->queue_erase[path->queued] = er;
    path->queue_instant[path->queued] = instant;
    path->queue_dc[path->queued] = dc;
    path->queued++;
    return;
  }

  /* Four samples make a beat */
  for (i = 0; i < 3; i++) {
    pending->data[i] = path->queue[i];
    pending->erase[i] = path->queue_erase[i];
    pending->instant[i] = path->queue_instant[i];
    pending->dc[i] = path->queue_dc[i];
  }
  pending->data[3] = y;
  pending->erase[3] = er;
  pending->instant[3] = instant;
  pending->dc[3] = dc;
  path->queued = 0;
  *have = 1;
}

/* Start a sector in one path at its marked beat */
static void path_start(fe_t *fe, nco_path_t *path, long long c)
{
  memcpy(path->set, fe->cfg[slot(c)], sizeof(path->set));
  path->pos = 0;
  path->bits = 0;
  path->queued = 0;
  path->beat_count = 0;
  path->active = 1;
}

/* Instants and FIR outputs of cnd beat n in one path; returns the instant count */
static int path_beat(fe_t *fe, nco_path_t *path, long long n, long long correction,
                     beat_t *beat, int *have)
{
  long long step = clampll((long long)path->set[WP_FC_STEP] * 128 + correction, NCO_ONE,
                           (1LL << 23) - 1);
  long long p = path->pos;
  int(*table)[TAPS] = path->set[WP_FC_STEP] >= HB_STEP ? coef_hb : coef;
  int k, j;

  for (k = 0; k < 4; k++) {
    long long t = p + k * step, m, acc = 0;
    int phi, y, er;
    if (t >= NCO_BEAT)
      break;
    m = 4 * n + (t >> 21);
    phi = (int)((t >> 15) & 63);
    for (j = 0; j < TAPS; j++) {
      long long idx = m - 3 + j;
      int x = idx >= 0 ? fe->cnd[slot(idx >> 2)].data[idx & 3] : 0;
      acc += (long long)table[phi][j] * x;
    }
    y = (int)sat(floor_shift(acc + 128, 8), 8);

    /* Interpolate at the exact instant with unrounded weights when substituted */
    if (fe->subst & WP_FS_INTERP) {
      double w[TAPS], sum = 0.0;
      wp_sinc_weights((double)(t & (NCO_ONE - 1)) / NCO_ONE,
                      path->set[WP_FC_STEP] >= HB_STEP ? 2.0 : 1.0, w);
      for (j = 0; j < TAPS; j++) {
        long long idx = m - 3 + j;
        sum += w[j] * (idx >= 0 ? fe->cnd[slot(idx >> 2)].data[idx & 3] : 0);
      }
      y = (int)sat(llround(sum), 8);
    }
    er = fe->cnd[slot(m >> 2)].erase[m & 3] || fe->cnd[slot((m + 1) >> 2)].erase[(m + 1) & 3];
    pack_sample(path, y, er, (double)(m - 20) + (double)(t & (NCO_ONE - 1)) / NCO_ONE,
                fe->cnd[slot(m >> 2)].dc[m & 3], beat, have);
  }
  path->pos = p + k * step - NCO_BEAT;
  path->bits += k;
  return k;
}

/* ---- Preview path: cnd beat n handled in cycle n + 1 ---- */
static void preview_step(fe_t *fe, long long n)
{
  beat_t *in = &fe->cnd[slot(n)];
  beat_t beat;
  int have = 0, j;

  memset(&beat, 0, sizeof(beat));
  if (in->gate && fe->preview.active)
    path_beat(fe, &fe->preview, n, 0, &beat, &have);

  /* ZPS windows over preview beats 1 to 8 and 17 to 24 */
  if (have) {
    int b = fe->preview.beat_count++;
    if ((b >= 1 && b <= 8) || (b >= 17 && b <= 24)) {
      int w = b <= 8 ? 0 : 1;
      fe->zi[w] += beat.data[0] - beat.data[2];
      fe->zq[w] += beat.data[3] - beat.data[1];
      if (b <= 8)
        for (j = 0; j < 4; j++)
          fe->zps_erased |= beat.erase[j];
    }
    if (b == 24) {
      fe->w_cycle = n + 1 + FIR_DELAY;
      fe->n_f = fe->w_cycle + ZPS_FREQ_BEAT;
      fe->n_j = fe->w_cycle + ZPS_JUMP_BEAT;
      fe->zps_held = fe->w_cycle;
      zps_measure(fe);
      fe->zps_state = 1;
    }
  }
  beat.valid = have;
  beat.gate = in->gate;
  fe->preview_out[slot(n + 1 + FIR_DELAY)] = beat;
}

/* Sector start of the preview path, which also starts a new ZPS */
static void preview_start(fe_t *fe, long long c)
{
  path_start(fe, &fe->preview, c);
  fe->zi[0] = fe->zi[1] = fe->zq[0] = fe->zq[1] = 0;
  fe->zps_erased = 0;
  fe->zps_state = 0;
  fe->freq_f = 0;
}

/* ---- Main path: cnd beat n from the delay line, handled in cycle h = n + 33 ---- */
static void main_step(fe_t *fe, long long n, long long h)
{
  beat_t *in = &fe->cnd[slot(n)];
  beat_t beat;
  int have = 0;
  long long correction = 0;
  long long main_beat = h - 1;

  memset(&beat, 0, sizeof(beat));

  /* Take F from beat n_F on if the gate held through cycle n_F, noting the bit counter there */
  if (fe->zps_state >= 1 && main_beat == fe->n_f && fe->zps_held >= fe->n_f) {
    fe->correction_on = 1;
    fe->correction_f = fe->freq_f;
    fe->bit_at_nf = fe->main.bits;
  }
  if (fe->zps_state == 2 && main_beat == fe->n_j + 1)
    fe->zps_bit = fe->main.bits;

  /* Step correction from the ZPS estimate or the timing loop, sampled in the cycle the beat
     is present at the path input */
  if (fe->correction_on)
    correction = fe->tl_lock[slot(h - 1)] ? fe->tl_adj[slot(h - 1)] : fe->correction_f;
  if (in->gate && fe->main.active)
    path_beat(fe, &fe->main, n, correction, &beat, &have);

  /* Jump after the instants of beat n_J if the gate held through cycle n_J + 1, whatever the
     gate of this beat */
  if (fe->zps_state == 1 && main_beat == fe->n_j && fe->zps_held >= h) {
    long long big_p = (long long)fe->nd * (2 * fe->bit_at_nf - 167);
    int u = low_bits(fe->nt + floor_shift(big_p, 7), 12);
    fe->jump = ((long long)u * fe->main.set[WP_FC_STEP]) >> 5;
    if (fe->subst & WP_FS_ZPS) {
      double v = fe->nt_real + fe->nd_real * (2.0 * fe->bit_at_nf - 167.0) / 128.0;
      fe->jump = llround((v - 4096.0 * floor(v / 4096.0)) * fe->main.set[WP_FC_STEP] / 32.0);
    }
    fe->main.pos += fe->jump;
    fe->zps_state = 2;
  }
  beat.valid = have;
  beat.gate = in->gate;
  fe->ip[slot(h + FIR_DELAY)] = beat;
}

/* Sector start of the main path, which drops the correction of the previous sector */
static void main_start(fe_t *fe, long long c)
{
  path_start(fe, &fe->main, c);
  fe->correction_on = 0;
  fe->correction_f = 0;
}

/* ---- AGC for the ip beat of cycle c ---- */
static long long gain_at(fe_t *fe, long long c)
{
  int i, kept = 0;

  /* Apply every update whose effect cycle has come */
  for (i = 0; i < fe->gain_pending_n; i++) {
    gain_update_t *u = &fe->gain_pending[i];
    if (u->effect <= c) {
      fe->gain = clampll(fe->gain + u->delta, 1 << 14, (1 << 20) - 1);
      fe->gain_real += u->delta_real;
      fe->gain_real = fe->gain_real < (1 << 14) ? (1 << 14)
                                                : (fe->gain_real > (1 << 20) ? (1 << 20) : fe->gain_real);
    } else
      fe->gain_pending[kept++] = *u;
  }
  fe->gain_pending_n = kept;
  return fe->gain;
}

static void gain_push(fe_t *fe, long long effect, long long err)
{
  if (fe->gain_pending_n < PENDING) {
    fe->gain_pending[fe->gain_pending_n].effect = (int)effect;
    fe->gain_pending[fe->gain_pending_n].delta = floor_shift(err, fe->agc_set[WP_FC_AGC_SHIFT]);
    fe->gain_pending[fe->gain_pending_n].delta_real = ldexp((double)err, -fe->agc_set[WP_FC_AGC_SHIFT]);
    fe->gain_pending_n++;
  }
}

static void agc_step(fe_t *fe, long long c)
{
  beat_t *in = &fe->ip[slot(c)];
  beat_t *out = &fe->ag[slot(c + 2)];
  long long g = gain_at(fe, c);
  int i, erased = 0;
  long long energy = 0;

  if (in->gate && !fe->agc_gate_prev) {
    memcpy(fe->agc_set, fe->cfg[slot(c)], sizeof(fe->agc_set));
    fe->ag_count = 0;
  }
  fe->agc_gate_prev = in->gate;

  *out = *in;
  fe->gain_out[slot(c)] = (int)(g >> 8);
  if (!in->valid)
    return;
  out->gain = (g >> 8) / 256.0;
  if (fe->subst & WP_FS_GAIN)
    out->gain = fe->gain_real / 65536.0;
  for (i = 0; i < 4; i++) {
    out->data[i] = (int)sat(floor_shift((long long)in->data[i] * (g >> 8) + 128, 8), 8);
    if (fe->subst & WP_FS_GAIN)
      out->data[i] = (int)sat(llround(in->data[i] * out->gain), 8);
    energy += (long long)out->data[i] * out->data[i];
    erased |= in->erase[i];
  }

  /* Acquisition error from the ag beat, effective four cycles after it */
  if (fe->ag_count < (fe->agc_set[WP_FC_ACQ_LEN] >> 2) && !erased) {
    long long target = fe->agc_set[WP_FC_AGC_TGT];
    gain_push(fe, c + 2 + 4, 4 * target * target - energy);
  }
  fe->ag_count++;
}

/* Tree-search decision of sample k from y[k..k+2] and four fed-back decisions */
static int tree_decision(const int *g, const int *y, const int *a)
{
  long long r0 = y[0] - ((long long)g[1] * a[0] + g[2] * a[1] + g[3] * a[2] + g[4] * a[3]);
  long long r1 = y[1] - ((long long)g[2] * a[0] + g[3] * a[1] + g[4] * a[2]);
  long long r2 = y[2] - ((long long)g[3] * a[0] + g[4] * a[1]);
  long long best_plus = -1, best_minus = -1;
  int h;

  for (h = 0; h < 8; h++) {
    int b0 = (h & 4) ? 1 : -1, b1 = (h & 2) ? 1 : -1, b2 = (h & 1) ? 1 : -1;
    long long s0 = (long long)g[0] * b0;
    long long s1 = (long long)g[1] * b0 + g[0] * b1;
    long long s2 = (long long)g[2] * b0 + g[1] * b1 + g[0] * b2;
    long long dist = (r0 - s0) * (r0 - s0) + (r1 - s1) * (r1 - s1) + (r2 - s2) * (r2 - s2);
    if (b0 > 0 && (best_plus < 0 || dist < best_plus))
      best_plus = dist;
    if (b0 < 0 && (best_minus < 0 || dist < best_minus))
      best_minus = dist;
  }
  return best_plus < best_minus;
}

/* Applied gain of a tap: A >>> 18, or a proposed form with rounding or two more bits */
static int tap_shift(const fe_t *fe)
{
  return fe->subst & WP_FV_TAP_WIDE ? 16 : 18;
}

/* Accumulator of a register tap at the gate edge, half a gain step up so that the truncated
   gain rounds, or on a step for the other gain forms */
static long long tap_load(const fe_t *fe, int tap)
{
  long long on_step = (long long)tap << 20;

  if (fe->subst & (WP_FV_TAP_ROUND | WP_FV_TAP_WIDE | WP_FV_TAP_STEP))
    return on_step;
  return on_step + (1LL << 17);
}

static long long tap_of(const fe_t *fe, int i)
{
  int shift = tap_shift(fe);

  if (fe->subst & WP_FV_TAP_ROUND)
    return floor_shift(fe->acc[i] + (1LL << (shift - 1)), shift);
  return floor_shift(fe->acc[i], shift);
}

/* ---- Equalizer for the ag beat of cycle c ---- */
static void eq_step(fe_t *fe, long long c)
{
  beat_t *in = &fe->ag[slot(c)];
  beat_t *out = &fe->eq[slot(c + 9)];
  int *set = fe->eq_set_in;
  int i, j, kept = 0, trained = 0, rotation = 0;
  long long n, k0, gated = -1;

  /* Load taps and settings at the gate edge, dropping older updates */
  if (in->gate && !fe->eq_gate_prev) {
    fe->tone_beats = 0;
    memcpy(set, fe->cfg[slot(c)], sizeof(fe->eq_set_in));
    for (i = 0; i < EQ_TAPS; i++)
      fe->acc[i] = tap_load(fe, set[WP_FC_EQ_TAP0 + i]);
    for (i = 0; i < fe->tap_pending_n; i++)
      if (fe->tap_pending[i].presented >= c)
        fe->tap_pending[kept++] = fe->tap_pending[i];
    fe->tap_pending_n = kept;
  }
  fe->eq_gate_prev = in->gate;

  memset(out, 0, sizeof(*out));
  memset(fe->eq_ideal[slot(c + 9)], 0, sizeof(fe->eq_ideal[0]));
  memset(fe->eq_dec[slot(c + 9)], 0, sizeof(fe->eq_dec[0]));
  fe->eq_tone[slot(c + 9)] = 0;
  fe->eq_quiet[slot(c + 9)] = 0;
  fe->eq_base_valid[slot(c + 9)] = 0;
  fe->eq_base_error[slot(c + 9)] = 0;
  fe->eq_base_real[slot(c + 9)] = 0.0;
  out->gate = in->gate;
  if (!in->valid)
    return;

  /* Tone flag over the last four gated input beats */
  if (in->gate) {
    long long m = fe->tone_beats++, ti = 0, tq = 0, te = 0;
    gated = m;
    fe->tone_i[m % 4] = in->data[0] - in->data[2];
    fe->tone_q[m % 4] = in->data[1] - in->data[3];
    fe->tone_e[m % 4] = 0;
    for (j = 0; j < 4; j++)
      fe->tone_e[m % 4] += (long long)in->data[j] * in->data[j];
    for (j = 0; j < 4; j++) {
      ti += fe->tone_i[j];
      tq += fe->tone_q[j];
      te += fe->tone_e[j];
    }
    fe->eq_tone[slot(c + 9)] = m >= 3 && ti * ti + tq * tq > 4 * te;
  }

  /* Land the updates that are ten cycles old */
  kept = 0;
  for (i = 0; i < fe->tap_pending_n; i++) {
    tap_update_t *u = &fe->tap_pending[i];
    if (u->effect <= c) {
      for (j = 0; j < EQ_TAPS; j++)
        fe->acc[j] = fe->subst & WP_FS_LMS
                         ? fe->acc[j] - u->delta[j]
                         : clampll(fe->acc[j] - u->delta[j], -(1LL << 27), (1LL << 27) - 1);
    } else {
      fe->tap_pending[kept++] = *u;
    }
  }
  fe->tap_pending_n = kept;

  /* FIR over the new input beat */
  n = fe->in_count++;
  for (j = 0; j < 4; j++) {
    long long k = 4 * n + j, acc = 0;
    double sum = 0.0;
    fe->x_hist[k % HIST] = in->data[j];
    fe->e_hist[k % HIST] = in->erase[j];
    fe->x_instant[k % HIST] = in->instant[j];
    fe->x_dc[k % HIST] = in->dc[j];
    fe->x_gain[k % HIST] = in->gain;
    for (i = 0; i < EQ_TAPS; i++) {
      int x = k - i >= 0 ? fe->x_hist[(k - i) % HIST] : 0;
      acc += tap_of(fe, i) * x;
      sum += (double)fe->acc[i] * x;
    }
    fe->y_hist[k % HIST] = (int)clampll(floor_shift(acc + (1LL << (24 - tap_shift(fe))),
                                                    25 - tap_shift(fe)),
                                        -128, 127);

    /* Keep the output before rounding, from the unrounded gains when substituted */
    fe->y_real_hist[k % HIST] =
        fe->subst & WP_FS_FILTER ? ldexp(sum, -25) : ldexp((double)acc, tap_shift(fe) - 25);
    if (fe->subst & WP_FS_FILTER)
      fe->y_hist[k % HIST] = (int)clampll(llround(fe->y_real_hist[k % HIST]), -128, 127);
  }
  for (i = 0; i < EQ_TAPS; i++)
    fe->taps_out[slot(c + 9)][i] = fe->subst & WP_FS_FILTER
                                       ? ldexp((double)fe->acc[i], -25)
                                       : ldexp((double)tap_of(fe, i), tap_shift(fe) - 25);

  /* Preamble training: the rotation of 1100 that fits input beats n-3 .. n best */
  if (gated >= 4 && 4 * gated < set[WP_FC_ACQ_LEN]) {
    long long hr = set[WP_FC_G0] - set[WP_FC_G0 + 2] + set[WP_FC_G0 + 4];
    long long hi = set[WP_FC_G0 + 3] - set[WP_FC_G0 + 1];
    long long big_i = 0, big_q = 0, a, b;
    for (j = 0; j < 16; j++) {
      long long k = 4 * (n - 3) + j;
      int y = k >= 0 ? fe->y_hist[k % HIST] : 0;
      if (j % 4 == 0)
        big_i += y;
      else if (j % 4 == 2)
        big_i -= y;
      else if (j % 4 == 1)
        big_q += y;
      else
        big_q -= y;
    }
    a = hi * big_i + hr * big_q;
    b = hr * big_i - hi * big_q;
    trained = hr != 0 || hi != 0;
    if (b >= 0)
      rotation = a >= 0 ? 0 : 1;
    else
      rotation = a <= 0 ? 2 : 3;
  }

  /* Decisions and ideal samples of samples 4n-2 .. 4n+1 */
  k0 = 4 * n - 2;
  for (j = 0; j < 4; j++) {
    long long k = k0 + j;
    int a[4], yy[3], d, m;
    long long z = 0;
    for (m = 0; m < 4; m++)
      a[m] = k - 1 - m >= 0 && fe->d_hist[(k - 1 - m) % HIST] ? 1 : -1;
    for (m = 0; m < 3; m++)
      yy[m] = k + m >= 0 ? fe->y_hist[(k + m) % HIST] : 0;
    if (trained)
      d = (int)((k + rotation) & 3) < 2;
    else
      d = k >= 0 ? tree_decision(&set[WP_FC_G0], yy, a) : 0;
    if (k >= 0)
      fe->d_hist[k % HIST] = d;
    z = set[WP_FC_G0] * (d ? 1 : -1);
    for (m = 0; m < 4; m++)
      z += (long long)set[WP_FC_G0 + 1 + m] * a[m];
    out->data[j] = yy[0];
    out->erase[j] = k >= 0 ? fe->e_hist[k % HIST] : 0;
    out->instant[j] = k >= 0 ? fe->x_instant[k % HIST] : 0.0;
    out->dc[j] = k >= 0 ? fe->x_dc[k % HIST] : 0.0;
    out->gain = k >= 0 ? fe->x_gain[k % HIST] : 0.0;
    fe->eq_ideal[slot(c + 9)][j] = (int)clampll(z, -128, 127);
    fe->eq_dec[slot(c + 9)][j] = d;
  }
  out->valid = 1;

  /* Quiet beat: 16 equal decisions over this output beat and the three before it */
  {
    int first = k0 - 12 >= 0 ? fe->d_hist[(k0 - 12) % HIST] : 0, quiet = 1;
    for (long long k = k0 - 12; k <= k0 + 3; k++)
      if ((k >= 0 ? fe->d_hist[k % HIST] : 0) != first)
        quiet = 0;
    fe->eq_quiet[slot(c + 9)] = quiet;
  }

  /* Baseline error of the output beat, left out over acquisition, quiet and erased beats */
  if (in->gate && !fe->eq_quiet[slot(c + 9)] && 4 * gated >= set[WP_FC_ACQ_LEN]) {
    int error = 0, erased = 0;
    double error_real = 0.0;
    for (j = 0; j < 4; j++) {
      error += out->data[j] - fe->eq_ideal[slot(c + 9)][j];
      error_real += (k0 + j >= 0 ? fe->y_real_hist[(k0 + j) % HIST] : 0.0) -
                    fe->eq_ideal[slot(c + 9)][j];
      erased |= out->erase[j];
    }
    if (!erased) {
      fe->eq_base_valid[slot(c + 9)] = 1;
      fe->eq_base_error[slot(c + 9)] = error;
      fe->eq_base_real[slot(c + 9)] = error_real;
    }
  }

  /* Sign-error LMS update, landing ten cycles after this input beat, with the step geared
     down once the beat tracks */
  if (in->gate && !set[WP_FC_EQ_FREEZE] && !fe->eq_quiet[slot(c + 9)] &&
      fe->tap_pending_n < PENDING) {
    tap_update_t *u = &fe->tap_pending[fe->tap_pending_n++];
    int step = set[WP_FC_EQ_MU] + 4 -
               (gated >= 32LL * set[WP_FC_EQ_GLEN] ? set[WP_FC_EQ_GEAR] : 0);
    u->presented = (int)c;
    u->effect = (int)(c + 10);
    for (i = 0; i < EQ_TAPS; i++) {
      long long sum = 0;
      for (j = 0; j < 4; j++) {
        long long k = k0 + j;
        int diff = out->data[j] - fe->eq_ideal[slot(c + 9)][j];
        int sgn;
        if (fe->subst & WP_FS_LMS) {
          double real = (k >= 0 ? fe->y_real_hist[k % HIST] : 0.0) - fe->eq_ideal[slot(c + 9)][j];
          diff = (real > 0.0) - (real < 0.0);
        }
        sgn = out->erase[j] ? 0 : (diff > 0) - (diff < 0);
        sum += (long long)sgn * (k - i >= 0 ? fe->x_hist[(k - i) % HIST] : 0);
      }
      u->delta[i] = sum * (1LL << step);
    }
  }
}

/* ---- Timing loop and AGC tracking for the eq beat of cycle v ---- */
static void tl_post(int *value, int *valid, long long cycle, int data)
{
  value[(int)(cycle % RING)] = data;
  valid[(int)(cycle % RING)] = 1;
}

static void tl_step(fe_t *fe, long long v)
{
  beat_t *in = &fe->eq[slot(v)];
  int *ideal = fe->eq_ideal[slot(v)];
  int quiet = fe->eq_quiet[slot(v)];
  int erased = fe->prev_e, i;
  long long e = 0;

  /* Rising and falling gate edges clear the loop and drop updates in flight */
  if (in->gate != fe->tl_gate_prev) {
    if (in->gate)
      memcpy(fe->tl_set, fe->cfg[slot(v)], sizeof(fe->tl_set));
    fe->tl_f = fe->tl_r = 0;
    fe->tl_locked = 0;
    fe->tl_beat = 0;
    memset(fe->adj_pend_valid, 0, sizeof(fe->adj_pend_valid));
    memset(fe->freq_pend_valid, 0, sizeof(fe->freq_pend_valid));
    tl_post(fe->adj_pend, fe->adj_pend_valid, v + 1, 0);
  }
  fe->tl_gate_prev = in->gate;

  /* Lock on the ZPS result, showing F on tl_adj from the next cycle */
  if (fe->zps_valid[slot(v)] && in->gate && !fe->tl_locked) {
    fe->tl_f = (long long)fe->zps_freq[slot(v)];
    fe->tl_f_real = (double)fe->tl_f;
    fe->tl_b = fe->zps_bit_out[slot(v)];
    fe->tl_r = 0;
    fe->tl_locked = 1;
    tl_post(fe->adj_pend, fe->adj_pend_valid, v + 1, (int)sat(fe->tl_f, 24));
    tl_post(fe->freq_pend, fe->freq_pend_valid, v + 1, (int)sat(floor_shift(fe->tl_f, 5), 16));
  }

  if (!in->valid)
    return;

  /* Mueller and Muller detector */
  for (i = 0; i < 4; i++) {
    int y_before = i == 0 ? fe->prev_y : in->data[i - 1];
    int z_before = i == 0 ? fe->prev_z : ideal[i - 1];
    e += (long long)in->data[i] * z_before - (long long)y_before * ideal[i];
    erased |= in->erase[i];
  }
  fe->prev_y = in->data[3];
  fe->prev_z = ideal[3];
  fe->prev_e = in->erase[3];
  if (!in->gate)
    return;

  /* AGC tracking error */
  if (fe->tl_beat >= (fe->agc_set[WP_FC_ACQ_LEN] >> 2) + 1) {
    int any = 0;
    long long err = 0;
    for (i = 0; i < 4; i++) {
      any |= in->erase[i];
      err += (long long)ideal[i] * (ideal[i] - in->data[i]);
    }
    if (!any && !quiet)
      gain_push(fe, v + 5, err);
  }

  /* Loop filter in three gears, visible five cycles later */
  if (fe->tl_locked && 4LL * fe->tl_beat >= fe->tl_b + 12) {
    int acq = 4 * fe->tl_beat < fe->tl_set[WP_FC_ACQ_LEN];
    int mark = !acq && 4 * fe->tl_beat < fe->tl_set[WP_FC_ACQ_LEN] + 64 * fe->tl_set[WP_FC_MRK_LEN];
    int kp = acq ? fe->tl_set[WP_FC_KP_ACQ]
                 : (mark ? (fe->tl_set[WP_FC_KP_TRK] > 1 ? fe->tl_set[WP_FC_KP_TRK] - 1 : 0)
                         : fe->tl_set[WP_FC_KP_TRK]);
    int ki = acq ? fe->tl_set[WP_FC_KI_ACQ]
                 : (mark ? (fe->tl_set[WP_FC_KI_TRK] > 2 ? fe->tl_set[WP_FC_KI_TRK] - 2 : 0)
                         : fe->tl_set[WP_FC_KI_TRK]);
    if (erased || quiet) {
      fe->tl_r = 0;
      fe->tl_r_real = 0.0;
    } else {
      long long scale = fe->tl_set[WP_FC_STEP] >> 10;
      fe->tl_r = sat(floor_shift(e * scale * 16, kp), 24);

      /* Round the integral step half up */
      fe->tl_f = sat(fe->tl_f + floor_shift(e * scale + (ki > 0 ? 1LL << (ki - 1) : 0), ki), 24);
      fe->tl_r_real = ldexp((double)(e * scale * 16), -kp);
      fe->tl_f_real += ldexp((double)(e * scale), -ki);
    }

    /* Carry both registers unrounded when the loop is substituted */
    if (fe->subst & WP_FS_TIMING) {
      fe->tl_f = sat(llround(fe->tl_f_real), 24);
      fe->tl_r = sat(llround(fe->tl_f_real + fe->tl_r_real), 24) - fe->tl_f;
    }
    tl_post(fe->adj_pend, fe->adj_pend_valid, v + 5, (int)sat(fe->tl_f + fe->tl_r, 24));
    tl_post(fe->freq_pend, fe->freq_pend_valid, v + 5, (int)sat(floor_shift(fe->tl_f, 5), 16));
  }
  fe->tl_beat++;
}

/* ---- Framer for the eq beat of cycle v ---- */
static void frame_done(fe_t *fe, long long cycle, int status)
{
  int *out = fe->fr_out[slot(cycle)];

  out[WP_FO_DONE_VALID] = 1;
  out[WP_FO_DONE_STATUS] = status;
  out[WP_FO_DONE_BACKUP] = status == WP_FE_OK || status == WP_FE_TRUNC ? fe->fr_backup : 0;
  out[WP_FO_DONE_TA] = fe->fr_ta;
  out[WP_FO_SYNC_ERR] = fe->fr_found ? fe->fr_mism : 0;
  out[WP_FO_SYNC_K] = fe->fr_found ? (int)fe->fr_k : -1;
  fe->fr_ended = 1;
}

static int mismatches(unsigned int history, int mark)
{
  unsigned int diff = (history ^ (unsigned int)mark) & 0xffff;
  int count = 0;

  while (diff) {
    count += diff & 1;
    diff >>= 1;
  }
  return count;
}

/* Target response of a mark after the four bits written before it */
static void mark_reference(fe_t *fe, int which, int mark, int before)
{
  int *g = &fe->fr_set[WP_FC_G0];
  int a[20], i, j;

  for (i = 0; i < 4; i++)
    a[i] = (before >> (3 - i)) & 1;
  for (i = 0; i < 16; i++)
    a[4 + i] = (mark >> (15 - i)) & 1;
  fe->fr_energy[which] = 0;
  for (i = 0; i < 16; i++) {
    long long r = 0;
    for (j = 0; j < 5; j++)
      r += (long long)g[j] * (2 * a[4 + i - j] - 1);
    fe->fr_ref[which][i] = r;
    fe->fr_energy[which] += r * r;
  }
}

/* Score of a mark ending at position p, from the stored samples */
static long long mark_score(fe_t *fe, int which, long long p)
{
  long long score = 0;
  int i;

  if (p < 0)
    return 0;
  for (i = 0; i < 16; i++) {
    long long y = p - 15 + i >= 0 ? fe->fr_y[(p - 15 + i) % HIST] : 0;
    score += 2 * fe->fr_ref[which][i] * y - y * y;
  }
  return score;
}

static long long score_at(fe_t *fe, int which, long long p)
{
  return p < 0 ? 0 : fe->fr_score[which][p % HIST];
}

static int mark_fits(fe_t *fe, int which, long long p)
{
  return 8 * score_at(fe, which, p) >= (8 - fe->fr_set[WP_FC_SYNC_TOL]) * fe->fr_energy[which];
}

/* A mark hits at p if it fits closely and its score is a clear local maximum */
static int mark_hits(fe_t *fe, int which, long long p)
{
  long long here = score_at(fe, which, p);

  return mark_fits(fe, which, p) && here > score_at(fe, which, p - 1) &&
         here > score_at(fe, which, p - 2) && here >= score_at(fe, which, p + 1) &&
         here >= score_at(fe, which, p + 2);
}

/* The backup mark fits better one or two bits away from where the primary hit puts it */
static int marks_disagree(fe_t *fe, long long e)
{
  long long expected = score_at(fe, 1, e);
  int d;

  for (d = -2; d <= 2; d++)
    if (d != 0 && mark_fits(fe, 1, e + d) && score_at(fe, 1, e + d) > expected)
      return 1;
  return 0;
}

static void frame_step(fe_t *fe, long long v)
{
  beat_t *in = &fe->eq[slot(v)];
  int *set = fe->fr_set;
  int *out;
  int j;

  out = fe->fr_out[slot(v + FRAME_DELAY)];
  memset(out, 0, sizeof(int) * WP_FO_COUNT);

  /* Gate edges start and end sectors */
  if (in->gate && !fe->fr_gate_prev) {
    memcpy(set, fe->cfg[slot(v)], sizeof(fe->fr_set));
    fe->fr_active = 1;
    fe->fr_ended = 0;
    fe->fr_pos = 0;
    fe->fr_run = 0;
    fe->fr_qual = 0;
    fe->fr_q = 0;
    fe->fr_found = fe->fr_backup = fe->fr_mism = fe->fr_ta = 0;
    fe->fr_bak_check = 0;
    fe->fr_beat = 0;
    fe->fr_dec = 0;
    mark_reference(fe, 0, set[WP_FC_SYNC_PRI], 0xc);
    mark_reference(fe, 1, set[WP_FC_SYNC_BAK], 0x0);
  }
  if (!in->gate && fe->fr_gate_prev && fe->fr_active && !fe->fr_ended)
    frame_done(fe, v + FRAME_DELAY, fe->fr_found ? WP_FE_TRUNC : WP_FE_NOSYNC);
  fe->fr_gate_prev = in->gate;
  if (!in->valid || !in->gate || !fe->fr_active || fe->fr_ended)
    return;

  /* Preamble qualification on runs of tone beats, the run held at 7 */
  if (!fe->fr_qual) {
    fe->fr_run = fe->eq_tone[slot(v)] ? (fe->fr_run < 7 ? fe->fr_run + 1 : 7) : 0;
    if (fe->fr_run >= set[WP_FC_PRE_LEN] >> 5) {
      fe->fr_qual = 1;
      fe->fr_q = fe->fr_pos + 3;
    }
  }

  for (j = 0; j < 4 && !fe->fr_ended; j++) {
    long long now = fe->fr_pos++, p = now - 2;
    int d = fe->eq_dec[slot(v)][j];

    fe->fr_y[now % HIST] = in->data[j];
    fe->fr_e[now % HIST] = in->erase[j];
    fe->fr_instant[now % HIST] = in->instant[j];
    fe->fr_dc[now % HIST] = in->dc[j];
    fe->fr_gain[now % HIST] = in->gain;
    memcpy(fe->fr_taps[now % HIST], fe->taps_out[slot(v)], sizeof(fe->fr_taps[0]));
    fe->fr_dec = (fe->fr_dec << 1) | (unsigned int)d;
    fe->fr_score[0][now % HIST] = mark_score(fe, 0, now);
    fe->fr_score[1][now % HIST] = mark_score(fe, 1, now);

    /* Sync-mark search, deciding position p once p + 2 has arrived */
    if (fe->fr_qual && !fe->fr_found && p > fe->fr_q) {
      long long k = p - fe->fr_q;
      int bak_off = set[WP_FC_BAK_OFF], win = set[WP_FC_SYNC_WIN];
      long long limit = bak_off + win > 1 ? bak_off + win : 1;
      unsigned int decisions = fe->fr_dec >> 2;
      if (k >= 1 && k <= win && mark_hits(fe, 0, p)) {
        fe->fr_found = 1;
        fe->fr_mism = mismatches(decisions, set[WP_FC_SYNC_PRI]);
        fe->fr_start = p + bak_off + 1;
        fe->fr_k = k;
        fe->fr_bak_check = 1;
        fe->fr_bak_end = p + bak_off;
      } else if (k >= bak_off + 1 && k <= bak_off + win && mark_hits(fe, 1, p)) {
        fe->fr_found = 1;
        fe->fr_backup = 1;
        fe->fr_mism = mismatches(decisions, set[WP_FC_SYNC_BAK]);
        fe->fr_start = p + 1;
        fe->fr_k = k;
      } else if (k >= limit) {
        frame_done(fe, v + FRAME_DELAY, WP_FE_NOSYNC);
      }
      if (fe->fr_mism > 15)
        fe->fr_mism = 15;
      continue;
    }

    /* Check the backup mark around its expected end once e + 2 has arrived */
    if (fe->fr_bak_check && now == fe->fr_bak_end + 2) {
      fe->fr_bak_check = 0;
      if (marks_disagree(fe, fe->fr_bak_end)) {
        fe->fr_found = 0;
        frame_done(fe, v + FRAME_DELAY, WP_FE_NOSYNC);
        continue;
      }
    }

    /* Codeword delivery, one beat per four positions */
    if (fe->fr_found && now >= fe->fr_start && (now - fe->fr_start) % 4 == 3) {
      int nb = set[WP_FC_NB], i, last = nb * 96 - 1;
      long long lead = floor_shift((long long)nb * 384 - set[WP_FC_LEAD], 2);
      out[WP_FO_BEAT_VALID] = 1;
      out[WP_FO_BEAT_INDEX] = fe->fr_beat;
      for (i = 0; i < 4; i++) {
        if (fe->trace && 4 * fe->fr_beat + i < WP_CW_BITS_MAX) {
          long long at = (now - 3 + i) % HIST;
          fe->trace->instant[4 * fe->fr_beat + i] = fe->fr_instant[at];
          fe->trace->gain[4 * fe->fr_beat + i] = fe->fr_gain[at];
          fe->trace->dc[4 * fe->fr_beat + i] = fe->fr_dc[at];
          memcpy(fe->trace->taps[4 * fe->fr_beat + i], fe->fr_taps[at], sizeof(fe->fr_taps[0]));
        }
        out[WP_FO_BEAT_DATA0 + i] = fe->fr_y[(now - 3 + i) % HIST];
        out[WP_FO_BEAT_ERASE] |= fe->fr_e[(now - 3 + i) % HIST] << i;
        fe->fr_ta |= fe->fr_e[(now - 3 + i) % HIST];
      }
      out[WP_FO_LEAD] = fe->fr_beat == clampll(lead, 0, last);
      out[WP_FO_BEAT_LAST] = fe->fr_beat == last;
      if (fe->fr_beat == last)
        frame_done(fe, v + FRAME_DELAY, WP_FE_OK);
      fe->fr_beat++;
    }
  }
}

/* Publish the outputs of cycle c */
static void publish(fe_t *fe, long long c, int *out)
{
  beat_t *b;
  int i;

  memcpy(out, fe->fr_out[slot(c)], sizeof(int) * WP_FO_COUNT);
  b = &fe->cnd[slot(c)];
  out[WP_FO_CND_GATE] = b->gate;
  out[WP_FO_CND_DATA] = 0;
  out[WP_FO_CND_ERASE] = 0;
  for (i = 0; i < 4; i++) {
    out[WP_FO_CND_DATA] |= (b->data[i] & 0xff) << (8 * i);
    out[WP_FO_CND_ERASE] |= b->erase[i] << i;
  }
  b = &fe->ip[slot(c)];
  out[WP_FO_IP_VALID] = b->valid && b->gate;
  out[WP_FO_IP_GATE] = b->gate;
  out[WP_FO_IP_DATA] = out[WP_FO_IP_ERASE] = 0;
  for (i = 0; i < 4; i++) {
    out[WP_FO_IP_DATA] |= (b->data[i] & 0xff) << (8 * i);
    out[WP_FO_IP_ERASE] |= b->erase[i] << i;
  }
  out[WP_FO_ZPS_VALID] = fe->zps_valid[slot(c)];
  out[WP_FO_ZPS_BIT] = fe->zps_bit_out[slot(c)];
  out[WP_FO_ZPS_FREQ] = fe->zps_freq[slot(c)];
  b = &fe->ag[slot(c)];
  out[WP_FO_AG_VALID] = b->valid && b->gate;
  out[WP_FO_AG_GATE] = b->gate;
  out[WP_FO_AG_DATA] = out[WP_FO_AG_ERASE] = 0;
  for (i = 0; i < 4; i++) {
    out[WP_FO_AG_DATA] |= (b->data[i] & 0xff) << (8 * i);
    out[WP_FO_AG_ERASE] |= b->erase[i] << i;
  }
  out[WP_FO_AGC_GAIN] = fe->gain_out[slot(c)];
  b = &fe->eq[slot(c)];
  out[WP_FO_EQ_VALID] = b->valid;
  out[WP_FO_EQ_GATE] = b->gate;
  out[WP_FO_EQ_DATA] = out[WP_FO_EQ_IDEAL] = out[WP_FO_EQ_DEC] = out[WP_FO_EQ_ERASE] = 0;
  for (i = 0; i < 4; i++) {
    out[WP_FO_EQ_DATA] |= (b->data[i] & 0xff) << (8 * i);
    out[WP_FO_EQ_IDEAL] |= (fe->eq_ideal[slot(c)][i] & 0xff) << (8 * i);
    out[WP_FO_EQ_DEC] |= fe->eq_dec[slot(c)][i] << i;
    out[WP_FO_EQ_ERASE] |= b->erase[i] << i;
  }
  out[WP_FO_EQ_TONE] = fe->eq_tone[slot(c)];
  out[WP_FO_EQ_BASE_VALID] = c >= 1 ? fe->eq_base_valid[slot(c - 1)] : 0;
  out[WP_FO_EQ_BASE_ERROR] = c >= 1 ? fe->eq_base_error[slot(c - 1)] : 0;
  out[WP_FO_TL_ADJ] = fe->tl_adj[slot(c)];
  out[WP_FO_TL_LOCK] = fe->tl_lock[slot(c)];
  out[WP_FO_TL_FREQ] = fe->tl_freq_out[slot(c)];
}

int wp_fe_cycle(int h, const int *cfg, int adc_word, int rgate, int *out)
{
  fe_t *fe = h >= 0 && h < FE_HANDLES ? fe_handle[h] : NULL;
  long long c;
  int i;
  beat_t *cnd;

  if (!fe)
    return -1;
  c = fe->cycle;

  /* Record the port values of this cycle */
  memcpy(fe->cfg[slot(c)], cfg, sizeof(int) * WP_FC_COUNT);
  fe->gate_hist[slot(c)] = rgate & 1;
  for (i = 0; i < 4; i++) {
    int a = (adc_word >> (6 * i)) & 0x3f;
    fe->adc_hist[slot(c)][i] = a >= 32 ? a - 64 : a;
  }

  /* Condition the previous port cycle now that its settings are known */
  if (c >= 1)
    cond_step(fe, c - 1);

  /* Start a sector in each path on the marked beat entering it */
  cnd = &fe->cnd[slot(c)];
  if (c < 5)
    memset(cnd, 0, sizeof(*cnd));
  if (cnd->gate && !fe->preview.gate_prev)
    preview_start(fe, c);
  fe->preview.gate_prev = cnd->gate;
  if (c >= MAIN_DELAY) {
    beat_t *delayed = &fe->cnd[slot(c - MAIN_DELAY)];
    if (delayed->gate && !fe->main.gate_prev)
      main_start(fe, c);
    fe->main.gate_prev = delayed->gate;
  }

  /* Settle the timing loop outputs of this cycle */
  if (fe->adj_pend_valid[slot(c)])
    fe->tl_adj_now = fe->adj_pend[slot(c)];
  if (fe->freq_pend_valid[slot(c)])
    fe->tl_freq_now = fe->freq_pend[slot(c)];
  fe->adj_pend_valid[slot(c)] = fe->freq_pend_valid[slot(c)] = 0;
  fe->tl_adj[slot(c)] = fe->tl_adj_now;
  fe->tl_freq_out[slot(c)] = fe->tl_freq_now;
  fe->tl_lock[slot(c)] = fe->tl_locked;

  /* Extend the ZPS gate run while rgate delayed by 14 cycles stays high from w + 1 on. That
     level is the preview output gate of the previous cycle. */
  if (fe->zps_state >= 1 && c == fe->zps_held + 1 && c <= fe->w_cycle + ZPS_PULSE_CYCLE &&
      fe->preview_out[slot(c - 1)].gate)
    fe->zps_held = c;

  /* Handle the instants of both paths */
  if (c >= 1)
    preview_step(fe, c - 1);
  if (c >= MAIN_DELAY + 1)
    main_step(fe, c - MAIN_DELAY - 1, c);

  /* Report the ZPS result in cycle w + 17 if the gate held through it */
  fe->zps_valid[slot(c)] = 0;
  if (fe->zps_state == 2 && c == fe->w_cycle + ZPS_PULSE_CYCLE && fe->zps_held >= c) {
    fe->zps_valid[slot(c)] = 1;
    fe->zps_bit_out[slot(c)] = (int)fe->zps_bit;
    fe->zps_freq[slot(c)] = (int)fe->freq_f;
    fe->zps_state = 3;
  }

  agc_step(fe, c);
  eq_step(fe, c);
  tl_step(fe, c);
  frame_step(fe, c);
  publish(fe, c, out);

  fe->cycle++;
  return 0;
}
