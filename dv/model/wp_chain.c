/* Write and release chains */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"

#define SEED_DEFAULT 0xffff

void wp_scramble(unsigned char *bits, int n, int seed)
{
  unsigned int s = (unsigned int)seed & 0xffff;
  int i;

  if (s == 0)
    s = SEED_DEFAULT;
  for (i = 0; i < n; i++) {
    unsigned int feedback = ((s >> 15) ^ (s >> 13) ^ (s >> 12) ^ (s >> 10)) & 1;
    bits[i] ^= (unsigned char)((s >> 15) & 1);
    s = ((s << 1) | feedback) & 0xffff;
  }
}

int wp_codebook_put(wp_codebook_t *book, int data, int codeword)
{
  int dup;

  if (data < 0 || data >= WP_CB_ENTRIES || codeword < 0 || codeword >= WP_INV_ENTRIES)
    return 1;
  dup = book->inverse_valid[codeword];
  book->forward[data] = codeword;
  book->inverse[codeword] = data;
  book->inverse_valid[codeword] = 1;
  return dup;
}

int wp_codebook_load(wp_codebook_t *book, const char *path)
{
  FILE *in = fopen(path, "r");
  char line[256], word[64];
  int have_header = 0, count = 0;

  memset(book, 0, sizeof(*book));
  if (!in) {
    fprintf(stderr, "wp_codebook_load: cannot open %s\n", path);
    return -1;
  }

  /* Read m n entries, then one data word and binary codeword a line */
  while (fgets(line, sizeof(line), in)) {
    int data, codeword = 0, i;
    if (line[0] == '#' || line[0] == '\n')
      continue;
    if (!have_header) {
      if (sscanf(line, "%d %d %d", &book->m, &book->n, &book->entries) != 3 || book->m < 1 ||
          book->m > 8 || book->n < book->m || book->n > 10 ||
          book->entries != (1 << book->m)) {
        fprintf(stderr, "wp_codebook_load: bad header in %s\n", path);
        fclose(in);
        return -1;
      }
      have_header = 1;
      continue;
    }
    if (sscanf(line, "%d %63s", &data, word) != 2 || (int)strlen(word) != book->n) {
      fprintf(stderr, "wp_codebook_load: bad entry line in %s\n", path);
      fclose(in);
      return -1;
    }
    for (i = 0; i < book->n; i++)
      codeword = (codeword << 1) | (word[i] == '1');
    if (wp_codebook_put(book, data, codeword)) {
      fprintf(stderr, "wp_codebook_load: duplicate codeword in %s\n", path);
      fclose(in);
      return -1;
    }
    count++;
  }
  fclose(in);
  if (count != book->entries) {
    fprintf(stderr, "wp_codebook_load: %s has %d of %d entries\n", path, count, book->entries);
    return -1;
  }
  return 0;
}

int wp_block_encode(const wp_codebook_t *book, const unsigned char *v, int d,
                    unsigned char *coded)
{
  int words = (d + book->m - 1) / book->m, k, j;

  for (k = 0; k < words; k++) {
    int value = 0, cw;
    for (j = 0; j < book->m; j++) {
      int i = k * book->m + j;
      value = (value << 1) | (i < d ? v[i] & 1 : 0);
    }
    cw = book->forward[value];
    for (j = 0; j < book->n; j++)
      coded[k * book->n + j] = (unsigned char)((cw >> (book->n - 1 - j)) & 1);
  }
  return words * book->n;
}

int wp_block_decode(const wp_codebook_t *book, const unsigned char *coded, int d,
                    unsigned char *v)
{
  int words = (d + book->m - 1) / book->m, invalid = 0, k, j;

  for (k = 0; k < words; k++) {
    int cw = 0, data = 0;
    for (j = 0; j < book->n; j++)
      cw = (cw << 1) | (coded[k * book->n + j] & 1);
    if (book->inverse_valid[cw])
      data = book->inverse[cw];
    else
      invalid++;
    for (j = 0; j < book->m; j++) {
      int i = k * book->m + j;
      if (i < d)
        v[i] = (unsigned char)((data >> (book->m - 1 - j)) & 1);
    }
  }
  return invalid;
}

/* Walk the systematic region in media order */
static int systematic_blocks(const wp_code_t *code, int *blocks)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX], b, n = 0;

  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  for (b = 0; b < code->nb; b++)
    if (media_kind[b] == WP_BLOCK_SYS)
      blocks[n++] = b;
  return n;
}

