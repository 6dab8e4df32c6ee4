/* LDPC codes, layout and encoder */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"

#define CODE_HANDLES 16

static wp_code_t *code_handle[CODE_HANDLES];
static char code_path[CODE_HANDLES][256];

int wp_code_load(wp_code_t *code, const char *path)
{
  FILE *in = fopen(path, "r");
  char line[256];
  int have_header = 0;

  memset(code, 0, sizeof(*code));
  if (!in) {
    fprintf(stderr, "wp_code_load: cannot open %s\n", path);
    return -1;
  }

  /* Read the header, then one edge per line */
  while (fgets(line, sizeof(line), in)) {
    int a, b, c, d;
    if (line[0] == '#' || line[0] == '\n')
      continue;
    if (!have_header) {
      if (sscanf(line, "%d %d %d %d", &a, &b, &c, &d) != 4) {
        fprintf(stderr, "wp_code_load: bad header in %s\n", path);
        fclose(in);
        return -1;
      }
      code->nb = a;
      code->mb = b;
      code->pshift = c;
      code->prow = d;
      have_header = 1;
      continue;
    }
    if (sscanf(line, "%d %d %d", &a, &b, &c) != 3 || code->n_edges >= WP_EDGE_MAX) {
      fprintf(stderr, "wp_code_load: bad edge line %d in %s\n", code->n_edges + 1, path);
      fclose(in);
      return -1;
    }
    code->col[code->n_edges] = a;
    code->shift[code->n_edges] = b;
    code->layer_end[code->n_edges] = c;
    code->n_edges++;
  }
  fclose(in);

  if (!have_header || wp_code_check(code) != 0) {
    fprintf(stderr, "wp_code_load: %s is not a valid code\n", path);
    return -1;
  }
  return 0;
}

int wp_code_check(const wp_code_t *code)
{
  int layer = 0, in_layer = 0, e, l;
  int first = code->nb - code->mb;
  static int shift_at[WP_MB_MAX][WP_NB_MAX];

  if (code->nb < 3 || code->nb > WP_NB_MAX || code->mb < 3 || code->mb > WP_MB_MAX ||
      code->mb >= code->nb || code->n_edges < 1 || code->n_edges > WP_EDGE_MAX ||
      code->pshift < 0 || code->pshift >= WP_Z || code->prow < 1 ||
      code->prow > code->mb - 2)
    return -1;

  /* Collect the base matrix, rejecting a column twice in one layer */
  for (l = 0; l < WP_MB_MAX; l++)
    for (e = 0; e < WP_NB_MAX; e++)
      shift_at[l][e] = -1;
  for (e = 0; e < code->n_edges; e++) {
    if (layer >= code->mb || code->col[e] < 0 || code->col[e] >= code->nb ||
        code->shift[e] < 0 || code->shift[e] >= WP_Z)
      return -1;
    if (shift_at[layer][code->col[e]] >= 0)
      return -1;
    shift_at[layer][code->col[e]] = code->shift[e];
    in_layer++;
    if (in_layer > WP_LAYER_EDGE_MAX)
      return -1;
    if (code->layer_end[e]) {
      layer++;
      in_layer = 0;
    }
  }
  if (layer != code->mb || in_layer != 0)
    return -1;

  /* Check the dual-diagonal parity part */
  for (l = 0; l < code->mb; l++) {
    int want0 = (l == 0 || l == code->mb - 1) ? code->pshift : (l == code->prow ? 0 : -1);
    if (shift_at[l][first] != want0)
      return -1;
    for (e = 1; e < code->mb; e++) {
      int want = (l == e - 1 || l == e) ? 0 : -1;
      if (shift_at[l][first + e] != want)
        return -1;
    }
  }
  return 0;
}

unsigned int wp_code_edge_word(const wp_code_t *code, int i)
{
  return ((unsigned int)(code->layer_end[i] & 1) << 31) |
         ((unsigned int)(code->col[i] & 0x7f) << 16) | (unsigned int)(code->shift[i] & 0x1ff);
}

unsigned int wp_code_param_word(const wp_code_t *code)
{
  return ((unsigned int)(code->prow & 0x7) << 16) | (unsigned int)(code->pshift & 0x1ff);
}

int wp_layout(int nb, int mb, int pper, int *media_col, int *media_kind)
{
  int ksys = nb - mb, sys = 0, par = 0, b = 0;

  if (nb < 1 || nb > WP_NB_MAX || mb < 0 || mb >= nb || pper < 0)
    return -1;

  /* Place a parity block after every pper systematic blocks */
  while (sys < ksys) {
    media_col[b] = sys;
    media_kind[b] = WP_BLOCK_SYS;
    b++;
    sys++;
    if (pper > 0 && sys % pper == 0 && par < mb) {
      media_col[b] = ksys + par;
      media_kind[b] = WP_BLOCK_PARITY;
      b++;
      par++;
    }
  }

  /* Append parity blocks not yet placed */
  while (par < mb) {
    media_col[b] = ksys + par;
    media_kind[b] = WP_BLOCK_PARITY;
    b++;
    par++;
  }
  return b;
}

