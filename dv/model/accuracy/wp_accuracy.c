/* Fixed-point loss sweep */
#define _DEFAULT_SOURCE
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/mman.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "wp_model.h"
#include "wp_zone_settings.h"

/* Sector framing around the written sector */
#define LEAD_BITS 300
#define TAIL_BITS 300
#define POST_BITS 64
#define SECTOR_BITS_MAX (LEAD_BITS + 1024 + WP_CW_BITS_MAX + TAIL_BITS)
#define SAMPLES_MAX (4 * 65536)

/* Random start of every sector: ADC phase over one cycle and the written bit period's offset */
#define PHASE_RANGE 4.0
#define OFFSET_RANGE 0.003

/* Bit-true front-end latencies that the floating-point front end copies (timing chapter) */
#define ZPS_BIT 66
#define LOOP_CYCLES 24.0
#define AGC_ACQ_CYCLES 6.0
#define AGC_TRK_CYCLES 16.0
#define BASE_CYCLES 56.0

/* Receiver settings shared by every chain */
#define PMEM 32
#define GBUD 4
#define LBUD 5
#define SDET 8
#define SDEC 8
#define WEIGHT_SIGMA 112.0
#define WEIGHT_MAX 63
#define SCR_SEED 0x2b2b
#define CALIBRATION 5

/* Targets and the resolution asked of every gap */
#define BER_TARGET 1e-3
#define FER_TARGET 1e-2
#define GAP_TARGET 0.3
#define RESOLUTION 0.3
#define Z95 1.96

/* Planning limits */
#define POINTS_MAX 24
#define SLOPE_MIN 0.5
#define SLOPE_MAX 3.0
#define MAIN_MIN 100
#define MAIN_MAX 40000
#define BOOTSTRAP 1000

/* The split chain runs the floating-point back end on the bit-true front end's samples. The
   substitution chains follow the four main chains, each the bit-true chain with some
   front-end stages in their floating-point form. */
enum { FIXED, REAL, ANALOG, SPLIT, MAIN_CHAINS };
enum { BER_METRIC, FER_METRIC, METRICS };
#define CHAINS_MAX 16

/* Failure causes, from the trace of the chain's front end */
enum { CAUSE_NOSYNC, CAUSE_MARK, CAUSE_SLIP, CAUSE_EQ, CAUSE_GAIN, CAUSE_DC, CAUSE_NOISE, CAUSES };

static const char *cause_name[CAUSES] = {"no mark", "wrong mark", "slip", "equalizer", "gain",
                                          "DC", "noise"};

/* Limits of a settled estimate: the largest distance of the equalizer gains from their mean
   over the first 512 codeword bits relative to its norm, of the gain relative to its mean, and
   of the DC correction in conditioned sample units (a quarter ADC step) */
#define EQ_LIMIT 0.25
#define GAIN_LIMIT 0.20
#define DC_LIMIT 6.0
#define SETTLE_BITS 512
#define EARLY_BITS 32

static const char *stage_name[WP_FS_STAGES] = {"cond", "zps", "interp", "timing",
                                               "gain", "filter", "lms", "base"};
static char chain_name[CHAINS_MAX][48] = {"fixed", "real", "analog", "split"};
static int chain_stages[CHAINS_MAX];
static int chains = MAIN_CHAINS;
static const char *metric_name[METRICS] = {"detector BER", "sector failure rate"};
static const char *metric_test[METRICS] = {"detector_ber", "sector_failure"};
static const double metric_target[METRICS] = {BER_TARGET, FER_TARGET};

/* One zone of the sweep and the SNR range of its pilot */
typedef struct {
  const char *name, *zone_file, *code_file;
  int user_bits;
  double pilot_low, pilot_high, pilot_step;
  int pilot_sectors, extra;
} sweep_t;

/* The slower zones run only on request, for their operating points */
static const sweep_t sweeps[] = {
    {"tanh_2g2_512", "zones/tanh_2200_512.zone", "code_512.code", WP_D_512, 18.0, 34.0, 2.0, 60, 0},
    {"tanh_2g2_4k", "zones/tanh_2200_4k.zone", "code_4k.code", WP_D_4K, 18.0, 34.0, 2.0, 16, 0},
    {"lorentz_2g2_512", "zones/lorentz_2200_512.zone", "code_512.code", WP_D_512, 18.0, 34.0, 2.0,
     60, 0},
    {"tanh_0g9_512", "zones/tanh_0900_512.zone", "code_512.code", WP_D_512, 18.0, 34.0, 2.0, 60, 1},
    {"tanh_1g5_512", "zones/tanh_1500_512.zone", "code_512.code", WP_D_512, 18.0, 34.0, 2.0, 60, 1},
    {"lorentz_0g9_512", "zones/lorentz_0900_512.zone", "code_512.code", WP_D_512, 18.0, 34.0, 2.0,
     60, 1},
    {"lorentz_1g5_512", "zones/lorentz_1500_512.zone", "code_512.code", WP_D_512, 18.0, 34.0, 2.0,
     60, 1},
};
#define SWEEPS ((int)(sizeof(sweeps) / sizeof(sweeps[0])))

/* Result of one sector in every chain, written by the workers into shared memory */
typedef struct {
  int errors[CHAINS_MAX];
  unsigned char fail[CHAINS_MAX], nosync[CHAINS_MAX];
  float early[CHAINS_MAX], eq_dev[CHAINS_MAX], gain_dev[CHAINS_MAX], dc_dev[CHAINS_MAX];
  int slip_bit[CHAINS_MAX];
  double noise_real, noise_fixed, seconds;
  int status;
} record_t;

/* A stage of the sweep: points, sectors per point, seeds and metric weights */
typedef struct {
  int points;
  double snr[POINTS_MAX];
  int sectors[POINTS_MAX], first[POINTS_MAX];
  double weight[POINTS_MAX];
  unsigned int seed_base, seed_stride;
  int calibrating;
} stage_t;

/* Zone settings of the current sweep */
static wp_code_t code;
static int fe_cfg[WP_FC_COUNT], target[5], channel_kind, user_bits;
static double adc_scale, bit_period, density, dc_frac, jitter_frac;
static int sync_bak;
static const wp_float_fe_t latency = {ZPS_BIT, LOOP_CYCLES, AGC_ACQ_CYCLES, AGC_TRK_CYCLES,
                                      BASE_CYCLES};
static int workers = 0, frozen = 0, pilot_override = 0, passed, failed;
static double budget_seconds = 4000.0;

/* Points and sectors of a direct run (--points, --sectors) */
static double direct_snr[POINTS_MAX];
static int direct_points = 0, direct_sectors = 200;
static long dump_seed = -1;
static unsigned int direct_seed_base = 3000000u;

/* Small deterministic generator per sector */
static unsigned long long rng_state;

static unsigned int next_random(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned int)(rng_state >> 32);
}

static double next_uniform(void)
{
  return (next_random() + 0.5) / 4294967296.0;
}

static double now_seconds(void)
{
  struct timespec ts;

  clock_gettime(CLOCK_MONOTONIC, &ts);
  return ts.tv_sec + 1e-9 * ts.tv_nsec;
}

