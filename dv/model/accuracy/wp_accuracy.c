/* Fixed-point loss sweep */
#define _POSIX_C_SOURCE 200809L
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <unistd.h>

#include "wp_model.h"

/* Channel of use case 1 at 2.2 Gb/s */
#define DENSITY 1.5
#define BIT_PERIOD (2.4 / 2.2)
#define ADC_SCALE 16.0
#define DC_FRAC 0.10
#define JITTER_FRAC 0.15
#define LEAD_BITS 512
#define TAIL_BITS 64

/* Receiver settings shared by both chains */
#define DC_SHIFT 10
#define PMEM 32
#define GBUD 4
#define LBUD 5
#define SDET 8
#define SDEC 8
#define WEIGHT_SIGMA 112.0
#define WEIGHT_MAX 63
#define SCR_SEED 0x2b2b

/* Sweep plan, fixed before the run */
#define SNR_FIRST 14.0
#define SNR_STEP 0.5
#define POINTS 9
#define SECTORS 600
#define WORKERS 2

/* Targets */
#define BER_TARGET 1e-3
#define FER_TARGET 1e-2
#define GAP_TARGET 0.3

enum { FIXED, REAL, CHAINS };
enum { BITS, BIT_ERRORS, SECTORS_RUN, FAILURES, GLOBALS, COUNTS };

typedef long long counts_t[POINTS][CHAINS][COUNTS];

static const int pr12321[5] = {8, 16, 24, 16, 8};
static wp_code_t code;
static wp_path_t path;
static int passed, failed;

/* Small deterministic generator per sector */
static unsigned long long rng_state;

static unsigned int next_random(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned int)(rng_state >> 32);
}

static void report(int ok, const char *name, const char *why)
{
  if (ok)
    passed++;
  else
    failed++;
  printf(ok ? "TEST %s PASS\n" : "TEST %s FAIL %s\n", name, why);
  fflush(stdout);
}

/* Written bits, channel run and both sample paths of one sector */
typedef struct {
  unsigned char u[WP_D_512], c[WP_CW_BITS_MAX];
  char nrz[LEAD_BITS + WP_CW_BITS_MAX + TAIL_BITS];
  char fixed[WP_CW_BITS_MAX];
  double real[WP_CW_BITS_MAX];
  int coded, start, n;
} sector_t;

static int make_sector(double snr, unsigned int seed, sector_t *s)
{
  static char adc[4 * 65536];
  static double analog[4 * 65536];
  int total, count, h, i;

  rng_state = 0x9e3779b97f4a7c15ull ^ ((unsigned long long)seed << 20 | 1);
  s->n = code.nb * WP_Z;
  for (i = 0; i < WP_D_512; i++)
    s->u[i] = (unsigned char)(next_random() & 1);
  s->coded = wp_write_codeword(&code, NULL, 1, SCR_SEED, s->u, WP_D_512, s->c);

  /* Random lead and tail around the codeword, no precoder */
  total = LEAD_BITS + s->n + TAIL_BITS;
  for (i = 0; i < total; i++)
    s->nrz[i] = (char)(next_random() & 1);
  for (i = 0; i < s->n; i++)
    s->nrz[LEAD_BITS + i] = (char)s->c[i];
  s->start = 0;
  for (i = 0; i < 4; i++)
    s->start |= s->nrz[LEAD_BITS - 1 - i] << i;

  h = wp_ch_open(seed);
  if (h < 0)
    return -1;
  wp_ch_set(h, WP_CHP_KIND, WP_CH_TANH);
  wp_ch_set(h, WP_CHP_DENSITY, DENSITY);
  wp_ch_set(h, WP_CHP_SNR_DB, snr);
  wp_ch_set(h, WP_CHP_DC_FRAC, DC_FRAC);
  wp_ch_set(h, WP_CHP_JITTER_FRAC, JITTER_FRAC);
  wp_ch_set(h, WP_CHP_RATIO, BIT_PERIOD);
  wp_ch_set(h, WP_CHP_PHASE, path.phase);
  wp_ch_set(h, WP_CHP_ADC_SCALE, ADC_SCALE);
  wp_ch_push(h, s->nrz, total);
  count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
  wp_ch_close(h);
  return wp_path_samples(&path, adc, analog, count, LEAD_BITS, s->n, s->fixed, s->real);
}

