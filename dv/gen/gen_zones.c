/* Zone settings for the test channels */
#define _POSIX_C_SOURCE 200809L
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <unistd.h>

#include "../model/wp_model.h"
#include "wp_zone.h"

#define PI 3.14159265358979323846
#define TAPS 10
#define SPAN 48
#define ADC_RATE 2.4
#define CLOCK_GHZ 0.6

/* Sector format and fixed choices */
#define PRE_LEN 128
#define BAK_OFF 32
#define GATE_LEAD 0
#define REFERENCE_SNR_DB 20.0
#define DC_FRAC 0.10
#define JITTER_FRAC 0.15
#define TA_THR_MAX 63
#define NORMAL_MEAN_STEPS 26.0
#define TA_MARGIN 1.15
#define BASELINE_GAIN_LOG2 (-8)
#define EQ_GEAR 2
#define EQ_GLEN 8
#define MRK_LEN 4
#define TA_EXT 32
#define FE_LOOP_CYCLES 24
#define LDPC_MARGIN_CYCLES 64
#define NOISE_BITS 409600
#define NOISE_BLOCK 4096

/* Trials of the sync-mark statistic */
#define TRIALS 1000
#define TRIAL_FREQ 0.003
#define FIRST_OPPORTUNITY 0.99
#define MARK_SPAN 32
#define CAL_TRIALS 200
#define CAL_SNR_DB 26.0
#define CAL_SEED 50000u

typedef struct {
  const char *name;
  int kind;
  double density;
  int target[5];
} channel_t;

typedef struct {
  const char *name;
  int size4k, nb, mb, coded, ebank, iteration_cycles, final_cycles;
  const char *code;
} format_t;

static const channel_t channels[2] = {
    {"tanh", WP_CH_TANH, 1.5, {8, 16, 24, 16, 8}},
    {"lorentz", WP_CH_LORENTZ, 2.5, {12, 24, 0, -24, -12}},
};

/* LDPC cycles per local iteration and final pass, from the decoder chapter */
static const format_t formats[2] = {
    {"512", 0, 16, 4, WP_D_512, 0, 77, 21, "code_512"},
    {"4k", 1, 96, 8, WP_D_4K, 1, 290, 101, "code_4k"},
};

static const double rates[3] = {0.9, 1.5, 2.2};

static int passed, failed;

static void check(int ok, const char *what)
{
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("gen_zones: FAIL %s\n", what);
  }
}

/* ---- Channel response ---- */

/* Transition response of the channel model, per its documented definition */
static double transition(int kind, double density, double tau)
{
  if (kind == WP_CH_LORENTZ) {
    double u = 2.0 * tau / density;
    return 1.0 / (1.0 + u * u);
  }
  return 1.0 + tanh(log(3.0) * tau / density);
}

/* Bit response at offset tau from the bit centre, in units of the saturation or pulse peak */
static double bit_response(const channel_t *ch, double tau)
{
  return (transition(ch->kind, ch->density, tau + 0.5) -
          transition(ch->kind, ch->density, tau - 0.5)) / 2.0;
}

/* Largest noiseless signal level over every data pattern */
static double signal_peak(const channel_t *ch)
{
  double peak = 0.0;

  /* Sum the bit responses with the sign that adds up at each instant */
  for (int step = 0; step < 64; step++) {
    double t = step / 64.0, sum = 0.0;
    for (int k = -SPAN; k <= SPAN; k++) sum += fabs(bit_response(ch, t - k));
    if (sum > peak) peak = sum;
  }
  return peak;
}

/* RMS of the 1100 preamble at the bit centres */
static double preamble_rms(const channel_t *ch)
{
  double power = 0.0;

  for (int phase = 0; phase < 4; phase++) {
    double y = 0.0;
    for (int k = -200; k <= 200; k++) {
      int bit = ((phase - k) % 4 + 4) % 4 < 2;
      y += (bit ? 1.0 : -1.0) * bit_response(ch, (double)k);
    }
    power += y * y / 4.0;
  }
  return sqrt(power);
}

/* ---- Equalizer ---- */

static int solve(double *a, double *b, int n)
{
  for (int i = 0; i < n; i++) {
    int pivot = i;
    for (int k = i + 1; k < n; k++)
      if (fabs(a[k * n + i]) > fabs(a[pivot * n + i])) pivot = k;
    if (fabs(a[pivot * n + i]) < 1e-12) return -1;
    for (int j = 0; j < n; j++) {
      double t = a[i * n + j];
      a[i * n + j] = a[pivot * n + j];
      a[pivot * n + j] = t;
    }
    double t = b[i];
    b[i] = b[pivot];
    b[pivot] = t;
    for (int k = i + 1; k < n; k++) {
      double f = a[k * n + i] / a[i * n + i];
      for (int j = i; j < n; j++) a[k * n + j] -= f * a[i * n + j];
      b[k] -= f * b[i];
    }
  }
  for (int i = n - 1; i >= 0; i--) {
    for (int j = i + 1; j < n; j++) b[i] -= a[i * n + j] * b[j];
    b[i] /= a[i * n + i];
  }
  return 0;
}

/* Least-squares register taps (gain tap/32) for input amplitude amp; returns the cursor delay */
static int design_equalizer(const channel_t *ch, double amp, int *taps, double *residual)
{
  double pulse[2 * SPAN + 1], best = -1.0;
  int best_delay = -1;

  for (int k = -SPAN; k <= SPAN; k++) pulse[k + SPAN] = amp * bit_response(ch, (double)k);

  /* Fit every cursor delay and keep the smallest residual after rounding */
  for (int delay = 0; delay < TAPS + 4; delay++) {
    double a[TAPS * TAPS], b[TAPS], error = 0.0;
    int rounded[TAPS];
    memset(a, 0, sizeof(a));
    memset(b, 0, sizeof(b));
    for (int k = -SPAN + TAPS; k <= SPAN - 8; k++) {
      double want = k - delay >= 0 && k - delay < 5 ? ch->target[k - delay] : 0.0;
      for (int i = 0; i < TAPS; i++) {
        b[i] += pulse[k - i + SPAN] * want;
        for (int j = 0; j < TAPS; j++) a[i * TAPS + j] += pulse[k - i + SPAN] * pulse[k - j + SPAN];
      }
    }
    if (solve(a, b, TAPS) != 0) continue;
    for (int i = 0; i < TAPS; i++) {
      double v = floor(b[i] * 32.0 + 0.5);
      rounded[i] = (int)(v > 127 ? 127 : (v < -128 ? -128 : v));
    }
    for (int k = -SPAN + TAPS; k <= SPAN - 8; k++) {
      double y = 0.0, want = k - delay >= 0 && k - delay < 5 ? ch->target[k - delay] : 0.0;
      for (int i = 0; i < TAPS; i++) y += rounded[i] / 32.0 * pulse[k - i + SPAN];
      error += (y - want) * (y - want);
    }
    if (best < 0.0 || error < best) {
      best = error;
      best_delay = delay;
      memcpy(taps, rounded, sizeof(rounded));
    }
  }
  *residual = best;
  return best_delay;
}