static double cpu_seconds(void)
{
  struct timespec ts;

  clock_gettime(CLOCK_PROCESS_CPUTIME_ID, &ts);
  return ts.tv_sec + 1e-9 * ts.tv_nsec;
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

/* Written bits, channel run and the sample streams of one sector */
typedef struct {
  unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX];
  char nrz[SECTOR_BITS_MAX];
  char fixed[CHAINS_MAX][WP_CW_BITS_MAX];
  double real[WP_CW_BITS_MAX], analog[WP_CW_BITS_MAX], split[WP_CW_BITS_MAX];
  int coded, start, n, sync[CHAINS_MAX];
  double phase, period;
  float early[CHAINS_MAX], eq_dev[CHAINS_MAX], gain_dev[CHAINS_MAX], dc_dev[CHAINS_MAX];
  int slip_bit[CHAINS_MAX];
} sector_t;

static sector_t sector;
static wp_fe_trace_t trace;

/* Read the channel and front-end settings of a zone file */
static int load_zone(const char *file)
{
  wp_zone_settings_t zone;
  int channel = 0, f;

  if (wp_zone_settings(file, &zone) != 0) {
    printf("accuracy: cannot open %s\n", file);
    return -1;
  }
  memcpy(fe_cfg, zone.fe_cfg, sizeof(fe_cfg));
  density = zone.channel[WP_ZS_DENSITY];
  adc_scale = zone.channel[WP_ZS_ADC_SCALE];
  dc_frac = zone.channel[WP_ZS_DC_FRAC];
  jitter_frac = zone.channel[WP_ZS_JITTER_FRAC];
  channel_kind = (int)zone.channel[WP_ZS_KIND];
  for (f = 0; f < WP_ZS_LINES; f++)
    channel += zone.line_count[f];
  if (zone.fields_seen != zone.fields_total || channel != 5 || adc_scale <= 0.0 ||
      density <= 0.0 || dc_frac < 0.0 || jitter_frac < 0.0 || channel_kind < 0) {
    printf("accuracy: %s gives %d of %d front-end fields and %d of 5 channel fields\n", file,
           zone.fields_seen, zone.fields_total, channel);
    return -1;
  }

  /* No asperity in the sweep, so detection stays off in every chain */
  fe_cfg[WP_FC_TA_THR] = 0;
  for (f = 0; f < 5; f++)
    target[f] = fe_cfg[WP_FC_G0 + f];
  bit_period = fe_cfg[WP_FC_STEP] / 16384.0;
  sync_bak = fe_cfg[WP_FC_SYNC_BAK];
  return 0;
}

/* Bit-true front end over the whole run; returns its end status */
static int run_fixed_front_end(const char *adc, int count, int gate_cycle, sector_t *s, int chain)
{
  int out[WP_FO_COUNT], status = WP_FE_NOSYNC, done = 0, fe, cycle, i;
  char *samples = s->fixed[chain];

  memset(samples, 0, (size_t)s->n);
  fe = wp_fe_open();
  if (fe < 0)
    return -1;
  wp_fe_substitute(fe, chain_stages[chain]);
  wp_fe_trace(fe, &trace);
  for (cycle = 0; cycle < count / 4 + 200 && !done; cycle++) {
    int word = cycle < count / 4 ? wp_adc_word(adc + 4 * cycle) : 0;
    wp_fe_cycle(fe, fe_cfg, word, cycle >= gate_cycle && cycle < count / 4, out);
    if (out[WP_FO_BEAT_VALID])
      for (i = 0; i < 4 && 4 * out[WP_FO_BEAT_INDEX] + i < s->n; i++)
        samples[4 * out[WP_FO_BEAT_INDEX] + i] = (char)out[WP_FO_BEAT_DATA0 + i];
    if (out[WP_FO_DONE_VALID]) {
      status = out[WP_FO_DONE_STATUS];
      done = 1;
    }
  }
  wp_fe_close(fe);
  return status;
}

static int compare_float(const void *a, const void *b)
{
  float x = *(const float *)a, y = *(const float *)b;

  return x < y ? -1 : (x > y ? 1 : 0);
}

/* Timing offset, first slip and estimate excursions of a chain from its front end's trace.
   The offset of codeword bit i is its recovered instant against the written one, in bits,
   and its median over the first bits shows the mark position. */
static void read_trace(sector_t *s, int chain)
{
  float early[EARLY_BITS];
  double gain_mean = 0.0, dc_mean = 0.0, taps_mean[10], norm = 0.0;
  double eq_dev = 0.0, gain_dev = 0.0, dc_dev = 0.0;
  int settle = s->n < SETTLE_BITS ? s->n : SETTLE_BITS, i, t;

  s->early[chain] = 0.0f;
  s->slip_bit[chain] = -1;
  s->eq_dev[chain] = s->gain_dev[chain] = s->dc_dev[chain] = 0.0f;
  if (!s->sync[chain])
    return;
  for (i = 0; i < EARLY_BITS; i++)
    early[i] = (float)((trace.instant[i] + s->phase) / s->period - i);
  qsort(early, EARLY_BITS, sizeof(float), compare_float);
  s->early[chain] = early[EARLY_BITS / 2];

  /* First bit whose instant is half a bit off the early offset */
  for (i = 0; i < s->n; i++)
    if (fabs((trace.instant[i] + s->phase) / s->period - i - s->early[chain]) > 0.5) {
      s->slip_bit[chain] = i;
      break;
    }

  /* Settled estimates over the first bits, and the largest distance from them */
  memset(taps_mean, 0, sizeof(taps_mean));
  for (i = 0; i < settle; i++) {
    gain_mean += trace.gain[i] / settle;
    dc_mean += trace.dc[i] / settle;
    for (t = 0; t < 10; t++)
      taps_mean[t] += trace.taps[i][t] / settle;
  }
  for (t = 0; t < 10; t++)
    norm += taps_mean[t] * taps_mean[t];
  norm = sqrt(norm);
  for (i = 0; i < s->n; i++) {
    double distance = 0.0;
    for (t = 0; t < 10; t++)
      distance += (trace.taps[i][t] - taps_mean[t]) * (trace.taps[i][t] - taps_mean[t]);
    distance = sqrt(distance) / (norm > 0.0 ? norm : 1.0);
    if (distance > eq_dev)
      eq_dev = distance;
    if (fabs(trace.gain[i] / gain_mean - 1.0) > gain_dev)
      gain_dev = fabs(trace.gain[i] / gain_mean - 1.0);
    if (fabs(trace.dc[i] - dc_mean) > dc_dev)
      dc_dev = fabs(trace.dc[i] - dc_mean);
  }
  s->eq_dev[chain] = (float)eq_dev;
  s->gain_dev[chain] = (float)gain_dev;
  s->dc_dev[chain] = (float)dc_dev;

  /* Print every eighth bit of the trace of a sector asked for with --dump */
  if (dump_seed >= 0)
    for (i = 0; i + 8 < s->n; i += 8) {
      double distance = 0.0;
      for (t = 0; t < 10; t++)
        distance += (trace.taps[i][t] - taps_mean[t]) * (trace.taps[i][t] - taps_mean[t]);
      printf("accuracy: dump %-12s bit %5d offset %7.3f period %8.5f gain %7.4f DC %6.2f "
             "equalizer %6.4f\n",
             chain_name[chain], i, (trace.instant[i] + s->phase) / s->period - i - s->early[chain],
             (trace.instant[i + 8] - trace.instant[i]) / 8.0 / s->period, trace.gain[i],
             trace.dc[i], sqrt(distance) / (norm > 0.0 ? norm : 1.0));
    }
}

