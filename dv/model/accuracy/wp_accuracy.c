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

/* Sweep plan, fixed before the run: sector failures near 21 dB, detector errors near 26 dB */
#define POINTS 10
#define GRID_STEP 0.5
#define WORKERS 2

static const double plan_snr[POINTS] = {20.0, 20.5, 21.0, 21.5, 22.0, 25.0, 25.5, 26.0, 26.5, 27.0};
static const int plan_sectors[POINTS] = {1200, 1200, 1200, 1200, 1200, 250, 250, 250, 250, 250};

/* Targets */
#define BER_TARGET 1e-3
#define FER_TARGET 1e-2
#define GAP_TARGET 0.3

enum { FIXED, REAL, ANALOG, CHAINS };
enum { BITS, BIT_ERRORS, SECTORS_RUN, FAILURES, GLOBALS, ALONE, COUNTS };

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
  double real[WP_CW_BITS_MAX], analog[WP_CW_BITS_MAX];
  int coded, start, n;
} sector_t;

static int make_sector(double snr, unsigned int seed, sector_t *s)
{
  static char adc[4 * 65536];
  static double analog[4 * 65536], codes[4 * 65536];
  static char unused[WP_CW_BITS_MAX];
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

  /* The floating-point chain sees the ADC codes, and once more the values before the ADC */
  for (i = 0; i < count; i++)
    codes[i] = adc[i];
  if (wp_path_samples(&path, adc, analog, count, LEAD_BITS, s->n, unused, s->analog) != 0)
    return -1;
  return wp_path_samples(&path, adc, codes, count, LEAD_BITS, s->n, s->fixed, s->real);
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
static int run_real(const sector_t *s, const double *samples, double weight, long long *counts)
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
    wp_float_det_pass(cfg, ddnp, samples, erase, ext, llr, NULL);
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
static void run_worker(int worker, int workers, double scale, counts_t counts)
{
  static sector_t s;
  int p, k, c, fail_fixed, fail_real;

  memset(counts, 0, sizeof(counts_t));
  for (p = 0; p < POINTS; p++) {
    double snr = plan_snr[p], sigma, weight_real;
    int weight, sectors = (int)lrint(plan_sectors[p] * scale);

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
      for (c = 0; c < CHAINS; c++) {
        counts[p][c][BITS] += s.n;
        counts[p][c][SECTORS_RUN]++;
      }
      fail_fixed = run_fixed(&s, weight, counts[p][FIXED]);
      fail_real = run_real(&s, s.real, weight_real, counts[p][REAL]);
      counts[p][FIXED][FAILURES] += fail_fixed;
      counts[p][REAL][FAILURES] += fail_real;
      counts[p][FIXED][ALONE] += fail_fixed && !fail_real;
      counts[p][REAL][ALONE] += fail_real && !fail_fixed;
      counts[p][ANALOG][FAILURES] += run_real(&s, s.analog, weight_real, counts[p][ANALOG]);
    }
    printf("accuracy: worker %d SNR %.2f dB, %lld sectors, failures %lld fixed %lld real "
           "%lld analog\n",
           worker, snr, counts[p][FIXED][SECTORS_RUN], counts[p][FIXED][FAILURES],
           counts[p][REAL][FAILURES], counts[p][ANALOG][FAILURES]);
    fflush(stdout);
  }
}

/* SNR at which a rate falls through the target, interpolated in log10 between grid points */
static double crossing(const counts_t counts, int chain, int event, int base, double target,
                       double *spread)
{
  int p;

  for (p = 1; p < POINTS; p++) {
    double step = plan_snr[p] - plan_snr[p - 1];
    double before = (double)counts[p - 1][chain][event], after = (double)counts[p][chain][event];
    double n0 = (double)counts[p - 1][chain][base], n1 = (double)counts[p][chain][base];
    double r0 = (before > 0 ? before : 0.5) / n0, r1 = (after > 0 ? after : 0.5) / n1;
    if (step <= GRID_STEP + 1e-9 && r0 > target && r1 <= target) {
      double slope = (log10(r1) - log10(r0)) / step;
      double events = before < after ? before : after;

      /* Poisson spread of the rarer end, carried through the slope */
      *spread = events > 0 ? 0.434 / sqrt(events) / fabs(slope) : step;
      return plan_snr[p - 1] + (log10(target) - log10(r0)) / slope;
    }
  }
  *spread = 0.0;
  return NAN;
}

static void judge(const counts_t counts, const char *name, int event, int base, double target)
{
  double spread[CHAINS], at[CHAINS], gap;
  char why[160];
  int c;

  for (c = 0; c < CHAINS; c++)
    at[c] = crossing(counts, c, event, base, target, &spread[c]);
  gap = at[FIXED] - at[REAL];
  printf("accuracy: %s %.0e at %.2f dB fixed point (+-%.2f), %.2f dB floating point (+-%.2f), "
         "gap %.2f dB\n",
         name, target, at[FIXED], spread[FIXED], at[REAL], spread[REAL], gap);
  printf("accuracy: %s %.0e at %.2f dB (+-%.2f) in floating point before the ADC, "
         "so the fixed-point chain with its ADC loses %.2f dB\n",
         name, target, at[ANALOG], spread[ANALOG], at[FIXED] - at[ANALOG]);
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
  double scale = argc > 2 ? atof(argv[2]) : 1.0;
  int taps[WP_FP_EQ_TAPS], pipes[WORKERS][2], w, p, c, e, i;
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

  /* Freeze the taps where LMS would leave them, at the resolution of W */
  for (i = 0; i < WP_FP_EQ_TAPS; i++)
    path.eq_w[i] = (int)lrint(128.0 * path.eq_gains[i]);
  printf("accuracy: 512-byte sectors, %d workers, plan:", WORKERS);
  for (p = 0; p < POINTS; p++)
    printf(" %.1f dB x %d", plan_snr[p], (int)lrint(plan_sectors[p] * scale));
  printf("\n");
  printf("accuracy: global budget %d, local budget %d, path memory %d, equalizer delay %d\n",
         GBUD, LBUD, PMEM, path.eq_delay);

  /* Split the sectors of every point over the workers */
  fflush(stdout);
  for (w = 0; w < WORKERS; w++) {
    if (pipe(pipes[w]) != 0)
      return 2;
    if (fork() == 0) {
      close(pipes[w][0]);
      run_worker(w, WORKERS, scale, part);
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
  printf("accuracy:   SNR  sectors      bits   BER fixed    BER real  BER analog   FER fixed  "
         " FER real  FER analog  globals  alone fixed real\n");
  for (p = 0; p < POINTS; p++) {
    printf("accuracy: %5.2f %8lld %9lld", plan_snr[p], total[p][FIXED][SECTORS_RUN],
           total[p][FIXED][BITS]);
    for (c = 0; c < CHAINS; c++)
      printf("  %10.3e", (double)total[p][c][BIT_ERRORS] / total[p][c][BITS]);
    for (c = 0; c < CHAINS; c++)
      printf("  %10.3e", (double)total[p][c][FAILURES] / total[p][c][SECTORS_RUN]);
    printf("  %7.2f  %5lld %5lld\n", (double)total[p][FIXED][GLOBALS] / total[p][FIXED][SECTORS_RUN],
           total[p][FIXED][ALONE], total[p][REAL][ALONE]);
  }
  judge(total, "detector BER", BIT_ERRORS, BITS, BER_TARGET);
  judge(total, "sector failure rate", FAILURES, SECTORS_RUN, FER_TARGET);
  printf("accuracy: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