/* Noise of the floating-point samples against the target response of the written bits */
static double sample_sigma(const sector_t *s)
{
  double power = 0.0;
  int k, i;

  for (k = 0; k < s->n; k++) {
    double ideal = 0.0;
    for (i = 0; i < 5; i++)
      ideal += pr12321[i] * (2.0 * s->nrz[LEAD_BITS + k - i] - 1.0);
    power += (s->real[k] - ideal) * (s->real[k] - ideal);
  }
  return sqrt(power / s->n);
}

static void detector_cfg(int *cfg, int start, int weight)
{
  int i;

  memset(cfg, 0, sizeof(int) * WP_DC_COUNT);
  for (i = 0; i < 5; i++)
    cfg[WP_DC_G0 + i] = pr12321[i];
  for (i = 0; i < 8; i++)
    cfg[WP_DC_DDNP + 3 * i + 1] = weight;
  cfg[WP_DC_START] = start;
  cfg[WP_DC_PMEM] = PMEM;
  cfg[WP_DC_SDET] = SDET;
  cfg[WP_DC_SDEC] = SDEC;
  cfg[WP_DC_NB] = code.nb;
  cfg[WP_DC_MB] = code.mb;
  cfg[WP_DC_PPER] = code.pper;
  cfg[WP_DC_CODED] = WP_D_512;
  cfg[WP_DC_BT_LEN] = 1;
}

/* Global iterations of the fixed-point chain; returns 1 on a failed sector */
static int run_fixed(const sector_t *s, int weight, long long *counts)
{
  static char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX];
  static signed char ext_next[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX], back[WP_D_512];
  int cfg[WP_DC_COUNT], g, k;
  wp_ldpc_result_t res;

  detector_cfg(cfg, s->start, weight);
  memset(ext, 0, sizeof(ext));
  for (g = 1; g <= GBUD; g++) {
    cfg[WP_DC_FIRST] = g == 1;
    wp_det_pass(cfg, s->fixed, erase, ext, llr, NULL);
    if (g == 1)
      for (k = 0; k < s->n; k++)
        counts[BIT_ERRORS] += (llr[k] < 0) != s->c[k];
    wp_ldpc_decode(&code, s->coded, LBUD, -1, (const signed char *)llr, ext_next, hard, &res);
    memcpy(ext, ext_next, (size_t)s->n);
    if (res.converged)
      break;
  }
  counts[GLOBALS] += g > GBUD ? GBUD : g;
  wp_release_data(&code, NULL, 1, SCR_SEED, s->coded, hard, WP_D_512, back);
  return !res.converged || memcmp(back, s->u, WP_D_512) != 0;
}

/* The same global iterations in double precision */
static int run_real(const sector_t *s, double weight, long long *counts)
{
  static double llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static char erase[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX], back[WP_D_512];
  double ddnp[24];
  int cfg[WP_DC_COUNT], g, k;
  wp_ldpc_result_t res;

  detector_cfg(cfg, s->start, 0);
  for (k = 0; k < 8; k++) {
    ddnp[3 * k] = 0.0;
    ddnp[3 * k + 1] = weight;
    ddnp[3 * k + 2] = 0.0;
  }
  memset(ext, 0, sizeof(ext));
  for (g = 1; g <= GBUD; g++) {
    cfg[WP_DC_FIRST] = g == 1;
    wp_float_det_pass(cfg, ddnp, s->real, erase, ext, llr, NULL);
    if (g == 1)
      for (k = 0; k < s->n; k++)
        counts[BIT_ERRORS] += (llr[k] < 0.0) != s->c[k];
    wp_float_ldpc_decode(&code, s->coded, LBUD, llr, ext, hard, &res);
    if (res.converged)
      break;
  }
  counts[GLOBALS] += g > GBUD ? GBUD : g;
  wp_release_data(&code, NULL, 1, SCR_SEED, s->coded, hard, WP_D_512, back);
  return !res.converged || memcmp(back, s->u, WP_D_512) != 0;
}

