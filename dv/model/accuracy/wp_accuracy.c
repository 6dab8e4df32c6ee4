/* Fixed-point loss sweep */
#define _POSIX_C_SOURCE 200809L
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <unistd.h>

#include "wp_model.h"

/* Channel of use case 1 at 2.2 Gb/s; the zone file gives the ADC scale and front end */
#define DENSITY 1.5
#define DC_FRAC 0.10
#define JITTER_FRAC 0.15
#define CHANNEL_PHASE 0.3
#define LEAD_BITS 300
#define TAIL_BITS 300
#define POST_BITS 64
#define ZONE_FILE "zones/tanh_2200_512.zone"

/* Bit-true front-end latencies that the floating-point front end copies (timing chapter) */
#define ZPS_BIT 66
#define LOOP_CYCLES 26.0
#define AGC_ACQ_CYCLES 6.0
#define AGC_TRK_CYCLES 16.0

/* Receiver settings shared by both chains */
#define PMEM 32
#define GBUD 4
#define LBUD 5
#define SDET 8
#define SDEC 8
#define WEIGHT_SIGMA 112.0
#define WEIGHT_MAX 63
#define SCR_SEED 0x2b2b

/* Sweep plan, fixed before the run from two pilots of 20 sectors a point (26 to 44 dB and
   14 to 32 dB). No chain failed a sector above 28 dB, and most failures from 24 dB up were
   timing slips that every chain shared, so the points near both targets get the most sectors. */
#define POINTS 8
#define GRID_STEP 2.0
#define WORKERS 2
#define CALIBRATION 5

static const double plan_snr[POINTS] = {20.0, 22.0, 24.0, 26.0, 28.0, 30.0, 32.0, 34.0};
static const int plan_sectors[POINTS] = {100, 200, 400, 400, 400, 400, 300, 200};

/* Targets */
#define BER_TARGET 1e-3
#define FER_TARGET 1e-2
#define GAP_TARGET 0.3

/* The split chain runs the floating-point back end on the bit-true front end's samples */
enum { FIXED, REAL, ANALOG, SPLIT, CHAINS };
enum { BITS, BIT_ERRORS, SECTORS_RUN, FAILURES, GLOBALS, ALONE, NO_SYNC, COUNTS };

typedef long long counts_t[POINTS][CHAINS][COUNTS];

static const int pr12321[5] = {8, 16, 24, 16, 8};
static wp_code_t code;
static int fe_cfg[WP_FC_COUNT];
static double adc_scale, bit_period;
static int sync_bak, zps_bit_seen = -1;
static const wp_float_fe_t latency = {ZPS_BIT, LOOP_CYCLES, AGC_ACQ_CYCLES, AGC_TRK_CYCLES};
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

/* Written bits, channel run and the three sample streams of one sector */
typedef struct {
  unsigned char u[WP_D_512], c[WP_CW_BITS_MAX];
  char nrz[LEAD_BITS + 512 + WP_CW_BITS_MAX + TAIL_BITS];
  char fixed[WP_CW_BITS_MAX];
  double real[WP_CW_BITS_MAX], analog[WP_CW_BITS_MAX], split[WP_CW_BITS_MAX];
  int coded, start, n, sync[CHAINS];
} sector_t;