/* Write, record and read one sector in every front end */
static int make_sector(double snr, unsigned int seed, sector_t *s, int calibrating)
{
  static char adc[SAMPLES_MAX];
  static double analog[SAMPLES_MAX], codes[SAMPLES_MAX];
  double phase, offset, period;
  int total, count, length, gate_cycle, h, i;

  rng_state = 0x9e3779b97f4a7c15ull ^ ((unsigned long long)seed << 20 | 1);
  phase = PHASE_RANGE * next_uniform();
  offset = OFFSET_RANGE * (2.0 * next_uniform() - 1.0);
  s->n = code.nb * WP_Z;
  for (i = 0; i < user_bits; i++)
    s->u[i] = (unsigned char)(next_random() & 1);
  s->coded = wp_write_codeword(&code, NULL, 1, SCR_SEED, s->u, user_bits, s->c);

  /* Random lead, the sector with its preamble and marks, random tail, no precoder */
  for (i = 0; i < LEAD_BITS; i++)
    s->nrz[i] = (char)(next_random() & 1);
  for (i = 0; i < s->n; i++)
    s->c[i] &= 1;
  length = wp_sector_nrz(fe_cfg[WP_FC_PRE_LEN], fe_cfg[WP_FC_SYNC_PRI], sync_bak,
                         fe_cfg[WP_FC_BAK_OFF], (const char *)s->c, s->n, 0, POST_BITS,
                         s->nrz + LEAD_BITS);
  if (length < 0 || LEAD_BITS + length + TAIL_BITS > SECTOR_BITS_MAX)
    return -1;
  total = LEAD_BITS + length + TAIL_BITS;
  for (i = LEAD_BITS + length; i < total; i++)
    s->nrz[i] = (char)(next_random() & 1);
  s->start = sync_bak & 15;

  h = wp_ch_open(seed);
  if (h < 0)
    return -1;
  wp_ch_set(h, WP_CHP_KIND, channel_kind);
  wp_ch_set(h, WP_CHP_DENSITY, density);
  wp_ch_set(h, WP_CHP_SNR_DB, snr);
  wp_ch_set(h, WP_CHP_DC_FRAC, dc_frac);
  wp_ch_set(h, WP_CHP_JITTER_FRAC, jitter_frac);
  wp_ch_set(h, WP_CHP_RATIO, bit_period);
  wp_ch_set(h, WP_CHP_FREQ_OFFSET, offset);
  wp_ch_set(h, WP_CHP_PHASE, phase);
  wp_ch_set(h, WP_CHP_ADC_SCALE, adc_scale);
  wp_ch_push(h, s->nrz, total);
  count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
  wp_ch_close(h);

  /* Raise the gate in the cycle whose first sample falls in the first four preamble bits */
  period = bit_period * (1.0 + offset);
  gate_cycle = (int)ceil((LEAD_BITS * period - phase) / 4.0);
  s->phase = phase;
  s->period = period;

  /* The bit-true front end sees the ADC codes, the floating-point one the codes and the
     values before the ADC */
  for (i = 0; i < count; i++)
    codes[i] = adc[i];
  s->sync[FIXED] = run_fixed_front_end(adc, count, gate_cycle, s, FIXED) == WP_FE_OK;
  read_trace(s, FIXED);
  s->sync[SPLIT] = s->sync[FIXED];
  for (i = 0; i < s->n; i++)
    s->split[i] = s->fixed[FIXED][i];
  s->early[SPLIT] = s->early[FIXED];
  s->slip_bit[SPLIT] = s->slip_bit[FIXED];
  s->eq_dev[SPLIT] = s->eq_dev[FIXED];
  s->gain_dev[SPLIT] = s->gain_dev[FIXED];
  s->dc_dev[SPLIT] = s->dc_dev[FIXED];
  wp_float_fe_trace(&trace);
  s->sync[REAL] = wp_float_front_end(fe_cfg, &latency, codes, count, gate_cycle, s->n, s->real) == 0;
  read_trace(s, REAL);
  s->sync[ANALOG] =
      wp_float_front_end(fe_cfg, &latency, analog, count, gate_cycle, s->n, s->analog) == 0;
  read_trace(s, ANALOG);
  wp_float_fe_trace(NULL);

  /* Substitution chains, left out of the calibration */
  for (i = MAIN_CHAINS; i < chains && !calibrating; i++) {
    s->sync[i] = run_fixed_front_end(adc, count, gate_cycle, s, i) == WP_FE_OK;
    read_trace(s, i);
  }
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
      ideal += target[i] * (2.0 * bit - 1.0);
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
    cfg[WP_DC_G0 + i] = target[i];
  for (i = 0; i < 8; i++)
    cfg[WP_DC_DDNP + 3 * i + 1] = weight;
  cfg[WP_DC_START] = start;
  cfg[WP_DC_PMEM] = PMEM;
  cfg[WP_DC_SDET] = SDET;
  cfg[WP_DC_SDEC] = SDEC;
  cfg[WP_DC_NB] = code.nb;
  cfg[WP_DC_MB] = code.mb;
  cfg[WP_DC_PPER] = code.pper;
  cfg[WP_DC_CODED] = user_bits;
  cfg[WP_DC_BT_LEN] = 1;
}

/* Global iterations of the fixed-point chain; returns 1 on a failed sector */
static int run_fixed(const sector_t *s, int chain, int weight, int *errors)
{
  static char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX];
  static signed char ext_next[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX], back[WP_D_4K];
  int cfg[WP_DC_COUNT], g, k;
  wp_ldpc_result_t res;

  *errors = 0;
  if (!s->sync[chain]) {
    *errors = s->n / 2;
    return 1;
  }
  detector_cfg(cfg, s->start, weight);
  memset(ext, 0, sizeof(ext));
  for (g = 1; g <= GBUD; g++) {
    cfg[WP_DC_FIRST] = g == 1;
    wp_det_pass(cfg, s->fixed[chain], erase, ext, llr, NULL);
    if (g == 1)
      for (k = 0; k < s->n; k++)
        *errors += (llr[k] < 0) != s->c[k];
    wp_ldpc_decode(&code, s->coded, LBUD, -1, (const signed char *)llr, ext_next, hard, &res);
    memcpy(ext, ext_next, (size_t)s->n);
    if (res.converged)
      break;
  }
  wp_release_data(&code, NULL, 1, SCR_SEED, s->coded, hard, user_bits, back);
  return !res.converged || memcmp(back, s->u, (size_t)user_bits) != 0;
}

/* The same global iterations in double precision */
static int run_real(const sector_t *s, int chain, const double *samples, double weight,
                    int *errors)
{
  static double llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static char erase[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX], back[WP_D_4K];
  double ddnp[24];
  int cfg[WP_DC_COUNT], g, k;
  wp_ldpc_result_t res;

  *errors = 0;
  if (!s->sync[chain]) {
    *errors = s->n / 2;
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
        *errors += (llr[k] < 0.0) != s->c[k];
    wp_float_ldpc_decode(&code, s->coded, LBUD, llr, ext, hard, &res);
    if (res.converged)
      break;
  }
  wp_release_data(&code, NULL, 1, SCR_SEED, s->coded, hard, user_bits, back);
  return !res.converged || memcmp(back, s->u, (size_t)user_bits) != 0;
}

/* Seed of a sector, 1,000 apart between the points unless the stage sets its own distance */
static unsigned int sector_seed(const stage_t *stage, int point, int index)
{
  unsigned int stride = stage->seed_stride ? stage->seed_stride : 1000u;

  return stage->seed_base + stride * (unsigned int)point + (unsigned int)index;
}