/* ---- Timing detector gain ---- */

/* Mueller and Muller output per beat for a sampling offset of tau bits, random data */
static double detector_output(const channel_t *ch, double amp, const int *taps, int delay,
                              double tau)
{
  enum { BITS = 20000 };
  static int x[BITS];
  static double ag[BITS], y[BITS], z[BITS];
  unsigned int state = 12345u;
  double sum = 0.0;
  int beats = 0;

  for (int k = 0; k < BITS; k++) {
    state = state * 1103515245u + 12345u;
    x[k] = (state >> 16) & 1 ? 1 : -1;
  }
  for (int k = SPAN; k < BITS - SPAN; k++) {
    ag[k] = 0.0;
    for (int j = -SPAN; j <= SPAN; j++) ag[k] += amp * x[k - j] * bit_response(ch, j + tau);
  }
  for (int k = 2 * SPAN; k < BITS - SPAN; k++) {
    y[k] = z[k] = 0.0;
    for (int i = 0; i < TAPS; i++) y[k] += taps[i] / 32.0 * ag[k - i];
    for (int m = 0; m < 5; m++) z[k] += ch->target[m] * x[k - delay - m];
  }
  for (int k = 2 * SPAN + 4; k + 4 < BITS - SPAN; k += 4) {
    for (int j = 0; j < 4; j++) sum += y[k + j] * z[k + j - 1] - y[k + j - 1] * z[k + j];
    beats++;
  }
  return sum / beats;
}

/* ---- Noise statistics for the DDNP sets ---- */

typedef struct {
  double sum_xx[8], sum_xy[8], sum_yy[8];
  long count[8];
  double mean_abs_input;
  double mse;
} noise_stats_t;

/* Equalized noise of the channel sampled at the bit centres at the reference SNR */
static void measure_noise(const channel_t *ch, double adc_scale, const int *taps, int delay,
                          noise_stats_t *stats)
{
  static char bits[NOISE_BITS], samples[NOISE_BITS];
  static double noise[NOISE_BITS];
  unsigned int state = 777u;
  long inputs = 0, outputs = 0;
  int h = wp_ch_open(99), n = 0, x[TAPS];

  memset(stats, 0, sizeof(*stats));
  wp_ch_set(h, WP_CHP_KIND, ch->kind);
  wp_ch_set(h, WP_CHP_DENSITY, ch->density);
  wp_ch_set(h, WP_CHP_RATIO, 1.0);
  wp_ch_set(h, WP_CHP_PHASE, 0.5);
  wp_ch_set(h, WP_CHP_SNR_DB, REFERENCE_SNR_DB);
  wp_ch_set(h, WP_CHP_DC_FRAC, DC_FRAC);
  wp_ch_set(h, WP_CHP_JITTER_FRAC, JITTER_FRAC);
  wp_ch_set(h, WP_CHP_ADC_SCALE, adc_scale);

  /* Push sector-sized blocks, each with its own DC level, one sample per bit */
  for (int k = 0; k < NOISE_BITS; k++) {
    state = state * 1103515245u + 12345u;
    bits[k] = (char)((state >> 16) & 1);
  }
  for (int first = 0; first < NOISE_BITS; first += NOISE_BLOCK) {
    wp_ch_push(h, bits + first, NOISE_BLOCK);
    n += wp_ch_pull(h, samples + n, NOISE_BITS - n);
  }
  wp_ch_close(h);

  /* Equalize as the front end does at unit gain and take the noise */
  memset(x, 0, sizeof(x));
  for (int k = 0; k < n; k++) {
    long long acc = 0;
    double ideal = 0.0, y;
    int in = 4 * samples[k];
    memmove(x + 1, x, sizeof(int) * (TAPS - 1));
    x[0] = in > 127 ? 127 : in;
    stats->mean_abs_input += abs(x[0]);
    inputs++;
    noise[k] = 0.0;
    if (k < TAPS + delay + 8) continue;
    for (int i = 0; i < TAPS; i++) acc += 4LL * taps[i] * x[i];
    y = (double)((acc + 64) >> 7);
    y = y > 127 ? 127 : (y < -128 ? -128 : y);
    for (int m = 0; m < 5; m++) ideal += ch->target[m] * (2 * bits[k - delay - m] - 1);
    noise[k] = y - ideal;
    stats->mse += noise[k] * noise[k];
    outputs++;
    if (k < TAPS + delay + 9) continue;

    /* Condition on the three newest bits of the branch */
    {
      int c = bits[k - delay] | bits[k - delay - 1] << 1 | bits[k - delay - 2] << 2;
      stats->sum_xx[c] += noise[k - 1] * noise[k - 1];
      stats->sum_xy[c] += noise[k - 1] * noise[k];
      stats->sum_yy[c] += noise[k] * noise[k];
      stats->count[c]++;
    }
  }
  stats->mean_abs_input /= inputs;
  stats->mse /= outputs;
}

/* ---- Sync marks ---- */

static int distance16(unsigned int a, unsigned int b)
{
  unsigned int d = (a ^ b) & 0xffffu;
  int n = 0;
  while (d) {
    n += d & 1;
    d >>= 1;
  }
  return n;
}

/* Smallest distance of a mark to every 16-bit window of the given stream except one position */
static int stream_distance(unsigned int mark, const unsigned char *stream, int n, int skip_end)
{
  int best = 16;
  unsigned int window = 0;

  for (int p = 0; p < n; p++) {
    window = ((window << 1) | stream[p]) & 0xffffu;
    if (p >= 15 && p != skip_end) {
      int d = distance16(window, mark);
      if (d < best) best = d;
    }
  }
  return best;
}

