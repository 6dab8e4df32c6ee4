/* Write chain model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"

#define WORD_BITS 64
#define PARITY_BITS_MAX (WP_MB_MAX * WP_Z)
#define PARITY_WORDS_MAX (PARITY_BITS_MAX / WORD_BITS)

typedef unsigned long long word_t;

/* Scrambler sequence from its recurrence s(i + 16) = s(i) ^ s(i + 2) ^ s(i + 3) ^ s(i + 5) */
void wp_write_scrambler_sequence(int seed, int n, unsigned char *s)
{
  unsigned int fill = (unsigned int)seed & 0xffffu;
  int i;

  if (fill == 0)
    fill = 0xffffu;
  for (i = 0; i < n && i < 16; i++)
    s[i] = (unsigned char)((fill >> (15 - i)) & 1u);
  for (i = 16; i < n; i++)
    s[i] = s[i - 16] ^ s[i - 14] ^ s[i - 13] ^ s[i - 11];
}

/* Kind of each media block for a parity period, 1 for parity */
static int media_kinds(int nb, int mb, int pper, unsigned char *parity)
{
  int systematic_left = nb - mb, parity_left = mb, run = 0, b;

  for (b = 0; b < nb; b++) {
    int take_parity = parity_left > 0 &&
                      (systematic_left == 0 || (pper > 0 && run == pper));
    parity[b] = (unsigned char)take_parity;
    if (take_parity) {
      parity_left--;
      run = 0;
    } else {
      systematic_left--;
      run++;
    }
  }
  return systematic_left == 0 && parity_left == 0 ? 0 : -1;
}

/* LDPC column of each media block, the rank among blocks of its kind */
static void media_columns(int nb, int mb, const unsigned char *parity, int *column)
{
  int systematic = 0, check = nb - mb, b;

  for (b = 0; b < nb; b++)
    column[b] = parity[b] ? check++ : systematic++;
}

int wp_write_region(const wp_codebook_t *book, int scr_en, int scr_seed,
                    const unsigned char *u, int d, int region_bits, unsigned char *region)
{
  static unsigned char s[WP_CW_BITS_MAX];
  static unsigned char v[WP_CW_BITS_MAX];
  int coded, k, j;

  if (d <= 0 || d > WP_CW_BITS_MAX || region_bits > WP_CW_BITS_MAX)
    return -1;

  /* Scramble the user bits */
  if (scr_en)
    wp_write_scrambler_sequence(scr_seed, d, s);
  for (k = 0; k < d; k++)
    v[k] = (unsigned char)((u[k] ^ (scr_en ? s[k] : 0)) & 1);

  /* Block-encode, or copy with the code bypassed */
  memset(region, 0, (size_t)region_bits);
  if (!book) {
    if (d > region_bits)
      return -1;
    memcpy(region, v, (size_t)d);
    return d;
  }
  coded = ((d + book->m - 1) / book->m) * book->n;
  if (coded > region_bits)
    return -1;
  for (k = 0; k * book->m < d; k++) {
    int data = 0, codeword;
    for (j = 0; j < book->m; j++) {
      int i = k * book->m + j;
      data = 2 * data + (i < d ? v[i] : 0);
    }
    codeword = book->forward[data];
    for (j = 0; j < book->n; j++)
      region[k * book->n + j] = (unsigned char)((codeword >> (book->n - 1 - j)) & 1);
  }
  return coded;
}

/* Inverse of the expanded parity part, kept for the last code seen */
static struct {
  int valid;
  wp_code_t code;
  int rows, words;
  word_t inverse[PARITY_BITS_MAX][PARITY_WORDS_MAX];
} solver;

static int same_code(const wp_code_t *a, const wp_code_t *b)
{
  return a->nb == b->nb && a->mb == b->mb && a->n_edges == b->n_edges &&
         memcmp(a->col, b->col, sizeof(int) * (size_t)a->n_edges) == 0 &&
         memcmp(a->shift, b->shift, sizeof(int) * (size_t)a->n_edges) == 0 &&
         memcmp(a->layer_end, b->layer_end, sizeof(int) * (size_t)a->n_edges) == 0;
}

static int get_bit(const word_t *row, int i)
{
  return (int)((row[i / WORD_BITS] >> (i % WORD_BITS)) & 1u);
}

static void flip_bit(word_t *row, int i)
{
  row[i / WORD_BITS] ^= (word_t)1 << (i % WORD_BITS);
}