/* One sector of a stage: a calibration sector gives its noise, any other every chain's result */
static void run_sector(const stage_t *stage, int point, int index, record_t *r)
{
  double start = cpu_seconds(), weight_real;
  int weight, c;

  memset(r, 0, sizeof(*r));
  if (make_sector(stage->snr[point], sector_seed(stage, point, index), &sector,
                  stage->calibrating) != 0) {
    r->status = -1;
    return;
  }
  if (stage->calibrating) {
    r->noise_real = sector.sync[REAL] ? stream_sigma(&sector, sector.real, NULL) : HUGE_VAL;
    r->noise_fixed = sector.sync[FIXED] ? stream_sigma(&sector, NULL, sector.fixed[FIXED]) : HUGE_VAL;
  } else {
    weight_real = stage->weight[point];
    weight = (int)lrint(weight_real);
    r->fail[FIXED] = (unsigned char)run_fixed(&sector, FIXED, weight, &r->errors[FIXED]);
    r->fail[REAL] = (unsigned char)run_real(&sector, REAL, sector.real, weight_real, &r->errors[REAL]);
    r->fail[ANALOG] =
        (unsigned char)run_real(&sector, ANALOG, sector.analog, weight_real, &r->errors[ANALOG]);
    r->fail[SPLIT] =
        (unsigned char)run_real(&sector, SPLIT, sector.split, weight_real, &r->errors[SPLIT]);
    for (c = MAIN_CHAINS; c < chains; c++)
      r->fail[c] = (unsigned char)run_fixed(&sector, c, weight, &r->errors[c]);
    for (c = 0; c < chains; c++) {
      r->nosync[c] = (unsigned char)!sector.sync[c];
      r->early[c] = sector.early[c];
      r->slip_bit[c] = sector.slip_bit[c];
      r->eq_dev[c] = sector.eq_dev[c];
      r->gain_dev[c] = sector.gain_dev[c];
      r->dc_dev[c] = sector.dc_dev[c];
    }
  }
  r->seconds = cpu_seconds() - start;
  r->status = 1;
}

/* Run every sector of a stage on the workers, each taking the next sector as it frees up */
static record_t *run_stage(const char *label, stage_t *stage)
{
  record_t *records;
  long *next;
  int total = 0, w, p, bad = 0, last = -1;
  double begun = now_seconds(), printed = begun;
  pid_t pid;

  for (p = 0; p < stage->points; p++) {
    stage->first[p] = total;
    total += stage->sectors[p];
  }
  records = mmap(NULL, sizeof(record_t) * (size_t)total + 64, PROT_READ | PROT_WRITE,
                 MAP_SHARED | MAP_ANONYMOUS, -1, 0);
  if (records == MAP_FAILED) {
    printf("accuracy: cannot map %d records\n", total);
    return NULL;
  }
  next = (long *)(records + total);
  *next = 0;
  printf("accuracy: %s, %d sectors on %d workers\n", label, total, workers);
  fflush(stdout);

  for (w = 0; w < workers; w++) {
    pid = fork();
    if (pid < 0) {
      printf("accuracy: cannot start worker %d\n", w);
      return NULL;
    }
    if (pid == 0) {
      for (;;) {
        long task = __atomic_fetch_add(next, 1, __ATOMIC_RELAXED);
        if (task >= total)
          break;
        for (p = stage->points - 1; p > 0 && stage->first[p] > task; p--)
          ;
        run_sector(stage, p, (int)(task - stage->first[p]), &records[task]);
        __atomic_thread_fence(__ATOMIC_RELEASE);
      }
      _exit(0);
    }
  }

  /* Wait for the workers and print progress every minute */
  for (w = 0; w < workers;) {
    int status;
    pid = waitpid(-1, &status, WNOHANG);
    if (pid > 0) {
      if (!WIFEXITED(status) || WEXITSTATUS(status) != 0)
        bad++;
      w++;
      continue;
    }
    if (pid < 0)
      break;
    sleep(1);
    if (now_seconds() - printed >= 60.0) {
      long done = __atomic_load_n(next, __ATOMIC_RELAXED);
      if (done != last)
        printf("accuracy: %s, %ld of %d sectors started after %.0f s\n", label,
               done < total ? done : total, total, now_seconds() - begun);
      fflush(stdout);
      last = (int)done;
      printed = now_seconds();
    }
  }
  __atomic_thread_fence(__ATOMIC_ACQUIRE);
  for (p = 0; p < total; p++)
    if (records[p].status != 1)
      bad++;
  if (bad) {
    printf("accuracy: %s, %d workers or sectors failed\n", label, bad);
    return NULL;
  }
  printf("accuracy: %s done in %.0f s\n", label, now_seconds() - begun);
  fflush(stdout);
  return records;
}

static void free_stage(const stage_t *stage, record_t *records)
{
  int total = stage->first[stage->points - 1] + stage->sectors[stage->points - 1];

  munmap(records, sizeof(record_t) * (size_t)total + 64);
}

static int compare_double(const void *a, const void *b)
{
  double x = *(const double *)a, y = *(const double *)b;

  return x < y ? -1 : (x > y ? 1 : 0);
}

/* Metric weight of every point from the quietest of a few calibration sectors, because a
   sector that slips gives a noise figure far above the rest */
static int calibrate(const char *name, stage_t *stage)
{
  stage_t calibration = *stage;
  record_t *records;
  char label[96];
  int p, c;

  calibration.calibrating = 1;
  calibration.seed_base = stage->seed_base + 500u;
  for (p = 0; p < stage->points; p++)
    calibration.sectors[p] = CALIBRATION;
  snprintf(label, sizeof(label), "%s calibration", name);
  records = run_stage(label, &calibration);
  if (!records)
    return -1;
  for (p = 0; p < stage->points; p++) {
    double noise[CALIBRATION], noise_fixed[CALIBRATION], weight;
    for (c = 0; c < CALIBRATION; c++) {
      noise[c] = records[calibration.first[p] + c].noise_real;
      noise_fixed[c] = records[calibration.first[p] + c].noise_fixed;
    }
    qsort(noise, CALIBRATION, sizeof(double), compare_double);
    qsort(noise_fixed, CALIBRATION, sizeof(double), compare_double);
    if (!isfinite(noise[0])) {
      printf("accuracy: %s finds no mark in any calibration sector at %.1f dB\n", name,
             stage->snr[p]);
      free_stage(&calibration, records);
      return -1;
    }
    weight = WEIGHT_SIGMA / noise[0];
    stage->weight[p] = weight > WEIGHT_MAX ? WEIGHT_MAX : weight;
    printf("accuracy: %s SNR %.1f dB, lowest sample noise %.2f floating point, %.2f bit-true, "
           "weight %.2f\n",
           name, stage->snr[p], noise[0], noise_fixed[0], stage->weight[p]);
  }
  free_stage(&calibration, records);
  return 0;
}

/* Event count and trials of one chain and metric at a point, over a list of sector indices */
static void point_counts(const stage_t *stage, const record_t *records, int point, const int *pick,
                         int chain, int metric, double *events, double *trials)
{
  int k, n = stage->sectors[point];
  double e = 0.0;

  for (k = 0; k < n; k++) {
    const record_t *r = &records[stage->first[point] + (pick ? pick[k] : k)];
    e += metric == BER_METRIC ? r->errors[chain] : r->fail[chain];
  }
  *events = e;
  *trials = metric == BER_METRIC ? (double)n * code.nb * WP_Z : (double)n;
}

/* SNR at which a rate falls through the target, interpolated in log10 between neighbouring
   points of the rates made non-increasing by pooling adjacent violators, so that a rare slip
   at a high SNR cannot open a second crossing; NAN if no pair of points brackets it */