/* Read the front-end settings of a zone file, KEY VALUE a line */
static int load_zone(const char *file)
{
  static const struct {
    const char *key;
    int index;
  } fields[] = {
      {"DC_SHIFT", WP_FC_DC_SHIFT}, {"MRA", WP_FC_MRA},           {"STEP", WP_FC_STEP},
      {"KP_ACQ", WP_FC_KP_ACQ},     {"KI_ACQ", WP_FC_KI_ACQ},     {"KP_TRK", WP_FC_KP_TRK},
      {"KI_TRK", WP_FC_KI_TRK},     {"ACQ_LEN", WP_FC_ACQ_LEN},   {"AGC_TGT", WP_FC_AGC_TGT},
      {"AGC_SHIFT", WP_FC_AGC_SHIFT}, {"EQ_MU", WP_FC_EQ_MU},     {"EQ_FREEZE", WP_FC_EQ_FREEZE},
      {"EQ_TAP0", WP_FC_EQ_TAP0},   {"EQ_TAP1", WP_FC_EQ_TAP0 + 1}, {"EQ_TAP2", WP_FC_EQ_TAP0 + 2},
      {"EQ_TAP3", WP_FC_EQ_TAP0 + 3}, {"EQ_TAP4", WP_FC_EQ_TAP0 + 4}, {"EQ_TAP5", WP_FC_EQ_TAP0 + 5},
      {"EQ_TAP6", WP_FC_EQ_TAP0 + 6}, {"EQ_TAP7", WP_FC_EQ_TAP0 + 7}, {"EQ_TAP8", WP_FC_EQ_TAP0 + 8},
      {"EQ_TAP9", WP_FC_EQ_TAP0 + 9}, {"TARGET_G0", WP_FC_G0},    {"TARGET_G1", WP_FC_G0 + 1},
      {"TARGET_G2", WP_FC_G0 + 2},  {"TARGET_G3", WP_FC_G0 + 3},  {"TARGET_G4", WP_FC_G0 + 4},
      {"PRE_LEN", WP_FC_PRE_LEN},   {"SYNC_PRI", WP_FC_SYNC_PRI}, {"SYNC_BAK", WP_FC_SYNC_BAK},
      {"SYNC_TOL", WP_FC_SYNC_TOL}, {"SYNC_WIN", WP_FC_SYNC_WIN}, {"BAK_OFF", WP_FC_BAK_OFF},
      {"LEAD", WP_FC_LEAD},         {"NB", WP_FC_NB}};
  FILE *in = fopen(file, "r");
  char line[256], key[64], value[64];
  int seen = 0, f;

  if (!in) {
    printf("accuracy: cannot open %s\n", file);
    return -1;
  }
  memset(fe_cfg, 0, sizeof(fe_cfg));
  while (fgets(line, sizeof(line), in)) {
    if (line[0] == '#' || sscanf(line, "%63s %63s", key, value) != 2)
      continue;
    if (strcmp(key, "CH_ADC_SCALE") == 0)
      adc_scale = atof(value);
    for (f = 0; f < (int)(sizeof(fields) / sizeof(fields[0])); f++)
      if (strcmp(key, fields[f].key) == 0) {
        fe_cfg[fields[f].index] = (int)strtol(value, NULL, 0);
        seen++;
      }
  }
  fclose(in);
  if (seen != (int)(sizeof(fields) / sizeof(fields[0])) || adc_scale <= 0.0) {
    printf("accuracy: %s gives %d of %d front-end fields\n", file, seen,
           (int)(sizeof(fields) / sizeof(fields[0])));
    return -1;
  }

  /* No asperity in the sweep, so detection stays off in both chains */
  fe_cfg[WP_FC_TA_THR] = 0;
  bit_period = fe_cfg[WP_FC_STEP] / 16384.0;
  sync_bak = fe_cfg[WP_FC_SYNC_BAK];
  return 0;
}

/* Bit-true front end over the whole run; returns its end status */
static int run_fixed_front_end(const char *adc, int count, int gate_cycle, sector_t *s)
{
  int out[WP_FO_COUNT], status = WP_FE_NOSYNC, done = 0, fe, cycle, i;

  memset(s->fixed, 0, (size_t)s->n);
  fe = wp_fe_open();
  if (fe < 0)
    return -1;
  for (cycle = 0; cycle < count / 4 + 200 && !done; cycle++) {
    int word = cycle < count / 4 ? wp_adc_word(adc + 4 * cycle) : 0;
    wp_fe_cycle(fe, fe_cfg, word, cycle >= gate_cycle && cycle < count / 4, out);
    if (out[WP_FO_ZPS_VALID] && zps_bit_seen < 0)
      zps_bit_seen = out[WP_FO_ZPS_BIT];
    if (out[WP_FO_BEAT_VALID])
      for (i = 0; i < 4 && 4 * out[WP_FO_BEAT_INDEX] + i < s->n; i++)
        s->fixed[4 * out[WP_FO_BEAT_INDEX] + i] = (char)out[WP_FO_BEAT_DATA0 + i];
    if (out[WP_FO_DONE_VALID]) {
      status = out[WP_FO_DONE_STATUS];
      done = 1;
    }
  }
  wp_fe_close(fe);
  return status;
}