/* One worker's share of every point */
static void run_worker(int worker, int workers, int sectors, counts_t counts)
{
  static sector_t s;
  int p, k;

  memset(counts, 0, sizeof(counts_t));
  for (p = 0; p < POINTS; p++) {
    double snr = SNR_FIRST + p * SNR_STEP, sigma, weight_real;
    int weight;

    /* Set the metric weight from the noise of a calibration sector */
    if (make_sector(snr, 7777u + (unsigned int)p, &s) != 0) {
      printf("accuracy: worker %d cannot build the calibration sector\n", worker);
      exit(2);
    }
    sigma = sample_sigma(&s);
    weight_real = WEIGHT_SIGMA / sigma;
    if (weight_real > WEIGHT_MAX)
      weight_real = WEIGHT_MAX;
    weight = (int)lrint(weight_real);
    if (worker == 0)
      printf("accuracy: SNR %.2f dB, sample noise %.2f, weight %d (%.2f)\n", snr, sigma, weight,
             weight_real);

    for (k = worker; k < sectors; k += workers) {
      unsigned int seed = 100000u * (unsigned int)(p + 1) + (unsigned int)k;
      if (make_sector(snr, seed, &s) != 0)
        exit(2);
      counts[p][FIXED][BITS] += s.n;
      counts[p][REAL][BITS] += s.n;
      counts[p][FIXED][SECTORS_RUN]++;
      counts[p][REAL][SECTORS_RUN]++;
      counts[p][FIXED][FAILURES] += run_fixed(&s, weight, counts[p][FIXED]);
      counts[p][REAL][FAILURES] += run_real(&s, weight_real, counts[p][REAL]);
    }
    printf("accuracy: worker %d SNR %.2f dB, %lld sectors, failures %lld fixed %lld real\n",
           worker, snr, counts[p][FIXED][SECTORS_RUN], counts[p][FIXED][FAILURES],
           counts[p][REAL][FAILURES]);
    fflush(stdout);
  }
}

/* SNR at which a rate falls through the target, interpolated in log10 between grid points */
static double crossing(const counts_t counts, int chain, int event, int base, double target,
                       double *spread)
{
  int p;

  for (p = 1; p < POINTS; p++) {
    double before = (double)counts[p - 1][chain][event], after = (double)counts[p][chain][event];
    double n0 = (double)counts[p - 1][chain][base], n1 = (double)counts[p][chain][base];
    double r0 = (before > 0 ? before : 0.5) / n0, r1 = (after > 0 ? after : 0.5) / n1;
    if (r0 > target && r1 <= target) {
      double slope = (log10(r1) - log10(r0)) / SNR_STEP;
      double events = before < after ? before : after;

      /* Poisson spread of the rarer end, carried through the slope */
      *spread = events > 0 ? 0.434 / sqrt(events) / fabs(slope) : SNR_STEP;
      return SNR_FIRST + (p - 1) * SNR_STEP + (log10(target) - log10(r0)) / slope;
    }
  }
  *spread = 0.0;
  return NAN;
}

static void judge(const counts_t counts, const char *name, int event, int base, double target)
{
  double spread_fixed, spread_real, at_fixed, at_real, gap;
  char why[160];

  at_fixed = crossing(counts, FIXED, event, base, target, &spread_fixed);
  at_real = crossing(counts, REAL, event, base, target, &spread_real);
  gap = at_fixed - at_real;
  printf("accuracy: %s %.0e reached at %.2f dB fixed point (+-%.2f), %.2f dB floating point "
         "(+-%.2f), gap %.2f dB\n",
         name, target, at_fixed, spread_fixed, at_real, spread_real, gap);
  if (isnan(gap))
    snprintf(why, sizeof(why), "the sweep does not bracket %s %.0e", name, target);
  else
    snprintf(why, sizeof(why), "gap %.2f dB against a target of %.1f dB", gap, GAP_TARGET);
  report(!isnan(gap) && fabs(gap) <= GAP_TARGET,
         event == BIT_ERRORS ? "detector_ber_gap" : "sector_failure_gap", why);
}