static double crossing(const stage_t *stage, const double *events, const double *trials,
                       double goal, double *slope_out)
{
  double pooled_events[POINTS_MAX], pooled_trials[POINTS_MAX], rate[POINTS_MAX];
  int first[POINTS_MAX], blocks = 0, p, b;

  for (p = 0; p < stage->points; p++) {
    pooled_events[blocks] = events[p];
    pooled_trials[blocks] = trials[p];
    first[blocks++] = p;
    while (blocks > 1 && pooled_events[blocks - 1] / pooled_trials[blocks - 1] >
                             pooled_events[blocks - 2] / pooled_trials[blocks - 2]) {
      pooled_events[blocks - 2] += pooled_events[blocks - 1];
      pooled_trials[blocks - 2] += pooled_trials[blocks - 1];
      blocks--;
    }
  }
  for (b = 0; b < blocks; b++)
    for (p = first[b]; p < (b + 1 < blocks ? first[b + 1] : stage->points); p++)
      rate[p] = pooled_events[b] > 0 ? pooled_events[b] / pooled_trials[b]
                                     : 0.5 / pooled_trials[b];

  for (p = 1; p < stage->points; p++) {
    double r0 = rate[p - 1], r1 = rate[p];
    if (r0 > goal && r1 <= goal && r1 < r0 && stage->snr[p] - stage->snr[p - 1] <= 2.0 + 1e-9) {
      double slope = (log10(r1) - log10(r0)) / (stage->snr[p] - stage->snr[p - 1]);
      if (slope_out)
        *slope_out = -slope;
      return stage->snr[p - 1] + (log10(goal) - log10(r0)) / slope;
    }
  }
  return NAN;
}

static double chain_crossing(const stage_t *stage, const record_t *records, int chain, int metric,
                             int **picks, double *slope)
{
  double events[POINTS_MAX], trials[POINTS_MAX];
  int p;

  for (p = 0; p < stage->points; p++)
    point_counts(stage, records, p, picks ? picks[p] : NULL, chain, metric, &events[p], &trials[p]);
  return crossing(stage, events, trials, metric_target[metric], slope);
}

/* Print the rates of every point */
static void print_table(const char *name, const stage_t *stage, const record_t *records)
{
  int p, c, k;

  printf("accuracy: %s   SNR  sectors   BER fixed    BER real  BER analog   BER split   FER fixed"
         "    FER real  FER analog   FER split  no sync fixed real\n",
         name);
  for (p = 0; p < stage->points; p++) {
    double events, trials;
    int nosync[2] = {0, 0};
    printf("accuracy: %s %5.1f %8d", name, stage->snr[p], stage->sectors[p]);
    for (c = 0; c < MAIN_CHAINS; c++) {
      point_counts(stage, records, p, NULL, c, BER_METRIC, &events, &trials);
      printf("  %10.3e", events / trials);
    }
    for (c = 0; c < MAIN_CHAINS; c++) {
      point_counts(stage, records, p, NULL, c, FER_METRIC, &events, &trials);
      printf("  %10.3e", events / trials);
    }
    for (k = 0; k < stage->sectors[p]; k++) {
      nosync[0] += records[stage->first[p] + k].nosync[FIXED];
      nosync[1] += records[stage->first[p] + k].nosync[REAL];
    }
    printf("  %5d %5d\n", nosync[0], nosync[1]);
  }
  fflush(stdout);
}

/* Cause of a failed sector in one chain, the mark offset being the chain's usual one */
static int cause_of(const record_t *r, int c, double offset)
{
  if (r->nosync[c])
    return CAUSE_NOSYNC;
  if (fabs(r->early[c] - offset) > 0.5)
    return CAUSE_MARK;
  if (r->slip_bit[c] >= 0)
    return CAUSE_SLIP;
  if (r->eq_dev[c] > EQ_LIMIT)
    return CAUSE_EQ;
  if (r->gain_dev[c] > GAIN_LIMIT)
    return CAUSE_GAIN;
  if (r->dc_dev[c] > DC_LIMIT)
    return CAUSE_DC;
  return CAUSE_NOISE;
}

/* Usual mark offset of a chain: the median early offset over its sectors with a mark */
static double chain_offset(const stage_t *stage, const record_t *records, int c)
{
  int total = stage->first[stage->points - 1] + stage->sectors[stage->points - 1], n = 0, k;
  float *values = malloc(sizeof(float) * (size_t)total);
  double offset;

  for (k = 0; k < total; k++)
    if (!records[k].nosync[c])
      values[n++] = records[k].early[c];
  if (n == 0) {
    free(values);
    return 0.0;
  }
  qsort(values, (size_t)n, sizeof(float), compare_float);
  offset = values[n / 2];
  free(values);
  return offset;
}

/* Upper 1% point of an excursion among the decoded sectors of a chain */
static double decoded_quantile(const stage_t *stage, const record_t *records, int c, int which)
{
  int total = stage->first[stage->points - 1] + stage->sectors[stage->points - 1], n = 0, k;
  float *values = malloc(sizeof(float) * (size_t)total);
  double q;

  for (k = 0; k < total; k++)
    if (!records[k].fail[c])
      values[n++] = which == 0 ? records[k].eq_dev[c]
                               : (which == 1 ? records[k].gain_dev[c] : records[k].dc_dev[c]);
  if (n == 0) {
    free(values);
    return NAN;
  }
  qsort(values, (size_t)n, sizeof(float), compare_float);
  q = values[(int)(0.99 * (n - 1))];
  free(values);
  return q;
}

/* Print the causes of the failed sectors of every chain at every point, the decoded sectors
   that the same tests flag, and the sectors that slipped or took the wrong mark */
static void print_causes(const char *name, const stage_t *stage, const record_t *records)
{
  double offset[CHAINS_MAX];
  int p, c, k, listed;

  for (c = 0; c < chains; c++)
    offset[c] = chain_offset(stage, records, c);
  printf("accuracy: %s causes   SNR  chain             sectors   BER         FER         failed  "
         "no mark  wrong mark  slip  equalizer  gain  DC  noise   decoded but slip eq gain DC   "
         "fails alone  fixed fails alone\n",
         name);
  for (p = 0; p < stage->points; p++)
    for (c = 0; c < chains; c++) {
      int count[CAUSES], flagged[4] = {0, 0, 0, 0}, alone = 0, fixed_alone = 0, fails = 0;
      double events, trials, ber;
      memset(count, 0, sizeof(count));
      point_counts(stage, records, p, NULL, c, BER_METRIC, &events, &trials);
      ber = events / trials;
      for (k = 0; k < stage->sectors[p]; k++) {
        const record_t *r = &records[stage->first[p] + k];
        if (r->fail[c]) {
          fails++;
          count[cause_of(r, c, offset[c])]++;
        } else {
          flagged[0] += r->slip_bit[c] >= 0 || fabs(r->early[c] - offset[c]) > 0.5;
          flagged[1] += r->eq_dev[c] > EQ_LIMIT;
          flagged[2] += r->gain_dev[c] > GAIN_LIMIT;
          flagged[3] += r->dc_dev[c] > DC_LIMIT;
        }
        alone += r->fail[c] && !r->fail[FIXED];
        fixed_alone += r->fail[FIXED] && !r->fail[c];
      }
      printf("accuracy: %s causes %5.1f  %-16s %8d  %10.3e  %10.3e  %6d  %7d  %10d  %4d  %9d  %4d  "
             "%2d  %5d   %15d %2d %4d %2d   %11d  %17d\n",
             name, stage->snr[p], chain_name[c], stage->sectors[p], ber,
             (double)fails / stage->sectors[p], fails, count[CAUSE_NOSYNC], count[CAUSE_MARK],
             count[CAUSE_SLIP], count[CAUSE_EQ], count[CAUSE_GAIN], count[CAUSE_DC],
             count[CAUSE_NOISE], flagged[0], flagged[1], flagged[2], flagged[3], alone,
             fixed_alone);
    }

  /* Excursions of decoded sectors, against which the limits can be judged */
  for (c = 0; c < chains; c++)
    printf("accuracy: %s %s: usual mark offset %.2f bits, 99%% of decoded sectors within "
           "equalizer %.3f, gain %.3f, DC %.2f (limits %.2f, %.2f, %.1f)\n",
           name, chain_name[c], offset[c], decoded_quantile(stage, records, c, 0),
           decoded_quantile(stage, records, c, 1), decoded_quantile(stage, records, c, 2),
           EQ_LIMIT, GAIN_LIMIT, DC_LIMIT);

  /* Seeds of the failed sectors that slipped or took the wrong mark */
  for (c = 0; c < chains; c++) {
    listed = 0;
    for (p = 0; p < stage->points; p++)
      for (k = 0; k < stage->sectors[p]; k++) {
        const record_t *r = &records[stage->first[p] + k];
        int cause = r->fail[c] ? cause_of(r, c, offset[c]) : -1;
        if (cause != CAUSE_SLIP && cause != CAUSE_MARK)
          continue;
        if (listed++ < 12)
          printf("accuracy: %s %s %s at %.1f dB, seed %u, %s%d\n", name, chain_name[c],
                 cause_name[cause], stage->snr[p],
                 sector_seed(stage, p, k),
                 cause == CAUSE_SLIP ? "from codeword bit " : "offset by ",
                 cause == CAUSE_SLIP ? r->slip_bit[c]
                                     : (int)lrint(r->early[c] - offset[c]));
      }
    if (listed > 12)
      printf("accuracy: %s %s and %d more\n", name, chain_name[c], listed - 12);
  }
  fflush(stdout);
}