static int make_sector(double snr, unsigned int seed, sector_t *s)
{
  static char adc[4 * 65536];
  static double analog[4 * 65536], codes[4 * 65536];
  int total, count, length, gate_cycle, h, i;

  rng_state = 0x9e3779b97f4a7c15ull ^ ((unsigned long long)seed << 20 | 1);
  s->n = code.nb * WP_Z;
  for (i = 0; i < WP_D_512; i++)
    s->u[i] = (unsigned char)(next_random() & 1);
  s->coded = wp_write_codeword(&code, NULL, 1, SCR_SEED, s->u, WP_D_512, s->c);

  /* Random lead, the sector with its preamble and marks, random tail, no precoder */
  for (i = 0; i < LEAD_BITS; i++)
    s->nrz[i] = (char)(next_random() & 1);
  for (i = 0; i < s->n; i++)
    s->c[i] &= 1;
  length = wp_sector_nrz(fe_cfg[WP_FC_PRE_LEN], fe_cfg[WP_FC_SYNC_PRI], sync_bak,
                         fe_cfg[WP_FC_BAK_OFF], (const char *)s->c, s->n, 0, POST_BITS,
                         s->nrz + LEAD_BITS);
  if (length < 0)
    return -1;
  total = LEAD_BITS + length + TAIL_BITS;
  for (i = LEAD_BITS + length; i < total; i++)
    s->nrz[i] = (char)(next_random() & 1);
  s->start = sync_bak & 15;

  h = wp_ch_open(seed);
  if (h < 0)
    return -1;
  wp_ch_set(h, WP_CHP_KIND, WP_CH_TANH);
  wp_ch_set(h, WP_CHP_DENSITY, DENSITY);
  wp_ch_set(h, WP_CHP_SNR_DB, snr);
  wp_ch_set(h, WP_CHP_DC_FRAC, DC_FRAC);
  wp_ch_set(h, WP_CHP_JITTER_FRAC, JITTER_FRAC);
  wp_ch_set(h, WP_CHP_RATIO, bit_period);
  wp_ch_set(h, WP_CHP_PHASE, CHANNEL_PHASE);
  wp_ch_set(h, WP_CHP_ADC_SCALE, adc_scale);
  wp_ch_push(h, s->nrz, total);
  count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
  wp_ch_close(h);

  /* Raise the gate over the first four bits of the preamble */
  gate_cycle = (int)ceil((LEAD_BITS + 1) * bit_period / 4.0);

  /* The bit-true front end sees the ADC codes, the floating-point one the codes and the
     values before the ADC */
  for (i = 0; i < count; i++)
    codes[i] = adc[i];
  s->sync[FIXED] = run_fixed_front_end(adc, count, gate_cycle, s) == WP_FE_OK;
  s->sync[SPLIT] = s->sync[FIXED];
  for (i = 0; i < s->n; i++)
    s->split[i] = s->fixed[i];
  s->sync[REAL] = wp_float_front_end(fe_cfg, &latency, codes, count, gate_cycle, s->n, s->real) == 0;
  s->sync[ANALOG] =
      wp_float_front_end(fe_cfg, &latency, analog, count, gate_cycle, s->n, s->analog) == 0;
  return 0;
}

