/* Back-end bench sector and replay glue */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "../model/wp_model.h"

/* Keep C linkage when the bench build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define TBB_SECTORS 48
#define TBB_PASSES 8

/* One sector as the framer would hand it over, with what the device wrote for it */
typedef struct {
  int used, bits, d;
  unsigned long long user[WP_D_4K / 64];
  signed char sample[WP_CW_BITS_MAX];
  char erase[WP_CW_BITS_MAX];
  signed char dut_llr[TBB_PASSES][WP_CW_BITS_MAX];
  unsigned char dut_seen[TBB_PASSES][WP_CW_BITS_MAX];
} tbb_sector_t;

static tbb_sector_t *sectors[TBB_SECTORS];

/* Expected result of the last replay */
static unsigned long long expect_beats[WP_D_4K / 64];
static int expect_status[WP_RS_COUNT];
static signed char expect_llr[TBB_PASSES][WP_CW_BITS_MAX];
static int expect_passes;

static tbb_sector_t *sector_of(int id)
{
  if (id < 0) return NULL;
  if (!sectors[id % TBB_SECTORS]) {
    sectors[id % TBB_SECTORS] = (tbb_sector_t *)calloc(1, sizeof(tbb_sector_t));
  }
  return sectors[id % TBB_SECTORS];
}

/* Uniform and Gaussian draws from a fixed-seed generator */
static unsigned long long rng_state;

static double rng_uniform(void)
{
  rng_state = rng_state * 6364136223846793005ull + 1442695040888963407ull;
  return ((double)(rng_state >> 11) + 0.5) / 9007199254740992.0;
}

static double rng_gauss(void)
{
  double a = rng_uniform(), b = rng_uniform();
  return sqrt(-2.0 * log(a)) * cos(6.283185307179586 * b);
}

/* Build one sector: user data, codeword, NRZ and target-filtered samples with noise.
   taps holds g0..g4; sigma is the noise deviation in sample units; flips adds
   that many sign-inverted samples to make a sector hard. Returns the codeword length. */
int tbb_sector_build(int id, int code_h, int book_h, int pper, int size4k, int scr_en,
                     int scr_seed, int pre_en, int start, const int *taps, double sigma,
                     int flips, int data_seed, int noise_seed)
{
  static unsigned char u[WP_D_4K];
  static unsigned char c[WP_CW_BITS_MAX];
  static unsigned char x[WP_CW_BITS_MAX + 4];
  wp_code_t code;
  const wp_codebook_t *book = book_h >= 0 ? wp_codebook_of(book_h) : NULL;
  tbb_sector_t *s = sector_of(id);
  int d = size4k ? WP_D_4K : WP_D_512;
  unsigned int state = (unsigned int)data_seed * 2654435761u + 99991u;
  int n, k, i;

  if (!s || wp_dpi_code_copy(code_h, &code) != 0) return -1;
  if (book_h >= 0 && !book) return -1;
  code.pper = pper;
  memset(s->dut_seen, 0, sizeof(s->dut_seen));

  /* Draw user data */
  for (i = 0; i < d; i++) {
    state = state * 1103515245u + 12345u;
    u[i] = (unsigned char)((state >> 16) & 1u);
  }
  wp_pack_beats(u, d, s->user);
  if (wp_write_codeword(&code, book, scr_en, scr_seed, u, d, c) < 0) return -1;
  n = code.nb * WP_Z;

  /* Take the NRZ history before bit 0 from the detector start state */
  for (i = 0; i < 4; i++) x[3 - i] = (unsigned char)((start >> i) & 1);
  for (k = 0; k < n; k++) x[k + 4] = pre_en ? (unsigned char)(c[k] ^ x[k + 3]) : c[k];

  /* Filter with the target and add noise */
  rng_state = (unsigned long long)noise_seed * 0x9E3779B97F4A7C15ull + 1u;
  for (k = 0; k < n; k++) {
    double y = 0.0;
    long v;
    for (i = 0; i < 5; i++) y += taps[i] * (2.0 * x[k + 4 - i] - 1.0);
    if (sigma > 0.0) y += sigma * rng_gauss();
    v = lround(y);
    if (v > 127) v = 127;
    if (v < -128) v = -128;
    s->sample[k] = (signed char)v;
    s->erase[k] = 0;
  }

  /* Invert a few samples to force extra iterations */
  for (i = 0; i < flips; i++) {
    k = (int)(rng_uniform() * n);
    s->sample[k] = (signed char)(s->sample[k] == -128 ? 127 : -s->sample[k]);
  }
  s->used = 1;
  s->bits = n;
  s->d = d;
  return n;
}

/* User data beat i of a sector */
long long tbb_user_beat(int id, int i)
{
  tbb_sector_t *s = sector_of(id);
  return s ? (long long)s->user[i] : 0;
}

/* Four samples of beat b packed as lane j at bits 8j+7:8j */
int tbb_beat_data(int id, int b)
{
  tbb_sector_t *s = sector_of(id);
  unsigned int word = 0;
  int j;
  if (!s) return 0;
  for (j = 0; j < 4; j++) {
    int k = 4 * b + j;
    unsigned int v = k < s->bits ? (unsigned int)(unsigned char)s->sample[k] : 0u;
    word |= v << (8 * j);
  }
  return (int)word;
}