/* Squared coefficient of variation of the per-sector event count of a chain at the point
   nearest an SNR, scaled to the target rate as for Poisson events */
static double event_spread(const stage_t *stage, const record_t *records, int chain, int metric,
                           double snr)
{
  double best = 1e9, mean = 0.0, square = 0.0, rate, trials_per_sector;
  int p, k, near = -1, n;

  if (metric == FER_METRIC)
    return (1.0 - FER_TARGET) / FER_TARGET;
  for (p = 0; p < stage->points; p++) {
    double events, trials;
    point_counts(stage, records, p, NULL, chain, metric, &events, &trials);
    if (events > 0 && fabs(stage->snr[p] - snr) < best) {
      best = fabs(stage->snr[p] - snr);
      near = p;
    }
  }
  if (near < 0)
    return 1.0 / BER_TARGET;
  n = stage->sectors[near];
  for (k = 0; k < n; k++) {
    double e = records[stage->first[near] + k].errors[chain];
    mean += e;
    square += e * e;
  }
  mean /= n;
  square = square / n - mean * mean;
  trials_per_sector = (double)code.nb * WP_Z;
  rate = mean / trials_per_sector;
  return square / (mean * mean) * (rate / BER_TARGET);
}

/* First point after the last one with an event, with the slope from the last two events */
static double first_clean_point(const stage_t *stage, const record_t *records, int chain,
                                int metric, double *slope)
{
  double events, trials, before = -1.0, before_snr = 0.0, older = -1.0, older_snr = 0.0;
  int p;

  for (p = 0; p < stage->points; p++) {
    point_counts(stage, records, p, NULL, chain, metric, &events, &trials);
    if (events > 0) {
      older = before;
      older_snr = before_snr;
      before = events / trials;
      before_snr = stage->snr[p];
    } else if (before > metric_target[metric]) {
      *slope = older > before ? (log10(older) - log10(before)) / (before_snr - older_snr) : 1.0;
      printf("accuracy: the pilot sees no event at %.1f dB, taken as the crossing\n",
             stage->snr[p]);
      return stage->snr[p];
    }
  }
  return NAN;
}

/* Points and sector counts of the main run from the pilot, fixed before it starts */
static int plan_main(const char *name, const stage_t *pilot, const record_t *records,
                     double sector_seconds, stage_t *plan)
{
  int need[POINTS_MAX * 4];
  double low = 1e9, high = -1e9, cost = 0.0, scale = 1.0;
  int c, m, p, k;

  memset(plan, 0, sizeof(*plan));
  memset(need, 0, sizeof(need));
  for (c = 0; c < MAIN_CHAINS; c++)
    for (m = 0; m < METRICS; m++) {
      double slope = 1.0, at = chain_crossing(pilot, records, c, m, NULL, &slope), width, cv2, n;

      /* A pilot too small to see the target rate gives the first point without an event */
      if (isnan(at))
        at = first_clean_point(pilot, records, c, m, &slope);
      if (isnan(at)) {
        printf("accuracy: %s pilot does not bracket %s %.0e in the %s chain\n", name,
               metric_name[m], metric_target[m], chain_name[c]);
        if (c == FIXED || c == REAL)
          return -1;
        continue;
      }
      if (slope < SLOPE_MIN)
        slope = SLOPE_MIN;
      if (slope > SLOPE_MAX)
        slope = SLOPE_MAX;

      /* The gaps of the fixed-point and floating-point chains get the full resolution, those
         of the diagnostic chains half of it. Each crossing carries half the gap's variance. */
      width = (c == FIXED || c == REAL ? RESOLUTION : 2.0 * RESOLUTION) / sqrt(2.0);
      cv2 = event_spread(pilot, records, c, m, at);
      n = cv2 * pow(Z95 * 0.4343 / (width * slope), 2.0);
      printf("accuracy: %s pilot: %s %.0e at %.2f dB in the %s chain, slope %.2f decades a dB, "
             "%.0f sectors a point for +-%.2f dB\n",
             name, metric_name[m], metric_target[m], at, chain_name[c], slope, n, width);

      /* One-dB points from below the crossing to above it */
      for (k = (int)floor(at) - 1; k <= (int)floor(at) + 2; k++) {
        int index = k - (int)floor(pilot->snr[0]) + POINTS_MAX;
        if (index < 0 || index >= POINTS_MAX * 4)
          continue;
        if (n > need[index])
          need[index] = (int)ceil(n);
        if (k < low)
          low = k;
        if (k > high)
          high = k;
      }
    }

  /* Points between the lowest and highest needed, at 1 dB */
  for (k = (int)low; k <= (int)high && plan->points < POINTS_MAX; k++) {
    int index = k - (int)floor(pilot->snr[0]) + POINTS_MAX, n = need[index];
    if (n < MAIN_MIN)
      n = MAIN_MIN;
    if (n > MAIN_MAX)
      n = MAIN_MAX;
    plan->snr[plan->points] = k;
    plan->sectors[plan->points] = n;
    cost += n * sector_seconds;
    plan->points++;
  }
  if (plan->points < 2)
    return -1;

  /* Shrink every point alike when the budget cannot carry the plan */
  if (cost > budget_seconds) {
    scale = budget_seconds / cost;
    printf("accuracy: %s plan needs %.0f CPU seconds against a budget of %.0f, so every point "
           "keeps %.0f%% of its sectors and each interval widens about %.2f times\n",
           name, cost, budget_seconds, 100.0 * scale, 1.0 / sqrt(scale));
    for (p = 0; p < plan->points; p++) {
      plan->sectors[p] = (int)ceil(plan->sectors[p] * scale);
      if (plan->sectors[p] < MAIN_MIN)
        plan->sectors[p] = MAIN_MIN;
    }
  }
  printf("accuracy: %s plan:", name);
  for (p = 0; p < plan->points; p++)
    printf(" %.0f dB x %d", plan->snr[p], plan->sectors[p]);
  printf(" (%.0f CPU seconds at %.2f s a sector)\n", cost * (scale < 1.0 ? scale : 1.0),
         sector_seconds);
  return 0;
}