/* Distance of a mark to every period-4 stream, which covers the preamble and stuck decisions */
static int periodic_distance(unsigned int mark)
{
  unsigned char stream[40];
  int best = 16;

  for (int pattern = 0; pattern < 16; pattern++) {
    for (int p = 0; p < 40; p++) stream[p] = (unsigned char)((pattern >> (p % 4)) & 1);
    int d = stream_distance(mark, stream, 40, -1);
    if (d < best) best = d;
  }
  return best;
}

/* Sector head as written: preamble tail, primary mark, zero gap, backup mark, zeros */
static int head_stream(unsigned int pri, unsigned int bak, unsigned char *stream, int *pri_end,
                       int *bak_end)
{
  int n = 0;

  for (int i = 0; i < 32; i++) stream[n++] = (unsigned char)(i % 4 < 2);
  for (int i = 15; i >= 0; i--) stream[n++] = (unsigned char)((pri >> i) & 1);
  *pri_end = n - 1;
  for (int i = 16; i < BAK_OFF; i++) stream[n++] = 0;
  for (int i = 15; i >= 0; i--) stream[n++] = (unsigned char)((bak >> i) & 1);
  *bak_end = n - 1;
  for (int i = 0; i < 16; i++) stream[n++] = 0;
  return n;
}

/* Pick the marks with the largest distance to everything the search can see but themselves */
static int choose_marks(unsigned int *pri_out, unsigned int *bak_out)
{
  unsigned char stream[160];
  int best_pri = -1, best = -1, pri_end, bak_end, n;

  for (unsigned int m = 0; m < 0x10000u; m++) {
    int d = periodic_distance(m);
    n = head_stream(m, 0, stream, &pri_end, &bak_end);
    int e = stream_distance(m, stream, bak_end - 16, pri_end);
    if (e < d) d = e;
    if (d > best) {
      best = d;
      best_pri = (int)m;
    }
  }
  *pri_out = (unsigned int)best_pri;

  best = -1;
  for (unsigned int m = 0; m < 0x10000u; m++) {
    int d = periodic_distance(m);
    n = head_stream(*pri_out, m, stream, &pri_end, &bak_end);
    int e = stream_distance(m, stream, n, bak_end);
    if (e < d) d = e;
    e = stream_distance(*pri_out, stream, n, pri_end);
    if (e < d) d = e;
    if (d > best) {
      best = d;
      *bak_out = m;
    }
  }
  return best;
}

/* ---- Zone design ---- */

typedef struct {
  double adc_scale;
  int taps[TAPS], delay, agc_tgt, agc_shift, eq_mu;
  int kp_acq, ki_acq, kp_trk, ki_trk, ta_thr, dc_shift, blc_shift, mrk_len, step;
  int pred[8], weight[8], bias[8];
  double residual, kd, mse, peak, rms;
} design_t;

static int clamp_int(int v, int lo, int hi)
{
  return v < lo ? lo : (v > hi ? hi : v);
}

static int log2_round(double v)
{
  return (int)floor(log2(v) + 0.5);
}

static void design_zone(const channel_t *ch, double rate, design_t *d)
{
  noise_stats_t stats;
  double ratio = ADC_RATE / rate, sigma_total = pow(10.0, -REFERENCE_SNR_DB / 20.0);
  double loop_beats = FE_LOOP_CYCLES * rate / ADC_RATE, alpha, beta, sum_log = 0.0, z_power = 0.0;
  double sigma[8];

  memset(d, 0, sizeof(*d));
  d->peak = signal_peak(ch);
  d->rms = preamble_rms(ch);
  d->step = (int)lrint(ratio * 16384.0);

  /* ADC scale: the largest normal cycle mean, the peak plus three deviations of the noise
     on a four-sample mean, lies near 26 ADC steps, and the AGC target must come out as a
     whole number at unit gain. TA_THR counts half ADC steps 15% above that mean. */
  {
    double level = d->peak + 3.0 * sigma_total * sqrt(ratio) / 2.0;
    double scale = NORMAL_MEAN_STEPS / level;
    d->agc_tgt = (int)floor(4.0 * scale * d->rms);
    d->adc_scale = d->agc_tgt / (4.0 * d->rms);
    d->ta_thr = clamp_int((int)ceil(2.0 * d->adc_scale * TA_MARGIN * level), 1, TA_THR_MAX);
  }

  /* Baseline loop gain near 2^-8 per beat from the target's DC gain, off without one */
  {
    int dc_gain = 0;
    for (int m = 0; m < 5; m++) dc_gain += ch->target[m];
    d->blc_shift = dc_gain <= 0 ? 0
                                : clamp_int((int)ceil(-BASELINE_GAIN_LOG2 - 4 +
                                                      log2(dc_gain / (4.0 * d->adc_scale)) - 0.5),
                                            1, 15);
  }

  /* Equalizer for the conditioned amplitude at unit AGC gain */
  d->delay = design_equalizer(ch, 4.0 * d->adc_scale, d->taps, &d->residual);

  /* Timing loop: the loop delay sets the gains, the detector slope converts them */
  d->kd = fabs(detector_output(ch, 4.0 * d->adc_scale, d->taps, d->delay, 0.02) -
               detector_output(ch, 4.0 * d->adc_scale, d->taps, d->delay, -0.02)) / 0.04;
  alpha = 0.3 / loop_beats;
  beta = alpha * alpha / 4.0;
  d->kp_acq = clamp_int(log2_round(4.0 * d->kd * 256.0 / (alpha * 2097152.0 * ratio)), 0, 15);
  d->ki_acq = clamp_int(log2_round(4.0 * d->kd * 16.0 / (beta * 2097152.0 * ratio)), 0, 15);
  alpha /= 2.0;
  beta = alpha * alpha / 4.0;
  d->kp_trk = clamp_int(log2_round(4.0 * d->kd * 256.0 / (alpha * 2097152.0 * ratio)), 0, 15);
  d->ki_trk = clamp_int(log2_round(4.0 * d->kd * 16.0 / (beta * 2097152.0 * ratio)), 0, 15);

  /* AGC tracking gain near 1/32 per beat at unit gain */
  for (int m = 0; m < 5; m++) z_power += ch->target[m] * ch->target[m];
  d->agc_shift = clamp_int(log2_round(4.0 * z_power * 32.0 / 65536.0), 0, 15);

  /* Noise statistics and the LMS step of about 1/16 tap unit per beat */
  measure_noise(ch, d->adc_scale, d->taps, d->delay, &stats);
  d->mse = stats.mse;
  d->eq_mu = clamp_int(log2_round(0.0625 * 16384.0 / (4.0 * stats.mean_abs_input)), 0, 15);

  /* DDNP sets: first-order predictor, weight 128/sigma, log-sigma bias */
  for (int c = 0; c < 8; c++) {
    double p = stats.sum_xx[c] > 0 ? stats.sum_xy[c] / stats.sum_xx[c] : 0.0, var;
    d->pred[c] = clamp_int((int)lrint(32.0 * p), -32, 31);
    p = d->pred[c] / 32.0;
    var = (stats.sum_yy[c] - 2.0 * p * stats.sum_xy[c] + p * p * stats.sum_xx[c]) / stats.count[c];
    d->weight[c] = clamp_int((int)lrint(128.0 / sqrt(var)), 1, 63);
    sigma[c] = 128.0 / d->weight[c];
    sum_log += log(sigma[c]);
  }
  for (int c = 0; c < 8; c++)
    d->bias[c] = clamp_int((int)lrint(8.0 * (log(sigma[c]) - sum_log / 8.0)), -32, 31);
}