int tbb_beat_erase(int id, int b)
{
  tbb_sector_t *s = sector_of(id);
  int j, e = 0;
  if (!s) return 0;
  for (j = 0; j < 4; j++)
    if (4 * b + j < s->bits && s->erase[4 * b + j]) e |= 1 << j;
  return e;
}

/* Erase a run of samples, as a thermal asperity would */
void tbb_sector_erase(int id, int first, int count)
{
  tbb_sector_t *s = sector_of(id);
  int k;
  if (!s) return;
  for (k = first; k < first + count && k < s->bits; k++)
    if (k >= 0) s->erase[k] = 1;
}

/* Record one device LLR word of a detector pass (1-based) */
void tbb_dut_llr(int id, int pass, int word, const unsigned int *data)
{
  tbb_sector_t *s = sector_of(id);
  int i;
  if (!s || pass < 1 || pass > TBB_PASSES || word < 0 || 32 * word + 31 >= WP_CW_BITS_MAX)
    return;
  for (i = 0; i < 32; i++) {
    int bit = 6 * i, w = bit / 32;
    unsigned long long pair = data[w];
    unsigned int v;
    if (w + 1 < 6) pair |= (unsigned long long)data[w + 1] << 32;
    v = (unsigned int)(pair >> (bit % 32)) & 0x3Fu;
    s->dut_llr[pass - 1][32 * word + i] = (signed char)(v >= 32 ? (int)v - 64 : (int)v);
    s->dut_seen[pass - 1][32 * word + i] = 1;
  }
}

/* Forget the device LLRs of a sector, as a retry starts over */
void tbb_dut_clear(int id)
{
  tbb_sector_t *s = sector_of(id);
  if (s) memset(s->dut_seen, 0, sizeof(s->dut_seen));
}

/* Replay a sector through the model; bind holds the binding record as nine words.
   The per-pass detector LLRs are rebuilt with the model's pass and decode calls,
   passes beyond the last global included, so that an aborted pass can be checked. */
int tbb_replay(int id, int code_h, int book_h, int bt_h, const int *bind, int scr_en,
               int scr_seed, int lbud, int glob, int loc)
{
  static char ext[WP_CW_BITS_MAX], llr[WP_CW_BITS_MAX], hard[WP_CW_BITS_MAX];
  unsigned int table[WP_BT_POS];
  int cfg[WP_DC_COUNT];
  tbb_sector_t *s = sector_of(id);
  wp_code_t code;
  int p, g, iters, unsat, result, passes;

  memset(expect_status, 0, sizeof(expect_status));
  memset(expect_beats, 0, sizeof(expect_beats));
  expect_passes = 0;
  if (!s || !s->used || wp_dpi_code_copy(code_h, &code) != 0) return -1;
  for (p = 0; p < WP_BT_POS; p++)
    table[p] = bt_h >= 0 ? (unsigned int)wp_dpi_branch_word(bt_h, p) : 0u;
  wp_det_cfg_from_bind((const unsigned int *)bind, 1, bt_h >= 0 ? table : NULL, cfg);
  result = wp_dpi_replay(code_h, book_h, cfg, scr_en, scr_seed, s->d, lbud, glob, loc,
                         (const char *)s->sample, s->erase, (long long *)expect_beats, NULL,
                         expect_status);
  if (result < 0) return result;

  /* Detector LLRs of every pass up to one past the last global */
  glob = expect_status[WP_RS_GLOBAL];
  passes = glob + 1;
  if (passes > TBB_PASSES) passes = TBB_PASSES;
  memset(ext, 0, sizeof(ext));
  for (g = 1; g <= passes; g++) {
    cfg[WP_DC_FIRST] = g == 1;
    wp_det_pass(cfg, (const char *)s->sample, s->erase, ext, llr, NULL);
    memcpy(expect_llr[g - 1], llr, (size_t)s->bits);
    expect_passes = g;
    if (g == passes) break;
    wp_dpi_ldpc_decode(code_h, cfg[WP_DC_PPER], cfg[WP_DC_CODED], lbud,
                       g == glob ? loc : -1, llr, ext, hard, &iters, &unsat);
  }
  return result;
}

long long tbb_expect_beat(int i)
{
  return (long long)expect_beats[i];
}

int tbb_expect_status(int field)
{
  return field >= 0 && field < WP_RS_COUNT ? expect_status[field] : -1;
}

/* Compare the device LLRs of one pass with the last replay; returns mismatches */
int tbb_compare_llr(int id, int pass, int *seen, int *first_bad)
{
  tbb_sector_t *s = sector_of(id);
  int i, bad = 0;
  *seen = 0;
  *first_bad = -1;
  if (!s || pass < 1 || pass > expect_passes) return 0;
  for (i = 0; i < s->bits; i++) {
    if (!s->dut_seen[pass - 1][i]) continue;
    (*seen)++;
    if (s->dut_llr[pass - 1][i] != expect_llr[pass - 1][i]) {
      if (*first_bad < 0) *first_bad = i;
      bad++;
    }
  }
  return bad;
}

/* Quick model check of a built sector: globals to convergence with the full budgets */
int tbb_sector_difficulty(int id, int code_h, int book_h, int bt_h, const int *bind, int scr_en,
                          int scr_seed, int lbud, int gbud)
{
  if (tbb_replay(id, code_h, book_h, bt_h, bind, scr_en, scr_seed, lbud, gbud, -1) < 0) return -1;
  return expect_status[WP_RS_CONVERGED] ? expect_status[WP_RS_GLOBAL] : 0;
}

#ifdef __cplusplus
}
#endif