int wp_write_codeword(const wp_code_t *code, const wp_codebook_t *book, int scr_en,
                      int scr_seed, const unsigned char *u, int d, unsigned char *m_media)
{
  static unsigned char v[WP_CW_BITS_MAX];
  static unsigned char region[WP_CW_BITS_MAX];
  int blocks[WP_NB_MAX], nsys, coded, b;

  /* Scramble and block-encode into the systematic region */
  if (d > WP_CW_BITS_MAX)
    return -1;
  memcpy(v, u, (size_t)d);
  if (scr_en)
    wp_scramble(v, d, scr_seed);
  nsys = systematic_blocks(code, blocks);
  memset(region, 0, sizeof(region));
  if (book) {
    int words = (d + book->m - 1) / book->m;
    if (words * book->n > nsys * WP_Z)
      return -1;
    coded = wp_block_encode(book, v, d, region);
  } else {
    if (d > nsys * WP_Z)
      return -1;
    memcpy(region, v, (size_t)d);
    coded = d;
  }

  /* Lay the region out in media order and add parity */
  memset(m_media, 0, (size_t)code->nb * WP_Z);
  for (b = 0; b < nsys; b++)
    memcpy(m_media + blocks[b] * WP_Z, region + b * WP_Z, WP_Z);
  wp_ldpc_encode(code, m_media);

  /* Invert the parity bits under the pattern */
  wp_parity_pattern_apply(code, m_media);
  return coded;
}

void wp_precode(const unsigned char *c, int n, int x_prev, unsigned char *x)
{
  int k;

  for (k = 0; k < n; k++) {
    x_prev = (c[k] ^ x_prev) & 1;
    x[k] = (unsigned char)x_prev;
  }
}

int wp_release_data(const wp_code_t *code, const wp_codebook_t *book, int scr_en,
                    int scr_seed, int coded_bits, const unsigned char *c_media, int d,
                    unsigned char *u)
{
  static unsigned char region[WP_CW_BITS_MAX];
  int blocks[WP_NB_MAX], nsys, invalid = 0, b;

  /* Gather the systematic region */
  nsys = systematic_blocks(code, blocks);
  for (b = 0; b < nsys; b++)
    memcpy(region + b * WP_Z, c_media + blocks[b] * WP_Z, WP_Z);
  (void)coded_bits;

  /* Invert the block code and descramble */
  if (book)
    invalid = wp_block_decode(book, region, d, u);
  else
    memcpy(u, region, (size_t)d);
  if (scr_en)
    wp_scramble(u, d, scr_seed);
  return invalid;
}

int wp_release_invalid_beats(const wp_code_t *code, const wp_codebook_t *book,
                             const unsigned char *c_media, int d, unsigned char *flags)
{
  static unsigned char region[WP_CW_BITS_MAX];
  int blocks[WP_NB_MAX], nsys, beats = (d + 63) / 64, invalid = 0, seen = 0, words, k, j, b;

  memset(flags, 0, (size_t)beats);
  if (!book)
    return 0;

  /* Gather the systematic region */
  nsys = systematic_blocks(code, blocks);
  for (b = 0; b < nsys; b++)
    memcpy(region + b * WP_Z, c_media + blocks[b] * WP_Z, WP_Z);

  /* A word counts from the beat that carries its first data bit */
  words = (d + book->m - 1) / book->m;
  b = 0;
  for (k = 0; k < words; k++) {
    int cw = 0, first_beat = k * book->m / 64;
    for (j = 0; j < book->n; j++)
      cw = (cw << 1) | (region[k * book->n + j] & 1);
    for (; b < first_beat; b++)
      flags[b] = (unsigned char)seen;
    if (!book->inverse_valid[cw]) {
      invalid++;
      seen = 1;
    }
  }
  for (; b < beats; b++)
    flags[b] = (unsigned char)seen;
  return invalid;
}

void wp_pack_beats(const unsigned char *u, int d, unsigned long long *beats)
{
  int i;

  memset(beats, 0, sizeof(unsigned long long) * (size_t)((d + 63) / 64));
  for (i = 0; i < d; i++)
    beats[i / 64] |= (unsigned long long)(u[i] & 1) << (i % 64);
}

unsigned int wp_tuser_lo(int outcome, int cut, int backup, int ta, int retry, int invalid,
                         int seq, int glob, int loc, int unsat)
{
  return ((unsigned int)outcome & 0x7) | ((unsigned int)(cut & 1) << 3) |
         ((unsigned int)(backup & 1) << 4) | ((unsigned int)(ta & 1) << 5) |
         ((unsigned int)(retry & 1) << 6) | ((unsigned int)(invalid & 1) << 7) |
         (((unsigned int)seq & 0xff) << 8) | (((unsigned int)glob & 0x7) << 16) |
         (((unsigned int)loc & 0xf) << 19) | (((unsigned int)unsat & 0x1ff) << 23);
}

unsigned int wp_tuser_hi(int unsat)
{
  return ((unsigned int)unsat >> 9) & 0x7;
}
