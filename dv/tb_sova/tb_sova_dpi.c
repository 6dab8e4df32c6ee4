/* Detector bench cases and checks */
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"
#include "wp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CASES 4
#define BIND_WORDS 9
#define MTR_BT_LEN 8

/* Binding record positions */
#define B_NB 1
#define B_MB 8
#define B_PPER 12
#define B_BT_EN 30
#define B_BT_BANK 31
#define B_BT_LEN 32
#define B_PRE_EN 54
#define B_START 55
#define B_CODED 59
#define B_TARGET 75
#define B_DDNP 105
#define B_PMEM 249
#define B_SDET 263
#define B_SDEC 267

/* Case kinds */
#define KIND_NOISELESS 0
#define KIND_NOISY 1
#define KIND_MTR 2

typedef struct {
  int n;
  int first;
  int table_bank;
  unsigned int bind[BIND_WORDS];
  unsigned int table[WP_BT_POS];
  char samples[WP_CW_BITS_MAX];
  char erase[WP_CW_BITS_MAX];
  char ext[WP_CW_BITS_MAX];
  char expect_llr[WP_CW_BITS_MAX];
  char expect_nrz[WP_CW_BITS_MAX];
  unsigned char sent_nrz[WP_CW_BITS_MAX];
  char got_llr[WP_CW_BITS_MAX];
  unsigned char got_mark[WP_CW_BITS_MAX];
  int conflicts;
} tb_case_t;

static tb_case_t cases[CASES];
static unsigned long long rng_state = 0x2545f4914f6cdd1dULL;
static wp_branch_table_t mtr_table;
static wp_codebook_t mtr_book;
static int mtr_loaded;
static char repo_root[512] = ".";

static unsigned int next_random(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (unsigned int)(rng_state >> 11);
}

static int random_below(int limit)
{
  return (int)(next_random() % (unsigned int)limit);
}

static double gaussian(void)
{
  double u = (next_random() + 1.0) / 4294967297.0;
  double v = (next_random() + 1.0) / 4294967297.0;
  return sqrt(-2.0 * log(u)) * cos(6.283185307179586 * v);
}

static void put_field(unsigned int *bits, int lsb, int width, int value)
{
  int i;

  for (i = 0; i < width; i++) {
    int pos = lsb + i;
    unsigned int mask = 1u << (pos % 32);
    if ((value >> i) & 1)
      bits[pos / 32] |= mask;
    else
      bits[pos / 32] &= ~mask;
  }
}

void tb_seed(int seed)
{
  rng_state = 0x2545f4914f6cdd1dULL ^ ((unsigned long long)(unsigned int)seed << 17);
  if (rng_state == 0)
    rng_state = 1;
}

void tb_root(const char *root)
{
  snprintf(repo_root, sizeof(repo_root), "%s", root);
}

/* Load the enumerated MTR codebook and its branch table once */
static int load_mtr(void)
{
  char path[600];

  if (mtr_loaded)
    return 0;
  snprintf(path, sizeof(path), "%s/tests/cases/mtr_branch.bt", repo_root);
  if (wp_branch_load(&mtr_table, path) != 0)
    return -1;
  snprintf(path, sizeof(path), "%s/tests/cases/mtr_a.cb", repo_root);
  if (wp_codebook_load(&mtr_book, path) != 0)
    return -1;
  mtr_loaded = 1;
  return 0;
}

/* Codeword bits in media order: coded bits of the systematic region, random parity */
static int build_codeword(int kind, int nb, int mb, int pper, unsigned char *c)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  static unsigned char coded[WP_CW_BITS_MAX];
  static unsigned char user[WP_CW_BITS_MAX];
  int n = nb * WP_Z, sys_bits = (nb - mb) * WP_Z, coded_bits, b, r, i;

  wp_layout(nb, mb, pper, media_col, media_kind);
  if (kind == KIND_MTR) {
    int words = sys_bits / mtr_book.n - 1;
    int d = words * mtr_book.m;
    for (i = 0; i < d; i++)
      user[i] = (unsigned char)(next_random() & 1);
    coded_bits = wp_block_encode(&mtr_book, user, d, coded);
  } else {
    coded_bits = sys_bits - random_below(200);
    for (i = 0; i < coded_bits; i++)
      coded[i] = (unsigned char)(next_random() & 1);
  }
  for (b = 0; b < nb; b++)
    for (r = 0; r < WP_Z; r++) {
      int s = media_col[b] * WP_Z + r;
      if (media_kind[b] != WP_BLOCK_SYS)
        c[b * WP_Z + r] = (unsigned char)(next_random() & 1);
      else
        c[b * WP_Z + r] = s < coded_bits ? coded[s] : 0;
    }
  (void)n;
  return coded_bits;
}