/* Paired bootstrap over the sectors of every point: 95% interval of a chain difference */
static void bootstrap(const stage_t *stage, const record_t *records, int metric, int a, int b,
                      double *low, double *high, int *open)
{
  static double gaps[BOOTSTRAP];
  int *picks[POINTS_MAX];
  int run, p, k, valid = 0;

  rng_state = 0x5851f42d4c957f2dull;
  for (p = 0; p < stage->points; p++)
    picks[p] = malloc(sizeof(int) * (size_t)stage->sectors[p]);
  for (run = 0; run < BOOTSTRAP; run++) {
    double at_a, at_b;
    for (p = 0; p < stage->points; p++)
      for (k = 0; k < stage->sectors[p]; k++)
        picks[p][k] = (int)(next_random() % (unsigned int)stage->sectors[p]);
    at_a = chain_crossing(stage, records, a, metric, picks, NULL);
    at_b = chain_crossing(stage, records, b, metric, picks, NULL);
    gaps[run] = isnan(at_a) || isnan(at_b) ? HUGE_VAL : at_a - at_b;
    valid += !isnan(at_a) && !isnan(at_b);
  }
  for (p = 0; p < stage->points; p++)
    free(picks[p]);
  qsort(gaps, BOOTSTRAP, sizeof(double), compare_double);

  /* A resample without a crossing counts as an unbounded gap, so an interval that reaches one
     is open */
  *open = valid < BOOTSTRAP;
  *low = gaps[(int)(0.025 * BOOTSTRAP)];
  *high = gaps[(int)(0.975 * BOOTSTRAP) - 1];
}

/* Gaps of one metric with their intervals, and the checks of the fixed-point loss */
static void judge(const char *name, const stage_t *stage, const record_t *records, int metric)
{
  double at[CHAINS_MAX], low, high;
  char test[96], why[200];
  int c, open;

  for (c = 0; c < chains; c++)
    at[c] = chain_crossing(stage, records, c, metric, NULL, NULL);
  printf("accuracy: %s %s %.0e at %.2f dB fixed point, %.2f dB floating point, %.2f dB before "
         "the ADC, %.2f dB split\n",
         name, metric_name[metric], metric_target[metric], at[FIXED], at[REAL], at[ANALOG],
         at[SPLIT]);

  bootstrap(stage, records, metric, SPLIT, REAL, &low, &high, &open);
  printf("accuracy: %s %s front-end share %.2f dB (95%% interval %.2f to %.2f%s)\n", name,
         metric_name[metric], at[SPLIT] - at[REAL], low, high, open ? ", open" : "");
  bootstrap(stage, records, metric, FIXED, SPLIT, &low, &high, &open);
  printf("accuracy: %s %s back-end share %.2f dB (95%% interval %.2f to %.2f%s)\n", name,
         metric_name[metric], at[FIXED] - at[SPLIT], low, high, open ? ", open" : "");
  bootstrap(stage, records, metric, REAL, ANALOG, &low, &high, &open);
  printf("accuracy: %s %s ADC cost %.2f dB (95%% interval %.2f to %.2f%s)\n", name,
         metric_name[metric], at[REAL] - at[ANALOG], low, high, open ? ", open" : "");

  /* Substitution chains: their own gap and the part of the bit-true gap each closes */
  for (c = MAIN_CHAINS; c < chains; c++) {
    double low2, high2;
    int open2;
    bootstrap(stage, records, metric, c, REAL, &low, &high, &open);
    bootstrap(stage, records, metric, FIXED, c, &low2, &high2, &open2);
    printf("accuracy: %s %s %s at %.2f dB, gap %.2f dB (95%% interval %.2f to %.2f%s), closes "
           "%.2f dB (%.2f to %.2f%s)\n",
           name, metric_name[metric], chain_name[c], at[c], at[c] - at[REAL], low, high,
           open ? ", open" : "", at[FIXED] - at[c], low2, high2, open2 ? ", open" : "");
  }

  bootstrap(stage, records, metric, FIXED, REAL, &low, &high, &open);
  printf("accuracy: %s %s gap %.2f dB (95%% interval %.2f to %.2f%s)\n", name,
         metric_name[metric], at[FIXED] - at[REAL], low, high, open ? ", open" : "");

  snprintf(test, sizeof(test), "%s_%s_gap", name, metric_test[metric]);
  if (isnan(at[FIXED]) || isnan(at[REAL]))
    snprintf(why, sizeof(why), "the sweep does not bracket %s %.0e", metric_name[metric],
             metric_target[metric]);
  else
    snprintf(why, sizeof(why), "gap %.2f dB against a target of %.1f dB", at[FIXED] - at[REAL],
             GAP_TARGET);
  report(!isnan(at[FIXED]) && !isnan(at[REAL]) && fabs(at[FIXED] - at[REAL]) <= GAP_TARGET, test,
         why);

  snprintf(test, sizeof(test), "%s_%s_resolution", name, metric_test[metric]);
  snprintf(why, sizeof(why), "95%% interval %.2f to %.2f dB%s is wider than +-%.1f dB", low, high,
           open ? " (open)" : "", RESOLUTION);
  report(!open && high - low <= 2.0 * RESOLUTION, test, why);
}