/* ---- Zone files ---- */

static void zone_name(char *name, size_t size, const channel_t *ch, double rate,
                      const format_t *format)
{
  snprintf(name, size, "%s_%04d_%s", ch->name, (int)lrint(rate * 1000.0), format->name);
}

static int write_zone(const char *dir, const channel_t *ch, double rate, const format_t *format,
                      const design_t *d, unsigned int pri, unsigned int bak, int tol)
{
  char name[64], path[512];
  FILE *f;
  int qual = PRE_LEN >> 3, lead_cycles, lead;

  zone_name(name, sizeof(name), ch, rate, format);
  snprintf(path, sizeof(path), "%s/%s.zone", dir, name);
  f = fopen(path, "w");
  if (!f) {
    fprintf(stderr, "gen_zones: cannot write %s\n", path);
    return -1;
  }

  /* Lead: finish one local iteration, the syndrome pass, the final pass and the front end */
  lead_cycles = 2 * format->iteration_cycles + format->final_cycles + LDPC_MARGIN_CYCLES;
  lead = (int)ceil(lead_cycles * rate / CLOCK_GHZ);

  fprintf(f, "# Generated by dv/gen/gen_zones.c, run: build/zones/gen_zones tests/cases/zones\n");
  fprintf(f, "# %s channel at normalized density %.1f, %.1f Gb/s, %s sectors, target",
          ch->kind == WP_CH_TANH ? "Tanh" : "Lorentzian", ch->density, rate,
          format->size4k ? "4 KiB" : "512-byte");
  for (int m = 0; m < 5; m++) fprintf(f, " %d", ch->target[m]);
  fprintf(f, "\n# Equalizer residual %.2f, equalized noise power %.1f at %.0f dB\n", d->residual,
          d->mse, REFERENCE_SNR_DB);

  /* Channel the zone was tuned for */
  fprintf(f, "CH_KIND %s\n", ch->kind == WP_CH_TANH ? "tanh" : "lorentz");
  fprintf(f, "CH_DENSITY %.2f\nCH_RATE %.2f\nCH_ADC_SCALE %.4f\n", ch->density, rate,
          d->adc_scale);
  fprintf(f, "CH_SNR_DB %.1f\nCH_DC_FRAC %.2f\nCH_JITTER_FRAC %.2f\nCH_GATE_LEAD %d\n",
          REFERENCE_SNR_DB, DC_FRAC, JITTER_FRAC, GATE_LEAD);

  /* Format */
  fprintf(f, "SIZE4K %d\nNB %d\nMB %d\nPPER 0\nEBANK %d\n", format->size4k, format->nb,
          format->mb, format->ebank);
  fprintf(f, "BC_EN 0\nBC_BANK 0\nBT_EN 0\nBT_BANK 0\nSCR_EN 1\nPRE_EN 0\n");
  fprintf(f, "BC_M 0\nBC_N 0\nBT_LEN 1\nSCR_SEED 0x2468\nCODED %d\n", format->coded);
  for (int m = 0; m < 5; m++) fprintf(f, "TARGET_G%d %d\n", m, ch->target[m]);

  /* Detector */
  for (int c = 0; c < 8; c++)
    fprintf(f, "DDNP%d_PRED %d\nDDNP%d_WEIGHT %d\nDDNP%d_BIAS %d\n", c, d->pred[c], c,
            d->weight[c], c, d->bias[c]);
  fprintf(f, "PMEM 32\nSDET 8\nSDEC 8\nGBUD 4\nLBUD 5\n");

  /* Front end */
  fprintf(f, "DC_SHIFT %d\nMRA 0\nTA_THR %d\nTA_EXT %d\nBLC_SHIFT %d\n", d->dc_shift, d->ta_thr,
          TA_EXT, d->blc_shift);
  fprintf(f, "STEP %d\nKP_ACQ %d\nKI_ACQ %d\nKP_TRK %d\nKI_TRK %d\n", d->step, d->kp_acq,
          d->ki_acq, d->kp_trk, d->ki_trk);
  fprintf(f, "ACQ_LEN %d\nAGC_TGT %d\nAGC_SHIFT %d\nEQ_MU %d\nEQ_FREEZE 0\n", PRE_LEN,
          d->agc_tgt, d->agc_shift, d->eq_mu);
  fprintf(f, "EQ_GEAR %d\nEQ_GLEN %d\nMRK_LEN %d\n", EQ_GEAR, EQ_GLEN, d->mrk_len);
  for (int i = 0; i < TAPS; i++) fprintf(f, "EQ_TAP%d %d\n", i, d->taps[i]);

  /* Framing */
  fprintf(f, "SYNC_PRI 0x%04X\nSYNC_BAK 0x%04X\nPRE_LEN %d\nSYNC_TOL %d\n", pri, bak, PRE_LEN,
          tol);
  fprintf(f, "SYNC_WIN %d\nBAK_OFF %d\nLEAD %d\nSTART %u\n",
          PRE_LEN + 16 + GATE_LEAD + 2 - qual + 8, BAK_OFF, lead, bak & 15u);
  fclose(f);
  printf("gen_zones: wrote %s\n", path);
  return 0;
}

/* Ideal target output of a bit stream, zero before its start */
static void ideal_stream(const int *target, const unsigned char *stream, int n, double *y)
{
  for (int p = 0; p < n; p++) {
    y[p] = 0.0;
    for (int m = 0; m < 5 && m <= p; m++) y[p] += target[m] * (2 * stream[p - m] - 1);
  }
}