int wp_layout_sys_index(int nb, int mb, int pper, int media_bit)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int b = media_bit / WP_Z;

  if (wp_layout(nb, mb, pper, media_col, media_kind) < 0 || b >= nb)
    return -1;
  if (media_kind[b] != WP_BLOCK_SYS)
    return -1;
  return media_col[b] * WP_Z + media_bit % WP_Z;
}

/* Pattern bits q(0) .. q(WP_MB_MAX * WP_Z - 1), filled on first use */
static unsigned char pattern_bits[WP_MB_MAX * WP_Z];
static int pattern_ready;

int wp_parity_pattern(int n)
{
  if (!pattern_ready) {
    unsigned int s = 0x7fffu;
    int i;

    /* Step the 15-bit LFSR, taking bit 14 before each shift */
    for (i = 0; i < WP_MB_MAX * WP_Z; i++) {
      unsigned int feedback = ((s >> 14) ^ (s >> 13)) & 1u;
      pattern_bits[i] = (unsigned char)((s >> 14) & 1u);
      s = ((s << 1) | feedback) & 0x7fffu;
    }
    pattern_ready = 1;
  }
  if (n < 0 || n >= WP_MB_MAX * WP_Z)
    return -1;
  return pattern_bits[n];
}

void wp_parity_pattern_media(const wp_code_t *code, unsigned char *p_media)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int ksys = code->nb - code->mb, b, r;

  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  for (b = 0; b < code->nb; b++)
    for (r = 0; r < WP_Z; r++)
      p_media[b * WP_Z + r] =
          media_kind[b] == WP_BLOCK_PARITY
              ? (unsigned char)wp_parity_pattern((media_col[b] - ksys) * WP_Z + r)
              : 0;
}

void wp_parity_pattern_apply(const wp_code_t *code, unsigned char *bits_media)
{
  static unsigned char p[WP_CW_BITS_MAX];
  int k;

  wp_parity_pattern_media(code, p);
  for (k = 0; k < code->nb * WP_Z; k++)
    bits_media[k] ^= p[k];
}

/* Gather column-ordered bits from media order */
static void media_to_columns(const wp_code_t *code, const unsigned char *media,
                             unsigned char *cols)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX], b;

  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  for (b = 0; b < code->nb; b++)
    memcpy(cols + media_col[b] * WP_Z, media + b * WP_Z, WP_Z);
}

void wp_ldpc_encode(const wp_code_t *code, unsigned char *bits_media)
{
  static unsigned char cols[WP_CW_BITS_MAX];
  static unsigned char lambda[WP_MB_MAX][WP_Z];
  unsigned char p0[WP_Z];
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int ksys = code->nb - code->mb, layer = 0, e, r, l, b;

  media_to_columns(code, bits_media, cols);

  /* Sum the systematic edges of each layer */
  memset(lambda, 0, sizeof(lambda));
  for (e = 0; e < code->n_edges; e++) {
    int c = code->col[e], s = code->shift[e];
    if (c < ksys)
      for (r = 0; r < WP_Z; r++)
        lambda[layer][r] ^= cols[c * WP_Z + (r + s) % WP_Z];
    if (code->layer_end[e])
      layer++;
  }

  /* Solve the first parity block from the sum of all layers */
  memset(p0, 0, sizeof(p0));
  for (l = 0; l < code->mb; l++)
    for (r = 0; r < WP_Z; r++)
      p0[r] ^= lambda[l][r];
  memcpy(cols + ksys * WP_Z, p0, WP_Z);

  /* Walk the dual diagonal down the layers */
  for (r = 0; r < WP_Z; r++)
    cols[(ksys + 1) * WP_Z + r] = lambda[0][r] ^ p0[(r + code->pshift) % WP_Z];
  for (l = 1; l + 1 < code->mb; l++)
    for (r = 0; r < WP_Z; r++)
      cols[(ksys + l + 1) * WP_Z + r] = lambda[l][r] ^ cols[(ksys + l) * WP_Z + r] ^
                                        (l == code->prow ? p0[r] : 0);

  /* Scatter the parity blocks back to media order */
  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  for (b = 0; b < code->nb; b++)
    if (media_kind[b] == WP_BLOCK_PARITY)
      memcpy(bits_media + b * WP_Z, cols + media_col[b] * WP_Z, WP_Z);
}

