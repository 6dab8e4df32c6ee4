/* Recording channel and ADC */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"

#define CHANNEL_HANDLES 16
#define ADC_MIN (-32)
#define ADC_MAX 31
#define PI 3.14159265358979323846

typedef struct {
  double param[WP_CHP_COUNT];
  unsigned long long rng[4];
  unsigned char *bits;
  double *jitter;
  double *dc;
  long long n_bits, cap;
  long long next_sample;
  int span;
  double sigma_white, sigma_jitter, sigma_dc;
  int ready;
} channel_t;

static channel_t *channel_handle[CHANNEL_HANDLES];

/* Seed xoshiro256** through splitmix64 */
static void rng_seed(channel_t *ch, unsigned int seed)
{
  unsigned long long z = 0x9e3779b97f4a7c15ull * (seed + 1ull);
  int i;

  for (i = 0; i < 4; i++) {
    unsigned long long x;
    z += 0x9e3779b97f4a7c15ull;
    x = z;
    x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
    x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
    ch->rng[i] = x ^ (x >> 31);
  }
}

static unsigned long long rotl(unsigned long long x, int k)
{
  return (x << k) | (x >> (64 - k));
}

static unsigned long long rng_next(channel_t *ch)
{
  unsigned long long *s = ch->rng;
  unsigned long long result = rotl(s[1] * 5, 7) * 9;
  unsigned long long t = s[1] << 17;

  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

/* Uniform in (0, 1) from the top 53 bits */
static double rng_uniform(channel_t *ch)
{
  return ((double)(rng_next(ch) >> 11) + 0.5) / 9007199254740992.0;
}

/* Standard normal by Box-Muller, one value per call */
static double rng_gaussian(channel_t *ch)
{
  double u1 = rng_uniform(ch), u2 = rng_uniform(ch);
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

/* Transition response; tanh steps settle to +-1, Lorentzian pulses to 0 */
static double transition(const channel_t *ch, double tau)
{
  double density = ch->param[WP_CHP_DENSITY];

  if ((int)ch->param[WP_CHP_KIND] == WP_CH_LORENTZ) {
    double u = 2.0 * tau / density;
    return 1.0 / (1.0 + u * u);
  }
  return 1.0 + tanh(log(3.0) * tau / density);
}

/* Energy of the transition response slope, for the jitter noise power */
static double slope_energy(const channel_t *ch)
{
  double sum = 0.0, step = 1.0 / 256.0, tau;

  for (tau = -ch->span; tau < ch->span; tau += step) {
    double d = (transition(ch, tau + step / 2) - transition(ch, tau - step / 2)) / step;
    sum += d * d * step;
  }
  return sum;
}

/* Fix the noise split once the parameters are final */
static void channel_prepare(channel_t *ch)
{
  double total, white, jitter, dc;

  if (ch->ready)
    return;
  ch->span = (int)ch->param[WP_CHP_KIND] == WP_CH_LORENTZ
                 ? 64
                 : (int)ceil(8.0 * ch->param[WP_CHP_DENSITY]) + 2;
  total = ch->param[WP_CHP_NOISELESS] != 0.0 ? 0.0 : pow(10.0, -ch->param[WP_CHP_SNR_DB] / 10.0);
  dc = ch->param[WP_CHP_DC_FRAC] * total;
  jitter = ch->param[WP_CHP_JITTER_FRAC] * (total - dc);
  white = total - dc - jitter;

  /* Random data has a transition at half of the bit boundaries */
  ch->sigma_jitter = sqrt(jitter / (0.5 * slope_energy(ch)));
  ch->sigma_dc = sqrt(dc);

  /* Spread the white noise over the ADC band so that the bit-rate band holds its share */
  ch->sigma_white = sqrt(white * ch->param[WP_CHP_RATIO] * (1.0 + ch->param[WP_CHP_FREQ_OFFSET]));
  ch->ready = 1;
}

int wp_ch_open(unsigned int seed)
{
  channel_t *ch;
  int h;

  for (h = 0; h < CHANNEL_HANDLES; h++)
    if (!channel_handle[h])
      break;
  if (h == CHANNEL_HANDLES)
    return -1;
  ch = (channel_t *)calloc(1, sizeof(channel_t));
  if (!ch)
    return -1;

  /* Defaults: tanh channel at density 1.5, 2.2 Gb/s on a 2.4 GS/s ADC */
  ch->param[WP_CHP_KIND] = WP_CH_TANH;
  ch->param[WP_CHP_DENSITY] = 1.5;
  ch->param[WP_CHP_SNR_DB] = 20.0;
  ch->param[WP_CHP_DC_FRAC] = 0.10;
  ch->param[WP_CHP_JITTER_FRAC] = 0.15;
  ch->param[WP_CHP_RATIO] = 2.4 / 2.2;
  ch->param[WP_CHP_FREQ_OFFSET] = 0.0;
  ch->param[WP_CHP_PHASE] = 0.0;
  ch->param[WP_CHP_ADC_SCALE] = 16.0;
  ch->param[WP_CHP_MRA] = 0.0;
  ch->param[WP_CHP_NOISELESS] = 0.0;
  ch->param[WP_CHP_TA_START] = -1.0;
  ch->param[WP_CHP_TA_AMP] = 2.0;
  ch->param[WP_CHP_TA_RISE] = 4.0;
  ch->param[WP_CHP_TA_DECAY] = 400.0;
  rng_seed(ch, seed);
  channel_handle[h] = ch;
  return h;
}

static channel_t *channel_of(int h)
{
  if (h < 0 || h >= CHANNEL_HANDLES)
    return NULL;
  return channel_handle[h];
}

int wp_ch_set(int h, int param, double value)
{
  channel_t *ch = channel_of(h);

  if (!ch || param < 0 || param >= WP_CHP_COUNT)
    return -1;

  /* Noise and geometry are fixed once bits flow; TA settings may change later */
  if (ch->ready && param < WP_CHP_TA_START && param != WP_CHP_MRA)
    return -1;
  ch->param[param] = value;
  return 0;
}

double wp_ch_get(int h, int param)
{
  channel_t *ch = channel_of(h);

  if (!ch || param < 0 || param >= WP_CHP_COUNT)
    return 0.0;
  return ch->param[param];
}

int wp_ch_push(int h, const char *nrz, int n)
{
  channel_t *ch = channel_of(h);
  double dc;
  int i;

  if (!ch || n < 0)
    return -1;
  channel_prepare(ch);

  /* Grow the bit store */
  if (ch->n_bits + n > ch->cap) {
    long long cap = ch->cap ? ch->cap : 65536;
    while (cap < ch->n_bits + n)
      cap *= 2;
    ch->bits = (unsigned char *)realloc(ch->bits, (size_t)cap);
    ch->jitter = (double *)realloc(ch->jitter, sizeof(double) * (size_t)cap);
    ch->dc = (double *)realloc(ch->dc, sizeof(double) * (size_t)cap);
    if (!ch->bits || !ch->jitter || !ch->dc)
      return -1;
    ch->cap = cap;
  }

  /* Draw one DC level for the push and a jitter for every bit boundary */
  dc = ch->sigma_dc * rng_gaussian(ch);
  for (i = 0; i < n; i++) {
    long long j = ch->n_bits + i;
    ch->bits[j] = (unsigned char)(nrz[i] & 1);
    ch->jitter[j] = ch->sigma_jitter * rng_gaussian(ch);
    ch->dc[j] = dc;
  }
  ch->n_bits += n;
  return 0;
}

/* Bit j of the stream, holding the first and last bits beyond its ends */
static int bit_at(const channel_t *ch, long long j)
{
  if (j < 0)
    j = 0;
  if (j >= ch->n_bits)
    j = ch->n_bits - 1;
  return ch->bits[j];
}

/* Head signal at time t in bit periods, with or without jitter */
static double head_signal(const channel_t *ch, double t, int with_jitter)
{
  long long i = (long long)floor(t), j;
  int lorentz = (int)ch->param[WP_CHP_KIND] == WP_CH_LORENTZ;
  double y = lorentz ? 0.0 : 2.0 * bit_at(ch, i - ch->span) - 1.0;

  for (j = i - ch->span + 1; j <= i + ch->span; j++) {
    int now = bit_at(ch, j), before = bit_at(ch, j - 1);
    double shift;
    if (now == before)
      continue;
    shift = with_jitter && j >= 0 && j < ch->n_bits ? ch->jitter[j] : 0.0;
    y += (now ? 1.0 : -1.0) * transition(ch, t - (double)j - shift);
  }
  return y;
}

double wp_ch_ideal(int h, double t)
{
  channel_t *ch = channel_of(h);

  if (!ch || ch->n_bits == 0)
    return 0.0;
  return head_signal(ch, t, 0);
}

/* One ADC sample at sample index n, and its value in ADC steps before rounding */
static int adc_sample(channel_t *ch, long long n, double *analog)
{
  double bit_period = ch->param[WP_CHP_RATIO] * (1.0 + ch->param[WP_CHP_FREQ_OFFSET]);
  double t = ((double)n + ch->param[WP_CHP_PHASE]) / bit_period;
  double y = head_signal(ch, t, 1);
  double ta_start = ch->param[WP_CHP_TA_START];
  long long i = (long long)floor(t);
  double v;

  /* Head nonlinearity, then media DC, asperity and electronic noise */
  y += ch->param[WP_CHP_MRA] * y * y;
  y += ch->dc[i < 0 ? 0 : (i >= ch->n_bits ? ch->n_bits - 1 : i)];
  if (ta_start >= 0.0 && t >= ta_start) {
    double age = t - ta_start;
    y += ch->param[WP_CHP_TA_AMP] * (1.0 - exp(-age / ch->param[WP_CHP_TA_RISE])) *
         exp(-age / ch->param[WP_CHP_TA_DECAY]);
  }
  y += ch->sigma_white * rng_gaussian(ch);

  /* Quantize to the 6-bit ADC range */
  if (analog)
    *analog = y * ch->param[WP_CHP_ADC_SCALE];
  v = floor(y * ch->param[WP_CHP_ADC_SCALE] + 0.5);
  if (v < ADC_MIN)
    v = ADC_MIN;
  if (v > ADC_MAX)
    v = ADC_MAX;
  return (int)v;
}

/* Generate samples while time stays below the limit in bit periods */
static int generate(channel_t *ch, char *samples, double *analog, int max, double limit)
{
  double bit_period = ch->param[WP_CHP_RATIO] * (1.0 + ch->param[WP_CHP_FREQ_OFFSET]);
  int count = 0;

  while (count < max) {
    double t = ((double)ch->next_sample + ch->param[WP_CHP_PHASE]) / bit_period;
    if (t >= limit)
      break;
    samples[count] = (char)adc_sample(ch, ch->next_sample, analog ? analog + count : NULL);
    count++;
    ch->next_sample++;
  }
  return count;
}

int wp_ch_pull(int h, char *samples, int max)
{
  channel_t *ch = channel_of(h);

  if (!ch || ch->n_bits == 0)
    return 0;
  return generate(ch, samples, NULL, max, (double)(ch->n_bits - ch->span - 1));
}

int wp_ch_drain(int h, char *samples, int max)
{
  channel_t *ch = channel_of(h);

  if (!ch || ch->n_bits == 0)
    return 0;
  return generate(ch, samples, NULL, max, (double)ch->n_bits);
}

int wp_ch_drain_analog(int h, char *samples, double *analog, int max)
{
  channel_t *ch = channel_of(h);

  if (!ch || ch->n_bits == 0)
    return 0;
  return generate(ch, samples, analog, max, (double)ch->n_bits);
}

int wp_adc_word(const char *four)
{
  int word = 0, i;

  for (i = 0; i < 4; i++)
    word |= (four[i] & 0x3f) << (6 * i);
  return word;
}

void wp_ch_close(int h)
{
  channel_t *ch = channel_of(h);

  if (!ch)
    return;
  free(ch->bits);
  free(ch->jitter);
  free(ch->dc);
  free(ch);
  channel_handle[h] = NULL;
}

int wp_sector_nrz(int pre_len, int sync_pri, int sync_bak, int bak_off, const char *c_media,
                  int n, int pre_en, int post_len, char *nrz)
{
  static const char preamble[4] = {1, 1, 0, 0};
  int k = 0, i, x_prev;

  if (bak_off < 16)
    return -1;

  /* Preamble, primary mark, filler up to the backup mark, backup mark */
  for (i = 0; i < pre_len; i++)
    nrz[k++] = preamble[i % 4];
  for (i = 15; i >= 0; i--)
    nrz[k++] = (char)((sync_pri >> i) & 1);
  for (i = 16; i < bak_off; i++)
    nrz[k++] = 0;
  for (i = 15; i >= 0; i--)
    nrz[k++] = (char)((sync_bak >> i) & 1);

  /* Codeword, precoded from the last mark bit when enabled */
  x_prev = sync_bak & 1;
  for (i = 0; i < n; i++) {
    int c = c_media[i] & 1;
    x_prev = pre_en ? c ^ x_prev : c;
    nrz[k++] = (char)x_prev;
  }

  /* Postamble continues the preamble pattern */
  for (i = 0; i < post_len; i++)
    nrz[k++] = preamble[i % 4];
  return k;
}

int wp_sector_delay_primary(int pre_len, int sync_pri, int bak_off, int bits, char *nrz)
{
  static const char preamble[4] = {1, 1, 0, 0};
  char before[4];
  int i;

  if (pre_len < 4 || bits < 0 || bits > bak_off - 16)
    return -1;

  /* Move the mark and the four bits before it, and run the preamble on behind them */
  for (i = 0; i < 4; i++)
    before[i] = nrz[pre_len - 4 + i];
  for (i = pre_len - 4; i < pre_len - 4 + bits; i++)
    nrz[i] = preamble[i % 4];
  for (i = 0; i < 4; i++)
    nrz[pre_len - 4 + bits + i] = before[i];
  for (i = 0; i < 16; i++)
    nrz[pre_len + bits + i] = (char)((sync_pri >> (15 - i)) & 1);
  return 0;
}

/* Solve a small linear system by Gaussian elimination with pivoting */
static int solve(double *a, double *b, int n)
{
  int i, j, k;

  for (i = 0; i < n; i++) {
    int pivot = i;
    for (k = i + 1; k < n; k++)
      if (fabs(a[k * n + i]) > fabs(a[pivot * n + i]))
        pivot = k;
    if (fabs(a[pivot * n + i]) < 1e-12)
      return -1;
    for (j = 0; j < n; j++) {
      double t = a[i * n + j];
      a[i * n + j] = a[pivot * n + j];
      a[pivot * n + j] = t;
    }
    {
      double t = b[i];
      b[i] = b[pivot];
      b[pivot] = t;
    }
    for (k = i + 1; k < n; k++) {
      double f = a[k * n + i] / a[i * n + i];
      for (j = i; j < n; j++)
        a[k * n + j] -= f * a[i * n + j];
      b[k] -= f * b[i];
    }
  }
  for (i = n - 1; i >= 0; i--) {
    for (j = i + 1; j < n; j++)
      b[i] -= a[i * n + j] * b[j];
    b[i] /= a[i * n + i];
  }
  return 0;
}

int wp_eq_design(int kind, double density, double amplitude, const int *target, int *taps)
{
  double gains[10];
  int delay;

  return wp_eq_design_real(kind, density, amplitude, target, taps, gains, &delay);
}

int wp_eq_design_real(int kind, double density, double amplitude, const int *target, int *taps,
                      double *gains, int *best_delay)
{
  enum { SPAN = 48, NTAP = 10 };
  channel_t probe;
  double pulse[2 * SPAN + 1], best_err = -1.0;
  int delay, i, j, k;

  /* Bit response of the channel at bit-rate samples */
  memset(&probe, 0, sizeof(probe));
  probe.param[WP_CHP_KIND] = kind;
  probe.param[WP_CHP_DENSITY] = density;
  for (k = -SPAN; k <= SPAN; k++) {
    double t = (double)k;
    pulse[k + SPAN] = amplitude * (transition(&probe, t + 0.5) - transition(&probe, t - 0.5)) / 2.0;
  }

  /* Least-squares taps for each cursor delay, keeping the best */
  for (delay = 0; delay < NTAP + 4; delay++) {
    double a[NTAP * NTAP], b[NTAP], err = 0.0;
    int rounded[NTAP];
    memset(a, 0, sizeof(a));
    memset(b, 0, sizeof(b));
    /* Match the target of each output to its shifted bit response */
    memset(a, 0, sizeof(a));
    memset(b, 0, sizeof(b));
    for (k = -SPAN + NTAP; k <= SPAN - 8; k++) {
      double want = k - delay >= 0 && k - delay < 5 ? target[k - delay] : 0.0;
      for (i = 0; i < NTAP; i++) {
        double xi = pulse[k - i + SPAN];
        b[i] += xi * want;
        for (j = 0; j < NTAP; j++)
          a[i * NTAP + j] += xi * pulse[k - j + SPAN];
      }
    }
    if (solve(a, b, NTAP) != 0)
      continue;

    /* Round to register taps, gain tap/32, and measure the residual */
    for (i = 0; i < NTAP; i++) {
      double v = floor(b[i] * 32.0 + 0.5);
      rounded[i] = (int)(v > 127 ? 127 : (v < -128 ? -128 : v));
    }
    for (k = -SPAN + NTAP; k <= SPAN - 8; k++) {
      double y = 0.0, want = k - delay >= 0 && k - delay < 5 ? target[k - delay] : 0.0;
      for (i = 0; i < NTAP; i++)
        y += rounded[i] / 32.0 * pulse[k - i + SPAN];
      err += (y - want) * (y - want);
    }
    if (best_err < 0.0 || err < best_err) {
      best_err = err;
      memcpy(taps, rounded, sizeof(rounded));
      memcpy(gains, b, sizeof(b));
      *best_delay = delay;
    }
  }
  return best_err < 0.0 ? -1 : 0;
}

double wp_preamble_rms(int kind, double density, double amplitude)
{
  channel_t probe;
  double power = 0.0;
  int phase, k;

  memset(&probe, 0, sizeof(probe));
  probe.param[WP_CHP_KIND] = kind;
  probe.param[WP_CHP_DENSITY] = density;

  /* Sum bit responses of the periodic 1100 pattern at the bit centres */
  for (phase = 0; phase < 4; phase++) {
    double y = 0.0;
    for (k = -200; k <= 200; k++) {
      int bit = ((phase - k) % 4 + 4) % 4 < 2;
      double t = (double)k;
      y += (bit ? 1.0 : -1.0) * (transition(&probe, t + 0.5) - transition(&probe, t - 0.5)) / 2.0;
    }
    power += y * y / 4.0;
  }
  return amplitude * sqrt(power);
}