/* Smallest squared distance, in units of the reference energy, from a mark reference to the
   ideal samples of every other position of a stream beyond the local-maximum reach */
static double reference_distance(const double *ref, double energy, const double *y, int first,
                                 int n, int skip_end)
{
  double best = 1e30;

  for (int p = first; p < n; p++) {
    double d = 0.0;
    if (skip_end >= 0 && p >= skip_end - 2 && p <= skip_end + 2) continue;
    for (int i = 0; i < 16; i++) d += (ref[i] - y[p - 15 + i]) * (ref[i] - y[p - 15 + i]);
    if (d < best) best = d;
  }
  return best / energy;
}

/* Largest tolerance at which no noiseless position other than the mark itself can hit */
static int mark_tolerance(unsigned int pri, unsigned int bak)
{
  unsigned char stream[160], periodic[48];
  double y[160], yp[48], worst = 1e30;
  int pri_end, bak_end, n = head_stream(pri, bak, stream, &pri_end, &bak_end);

  for (int c = 0; c < 2; c++) {
    const int *target = channels[c].target;
    ideal_stream(target, stream, n, y);
    for (int mark = 0; mark < 2; mark++) {
      int end = mark ? bak_end : pri_end;
      double ref[16], energy = 0.0;
      for (int i = 0; i < 16; i++) {
        ref[i] = y[end - 15 + i];
        energy += ref[i] * ref[i];
      }
      double d = reference_distance(ref, energy, y, 19, n, end);
      for (int pattern = 0; pattern < 16; pattern++) {
        for (int p = 0; p < 48; p++) periodic[p] = (unsigned char)((pattern >> (p % 4)) & 1);
        ideal_stream(target, periodic, 48, yp);
        double e = reference_distance(ref, energy, yp, 19, 48, -1);
        if (e < d) d = e;
      }
      printf("gen_zones: %s %s mark, nearest other position at %.3f of the reference energy\n",
             channels[c].name, mark ? "backup" : "primary", d);
      if (d < worst) worst = d;
    }
  }
  return clamp_int((int)ceil(8.0 * worst) - 1, 1, 7);
}

/* ---- Sectors through the model ---- */

typedef struct {
  int done, status, backup, sync_err, beats;
  char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX];
} read_t;

static char track_bits[WP_CW_BITS_MAX + 4096];
static char track_samples[4 * (WP_CW_BITS_MAX + 4096)];
static double snr_override = -1.0;

/* Write a sector behind a random gap and read it through the front-end model */
static int read_sector(int zone, const int *cfg, const char *c_media, int n, int noiseless,
                       double phase, double freq, unsigned int seed, int gap, read_t *out,
                       int *sector_start)
{
  double rate = wp_zone_channel(zone, "CH_RATE"), ratio = ADC_RATE / rate;
  double snr = snr_override > 0.0 ? snr_override : wp_zone_channel(zone, "CH_SNR_DB");
  int lead = (int)wp_zone_channel(zone, "CH_GATE_LEAD"), len = 0, count, h, fe, fe_out[WP_FO_COUNT];
  unsigned int state = seed * 2654435761u + 1u;
  long long cycle, limit;

  /* Random gap, then the sector with a short postamble */
  for (int i = 0; i < gap; i++) {
    state = state * 1103515245u + 12345u;
    track_bits[len++] = (char)((state >> 16) & 1);
  }
  *sector_start = len;
  len += wp_sector_nrz(cfg[WP_FC_PRE_LEN], cfg[WP_FC_SYNC_PRI], cfg[WP_FC_SYNC_BAK],
                       cfg[WP_FC_BAK_OFF], c_media, n, 0, 64, track_bits + len);

  h = wp_ch_open(seed);
  wp_ch_set(h, WP_CHP_KIND, wp_zone_channel(zone, "CH_KIND"));
  wp_ch_set(h, WP_CHP_DENSITY, wp_zone_channel(zone, "CH_DENSITY"));
  wp_ch_set(h, WP_CHP_RATIO, ratio);
  wp_ch_set(h, WP_CHP_SNR_DB, snr);
  wp_ch_set(h, WP_CHP_DC_FRAC, wp_zone_channel(zone, "CH_DC_FRAC"));
  wp_ch_set(h, WP_CHP_JITTER_FRAC, wp_zone_channel(zone, "CH_JITTER_FRAC"));
  wp_ch_set(h, WP_CHP_ADC_SCALE, wp_zone_channel(zone, "CH_ADC_SCALE"));
  wp_ch_set(h, WP_CHP_NOISELESS, noiseless);
  wp_ch_set(h, WP_CHP_PHASE, phase);
  wp_ch_set(h, WP_CHP_FREQ_OFFSET, freq);
  wp_ch_push(h, track_bits, len);
  count = wp_ch_drain(h, track_samples, (int)sizeof(track_samples));
  wp_ch_close(h);

  /* Gate from a few bits before the preamble until the done pulse */
  memset(out, 0, sizeof(*out));
  fe = wp_fe_open();
  limit = count / 4 + 400;
  for (cycle = 0; cycle < limit && !out->done; cycle++) {
    double bit = cycle * 4.0 / (ratio * (1.0 + freq));
    int gate = bit >= *sector_start - lead && cycle < count / 4;
    int word = cycle < count / 4 ? wp_adc_word(track_samples + 4 * cycle) : 0;
    wp_fe_cycle(fe, cfg, word, gate, fe_out);
    if (fe_out[WP_FO_BEAT_VALID]) {
      int b = fe_out[WP_FO_BEAT_INDEX];
      for (int j = 0; j < 4 && 4 * b + j < WP_CW_BITS_MAX; j++) {
        out->samples[4 * b + j] = (char)fe_out[WP_FO_BEAT_DATA0 + j];
        out->erase[4 * b + j] = (char)((fe_out[WP_FO_BEAT_ERASE] >> j) & 1);
      }
      out->beats++;
    }
    if (fe_out[WP_FO_DONE_VALID]) {
      out->done = 1;
      out->status = fe_out[WP_FO_DONE_STATUS];
      out->backup = fe_out[WP_FO_DONE_BACKUP];
      out->sync_err = fe_out[WP_FO_SYNC_ERR];
    }
  }
  wp_fe_close(fe);
  return out->done ? 0 : -1;
}

/* Offset of delivered codeword bits first to last - 1 against the written bits. A window
   in which another offset fits no better than none, such as the zero pad, counts as 0. */