int wp_ldpc_unsat_rows(const wp_code_t *code, const unsigned char *hard_cols,
                       const unsigned char *zero_cols)
{
  unsigned char parity[WP_Z], zero[WP_Z];
  int e, r, unsat = 0;

  memset(parity, 0, sizeof(parity));
  memset(zero, 0, sizeof(zero));
  for (e = 0; e < code->n_edges; e++) {
    int c = code->col[e], s = code->shift[e];
    for (r = 0; r < WP_Z; r++) {
      int k = c * WP_Z + (r + s) % WP_Z;
      parity[r] ^= hard_cols[k] & 1;
      if (zero_cols)
        zero[r] |= zero_cols[k] & 1;
    }
    if (code->layer_end[e]) {
      for (r = 0; r < WP_Z; r++)
        unsat += parity[r] | zero[r];
      memset(parity, 0, sizeof(parity));
      memset(zero, 0, sizeof(zero));
    }
  }
  return unsat;
}

int wp_ldpc_unsat_columns(const wp_code_t *code, const unsigned char *zero_cols)
{
  unsigned char named[WP_NB_MAX];
  int c, e, r, unsat = 0;

  /* Mark the columns that some edge names */
  memset(named, 0, sizeof(named));
  for (e = 0; e < code->n_edges; e++)
    named[code->col[e]] = 1;

  /* Count the other columns that hold a flagged lane */
  for (c = 0; c < code->nb; c++) {
    int flagged = 0;
    if (named[c])
      continue;
    for (r = 0; r < WP_Z; r++)
      flagged |= zero_cols[c * WP_Z + r] & 1;
    unsat += flagged;
  }
  return unsat;
}

int wp_ldpc_syndrome(const wp_code_t *code, const unsigned char *bits_media)
{
  static unsigned char cols[WP_CW_BITS_MAX];

  media_to_columns(code, bits_media, cols);
  return wp_ldpc_unsat_rows(code, cols, NULL);
}

/* Open a code file, reusing the handle of a file opened before, so that
   benches which reload a code in every test do not run out of handles */
int wp_dpi_code_open(const char *path)
{
  int h;

  for (h = 0; h < CODE_HANDLES; h++)
    if (code_handle[h] && strcmp(code_path[h], path) == 0)
      return h;
  for (h = 0; h < CODE_HANDLES; h++)
    if (!code_handle[h])
      break;
  if (h == CODE_HANDLES)
    return -1;
  code_handle[h] = (wp_code_t *)malloc(sizeof(wp_code_t));
  if (!code_handle[h] || wp_code_load(code_handle[h], path) != 0) {
    free(code_handle[h]);
    code_handle[h] = NULL;
    return -1;
  }
  snprintf(code_path[h], sizeof(code_path[h]), "%s", path);
  return h;
}

/* Look up a code handle */
static wp_code_t *code_of(int h)
{
  if (h < 0 || h >= CODE_HANDLES)
    return NULL;
  return code_handle[h];
}

int wp_dpi_code_info(int h, int what)
{
  wp_code_t *code = code_of(h);

  if (!code)
    return -1;
  switch (what) {
  case 0:
    return code->n_edges;
  case 1:
    return code->nb;
  case 2:
    return code->mb;
  case 3:
    return code->pshift;
  case 4:
    return code->prow;
  default:
    return -1;
  }
}

int wp_dpi_code_word(int h, int i)
{
  wp_code_t *code = code_of(h);

  if (!code || i < -1 || i >= code->n_edges)
    return 0;
  if (i < 0)
    return (int)wp_code_param_word(code);
  return (int)wp_code_edge_word(code, i);
}

int wp_dpi_ldpc_decode(int h, int pper, int coded_bits, int lbud, int stop_after,
                       const char *llr_media, char *ext_media, char *hard_media,
                       int *iters, int *unsat)
{
  wp_code_t *code = code_of(h);
  wp_ldpc_result_t res;

  if (!code)
    return -1;
  code->pper = pper;
  wp_ldpc_decode(code, coded_bits, lbud, stop_after, (const signed char *)llr_media,
                 (signed char *)ext_media, (unsigned char *)hard_media, &res);
  *iters = res.iters;
  *unsat = res.unsat;
  return res.converged;
}

int wp_dpi_ldpc_syndrome(int h, int pper, const char *bits_media)
{
  wp_code_t *code = code_of(h);

  if (!code)
    return -1;
  code->pper = pper;
  return wp_ldpc_syndrome(code, (const unsigned char *)bits_media);
}

int wp_dpi_code_copy(int h, wp_code_t *code)
{
  wp_code_t *source = code_of(h);

  if (!source)
    return -1;
  memcpy(code, source, sizeof(*code));
  return 0;
}
