/* LDPC unit bench glue to the reference model */
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"
#include "wp_model.h"

/* Verilator compiles bench C sources as C++, so keep C linkage for the DPI names */
#ifdef __cplusplus
extern "C" {
#endif

#define BENCH_CODES 16
#define LANE_BITS 6

static wp_code_t codes[BENCH_CODES];
static int code_count;
/* Handle plus one of the code whose list a widened code binds, zero for a code of its own */
static int list_source[BENCH_CODES];

static unsigned char codeword[WP_CW_BITS_MAX];
static unsigned char written[WP_CW_BITS_MAX];
static signed char llr[WP_CW_BITS_MAX];
static signed char ext_model[WP_CW_BITS_MAX];
static unsigned char hard_model[WP_CW_BITS_MAX];
static signed char ext_design[WP_CW_BITS_MAX];
static unsigned char hard_design[WP_CW_BITS_MAX];
static unsigned long long rng_state = 1;

/* Draw a 64-bit pseudo-random number */
static unsigned long long rng_next(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

/* Draw a uniform number in (0, 1) */
static double rng_uniform(void)
{
  return ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0;
}

/* Draw a standard normal number */
static double rng_normal(void)
{
  return sqrt(-2.0 * log(rng_uniform())) * cos(6.283185307179586 * rng_uniform());
}

void tb_seed(int seed)
{
  rng_state = 0x9E3779B97F4A7C15ULL ^ (unsigned long long)(unsigned)seed;
  if (!rng_state)
    rng_state = 1;
  rng_next();
}

int tb_code_load(const char *path)
{
  if (code_count >= BENCH_CODES)
    return -1;
  if (wp_code_load(&codes[code_count], path) != 0)
    return -1;
  return code_count++;
}

/* Build a code at the edge limits: 8 layers of 64 edges on 96 columns, shuffled */
int tb_code_dense(int seed)
{
  wp_code_t *code;
  int nb = WP_NB_MAX, mb = WP_MB_MAX, ksys = nb - mb, prow = 3, pshift = 211, l, i;

  if (code_count >= BENCH_CODES)
    return -1;
  code = &codes[code_count];
  memset(code, 0, sizeof(*code));
  code->nb = nb;
  code->mb = mb;
  code->pshift = pshift;
  code->prow = prow;
  tb_seed(seed);

  for (l = 0; l < mb; l++) {
    int cols[WP_LAYER_EDGE_MAX], shifts[WP_LAYER_EDGE_MAX], used[WP_NB_MAX], n = 0, k;

    /* Parity part of the layer */
    memset(used, 0, sizeof(used));
    if (l == 0 || l == mb - 1 || l == prow) {
      cols[n] = ksys;
      shifts[n++] = (l == prow) ? 0 : pshift;
    }
    if (l > 0) {
      cols[n] = ksys + l;
      shifts[n++] = 0;
    }
    if (l + 1 < mb) {
      cols[n] = ksys + l + 1;
      shifts[n++] = 0;
    }

    /* Fill the layer with distinct systematic columns */
    while (n < WP_LAYER_EDGE_MAX) {
      int c = (int)(rng_next() % (unsigned long long)ksys);
      if (used[c])
        continue;
      used[c] = 1;
      cols[n] = c;
      shifts[n++] = (int)(rng_next() % WP_Z);
    }

    /* Shuffle the order of the layer */
    for (i = n - 1; i > 0; i--) {
      int j = (int)(rng_next() % (unsigned long long)(i + 1)), t;
      t = cols[i];
      cols[i] = cols[j];
      cols[j] = t;
      t = shifts[i];
      shifts[i] = shifts[j];
      shifts[j] = t;
    }
    for (k = 0; k < n; k++) {
      code->col[code->n_edges] = cols[k];
      code->shift[code->n_edges] = shifts[k];
      code->layer_end[code->n_edges] = (k == n - 1);
      code->n_edges++;
    }
  }
  if (wp_code_check(code) != 0) {
    fprintf(stderr, "tb_code_dense: the built code fails the code check\n");
    return -1;
  }
  return code_count++;
}

/* Copy a code without any edge of one column. The column then lies in no check row. Returns
   -1 when a layer would keep fewer than two edges or the copy fails the code check. */
int tb_code_drop_column(int h, int column)
{
  const wp_code_t *source = &codes[h];
  wp_code_t *code;
  int e, in_layer = 0;

  if (code_count >= BENCH_CODES)
    return -1;
  code = &codes[code_count];
  memset(code, 0, sizeof(*code));
  code->nb = source->nb;
  code->mb = source->mb;
  code->pshift = source->pshift;
  code->prow = source->prow;

  /* Keep the other edges, moving a dropped layer end to the edge before it */
  for (e = 0; e < source->n_edges; e++) {
    if (source->col[e] != column) {
      code->col[code->n_edges] = source->col[e];
      code->shift[code->n_edges] = source->shift[e];
      code->layer_end[code->n_edges] = 0;
      code->n_edges++;
      in_layer++;
    }
    if (source->layer_end[e]) {
      if (in_layer < 2)
        return -1;
      code->layer_end[code->n_edges - 1] = 1;
      in_layer = 0;
    }
  }
  if (code->n_edges == source->n_edges || wp_code_check(code) != 0) {
    fprintf(stderr, "tb_code_drop_column: no valid code without column %d\n", column);
    return -1;
  }
  return code_count++;
}

/* Bind the list of a code to a larger NB with the same MB. The layout and the parity pattern
   follow the new NB, the edges stay the list's, so the columns from the list's own NB up lie in
   no check row. The result is no code in the dual-diagonal form and skips the code check. */
int tb_code_widen(int h, int nb)
{
  wp_code_t *code;

  if (code_count >= BENCH_CODES || nb <= codes[h].nb || nb > WP_NB_MAX)
    return -1;
  code = &codes[code_count];
  memcpy(code, &codes[h], sizeof(*code));
  code->nb = nb;
  list_source[code_count] = h + 1;
  return code_count++;
}

/* First media bit of a column block in a layout, or -1 */
int tb_column_bit(int h, int pper, int column)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX], b;

  if (wp_layout(codes[h].nb, codes[h].mb, pper, media_col, media_kind) < 0)
    return -1;
  for (b = 0; b < codes[h].nb; b++)
    if (media_col[b] == column)
      return b * WP_Z;
  return -1;
}