/*
 * Build case slot with its binding, samples and expected output. Returns the codeword length,
 * or -1 if the case cannot be built.
 */
int tb_case(int slot, int kind, int nb, int mb, int pper, int pmem, int pre_en, int first,
            int erase_bursts, double sigma, int predictor)
{
  tb_case_t *tc = &cases[slot];
  static unsigned char c[WP_CW_BITS_MAX];
  int cfg[WP_DC_COUNT];
  int taps[5] = {6, 12, 18, 12, 6};
  int n = nb * WP_Z, coded_bits, start, k, i;
  int weight = sigma > 0.0 ? (int)(128.0 / sigma + 0.5) : 32;

  if (slot < 0 || slot >= CASES)
    return -1;
  if (kind == KIND_MTR && load_mtr() != 0)
    return -1;
  memset(tc->bind, 0, sizeof(tc->bind));
  tc->n = n;
  tc->first = first;
  tc->table_bank = random_below(2);
  coded_bits = build_codeword(kind, nb, mb, pper, c);

  /* Start state and precoded media bits */
  start = random_below(16);
  if (pre_en)
    wp_precode(c, n, start & 1, tc->sent_nrz);
  else
    memcpy(tc->sent_nrz, c, (size_t)n);

  /* Equalized samples with noise, erasure bursts and a priori */
  for (k = 0; k < n; k++) {
    double y = 0.0;
    int q;
    for (i = 0; i < 5; i++) {
      int bit = k - i >= 0 ? tc->sent_nrz[k - i] : (start >> (i - k - 1)) & 1;
      y += taps[i] * (2 * bit - 1);
    }
    y += sigma * gaussian();
    q = (int)floor(y + 0.5);
    tc->samples[k] = (char)(q > 127 ? 127 : (q < -128 ? -128 : q));
    tc->erase[k] = 0;
    tc->ext[k] = first ? (char)(random_below(63) - 31) :
                         (char)((c[k] ? -1 : 1) * random_below(20) + random_below(25) - 12);
  }
  for (i = 0; i < erase_bursts; i++) {
    int at = random_below(n - 40), len = 4 + random_below(30);
    for (k = at; k < at + len; k++)
      tc->erase[k] = 1;
  }

  /* Binding record */
  if (weight > 63)
    weight = 63;
  put_field(tc->bind, B_NB, 7, nb);
  put_field(tc->bind, B_MB, 4, mb);
  put_field(tc->bind, B_PPER, 7, pper);
  put_field(tc->bind, B_BT_EN, 1, kind == KIND_MTR);
  put_field(tc->bind, B_BT_BANK, 1, tc->table_bank);
  put_field(tc->bind, B_BT_LEN, 5, MTR_BT_LEN);
  put_field(tc->bind, B_PRE_EN, 1, pre_en);
  put_field(tc->bind, B_START, 4, start);
  put_field(tc->bind, B_CODED, 16, coded_bits);
  for (i = 0; i < 5; i++)
    put_field(tc->bind, B_TARGET + 6 * i, 6, taps[i] & 63);
  for (i = 0; i < 8; i++) {
    int p = predictor ? random_below(2 * predictor + 1) - predictor : 0;
    put_field(tc->bind, B_DDNP + 18 * i, 6, p & 63);
    put_field(tc->bind, B_DDNP + 18 * i + 6, 6, weight - random_below(3));
    put_field(tc->bind, B_DDNP + 18 * i + 12, 6, (random_below(9) - 4) & 63);
  }
  put_field(tc->bind, B_PMEM, 7, pmem);
  put_field(tc->bind, B_SDET, 4, 4 + random_below(12));
  put_field(tc->bind, B_SDEC, 4, random_below(16));
  for (i = 0; i < WP_BT_POS; i++)
    tc->table[i] = kind == KIND_MTR && i < MTR_BT_LEN ? mtr_table.enable[i] : 0xffffffffu;

  /* Expected output from the model */
  wp_det_cfg_from_bind(tc->bind, first, tc->table, cfg);
  tc->conflicts = wp_det_pass(cfg, tc->samples, tc->erase, tc->ext, tc->expect_llr,
                              tc->expect_nrz);
  memset(tc->got_mark, 0, (size_t)n);
  return tc->conflicts < 0 ? -1 : n;
}

int tb_bind_word(int slot, int i)
{
  return (int)cases[slot].bind[i];
}

int tb_table_word(int slot, int pos)
{
  return (int)cases[slot].table[pos];
}

int tb_table_bank(int slot)
{
  return cases[slot].table_bank;
}

/* Sample word entry {erase, sample} and extrinsic of bit k */
int tb_sample(int slot, int k)
{
  return ((cases[slot].erase[k] & 1) << 8) | (cases[slot].samples[k] & 0xff);
}

