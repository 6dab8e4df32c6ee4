/* Bench sector builder */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "../model/wp_model.h"

/* Keep C linkage when the bench build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define TB_CODES 8
#define TB_LEAD_BITS 16
#define TB_MEDIA_MAX (WP_CW_BITS_MAX + 1024)
#define TB_ADC_MAX (3 * TB_MEDIA_MAX + 4096)

static wp_code_t codes[TB_CODES];
static int code_count;

static unsigned char user_bits[WP_D_4K];
static unsigned long long user_beats[WP_D_4K / 64];
static unsigned char codeword[WP_CW_BITS_MAX];
static unsigned char media[TB_MEDIA_MAX];
static signed char samples[TB_ADC_MAX];
static int media_len;
static int codeword_start;
static int codeword_len;

/* Load a code file and return its handle */
int tb_code_open(const char *path)
{
  if (code_count >= TB_CODES) return -1;
  if (wp_code_load(&codes[code_count], path) != 0) return -1;
  return code_count++;
}

/* Append the bits of a 16-bit mark, most significant first */
static void put_mark(int mark, int *pos)
{
  for (int i = 15; i >= 0; i--) media[(*pos)++] = (unsigned char)((mark >> i) & 1);
}

/* Build user data, codeword and media bits of one sector; returns the media length */
int tb_sector_build(int code_h, int pper, int size4k, int scr_en, int scr_seed, int pre_en,
                    int pre_len, int sync_pri, int sync_bak, int bak_off, int post_len,
                    int pattern, int seed)
{
  wp_code_t *code;
  int d = size4k ? WP_D_4K : WP_D_512;
  int pos = 0;
  unsigned int state = (unsigned int)seed * 2654435761u + 12345u;

  if (code_h < 0 || code_h >= code_count) return -1;
  code = &codes[code_h];
  code->pper = pper;

  /* Draw the user data */
  for (int i = 0; i < d; i++) {
    state = state * 1103515245u + 12345u;
    user_bits[i] = pattern == 1 ? 0 : pattern == 2 ? 1 : (unsigned char)((state >> 16) & 1);
  }
  wp_pack_beats(user_bits, d, user_beats);
  if (wp_write_codeword(code, NULL, scr_en, scr_seed, user_bits, d, codeword) < 0) return -1;
  codeword_len = code->nb * WP_Z;

  /* Lay out preamble, marks, codeword and postamble */
  for (int i = 0; i < pre_len; i++) media[pos++] = (unsigned char)(((i % 4) < 2) ? 1 : 0);
  put_mark(sync_pri, &pos);
  for (int i = 16; i < bak_off; i++) media[pos++] = (unsigned char)((((pre_len + i) % 4) < 2) ? 1 : 0);
  put_mark(sync_bak, &pos);
  codeword_start = pos;
  if (pre_en) wp_precode(codeword, codeword_len, media[pos - 1], &media[pos]);
  else memcpy(&media[pos], codeword, (size_t)codeword_len);
  pos += codeword_len;
  for (int i = 0; i < post_len; i++) media[pos++] = (unsigned char)(((i % 4) < 2) ? 1 : 0);
  media_len = pos;
  return media_len;
}

long long tb_user_beat(int i)
{
  return (long long)user_beats[i];
}

int tb_codeword_bit(int i)
{
  return codeword[i];
}

int tb_codeword_start(void)
{
  return codeword_start;
}

/* Ideal target response at a whole bit index */
static double ideal_at(int k, const int *g)
{
  double y = 0.0;
  for (int i = 0; i < 5; i++) {
    int j = k - i;
    if (j >= 0 && j < media_len) y += g[i] * (2.0 * media[j] - 1.0);
  }
  return y;
}

/* Render a noiseless stream by linear interpolation of the target response */
int tb_render_ideal(double samples_per_bit, double phase, int g0, int g1, int g2, int g3, int g4,
                    double scale, int tail_bits)
{
  int g[5] = {g0, g1, g2, g3, g4};
  double end = (double)(media_len + TB_LEAD_BITS + tail_bits);
  int n = 0;

  for (double t = phase; t < end && n < TB_ADC_MAX; t = phase + n / samples_per_bit) {
    int k = (int)floor(t) - TB_LEAD_BITS;
    double frac = t - floor(t);
    double y = (1.0 - frac) * ideal_at(k, g) + frac * ideal_at(k + 1, g);
    long v = lround(y * scale);
    if (v > 31) v = 31;
    if (v < -32) v = -32;
    samples[n++] = (signed char)v;
  }
  while (n % 4) samples[n++] = 0;
  return n / 4;
}

/* Pack four samples, the earliest in bits 5:0 */
int tb_adc_word(int i)
{
  unsigned int word = 0;
  for (int j = 0; j < 4; j++) word |= ((unsigned int)samples[4 * i + j] & 0x3Fu) << (6 * j);
  return (int)word;
}

#ifdef __cplusplus
}
#endif