int tb_code_info(int h, int what)
{
  const wp_code_t *code = &codes[h];

  switch (what) {
  case 0:
    return code->n_edges;
  case 1:
    return code->nb;
  case 2:
    return code->mb;
  default:
    return -1;
  }
}

int tb_code_word(int h, int i)
{
  if (i < 0)
    return (int)wp_code_param_word(&codes[h]);
  return (int)wp_code_edge_word(&codes[h], i);
}

/* Draw a codeword of a widened code in media order. Encode the list's own code with its parity
   blocks last, so that its media order is its column order, give the extra columns random
   bits, then place every column where the wide layout puts it. Returns -1 when a bit of the
   list's parity falls on pad of the wide layout and is not zero. */
static int widened_codeword(int h, int pper, int coded)
{
  static unsigned char cols[WP_CW_BITS_MAX];
  wp_code_t *wide = &codes[h];
  wp_code_t *list = &codes[list_source[h] - 1];
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int list_ksys = list->nb - list->mb, wide_ksys = wide->nb - wide->mb, saved = list->pper;
  int c, r, b;

  /* Encode the list's code on random systematic bits */
  memset(cols, 0, sizeof(cols));
  for (c = 0; c < list_ksys; c++)
    for (r = 0; r < WP_Z; r++)
      if (c * WP_Z + r < coded)
        cols[c * WP_Z + r] = (unsigned char)(rng_next() & 1);
  list->pper = 0;
  wp_ldpc_encode(list, cols);
  list->pper = saved;

  /* Fill the extra columns and check the pad */
  for (c = 0; c < wide->nb; c++) {
    for (r = 0; r < WP_Z; r++) {
      int pad = c < wide_ksys && c * WP_Z + r >= coded;
      if (c >= list->nb)
        cols[c * WP_Z + r] = pad ? 0 : (unsigned char)(rng_next() & 1);
      else if (pad && cols[c * WP_Z + r])
        return -1;
    }
  }

  /* Place the columns in the wide layout */
  wp_layout(wide->nb, wide->mb, pper, media_col, media_kind);
  for (b = 0; b < wide->nb; b++)
    memcpy(codeword + b * WP_Z, cols + media_col[b] * WP_Z, WP_Z);
  return 0;
}

/* Build a sector: kind 0 zero codeword, 1 random codeword, 2 random LLRs; sigma adds noise.
   The LLRs are detector-like LLRs of the written bits, parity inverted under the pattern. */