/* Invert the parity part by Gauss-Jordan elimination over GF(2) */
static int build_solver(const wp_code_t *code)
{
  static word_t work[PARITY_BITS_MAX][2 * PARITY_WORDS_MAX];
  int ksys = code->nb - code->mb, n = code->mb * WP_Z, words = n / WORD_BITS;
  int layer = 0, e, r, c, i;

  if (code->mb < 1 || code->mb > WP_MB_MAX || code->nb > WP_NB_MAX)
    return -1;

  /* Expand the parity circulants next to an identity */
  memset(work, 0, sizeof(work));
  for (e = 0; e < code->n_edges; e++) {
    int column = code->col[e];
    if (column >= ksys)
      for (r = 0; r < WP_Z; r++)
        flip_bit(work[layer * WP_Z + r], (column - ksys) * WP_Z + (r + code->shift[e]) % WP_Z);
    if (code->layer_end[e])
      layer++;
  }
  if (layer != code->mb)
    return -1;
  for (r = 0; r < n; r++)
    flip_bit(work[r] + words, r);

  /* Eliminate column by column */
  for (c = 0; c < n; c++) {
    int pivot = -1;
    for (r = c; r < n && pivot < 0; r++)
      if (get_bit(work[r], c))
        pivot = r;
    if (pivot < 0)
      return -1;
    if (pivot != c)
      for (i = 0; i < 2 * words; i++) {
        word_t t = work[c][i];
        work[c][i] = work[pivot][i];
        work[pivot][i] = t;
      }
    for (r = 0; r < n; r++)
      if (r != c && get_bit(work[r], c))
        for (i = 0; i < 2 * words; i++)
          work[r][i] ^= work[c][i];
  }

  for (r = 0; r < n; r++)
    memcpy(solver.inverse[r], work[r] + words, sizeof(word_t) * (size_t)words);
  solver.rows = n;
  solver.words = words;
  memcpy(&solver.code, code, sizeof(*code));
  solver.valid = 1;
  return 0;
}

int wp_write_parity(const wp_code_t *code, const unsigned char *columns, unsigned char *parity)
{
  word_t syndrome[PARITY_WORDS_MAX];
  int ksys = code->nb - code->mb, layer = 0, e, r, i;

  if (!solver.valid || !same_code(&solver.code, code)) {
    solver.valid = 0;
    if (build_solver(code) != 0)
      return -1;
  }

  /* Sum the systematic part of every check row */
  memset(syndrome, 0, sizeof(syndrome));
  for (e = 0; e < code->n_edges; e++) {
    int column = code->col[e];
    if (column < ksys)
      for (r = 0; r < WP_Z; r++)
        if (columns[column * WP_Z + (r + code->shift[e]) % WP_Z] & 1)
          flip_bit(syndrome, layer * WP_Z + r);
    if (code->layer_end[e])
      layer++;
  }

  /* Parity that cancels it */
  for (r = 0; r < solver.rows; r++) {
    word_t sum = 0;
    for (i = 0; i < solver.words; i++)
      sum ^= solver.inverse[r][i] & syndrome[i];
    sum ^= sum >> 32;
    sum ^= sum >> 16;
    sum ^= sum >> 8;
    sum ^= sum >> 4;
    sum ^= sum >> 2;
    sum ^= sum >> 1;
    parity[r] = (unsigned char)(sum & 1u);
  }
  return 0;
}

int wp_write_codeword_gf2(const wp_code_t *code, const wp_codebook_t *book, int scr_en,
                          int scr_seed, const unsigned char *u, int d, unsigned char *m_media)
{
  static unsigned char region[WP_CW_BITS_MAX];
  static unsigned char columns[WP_CW_BITS_MAX];
  static unsigned char parity_bits[PARITY_BITS_MAX];
  unsigned char parity[WP_NB_MAX];
  int column[WP_NB_MAX];
  int ksys = code->nb - code->mb, coded, b;

  if (media_kinds(code->nb, code->mb, code->pper, parity) != 0)
    return -1;
  media_columns(code->nb, code->mb, parity, column);

  /* Systematic region in column order, then parity */
  coded = wp_write_region(book, scr_en, scr_seed, u, d, ksys * WP_Z, region);
  if (coded < 0)
    return -1;
  memcpy(columns, region, (size_t)ksys * WP_Z);
  if (wp_write_parity(code, columns, parity_bits) != 0)
    return -1;
  memcpy(columns + ksys * WP_Z, parity_bits, (size_t)code->mb * WP_Z);

  /* Media order, parity inverted under the pattern */
  for (b = 0; b < code->nb; b++)
    memcpy(m_media + b * WP_Z, columns + column[b] * WP_Z, WP_Z);
  wp_parity_pattern_apply(code, m_media);
  return coded;
}

int wp_write_syndrome_rows(const wp_code_t *code, const unsigned char *c_media)
{
  static unsigned char columns[WP_CW_BITS_MAX];
  unsigned char parity[WP_NB_MAX];
  int column[WP_NB_MAX];
  int unsat = 0, e, r, b;

  if (media_kinds(code->nb, code->mb, code->pper, parity) != 0)
    return -1;
  media_columns(code->nb, code->mb, parity, column);
  for (b = 0; b < code->nb; b++)
    memcpy(columns + column[b] * WP_Z, c_media + b * WP_Z, WP_Z);

  /* Rows of each layer, edges summed in their own order */
  for (e = 0; e < code->n_edges;) {
    int last = e;
    while (last < code->n_edges && !code->layer_end[last])
      last++;
    for (r = 0; r < WP_Z; r++) {
      int sum = 0, k;
      for (k = e; k <= last && k < code->n_edges; k++)
        sum ^= columns[code->col[k] * WP_Z + (r + code->shift[k]) % WP_Z] & 1;
      unsat += sum;
    }
    e = last + 1;
  }
  return unsat;
}