static int alignment(const int *target, const read_t *r, const char *nrz, int first, int last)
{
  double error[7];
  int best_shift = 0;

  for (int shift = -3; shift <= 3; shift++) {
    error[shift + 3] = 0.0;
    for (int i = first; i < last; i++) {
      double ideal = 0.0;
      for (int m = 0; m < 5; m++) ideal += target[m] * (2 * nrz[i + shift - m] - 1);
      error[shift + 3] += (r->samples[i] - ideal) * (r->samples[i] - ideal);
    }
  }
  for (int shift = -3; shift <= 3; shift++)
    if (error[shift + 3] < error[best_shift + 3]) best_shift = shift;
  return best_shift;
}

/* Code of a zone's sector size, loaded once */
static const wp_code_t *zone_code(int zone)
{
  static wp_code_t codes[2];
  static int loaded[2];
  int size4k = wp_zone_field(zone, "SIZE4K") != 0;
  char path[256];

  if (!loaded[size4k]) {
    snprintf(path, sizeof(path), "tests/cases/%s.code", size4k ? "code_4k" : "code_512");
    if (wp_code_load(&codes[size4k], path) != 0) {
      printf("gen_zones: cannot load %s\n", path);
      return NULL;
    }
    loaded[size4k] = 1;
  }
  codes[size4k].pper = wp_zone_field(zone, "PPER");
  return &codes[size4k];
}

/* Codeword of random user data as the zone writes it; returns its length in bits */
static int zone_codeword(int zone, const wp_code_t *code, unsigned int seed, unsigned char *u,
                         char *cm, int *coded)
{
  static unsigned char c[WP_CW_BITS_MAX];
  int d = wp_zone_field(zone, "SIZE4K") ? WP_D_4K : WP_D_512, n = code->nb * WP_Z;

  for (int i = 0; i < d; i++) {
    seed = seed * 1103515245u + 12345u;
    u[i] = (unsigned char)((seed >> 16) & 1);
  }
  *coded = wp_write_codeword(code, NULL, wp_zone_field(zone, "SCR_EN"),
                             wp_zone_field(zone, "SCR_SEED"), u, d, c);
  for (int i = 0; i < n; i++) cm[i] = (char)c[i];
  return n;
}

typedef struct {
  int ended, status, backup, sync_err, beats, coded, synced, converged, global, iters, exact;
} noiseless_t;

/* A noiseless sector qualifies, syncs on the primary mark and decodes exactly */
static int noiseless_sector(int zone, const int *cfg, noiseless_t *res)
{
  static unsigned char u[WP_D_4K], back[WP_D_4K];
  static char cm[WP_CW_BITS_MAX];
  static read_t r;
  const wp_code_t *code = zone_code(zone);
  int det[WP_DC_COUNT], status[WP_RS_COUNT], start, n, d;

  memset(res, 0, sizeof(*res));
  if (!code) return 0;
  d = wp_zone_field(zone, "SIZE4K") ? WP_D_4K : WP_D_512;
  n = zone_codeword(zone, code, 4242u, u, cm, &res->coded);
  wp_zone_det_cfg(zone, 1, NULL, det);
  res->ended = read_sector(zone, cfg, cm, n, 1, 0.3, 0.0, 5u, 300, &r, &start) == 0;
  if (!res->ended) return 0;
  res->status = r.status;
  res->backup = r.backup;
  res->sync_err = r.sync_err;
  res->beats = r.beats;
  res->synced = r.status == WP_FE_OK && !r.backup && r.beats == n / 4;
  if (r.status != WP_FE_OK) return 0;
  wp_replay_sector(code, NULL, det, wp_zone_field(zone, "SCR_EN"), wp_zone_field(zone, "SCR_SEED"),
                   d, wp_zone_field(zone, "LBUD"), wp_zone_field(zone, "GBUD"), -1, r.samples,
                   r.erase, back, NULL, status);
  res->converged = status[WP_RS_CONVERGED];
  res->global = status[WP_RS_GLOBAL];
  res->iters = status[WP_RS_ITERS];
  res->exact = res->synced && res->converged && memcmp(u, back, (size_t)d) == 0;
  return res->exact;
}

typedef struct {
  int ended, status, backup, sync_err, mark, hold_first, hold;
} outcome_t;

/* One sync trial on a whole codeword: the mark is found where it was written, and the timing
   holds after it over the first block and over the whole codeword */
static void run_trial(int zone, const int *cfg, unsigned int seed, double phase, double freq,
                      const char *cm, int n, outcome_t *o)
{
  static read_t r;
  int target[5], start;

  for (int m = 0; m < 5; m++) target[m] = cfg[WP_FC_G0 + m];
  memset(o, 0, sizeof(*o));
  o->ended = read_sector(zone, cfg, cm, n, 0, phase, freq, seed, 200, &r, &start) == 0;
  if (!o->ended) return;
  o->status = r.status;
  o->backup = r.backup;
  o->sync_err = r.sync_err;
  if (r.status != WP_FE_OK) return;

  /* The mark sets the start of the codeword, so judge it on the first bits only */
  {
    const char *nrz = track_bits + start + cfg[WP_FC_PRE_LEN] + cfg[WP_FC_BAK_OFF] + 16;
    int first;
    o->mark = !r.backup && alignment(target, &r, nrz, 8, 8 + MARK_SPAN) == 0;
    o->hold_first = o->hold = o->mark;
    for (first = 8; o->hold && first + MARK_SPAN <= n - 8; first += MARK_SPAN) {
      if (alignment(target, &r, nrz, first, first + MARK_SPAN) != 0) o->hold = 0;
      if (!o->hold && first + MARK_SPAN <= WP_Z - 8) o->hold_first = 0;
    }
  }
}

/* ---- Tracking gains ---- */

/* Smallest and largest KI_TRK tried above KP_TRK */
#define KI_ABOVE_MIN 1
#define KI_ABOVE_MAX 9

typedef struct {
  int kp, ki, noiseless, holds;
} candidate_t;