int tb_ext(int slot, int k)
{
  return cases[slot].ext[k] & 63;
}

int tb_model_conflicts(int slot)
{
  return cases[slot].conflicts;
}

/* Store one LLR written by the design */
void tb_result(int slot, int k, int llr)
{
  tb_case_t *tc = &cases[slot];

  if (k < 0 || k >= tc->n)
    return;
  tc->got_llr[k] = (char)(llr >= 32 ? llr - 64 : llr);
  tc->got_mark[k]++;
}

/* Compare the design against the model; returns the number of bad bits */
int tb_check(int slot)
{
  tb_case_t *tc = &cases[slot];
  int bad = 0, shown = 0, k;

  for (k = 0; k < tc->n; k++) {
    int wrong = tc->got_mark[k] != 1 || tc->got_llr[k] != tc->expect_llr[k];
    if (wrong) {
      bad++;
      if (shown++ < 8)
        printf("  bit %d: design %d (written %d times), model %d\n", k, tc->got_llr[k],
               tc->got_mark[k], tc->expect_llr[k]);
    }
  }
  return bad;
}

/* Hard-decision errors of the model's NRZ decisions against the sent bits */
int tb_model_errors(int slot)
{
  tb_case_t *tc = &cases[slot];
  int errors = 0, k;

  for (k = 0; k < tc->n; k++)
    errors += (tc->expect_nrz[k] & 1) != tc->sent_nrz[k];
  return errors;
}

/* First forbidden step in the model's decisions, or -1 */
int tb_model_violation(int slot)
{
  tb_case_t *tc = &cases[slot];
  static int pos[WP_CW_BITS_MAX];
  static unsigned char x[WP_CW_BITS_MAX];
  wp_code_t code;
  int k, coded = 0, i;

  memset(&code, 0, sizeof(code));
  code.nb = tc->n / WP_Z;
  for (i = 0; i < 4; i++)
    code.mb |= (int)((tc->bind[(B_MB + i) / 32] >> ((B_MB + i) % 32)) & 1) << i;
  for (i = 0; i < 7; i++)
    code.pper |= (int)((tc->bind[(B_PPER + i) / 32] >> ((B_PPER + i) % 32)) & 1) << i;
  for (i = 0; i < 16; i++)
    coded |= (int)((tc->bind[(B_CODED + i) / 32] >> ((B_CODED + i) % 32)) & 1) << i;
  wp_branch_positions(&code, coded, MTR_BT_LEN, pos);
  for (k = 0; k < tc->n; k++)
    x[k] = (unsigned char)(tc->expect_nrz[k] & 1);
  return wp_branch_violation(&mtr_table, x, pos, tc->n);
}

/*
 * Seam case: search noise seeds for an MTR sector in which windows decided independently (each
 * ending in its own best state) join into a forbidden sequence at a window boundary. Returns the
 * seed found or -1, and the boundary bit through seam_bit.
 */
int tb_seam_search(int slot, int nb, int pmem, double sigma, int tries, int *seam_bit)
{
  tb_case_t *tc = &cases[slot];
  static char joined_llr[WP_CW_BITS_MAX];
  static char joined_nrz[WP_CW_BITS_MAX];
  static int pos[WP_CW_BITS_MAX];
  static unsigned char x[WP_CW_BITS_MAX];
  int cfg[WP_DC_COUNT];
  int t, w, k, i;

  *seam_bit = -1;
  for (t = 0; t < tries; t++) {
    wp_code_t code;
    int coded = 0, windows, bad;
    tb_seed(1000 + t);
    if (tb_case(slot, KIND_MTR, nb, 1, 0, pmem, 1, 1, 0, sigma, 0) < 0)
      return -1;
    wp_det_cfg_from_bind(tc->bind, 1, tc->table, cfg);
    windows = (tc->n + 511) / 512;
    for (w = 0; w < windows; w++) {
      int seam;
      wp_det_window(cfg, tc->samples, tc->erase, tc->ext, w, -1, joined_llr, joined_nrz, &seam);
    }
    memset(&code, 0, sizeof(code));
    code.nb = nb;
    code.mb = 1;
    for (i = 0; i < 16; i++)
      coded |= (int)((tc->bind[(B_CODED + i) / 32] >> ((B_CODED + i) % 32)) & 1) << i;
    wp_branch_positions(&code, coded, MTR_BT_LEN, pos);
    for (k = 0; k < tc->n; k++)
      x[k] = (unsigned char)(joined_nrz[k] & 1);
    bad = wp_branch_violation(&mtr_table, x, pos, tc->n);
    if (bad >= 0 && (bad % 512) < 4 && bad >= 512) {
      *seam_bit = bad;
      return 1000 + t;
    }
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