int main(int argc, char **argv)
{
  static counts_t total, part;
  const char *case_dir = argc > 1 ? argv[1] : "tests/cases";
  int sectors = argc > 2 ? atoi(argv[2]) : SECTORS;
  int taps[WP_FP_EQ_TAPS], pipes[WORKERS][2], w, p, c, e;
  char file[512];

  /* Code, equalizer and timing shared by every sector */
  snprintf(file, sizeof(file), "%s/code_512.code", case_dir);
  if (wp_code_load(&code, file) != 0)
    return 2;
  code.pper = 0;
  memset(&path, 0, sizeof(path));
  path.bit_period = BIT_PERIOD;
  path.phase = 0.3;
  path.dc_shift = DC_SHIFT;
  path.agc_gain = 256;
  if (wp_eq_design_real(WP_CH_TANH, DENSITY, 4.0 * ADC_SCALE, pr12321, taps, path.eq_gains,
                        &path.eq_delay) != 0)
    return 2;
  memcpy(path.eq_taps, taps, sizeof(taps));
  printf("accuracy: 512-byte sectors, %d per point, %d points from %.1f dB in %.1f dB steps, "
         "%d workers\n",
         sectors, POINTS, SNR_FIRST, SNR_STEP, WORKERS);
  printf("accuracy: global budget %d, local budget %d, path memory %d, equalizer delay %d\n",
         GBUD, LBUD, PMEM, path.eq_delay);

  /* Split the sectors of every point over the workers */
  fflush(stdout);
  for (w = 0; w < WORKERS; w++) {
    if (pipe(pipes[w]) != 0)
      return 2;
    if (fork() == 0) {
      close(pipes[w][0]);
      run_worker(w, WORKERS, sectors, part);
      if (write(pipes[w][1], part, sizeof(part)) != (ssize_t)sizeof(part))
        _exit(2);
      _exit(0);
    }
    close(pipes[w][1]);
  }
  memset(total, 0, sizeof(total));
  for (w = 0; w < WORKERS; w++) {
    size_t have = 0;
    while (have < sizeof(part)) {
      ssize_t got = read(pipes[w][0], (char *)part + have, sizeof(part) - have);
      if (got <= 0)
        break;
      have += (size_t)got;
    }
    if (have != sizeof(part)) {
      printf("accuracy: worker %d returned no counts\n", w);
      report(0, "workers", "a worker failed");
      printf("accuracy: %d passed, %d failed\n", passed, failed);
      return 1;
    }
    for (p = 0; p < POINTS; p++)
      for (c = 0; c < CHAINS; c++)
        for (e = 0; e < COUNTS; e++)
          total[p][c][e] += part[p][c][e];
  }
  while (wait(NULL) > 0)
    ;

  /* Print the sweep and the gaps */
  printf("accuracy:   SNR      bits  BER fixed   BER real  sectors  FER fixed  FER real  "
         "globals fixed real\n");
  for (p = 0; p < POINTS; p++)
    printf("accuracy: %5.2f %9lld  %9.3e  %9.3e  %7lld  %9.3e  %8.3e  %6.2f %6.2f\n",
           SNR_FIRST + p * SNR_STEP, total[p][FIXED][BITS],
           (double)total[p][FIXED][BIT_ERRORS] / total[p][FIXED][BITS],
           (double)total[p][REAL][BIT_ERRORS] / total[p][REAL][BITS],
           total[p][FIXED][SECTORS_RUN],
           (double)total[p][FIXED][FAILURES] / total[p][FIXED][SECTORS_RUN],
           (double)total[p][REAL][FAILURES] / total[p][REAL][SECTORS_RUN],
           (double)total[p][FIXED][GLOBALS] / total[p][FIXED][SECTORS_RUN],
           (double)total[p][REAL][GLOBALS] / total[p][REAL][SECTORS_RUN]);
  judge(total, "detector BER", BIT_ERRORS, BITS, BER_TARGET);
  judge(total, "sector failure rate", FAILURES, SECTORS_RUN, FER_TARGET);
  printf("accuracy: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