/* Calibration trials of one gain pair on whole 512-byte codewords */
static int calibrate(int zone, const int *cfg)
{
  static unsigned char u[WP_D_512];
  static char cm[WP_CW_BITS_MAX];
  const wp_code_t *code = zone_code(zone);
  unsigned int state = 2463534242u;
  double reference = snr_override;
  int holds = 0, coded;

  /* Judge the gains near the noise where sectors start to decode, because at the reference
     noise so few trials hold that the pick would rest on a handful of them */
  snr_override = CAL_SNR_DB;
  for (int t = 0; t < CAL_TRIALS; t++) {
    outcome_t o;
    double phase, freq;
    int n;
    state = state * 1103515245u + 12345u;
    phase = 4.0 * (state >> 8) / 16777216.0;
    state = state * 1103515245u + 12345u;
    freq = TRIAL_FREQ * (2.0 * (state >> 8) / 16777216.0 - 1.0);
    state = state * 1103515245u + 12345u;
    n = zone_codeword(zone, code, state, u, cm, &coded);
    run_trial(zone, cfg, CAL_SEED + (unsigned int)t, phase, freq, cm, n, &o);
    holds += o.hold;
  }
  snr_override = reference;
  return holds;
}

/* Pick the tracking gains. A pair qualifies when the noiseless sector of both sizes syncs and
   decodes exactly with it and its calibration trials hold the timing over the whole codeword
   within two binomial deviations of the best pair. The pick is the middle of the qualifying
   integral gains around the best pair, because the edge next to a failing gain has no margin
   for the loop delay or the noise. The proportional gain stays within one step of the
   acquisition gain, because a stronger one oscillated on a clean sector. */
static int tune_tracking(const char *path_512, const char *path_4k, design_t *d)
{
  candidate_t list[3 * (KI_ABOVE_MAX - KI_ABOVE_MIN + 1)];
  int zones[2] = {wp_zone_open(path_512), wp_zone_open(path_4k)}, count = 0, best = -1;
  const char *name = strrchr(path_512, '/') ? strrchr(path_512, '/') + 1 : path_512;
  int lo, hi, pick;
  double margin;

  if (zones[0] < 0 || zones[1] < 0) return -1;
  for (int kp = clamp_int(d->kp_acq - 1, 0, 15); kp <= clamp_int(d->kp_acq + 1, 0, 15); kp++) {
    for (int ki = kp + KI_ABOVE_MIN; ki <= clamp_int(kp + KI_ABOVE_MAX, 0, 15); ki++) {
      candidate_t *c = &list[count++];
      noiseless_t res[2];
      int cfg[2][WP_FC_COUNT];
      c->kp = kp;
      c->ki = ki;
      c->holds = -1;
      for (int s = 0; s < 2; s++) {
        wp_zone_fe_cfg(zones[s], cfg[s]);
        cfg[s][WP_FC_KP_TRK] = kp;
        cfg[s][WP_FC_KI_TRK] = ki;
        noiseless_sector(zones[s], cfg[s], &res[s]);
      }
      c->noiseless = res[0].exact && res[1].exact;

      /* Run the trials only for pairs that keep a clean sector */
      if (c->noiseless) c->holds = calibrate(zones[0], cfg[0]);
      printf("gen_zones: %s KP_TRK %2d KI_TRK %2d: noiseless 512-byte %s, 4 KiB %s", name, kp, ki,
             res[0].exact ? "exact" : "FAILS", res[1].exact ? "exact" : "FAILS");
      if (c->noiseless)
        printf(", %d of %d calibration trials hold\n", c->holds, CAL_TRIALS);
      else
        printf(" (status %d and %d, converged %d and %d)\n", res[0].status, res[1].status,
               res[0].converged, res[1].converged);
      fflush(stdout);
      if (c->noiseless && (best < 0 || c->holds > list[best].holds)) best = count - 1;
    }
  }
  wp_zone_close(zones[0]);
  wp_zone_close(zones[1]);
  if (best < 0) {
    printf("gen_zones: no tracking gains keep the noiseless sectors exact\n");
    return -1;
  }

  /* Qualifying range of integral gains around the best pair */
  margin = 2.0 * sqrt(list[best].holds * (double)(CAL_TRIALS - list[best].holds) / CAL_TRIALS);
  if (margin < 2.0) margin = 2.0;
  lo = hi = best;
  while (lo > 0 && list[lo - 1].kp == list[best].kp && list[lo - 1].noiseless &&
         list[lo - 1].holds >= list[best].holds - margin)
    lo--;
  while (hi + 1 < count && list[hi + 1].kp == list[best].kp && list[hi + 1].noiseless &&
         list[hi + 1].holds >= list[best].holds - margin)
    hi++;

  /* Round toward the weaker integral gain */
  pick = lo + (hi - lo + 1) / 2;
  d->kp_trk = list[pick].kp;
  d->ki_trk = list[pick].ki;
  printf("gen_zones: %s tracking gains %d and %d: best pair %d and %d holds %d of %d, KI_TRK %d "
         "to %d qualify within %.1f\n",
         name, d->kp_trk, d->ki_trk, list[best].kp, list[best].ki, list[best].holds, CAL_TRIALS,
         list[lo].ki, list[hi].ki, margin);
  return 0;
}

static int generate(const char *dir)
{
  unsigned int pri = 0, bak = 0;
  int distance = choose_marks(&pri, &bak), tol = mark_tolerance(pri, bak);

  printf("gen_zones: marks 0x%04X and 0x%04X, distance %d, tolerance %d\n", pri, bak, distance,
         tol);
  /* Design each zone pair in a process of its own */
  fflush(stdout);
  for (int c = 0; c < 2; c++) {
    for (int r = 0; r < 3; r++) {
      if (fork() != 0) continue;
      design_t d;
      char name[2][64], path[2][512];
      design_zone(&channels[c], rates[r], &d);
      d.dc_shift = channels[c].kind == WP_CH_LORENTZ ? 6 : 0;

      /* The mark gear helps where sync trials at 20 dB showed fewer slips with it (timing
         chapter), and is left out on the slower tanh zones, where it added slips */
      d.mrk_len = channels[c].kind == WP_CH_TANH && r < 2 ? 0 : MRK_LEN;
      printf("gen_zones: %s %.1f Gb/s: ADC scale %.3f, peak %.3f, preamble RMS %.3f, Kd %.0f, "
             "residual %.2f, noise %.1f, TA_THR %d, BLC_SHIFT %d\n",
             channels[c].name, rates[r], d.adc_scale, d.peak, d.rms, d.kd, d.residual, d.mse,
             d.ta_thr, d.blc_shift);

      /* Write both zones, tune their tracking gains in the model, then write them again */
      for (int s = 0; s < 2; s++) {
        if (write_zone(dir, &channels[c], rates[r], &formats[s], &d, pri, bak, tol) != 0)
          _exit(1);
        zone_name(name[s], sizeof(name[s]), &channels[c], rates[r], &formats[s]);
        snprintf(path[s], sizeof(path[s]), "%s/%s.zone", dir, name[s]);
      }
      if (tune_tracking(path[0], path[1], &d) != 0) _exit(1);
      for (int s = 0; s < 2; s++)
        if (write_zone(dir, &channels[c], rates[r], &formats[s], &d, pri, bak, tol) != 0)
          _exit(1);
      fflush(stdout);
      _exit(0);
    }
  }
  for (int c = 0; c < 6; c++) {
    int status;
    if (wait(&status) < 0 || !WIFEXITED(status) || WEXITSTATUS(status) != 0) failed++;
  }
  return failed ? 1 : 0;
}