int tb_case(int h, int pper, int coded, int kind, double sigma, double scale)
{
  wp_code_t *code = &codes[h];
  int n = code->nb * WP_Z, i;

  code->pper = pper;
  memset(codeword, 0, sizeof(codeword));
  if (kind == 1 && list_source[h]) {
    if (widened_codeword(h, pper, coded) != 0) {
      fprintf(stderr, "tb_case: the list's codeword does not fit the pad of the wide layout\n");
      return -1;
    }
    if (wp_ldpc_syndrome(code, codeword) != 0) {
      fprintf(stderr, "tb_case: widened codeword has a nonzero syndrome\n");
      return -1;
    }
  } else if (kind == 1) {
    for (i = 0; i < n; i++) {
      int sys = wp_layout_sys_index(code->nb, code->mb, pper, i);
      if (sys >= 0 && sys < coded)
        codeword[i] = (unsigned char)(rng_next() & 1);
    }
    wp_ldpc_encode(code, codeword);
    if (wp_ldpc_syndrome(code, codeword) != 0) {
      fprintf(stderr, "tb_case: encoded codeword has a nonzero syndrome\n");
      return -1;
    }
  }
  memcpy(written, codeword, sizeof(written));
  wp_parity_pattern_apply(code, written);

  for (i = 0; i < n; i++) {
    double value;
    long rounded;
    if (kind == 2) {
      llr[i] = (signed char)((int)(rng_next() % 63) - 31);
      continue;
    }
    value = (written[i] ? -1.0 : 1.0) + sigma * rng_normal();
    rounded = lround(value * scale);
    if (rounded > WP_LLR_MAX)
      rounded = WP_LLR_MAX;
    if (rounded < -WP_LLR_MAX)
      rounded = -WP_LLR_MAX;
    llr[i] = (signed char)rounded;
  }
  return 0;
}

/* Erase a run of media bits as a thermal asperity does; returns the bits erased */
int tb_erase(int h, int first, int count)
{
  int n = codes[h].nb * WP_Z, i, erased = 0;

  for (i = first; i < first + count && i < n; i++) {
    if (i >= 0) {
      llr[i] = 0;
      erased++;
    }
  }
  return erased;
}

/* Raw bit errors of the input hard decisions against the written bits */
int tb_case_errors(int h)
{
  int n = codes[h].nb * WP_Z, i, errors = 0;

  for (i = 0; i < n; i++)
    errors += (llr[i] < 0) != written[i];
  return errors;
}

void tb_llr_block(int b, svBitVecVal *data)
{
  int r;

  memset(data, 0, WP_Z * LANE_BITS / 8);
  for (r = 0; r < WP_Z; r++) {
    unsigned value = (unsigned)llr[b * WP_Z + r] & 0x3f;
    int bit = r * LANE_BITS;
    data[bit / 32] |= value << (bit % 32);
    if (bit % 32 > 32 - LANE_BITS)
      data[bit / 32 + 1] |= value >> (32 - bit % 32);
  }
}

void tb_store_ext(int b, const svBitVecVal *data)
{
  int r;

  for (r = 0; r < WP_Z; r++) {
    int bit = r * LANE_BITS;
    unsigned value = data[bit / 32] >> (bit % 32);
    if (bit % 32 > 32 - LANE_BITS)
      value |= data[bit / 32 + 1] << (32 - bit % 32);
    value &= 0x3f;
    ext_design[b * WP_Z + r] = (signed char)(value >= 32 ? (int)value - 64 : (int)value);
  }
}

void tb_store_hard(int b, const svBitVecVal *data)
{
  int r;

  for (r = 0; r < WP_Z; r++)
    hard_design[b * WP_Z + r] = (unsigned char)((data[r / 32] >> (r % 32)) & 1);
}

void tb_clear_design(void)
{
  memset(ext_design, 0x55, sizeof(ext_design));
  memset(hard_design, 0x55, sizeof(hard_design));
}

/* Run the model; returns converged and fills iterations and unsatisfied checks */
int tb_model(int h, int pper, int coded, int lbud, int stop_after, int *iters, int *unsat)
{
  wp_code_t *code = &codes[h];
  wp_ldpc_result_t res;

  code->pper = pper;
  wp_ldpc_decode(code, coded, lbud, stop_after, llr, ext_model, hard_model, &res);
  *iters = res.iters;
  *unsat = res.unsat;
  return res.converged;
}

/* Compare the stored design output with the model; returns the mismatch count */
int tb_compare(int h)
{
  int n = codes[h].nb * WP_Z, i, bad = 0;

  for (i = 0; i < n; i++) {
    if (ext_design[i] != ext_model[i] || hard_design[i] != hard_model[i]) {
      if (bad < 4)
        printf("tb_ldpc:   mismatch at media bit %d: ext %d expected %d, hard %d expected %d\n", i,
               ext_design[i], ext_model[i], hard_design[i], hard_model[i]);
      bad++;
    }
  }
  return bad;
}

/* Hard-decision errors of the model output against the codeword */
int tb_model_errors(int h)
{
  int n = codes[h].nb * WP_Z, i, errors = 0;

  for (i = 0; i < n; i++)
    errors += hard_model[i] != codeword[i];
  return errors;
}

#ifdef __cplusplus
}
#endif