/* Noise of a codeword sample stream against the target response of the written bits */
static double stream_sigma(const sector_t *s, const double *real, const char *fixed)
{
  double power = 0.0;
  int k, i;

  for (k = 0; k < s->n; k++) {
    double ideal = 0.0, v = real ? real[k] : (double)fixed[k];
    for (i = 0; i < 5; i++) {
      int bit = k - i >= 0 ? s->c[k - i] : (sync_bak >> (i - k - 1)) & 1;
      ideal += pr12321[i] * (2.0 * bit - 1.0);
    }
    power += (v - ideal) * (v - ideal);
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

  if (!s->sync[FIXED]) {
    counts[NO_SYNC]++;
    counts[BIT_ERRORS] += s->n / 2;
    counts[GLOBALS] += GBUD;
    return 1;
  }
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
static int run_real(const sector_t *s, int chain, const double *samples, double weight,
                    long long *counts)
{
  static double llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static char erase[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX], back[WP_D_512];
  double ddnp[24];
  int cfg[WP_DC_COUNT], g, k;
  wp_ldpc_result_t res;

  if (!s->sync[chain]) {
    counts[NO_SYNC]++;
    counts[BIT_ERRORS] += s->n / 2;
    counts[GLOBALS] += GBUD;
    return 1;
  }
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

static int compare_double(const void *a, const void *b)
{
  double x = *(const double *)a, y = *(const double *)b;

  return x < y ? -1 : (x > y ? 1 : 0);
}

/* One worker's share of every point */
static void run_worker(int worker, int workers, double scale, counts_t counts)
{
  static sector_t s;
  int p, k, c, fail_fixed, fail_real;

  memset(counts, 0, sizeof(counts_t));
  for (p = 0; p < POINTS; p++) {
    double snr = plan_snr[p], sigma, weight_real, noise[CALIBRATION], noise_fixed[CALIBRATION];
    int weight, sectors = (int)lrint(plan_sectors[p] * scale);

    /* Set the metric weight from the quietest of a few calibration sectors, because a
       sector that slips gives a noise figure far above the rest, and near the failure
       region more than half of them can slip */
    for (c = 0; c < CALIBRATION; c++) {
      if (make_sector(snr, 7777u + 16u * (unsigned int)p + (unsigned int)c, &s) != 0) {
        printf("accuracy: worker %d cannot build a calibration sector\n", worker);
        exit(2);
      }
      noise[c] = s.sync[REAL] ? stream_sigma(&s, s.real, NULL) : HUGE_VAL;
      noise_fixed[c] = s.sync[FIXED] ? stream_sigma(&s, NULL, s.fixed) : HUGE_VAL;
    }
    qsort(noise, CALIBRATION, sizeof(double), compare_double);
    qsort(noise_fixed, CALIBRATION, sizeof(double), compare_double);
    sigma = noise[0];
    if (!isfinite(sigma)) {
      printf("accuracy: worker %d finds no mark in any calibration sector\n", worker);
      exit(2);
    }
    weight_real = WEIGHT_SIGMA / sigma;
    if (weight_real > WEIGHT_MAX)
      weight_real = WEIGHT_MAX;
    weight = (int)lrint(weight_real);
    if (worker == 0)
      printf("accuracy: SNR %.2f dB, lowest sample noise %.2f floating point, %.2f bit-true, "
             "weight %d (%.2f), bit-true ZPS bit %d\n",
             snr, sigma, noise_fixed[0], weight, weight_real, zps_bit_seen);

    for (k = worker; k < sectors; k += workers) {
      unsigned int seed = 100000u * (unsigned int)(p + 1) + (unsigned int)k;
      if (make_sector(snr, seed, &s) != 0)
        exit(2);
      for (c = 0; c < CHAINS; c++) {
        counts[p][c][BITS] += s.n;
        counts[p][c][SECTORS_RUN]++;
      }
      fail_fixed = run_fixed(&s, weight, counts[p][FIXED]);
      fail_real = run_real(&s, REAL, s.real, weight_real, counts[p][REAL]);
      counts[p][FIXED][FAILURES] += fail_fixed;
      counts[p][REAL][FAILURES] += fail_real;
      counts[p][FIXED][ALONE] += fail_fixed && !fail_real;
      counts[p][REAL][ALONE] += fail_real && !fail_fixed;
      counts[p][ANALOG][FAILURES] += run_real(&s, ANALOG, s.analog, weight_real, counts[p][ANALOG]);
      counts[p][SPLIT][FAILURES] += run_real(&s, SPLIT, s.split, weight_real, counts[p][SPLIT]);
    }
    printf("accuracy: worker %d SNR %.2f dB, %lld sectors, failures %lld fixed %lld real "
           "%lld analog %lld split, marks missed %lld fixed %lld real %lld analog\n",
           worker, snr, counts[p][FIXED][SECTORS_RUN], counts[p][FIXED][FAILURES],
           counts[p][REAL][FAILURES], counts[p][ANALOG][FAILURES], counts[p][SPLIT][FAILURES],
           counts[p][FIXED][NO_SYNC],
           counts[p][REAL][NO_SYNC], counts[p][ANALOG][NO_SYNC]);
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
  printf("accuracy: %s %.0e at %.2f dB (+-%.2f) with the bit-true front end and the "
         "floating-point back end, so the front end accounts for %.2f dB and the back end for "
         "%.2f dB of the gap\n",
         name, target, at[SPLIT], spread[SPLIT], at[SPLIT] - at[REAL], at[FIXED] - at[SPLIT]);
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
  int frozen = argc > 3 && strcmp(argv[3], "frozen") == 0;
  int pipes[WORKERS][2], w, p, c, e;
  char file[512];

  /* Code and zone settings shared by every sector */
  snprintf(file, sizeof(file), "%s/code_512.code", case_dir);
  if (wp_code_load(&code, file) != 0)
    return 2;
  code.pper = 0;
  snprintf(file, sizeof(file), "%s/" ZONE_FILE, case_dir);
  if (load_zone(file) != 0)
    return 2;
  fe_cfg[WP_FC_NB] = code.nb;

  /* On request hold the equalizer taps at their loaded values in both chains */
  if (frozen)
    fe_cfg[WP_FC_EQ_FREEZE] = 1;
  printf("accuracy: 512-byte sectors, %d workers, plan:", WORKERS);
  for (p = 0; p < POINTS; p++)
    printf(" %.1f dB x %d", plan_snr[p], (int)lrint(plan_sectors[p] * scale));
  printf("\n");
  printf("accuracy: global budget %d, local budget %d, path memory %d, ADC scale %.4f, "
         "EQ_MU %d, EQ_FREEZE %d, ZPS correction at bit %d in the floating-point front end\n",
         GBUD, LBUD, PMEM, adc_scale, fe_cfg[WP_FC_EQ_MU], fe_cfg[WP_FC_EQ_FREEZE], latency.zps_bit);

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
  printf("accuracy:   SNR  sectors      bits   BER fixed    BER real  BER analog   BER split"
         "   FER fixed    FER real  FER analog   FER split  globals  alone fixed real\n");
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