int wp_write_sector_bits(const wp_code_t *code, const wp_codebook_t *book, const int *settings,
                         const unsigned char *u, unsigned char *w, unsigned char *m_media)
{
  static const unsigned char pattern[4] = {1, 1, 0, 0};
  wp_code_t bound;
  int d = settings[WP_WS_SIZE4K] ? WP_D_4K : WP_D_512;
  int pre_len = settings[WP_WS_PRE_LEN], bak_off = settings[WP_WS_BAK_OFF];
  int gap = (bak_off > 16 ? bak_off : 16) - 16;
  int tail = (4 - (pre_len + gap) % 4) % 4;
  int n, k = 0, i, x;

  /* Codeword with the bound layout */
  memcpy(&bound, code, sizeof(bound));
  bound.pper = settings[WP_WS_PPER];
  if (wp_write_codeword_gf2(&bound, book, settings[WP_WS_SCR_EN], settings[WP_WS_SCR_SEED], u, d,
                            m_media) < 0)
    return -1;
  n = bound.nb * WP_Z;

  /* Preamble, primary mark, gap and backup mark */
  for (i = 0; i < pre_len; i++)
    w[k++] = pattern[i % 4];
  for (i = 15; i >= 0; i--)
    w[k++] = (unsigned char)((settings[WP_WS_SYNC_PRI] >> i) & 1);
  for (i = 0; i < gap; i++)
    w[k++] = 0;
  for (i = 15; i >= 0; i--)
    w[k++] = (unsigned char)((settings[WP_WS_SYNC_BAK] >> i) & 1);

  /* Codeword, precoded from bit 0 of the backup mark */
  x = settings[WP_WS_SYNC_BAK] & 1;
  for (i = 0; i < n; i++) {
    x = settings[WP_WS_PRE_EN] ? (m_media[i] ^ x) & 1 : m_media[i] & 1;
    w[k++] = (unsigned char)x;
  }

  /* Postamble to a whole number of groups */
  for (i = 0; i < 16 + tail; i++)
    w[k++] = pattern[i % 4];
  return k;
}

void wp_write_precomp(const unsigned char *w, int s, unsigned int pcomp0, unsigned int pcomp1,
                      unsigned char *codes)
{
  int k;

  for (k = 0; k < s; k++) {
    int before2 = k >= 2 ? w[k - 2] : 0;
    int before1 = k >= 1 ? w[k - 1] : 0;
    int after = k + 1 < s ? w[k + 1] : 0;
    int entry = 8 * before2 + 4 * before1 + 2 * w[k] + after;
    unsigned int table = entry < 8 ? pcomp0 : pcomp1;
    codes[k] = (unsigned char)((table >> (3 * (entry % 8))) & 7u);
  }
}

/* Expected write stream for the bench */
static unsigned char stream_nrz[WP_CW_BITS_MAX + 4096];
static unsigned char stream_precomp[WP_CW_BITS_MAX + 4096];
static unsigned char stream_media[WP_CW_BITS_MAX];
static unsigned char stream_user[WP_D_4K];
static int stream_length;

void wp_dpi_write_user(int beat, long long data)
{
  int i;

  if (beat < 0 || beat >= WP_D_4K / 64)
    return;
  for (i = 0; i < 64; i++)
    stream_user[64 * beat + i] = (unsigned char)(((unsigned long long)data >> i) & 1u);
}

int wp_dpi_write_sector(int code_h, int book_h, const int *settings)
{
  static wp_code_t code;
  const wp_codebook_t *book = NULL;

  stream_length = 0;
  if (wp_dpi_code_copy(code_h, &code) != 0)
    return -1;
  if (book_h >= 0) {
    book = wp_codebook_of(book_h);
    if (!book)
      return -1;
  }
  stream_length = wp_write_sector_bits(&code, book, settings, stream_user, stream_nrz,
                                       stream_media);
  if (stream_length < 0) {
    stream_length = 0;
    return -1;
  }
  wp_write_precomp(stream_nrz, stream_length, (unsigned int)settings[WP_WS_PCOMP0],
                   (unsigned int)settings[WP_WS_PCOMP1], stream_precomp);
  return stream_length;
}

int wp_dpi_write_nrz(int i)
{
  return i >= 0 && i < stream_length ? stream_nrz[i] : -1;
}

int wp_dpi_write_precomp(int i)
{
  return i >= 0 && i < stream_length ? stream_precomp[i] : -1;
}

int wp_dpi_write_codeword_bit(int i)
{
  return i >= 0 && i < WP_CW_BITS_MAX ? stream_media[i] : -1;
}