/* Pilot, plan, main run and gaps of one zone */
static int run_sweep(const char *case_dir, const sweep_t *sweep, int pilot_only)
{
  stage_t pilot, plan;
  record_t *records;
  char file[512], label[96];
  double seconds = 0.0;
  int p, total;

  snprintf(file, sizeof(file), "%s/%s", case_dir, sweep->code_file);
  if (wp_code_load(&code, file) != 0)
    return -1;
  code.pper = 0;
  snprintf(file, sizeof(file), "%s/%s", case_dir, sweep->zone_file);
  if (load_zone(file) != 0)
    return -1;
  fe_cfg[WP_FC_NB] = code.nb;
  user_bits = sweep->user_bits;
  if (frozen)
    fe_cfg[WP_FC_EQ_FREEZE] = 1;
  printf("accuracy: %s, %s and %s, ADC scale %.4f, DC_SHIFT %d, EQ_MU %d, EQ_FREEZE %d, "
         "target %d %d %d %d %d\n",
         sweep->name, sweep->zone_file, sweep->code_file, adc_scale, fe_cfg[WP_FC_DC_SHIFT],
         fe_cfg[WP_FC_EQ_MU], fe_cfg[WP_FC_EQ_FREEZE], target[0], target[1], target[2], target[3],
         target[4]);

  /* One sector's trace at the first point */
  if (dump_seed >= 0) {
    if (direct_points < 1)
      return -1;
    if (make_sector(direct_snr[0], (unsigned int)dump_seed, &sector, 0) != 0)
      return -1;
    return 0;
  }

  /* Points given on the command line: one stage, no pilot and no plan */
  if (direct_points > 0) {
    memset(&plan, 0, sizeof(plan));
    plan.points = direct_points;
    for (p = 0; p < direct_points; p++) {
      plan.snr[p] = direct_snr[p];
      plan.sectors[p] = direct_sectors;
    }
    plan.seed_base = direct_seed_base;
    plan.seed_stride = 100000u;
    if (calibrate(sweep->name, &plan) != 0)
      return -1;
    snprintf(label, sizeof(label), "%s points", sweep->name);
    records = run_stage(label, &plan);
    if (!records)
      return -1;
    print_table(sweep->name, &plan, records);
    print_causes(sweep->name, &plan, records);
    judge(sweep->name, &plan, records, BER_METRIC);
    judge(sweep->name, &plan, records, FER_METRIC);
    free_stage(&plan, records);
    return 0;
  }

  /* Pilot over a wide range */
  memset(&pilot, 0, sizeof(pilot));
  for (p = 0; sweep->pilot_low + p * sweep->pilot_step <= sweep->pilot_high + 1e-9; p++) {
    pilot.snr[p] = sweep->pilot_low + p * sweep->pilot_step;
    pilot.sectors[p] = pilot_override > 0 ? pilot_override : sweep->pilot_sectors;
  }
  pilot.points = p;
  pilot.seed_base = 1000000u;
  if (calibrate(sweep->name, &pilot) != 0)
    return -1;
  snprintf(label, sizeof(label), "%s pilot", sweep->name);
  records = run_stage(label, &pilot);
  if (!records)
    return -1;
  total = pilot.first[pilot.points - 1] + pilot.sectors[pilot.points - 1];
  for (p = 0; p < total; p++)
    seconds += records[p].seconds;
  print_table(label, &pilot, records);
  print_causes(label, &pilot, records);
  if (pilot_only) {
    snprintf(label, sizeof(label), "%s_pilot", sweep->name);
    judge(label, &pilot, records, BER_METRIC);
    judge(label, &pilot, records, FER_METRIC);
    free_stage(&pilot, records);
    return 0;
  }
  if (plan_main(sweep->name, &pilot, records, seconds / total, &plan) != 0) {
    free_stage(&pilot, records);
    printf("accuracy: %s cannot plan the main run from its pilot\n", sweep->name);
    report(0, sweep->name, "the pilot does not bracket a target");
    return 0;
  }
  free_stage(&pilot, records);

  /* Main run on new seeds */
  plan.seed_base = 2000000u;
  if (calibrate(sweep->name, &plan) != 0)
    return -1;
  snprintf(label, sizeof(label), "%s main", sweep->name);
  records = run_stage(label, &plan);
  if (!records)
    return -1;
  print_table(sweep->name, &plan, records);
  print_causes(sweep->name, &plan, records);
  judge(sweep->name, &plan, records, BER_METRIC);
  judge(sweep->name, &plan, records, FER_METRIC);
  free_stage(&plan, records);
  return 0;
}

/* Add substitution chains: each comma-separated item names stages joined by +, float stands
   for every stage and all adds one chain per stage */
static int add_chains(const char *list)
{
  char text[256], *item, *save = NULL;

  snprintf(text, sizeof(text), "%s", list);
  for (item = strtok_r(text, ",", &save); item; item = strtok_r(NULL, ",", &save)) {
    char part[64], *name, *save_part = NULL;
    int stages = 0, st;

    if (strcmp(item, "all") == 0) {
      for (st = 0; st < WP_FS_STAGES; st++)
        if (add_chains(stage_name[st]) != 0)
          return -1;
      continue;
    }

    /* Collect the stages of one chain */
    snprintf(part, sizeof(part), "%s", item);
    for (name = strtok_r(part, "+", &save_part); name; name = strtok_r(NULL, "+", &save_part)) {
      if (strcmp(name, "float") == 0) {
        stages |= (1 << WP_FS_STAGES) - 1;
        continue;
      }
      if (strcmp(name, "tapround") == 0 || strcmp(name, "tapwide") == 0 ||
          strcmp(name, "tapstep") == 0) {
        stages |= name[3] == 'r' ? WP_FV_TAP_ROUND : (name[3] == 'w' ? WP_FV_TAP_WIDE : WP_FV_TAP_STEP);
        continue;
      }

      /* Accept the centred load of earlier sweeps, now the design's own */
      if (strcmp(name, "tapcentre") == 0)
        continue;
      for (st = 0; st < WP_FS_STAGES && strcmp(name, stage_name[st]) != 0; st++)
        ;
      if (st == WP_FS_STAGES) {
        printf("accuracy: unknown stage %s\n", name);
        return -1;
      }
      stages |= 1 << st;
    }
    if (chains == CHAINS_MAX) {
      printf("accuracy: at most %d substitution chains\n", CHAINS_MAX - MAIN_CHAINS);
      return -1;
    }
    chain_stages[chains] = stages;
    snprintf(chain_name[chains], sizeof(chain_name[0]), "sub %s", item);
    chains++;
  }
  return 0;
}

int main(int argc, char **argv)
{
  const char *case_dir = "tests/cases", *only = NULL;
  int pilot_only = 0, ran = 0, i;

  for (i = 1; i < argc; i++) {
    if (strcmp(argv[i], "--workers") == 0 && i + 1 < argc)
      workers = atoi(argv[++i]);
    else if (strcmp(argv[i], "--budget") == 0 && i + 1 < argc)
      budget_seconds = atof(argv[++i]);
    else if (strcmp(argv[i], "--zone") == 0 && i + 1 < argc)
      only = argv[++i];
    else if (strcmp(argv[i], "--frozen") == 0)
      frozen = 1;
    else if (strcmp(argv[i], "--pilot-sectors") == 0 && i + 1 < argc)
      pilot_override = atoi(argv[++i]);
    else if (strcmp(argv[i], "--pilot") == 0)
      pilot_only = 1;
    else if (strcmp(argv[i], "--subst") == 0 && i + 1 < argc) {
      if (add_chains(argv[++i]) != 0)
        return 2;
    } else if (strcmp(argv[i], "--points") == 0 && i + 1 < argc) {
      char *text = argv[++i], *end;
      for (direct_points = 0; *text && direct_points < POINTS_MAX; text = *end ? end + 1 : end) {
        direct_snr[direct_points++] = strtod(text, &end);
        if (end == text) {
          printf("accuracy: cannot read the points %s\n", argv[i]);
          return 2;
        }
      }
    } else if (strcmp(argv[i], "--seed-base") == 0 && i + 1 < argc)
      direct_seed_base = (unsigned int)strtoul(argv[++i], NULL, 0);
    else if (strcmp(argv[i], "--dump") == 0 && i + 1 < argc)
      dump_seed = atol(argv[++i]);
    else if (strcmp(argv[i], "--sectors") == 0 && i + 1 < argc)
      direct_sectors = atoi(argv[++i]);
    else if (argv[i][0] != '-')
      case_dir = argv[i];
    else {
      printf("accuracy: unknown option %s\n", argv[i]);
      return 2;
    }
  }
  if (workers <= 0)
    workers = (int)sysconf(_SC_NPROCESSORS_ONLN);
  if (workers <= 0)
    workers = 1;
  printf("accuracy: %d workers, budget %.0f CPU seconds a zone, random ADC phase over %.0f "
         "samples, bit period offset within +-%.1f%%, global budget %d, local budget %d, path "
         "memory %d\n",
         workers, budget_seconds, PHASE_RANGE, 100.0 * OFFSET_RANGE, GBUD, LBUD, PMEM);
  fflush(stdout);

  for (i = 0; i < SWEEPS; i++) {
    if (only ? strcmp(only, sweeps[i].name) != 0 : sweeps[i].extra)
      continue;
    ran++;
    if (run_sweep(case_dir, &sweeps[i], pilot_only) != 0) {
      report(0, sweeps[i].name, "the sweep could not run");
    }
  }
  if (!ran)
    report(0, "zones", "no zone matches the request");
  printf("accuracy: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