/* ---- Checks in the model ---- */

static void check_noiseless(int zone, const char *name)
{
  noiseless_t res;
  int cfg[WP_FC_COUNT];
  char what[400];

  wp_zone_fe_cfg(zone, cfg);
  noiseless_sector(zone, cfg, &res);
  snprintf(what, sizeof(what), "%s: noiseless sector ends", name);
  check(res.ended, what);
  if (!res.ended) return;
  printf("gen_zones: %s noiseless status %d, backup %d, mark mismatches %d, %d beats\n", name,
         res.status, res.backup, res.sync_err, res.beats);
  snprintf(what, sizeof(what), "%s: CODED matches the write chain", name);
  check(res.coded == wp_zone_field(zone, "CODED"), what);
  snprintf(what, sizeof(what), "%s: noiseless sector syncs on the primary mark", name);
  check(res.synced, what);
  if (res.status != WP_FE_OK) return;
  printf("gen_zones: %s noiseless decode converged %d in %d global, %d local iterations\n", name,
         res.converged, res.global, res.iters);
  snprintf(what, sizeof(what), "%s: noiseless sector decodes exactly", name);
  check(res.exact, what);
}

/* The primary mark is found at its first opportunity in random phase and frequency */
static void check_sync(int zone, const char *name, int trials)
{
  static unsigned char u[WP_D_512];
  static char cm[WP_CW_BITS_MAX];
  const wp_code_t *code = zone_code(zone);
  int cfg[WP_FC_COUNT], marks = 0, firsts = 0, holds = 0, coded;
  double snr = snr_override > 0.0 ? snr_override : wp_zone_channel(zone, "CH_SNR_DB");
  char what[200];

  if (!code) {
    snprintf(what, sizeof(what), "%s: code loads", name);
    check(0, what);
    return;
  }
  wp_zone_fe_cfg(zone, cfg);
  printf("gen_zones: %s %d sync trials at %.1f dB\n", name, trials, snr);
  for (int t = 0; t < trials; t++) {
    unsigned int seed = 1000u + (unsigned int)t;
    double phase = 4.0 * (rand() / (RAND_MAX + 1.0));
    double freq = TRIAL_FREQ * (2.0 * (rand() / (RAND_MAX + 1.0)) - 1.0);
    int n = zone_codeword(zone, code, (unsigned int)rand(), u, cm, &coded);
    outcome_t o;
    run_trial(zone, cfg, seed, phase, freq, cm, n, &o);
    marks += o.mark;
    firsts += o.hold_first;
    holds += o.hold;
    if (!o.mark)
      printf("gen_zones: %s mark miss in trial %d: phase %.3f, offset %+.4f%%, status %d, "
             "backup %d, mismatches %d\n",
             name, t, phase, 100.0 * freq, o.ended ? o.status : -1, o.backup, o.sync_err);
    else if (!o.hold)
      printf("gen_zones: %s timing slip in trial %d (%s): phase %.3f, offset %+.4f%%\n", name, t,
             o.hold_first ? "after the first block" : "in the first block", phase, 100.0 * freq);
    if ((t + 1) % 250 == 0)
      printf("gen_zones: %s %d trials, %d marks, %d held over the first block, %d over the "
             "codeword\n",
             name, t + 1, marks, firsts, holds);
  }
  printf("gen_zones: %s at %.1f dB: primary mark at the first opportunity in %d of %d trials "
         "(%.1f%%)\n",
         name, snr, marks, trials, 100.0 * marks / trials);
  printf("gen_zones: %s at %.1f dB: timing also held over the first block in %d (%.1f%%), over "
         "the whole codeword in %d (%.1f%%)\n",
         name, snr, firsts, 100.0 * firsts / trials, holds, 100.0 * holds / trials);
  snprintf(what, sizeof(what), "%s: primary mark at the first opportunity in at least 99%%", name);
  check(marks >= FIRST_OPPORTUNITY * trials, what);
  snprintf(what, sizeof(what), "%s: timing held over the codeword in at least 99%%", name);
  check(holds >= FIRST_OPPORTUNITY * trials, what);
}

static int check_zones(int count, char **paths, int trials)
{
  for (int i = 0; i < count; i++) {
    const char *name = strrchr(paths[i], '/') ? strrchr(paths[i], '/') + 1 : paths[i];
    int zone = wp_zone_open(paths[i]);
    char what[160];
    snprintf(what, sizeof(what), "%s: zone file loads", name);
    check(zone >= 0, what);
    if (zone < 0) continue;
    printf("gen_zones: checking %s\n", name);
    check_noiseless(zone, name);

    /* Sync statistics do not depend on the sector size, so 4 KiB zones skip them */
    if (trials > 0 && !wp_zone_field(zone, "SIZE4K")) check_sync(zone, name, trials);
    wp_zone_close(zone);
  }
  printf("gen_zones: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

int main(int argc, char **argv)
{
  srand(1);
  if (argc >= 3 && strcmp(argv[1], "--check") == 0) {
    int trials = TRIALS, first = 2;
    while (first + 1 < argc && argv[first][0] == '-') {
      if (strcmp(argv[first], "--trials") == 0) {
        trials = atoi(argv[first + 1]);
      } else if (strcmp(argv[first], "--snr") == 0) {
        snr_override = atof(argv[first + 1]);
      } else {
        fprintf(stderr, "gen_zones: unknown option %s\n", argv[first]);
        return 2;
      }
      first += 2;
    }
    return check_zones(argc - first, argv + first, trials);
  }
  if (argc != 2) {
    fprintf(stderr, "usage: gen_zones DIR | gen_zones --check [--trials N] [--snr DB] ZONE...\n");
    return 2;
  }
  return generate(argv[1]);
}
