/* Bench channel, front-end and replay glue */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../model/wp_model.h"

/* Keep C linkage when the bench build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define TB_RECORDS 32
#define TB_NRZ_MAX (WP_CW_BITS_MAX + 2048)
#define TB_GAP_MAX 8192
#define TB_LLR_SECTORS 32

/* Front-end metrics of a finished sector, in the order of tb_record_metric */
#define TB_MET_EQ_ERR_SUM 0
#define TB_MET_EQ_ERR_COUNT 1
#define TB_MET_SYNC_ERR 2
#define TB_MET_FREQ 3
#define TB_MET_AGC_GAIN 4
#define TB_MET_PHASE_ERR_SUM 5
#define TB_MET_PHASE_ERR_COUNT 6
#define TB_MET_COUNT 7

/* Sector being built */
static unsigned char user_bits[WP_D_4K];
static unsigned long long user_beats[WP_D_4K / 64];
static unsigned char c_media[WP_CW_BITS_MAX];
static char nrz[TB_NRZ_MAX];
static int nrz_len;

/* Settings of the sector being built */
typedef struct {
  int code_h, book_h, pper, scr_en, scr_seed, d, nb;
  int pre_en, pre_len, sync_pri, sync_bak, bak_off, post_len;
} tb_build_t;

static tb_build_t build;

/* Track of back-to-back sectors through one channel */
static int track = -1;
static signed char *samples;
static long long sample_count;
static long long sample_cap;
static long long bits_pushed;
static double bit_period;

/* Front-end model and its finished sectors */
typedef struct {
  int status, backup, ta, sync_err, beats, ordinal, primary_k, hit_k;
  unsigned int metric[TB_MET_COUNT];
  char sample[WP_CW_BITS_MAX];
  char erase[WP_CW_BITS_MAX];
} tb_record_t;

static int fe = -1;
static int fe_cfg[WP_FC_COUNT];
static int fe_out[WP_FO_COUNT];
static tb_record_t records[TB_RECORDS];
static tb_record_t current;
static int record_count;
static int delivering;

/* Front-end metric sums since the last done report */
static unsigned long long eq_err_sum, eq_err_count, phase_err_sum, phase_err_count;
static int previous_valid, previous_y, previous_z, previous_erase;

/* Device beats and first-pass LLRs, indexed by delivering sector */
static char dut_sample[TB_LLR_SECTORS][WP_CW_BITS_MAX];
static char dut_erase[TB_LLR_SECTORS][WP_CW_BITS_MAX];
static int dut_beats[TB_LLR_SECTORS];
static signed char dut_llr[TB_LLR_SECTORS][WP_CW_BITS_MAX];
static unsigned char dut_llr_seen[TB_LLR_SECTORS][WP_CW_BITS_MAX];

/* Expected result of the last replay */
static unsigned long long expect_beats[WP_D_4K / 64];
static char expect_llr[WP_CW_BITS_MAX];
static int expect_status[WP_RS_COUNT];

/* Written bits at media positions held to wanted values, at most 32 of them */
#define TB_PINS_MAX 32

/* Flip user bits until the coded bits at the pinned media positions take their wanted values.
   With the block code bypassed the codeword is affine in the user bits, so the flips come from
   elimination over GF(2) on the effect of single flips. Returns 0 or -1. */
static int pin_coded_bits(const wp_code_t *code, int scr_en, int scr_seed, int d,
                          const int *where, const unsigned char *wanted, int pins)
{
  static unsigned char trial[WP_CW_BITS_MAX];
  unsigned int row[TB_PINS_MAX], mix[TB_PINS_MAX], miss = 0, used = 0;
  int chosen[TB_PINS_MAX], order[WP_D_4K], rank = 0, count = 0, first_count;

  if (pins > TB_PINS_MAX) return -1;
  memset(row, 0, sizeof(row));

  /* Try the user bits behind the pinned systematic bits first, then the rest in order */
  for (int i = 0; i < pins; i++) {
    int sys = wp_layout_sys_index(code->nb, code->mb, code->pper, where[i]);
    if (sys >= 0 && sys < d) order[count++] = sys;
  }
  first_count = count;
  for (int k = 0; k < d; k++) {
    int listed = 0;
    for (int i = 0; i < first_count; i++) listed |= order[i] == k;
    if (!listed) order[count++] = k;
  }

  /* Reduce the effect of each single flip against the rows found so far */
  for (int i = 0; i < pins; i++)
    if (c_media[where[i]] != wanted[i]) miss |= 1u << i;
  for (int j = 0; j < count && rank < pins; j++) {
    unsigned int effect = 0, combo;
    int k = order[j];
    user_bits[k] ^= 1;
    wp_write_codeword(code, NULL, scr_en, scr_seed, user_bits, d, trial);
    user_bits[k] ^= 1;
    for (int i = 0; i < pins; i++)
      if (trial[where[i]] != c_media[where[i]]) effect |= 1u << i;
    combo = 1u << rank;
    for (int b = TB_PINS_MAX - 1; b >= 0 && effect; b--) {
      if (!((effect >> b) & 1)) continue;
      if (!row[b]) {
        row[b] = effect;
        mix[b] = combo;
        chosen[rank++] = k;
        break;
      }
      effect ^= row[b];
      combo ^= mix[b];
    }
  }

  /* Combine the flips that clear the misses, then build the codeword again */
  for (int b = TB_PINS_MAX - 1; b >= 0; b--) {
    if (!((miss >> b) & 1)) continue;
    if (!row[b]) return -1;
    miss ^= row[b];
    used ^= mix[b];
  }
  for (int r = 0; r < rank; r++)
    if ((used >> r) & 1) user_bits[chosen[r]] ^= 1;
  wp_write_codeword(code, NULL, scr_en, scr_seed, user_bits, d, c_media);
  for (int i = 0; i < pins; i++)
    if (c_media[where[i]] != wanted[i]) return -1;
  return 0;
}

/* Pin the written bits (parity pattern applied) that decide how far the codeword read one bit
   late is from the written one rotated by one bit inside every block. Pattern 3 sets the first
   bit of every systematic block to 0 and of every parity block to 1, so the rotation differs
   from the codeword read one bit late only at the seam between the two kinds. Pattern 4 sets the last coded bit and the
   first bit of its block to 0, which keeps the pad zero under a rotation either way. */
static int pin_pattern(const wp_code_t *code, int scr_en, int scr_seed, int d, int coded,
                       int pattern)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX], where[TB_PINS_MAX], pins = 0;
  unsigned char wanted[TB_PINS_MAX];

  if (wp_layout(code->nb, code->mb, code->pper, media_col, media_kind) < 0) return -1;
  if (pattern == 3) {
    if (code->nb > TB_PINS_MAX) return -1;
    for (int b = 0; b < code->nb; b++) {
      where[pins] = b * WP_Z;
      wanted[pins++] = media_kind[b] == WP_BLOCK_PARITY;
    }
  } else {
    for (int m = 0; m < code->nb * WP_Z; m++) {
      if (wp_layout_sys_index(code->nb, code->mb, code->pper, m) != coded - 1) continue;
      where[pins] = m;
      wanted[pins++] = 0;
      if (m % WP_Z != 0) {
        where[pins] = m - m % WP_Z;
        wanted[pins++] = 0;
      }
      break;
    }
  }
  return pin_coded_bits(code, scr_en, scr_seed, d, where, wanted, pins);
}

/* Draw user data and lay out one sector; returns the number of media bits. Pattern 0 is random
   data, 1 all zeros, 2 all ones, and 3 and 4 random data with pinned coded bits (see
   pin_pattern), which need the block code bypassed. */
int tb_sector_build(int code_h, int book_h, int pper, int size4k, int scr_en, int scr_seed,
                    int pre_en, int pre_len, int sync_pri, int sync_bak, int bak_off,
                    int post_len, int pattern, int seed)
{
  wp_code_t code;
  const wp_codebook_t *book = book_h >= 0 ? wp_codebook_of(book_h) : NULL;
  int d = size4k ? WP_D_4K : WP_D_512;
  int coded;
  unsigned int state = (unsigned int)seed * 2654435761u + 12345u;

  if (wp_dpi_code_copy(code_h, &code) != 0) return -1;
  if (book_h >= 0 && !book) return -1;
  code.pper = pper;
  for (int i = 0; i < d; i++) {
    state = state * 1103515245u + 12345u;
    user_bits[i] = pattern == 1 ? 0 : pattern == 2 ? 1 : (unsigned char)((state >> 16) & 1);
  }
  coded = wp_write_codeword(&code, book, scr_en, scr_seed, user_bits, d, c_media);
  if (coded < 0) return -1;
  if (pattern >= 3 && (book || pin_pattern(&code, scr_en, scr_seed, d, coded, pattern) != 0))
    return -1;
  wp_pack_beats(user_bits, d, user_beats);
  nrz_len = wp_sector_nrz(pre_len, sync_pri, sync_bak, bak_off, (const char *)c_media,
                          code.nb * WP_Z, pre_en, post_len, nrz);

  /* Keep the settings for the misframe writers */
  build.code_h = code_h;
  build.book_h = book_h;
  build.pper = pper;
  build.scr_en = scr_en;
  build.scr_seed = scr_seed;
  build.d = d;
  build.nb = code.nb;
  build.pre_en = pre_en;
  build.pre_len = pre_len;
  build.sync_pri = sync_pri;
  build.sync_bak = sync_bak;
  build.bak_off = bak_off;
  build.post_len = post_len;
  return nrz_len;
}

long long tb_user_beat(int i)
{
  return (long long)user_beats[i];
}

int tb_nrz_bit(int i)
{
  return i >= 0 && i < nrz_len ? nrz[i] : 0;
}

/* Replace the built sector by an NRZ stream given as a string of 0 and 1 characters */
int tb_sector_set_nrz(const char *bits, int n)
{
  if (n < 0 || n > TB_NRZ_MAX) return -1;
  for (int i = 0; i < n; i++) nrz[i] = (char)(bits[i] & 1);
  nrz_len = n;
  return n;
}

/* Write the primary mark of the built sector some bits late, for misframed sectors */
int tb_sector_delay_primary(int pre_len, int sync_pri, int bak_off, int bits)
{
  if (pre_len + bak_off > nrz_len) return -1;
  return wp_sector_delay_primary(pre_len, sync_pri, bak_off, bits, nrz);
}

/* Flip one media bit of the built sector, for damaged marks */
void tb_sector_flip(int i)
{
  if (i >= 0 && i < nrz_len) nrz[i] ^= 1;
}

/* Preamble bit at a position of the written sector */
static char preamble_bit(int i)
{
  return (char)(i % 4 < 2);
}

/* Set the pinned coded bits of the built sector to 0 and build it again. With the block code
   bypassed, coded bit i is user bit i scrambled, so each pin flips one user bit. Returns 0 or
   -1. */
static int pin_zero(const wp_code_t *code, const unsigned char *pinned)
{
  int n = code->nb * WP_Z;

  /* Flip the user bit behind every pinned bit that is 1 */
  for (int m = 0; m < n; m++) {
    int sys = wp_layout_sys_index(code->nb, code->mb, code->pper, m);
    if (pinned[m] && c_media[m] && sys >= 0 && sys < build.d) user_bits[sys] ^= 1;
  }

  /* Build the sector again and confirm the pins */
  if (wp_write_codeword(code, NULL, build.scr_en, build.scr_seed, user_bits, build.d, c_media) < 0)
    return -1;
  for (int m = 0; m < n; m++)
    if (pinned[m] && c_media[m]) return -1;
  wp_pack_beats(user_bits, build.d, user_beats);
  nrz_len = wp_sector_nrz(build.pre_len, build.sync_pri, build.sync_bak, build.bak_off,
                          (const char *)c_media, n, build.pre_en, build.post_len, nrz);
  return nrz_len > 0 ? 0 : -1;
}

/* Set the first bits coded bits of every systematic block of the built sector to 0. Returns 0
   or -1. */
int tb_sector_zero_block_starts(int bits)
{
  static unsigned char pinned[WP_CW_BITS_MAX];
  wp_code_t code;
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];

  if (build.book_h >= 0 || bits < 0 || bits > WP_Z) return -1;
  if (wp_dpi_code_copy(build.code_h, &code) != 0) return -1;
  code.pper = build.pper;
  if (wp_layout(code.nb, code.mb, code.pper, media_col, media_kind) < 0) return -1;
  for (int m = 0; m < code.nb * WP_Z; m++)
    pinned[m] = media_kind[m / WP_Z] == WP_BLOCK_SYS && m % WP_Z < bits;
  return pin_zero(&code, pinned);
}

/* Set the first bits coded bits of the built sector to 0. Returns 0 or -1. */
int tb_sector_zero_first(int bits)
{
  static unsigned char pinned[WP_CW_BITS_MAX];
  wp_code_t code;

  if (build.book_h >= 0 || bits < 0 || bits > build.d) return -1;
  if (wp_dpi_code_copy(build.code_h, &code) != 0) return -1;
  code.pper = build.pper;
  for (int m = 0; m < code.nb * WP_Z; m++) {
    int sys = wp_layout_sys_index(code.nb, code.mb, code.pper, m);
    pinned[m] = sys >= 0 && sys < bits;
  }
  return pin_zero(&code, pinned);
}

/* Write the primary mark of the built sector as preamble, and its backup mark some bits late.
   The zero gap runs on for those bits, and the last bits of the mark take the place of the
   first codeword bits. */
int tb_sector_late_backup(int bits)
{
  int backup = build.pre_len + (build.bak_off > 16 ? build.bak_off : 16);

  if (build.pre_en || bits < 0 || bits > 16 || backup + 16 + bits > nrz_len) return -1;
  for (int i = build.pre_len; i < build.pre_len + 16; i++) nrz[i] = preamble_bit(i);
  for (int i = backup; i < backup + bits; i++) nrz[i] = 0;
  for (int i = 0; i < 16; i++) nrz[backup + bits + i] = (char)((build.sync_bak >> (15 - i)) & 1);
  return 0;
}

/* Write the primary mark of the built sector some bits late. The preamble runs on for those
   bits, and the last bits of the mark take the place of the first gap bits. */
int tb_sector_late_primary(int bits)
{
  int gap = (build.bak_off > 16 ? build.bak_off : 16) - 16;

  if (bits < 0 || bits > gap || build.pre_len + 16 + bits > nrz_len) return -1;
  for (int i = build.pre_len; i < build.pre_len + bits; i++) nrz[i] = preamble_bit(i);
  for (int i = 0; i < 16; i++)
    nrz[build.pre_len + bits + i] = (char)((build.sync_pri >> (15 - i)) & 1);
  return 0;
}

/* Built sectors kept for the misframe reports, by the number tb_sector_keep returns */
#define TB_KEPT_MAX 16
#define TB_SHIFT_MAX 8

typedef struct {
  tb_build_t build;
  int start;
  unsigned char c[WP_CW_BITS_MAX];
  char nrz[TB_NRZ_MAX];
} tb_kept_t;

static tb_kept_t kept[TB_KEPT_MAX];
static int kept_count;
static unsigned char seen_user[WP_D_4K];

int tb_sector_keep(void)
{
  tb_kept_t *k = &kept[kept_count % TB_KEPT_MAX];
  k->build = build;
  k->start = build.pre_len + (build.bak_off > 16 ? build.bak_off : 16) + 16;
  memcpy(k->c, c_media, sizeof(k->c));
  memcpy(k->nrz, nrz, sizeof(k->nrz));
  return kept_count++;
}

static const tb_kept_t *kept_of(int id)
{
  if (id < 0 || id >= kept_count || id + TB_KEPT_MAX < kept_count) return NULL;
  return &kept[id % TB_KEPT_MAX];
}

/* Bits a finished sector was framed off from a kept sector, late positive: the shift of the
   written bits whose ideal target response best matches the first delivered samples. Returns
   -100 without the record or the kept sector. */
int tb_record_offset(int id, int kept_id, int g0, int g1, int g2, int g3, int g4)
{
  const tb_record_t *r = &records[id % TB_RECORDS];
  const tb_kept_t *k = kept_of(kept_id);
  const int g[5] = {g0, g1, g2, g3, g4};
  int n, best = -100;
  long long best_sum = 0;

  if (!k || id < 0 || id >= record_count || id + TB_RECORDS < record_count) return -100;
  n = 4 * r->beats < 2048 ? 4 * r->beats : 2048;
  if (n <= 0) return -100;

  /* Correlate the samples with the target response of each shifted stream */
  for (int shift = -TB_SHIFT_MAX; shift <= TB_SHIFT_MAX; shift++) {
    long long sum = 0;
    for (int b = 0; b < n; b++) {
      int ideal = 0;
      if (r->erase[b]) continue;
      for (int i = 0; i < 5; i++) {
        int at = k->start + shift + b - i;
        ideal += g[i] * (at >= 0 && at < TB_NRZ_MAX && k->nrz[at] ? 1 : -1);
      }
      sum += (long long)ideal * r->sample[b];
    }
    if (best == -100 || sum > best_sum) {
      best = shift;
      best_sum = sum;
    }
  }
  return best;
}

/* User data beat of a packet seen on m_axis */
void tb_seen_beat(int i, long long data)
{
  for (int b = 0; b < 64 && 64 * i + b < WP_D_4K; b++)
    seen_user[64 * i + b] = (unsigned char)(((unsigned long long)data >> b) & 1);
}

/* Build the codeword that carries the seen user data in the format of a kept sector, with the
   kind of each media block. Returns 0, or -1 without the kept sector. */
static int seen_codeword(const tb_kept_t *k, wp_code_t *code, int *media_kind,
                         unsigned char *decided)
{
  const wp_codebook_t *book;
  int media_col[WP_NB_MAX];

  if (!k || wp_dpi_code_copy(k->build.code_h, code) != 0) return -1;
  book = k->build.book_h >= 0 ? wp_codebook_of(k->build.book_h) : NULL;
  code->pper = k->build.pper;
  if (wp_layout(code->nb, code->mb, code->pper, media_col, media_kind) < 0) return -1;
  return wp_write_codeword(code, book, k->build.scr_en, k->build.scr_seed, seen_user, k->build.d,
                           decided) < 0 ? -1 : 0;
}

/* Compare the systematic blocks of the codeword that carries the seen user data with a kept
   sector. Each block takes the rotation r from -8 to 8 that best matches bit i to written bit
   (i + r) mod 384 of the same block. Parity blocks are left out, because the parity pattern
   does not rotate with them. Returns the rotation that the most blocks take, with the number
   of those blocks and the most bits any of them differs in, or -100 without the kept sector. */
int tb_seen_rotation(int kept_id, int *blocks, int *worst)
{
  static unsigned char decided[WP_CW_BITS_MAX];
  const tb_kept_t *k = kept_of(kept_id);
  wp_code_t code;
  int media_kind[WP_NB_MAX];
  int best_of[WP_NB_MAX], diff_of[WP_NB_MAX], votes[2 * TB_SHIFT_MAX + 1], rotation = 0;

  *blocks = 0;
  *worst = 0;
  if (seen_codeword(k, &code, media_kind, decided) != 0) return -100;

  /* Find the best rotation of every systematic block */
  memset(votes, 0, sizeof(votes));
  for (int b = 0; b < code.nb; b++) {
    if (media_kind[b] != WP_BLOCK_SYS) continue;
    best_of[b] = 0;
    diff_of[b] = WP_Z + 1;
    for (int r = -TB_SHIFT_MAX; r <= TB_SHIFT_MAX; r++) {
      int diff = 0;
      for (int i = 0; i < WP_Z; i++)
        diff += decided[b * WP_Z + i] != k->c[b * WP_Z + (i + r + WP_Z) % WP_Z];
      if (diff < diff_of[b]) {
        best_of[b] = r;
        diff_of[b] = diff;
      }
    }
    votes[best_of[b] + TB_SHIFT_MAX]++;
  }

  /* Take the rotation of most blocks */
  for (int r = -TB_SHIFT_MAX; r <= TB_SHIFT_MAX; r++)
    if (votes[r + TB_SHIFT_MAX] > votes[rotation + TB_SHIFT_MAX]) rotation = r;
  for (int b = 0; b < code.nb; b++) {
    if (media_kind[b] != WP_BLOCK_SYS || best_of[b] != rotation) continue;
    (*blocks)++;
    if (diff_of[b] > *worst) *worst = diff_of[b];
  }
  return rotation;
}

/* Compare the codeword that carries the seen user data with a kept sector: the codeword bits
   that differ, and the 1 bits of its systematic blocks, none for the all-zero codeword. Returns 0,
   or -1 without the kept sector. */
int tb_seen_codeword(int kept_id, int *differ, int *ones)
{
  static unsigned char decided[WP_CW_BITS_MAX];
  const tb_kept_t *k = kept_of(kept_id);
  wp_code_t code;
  int media_kind[WP_NB_MAX];

  *differ = 0;
  *ones = 0;
  if (seen_codeword(k, &code, media_kind, decided) != 0) return -1;
  for (int m = 0; m < code.nb * WP_Z; m++) {
    *differ += decided[m] != k->c[m];
    if (media_kind[m / WP_Z] == WP_BLOCK_SYS) *ones += decided[m];
  }
  return 0;
}

/* Open a channel for a new track */
int tb_track_open(int kind, double density, double ratio, double snr_db, double dc_frac,
                  double jitter_frac, int noiseless, double freq_offset, double phase,
                  double adc_scale, int seed)
{
  if (track >= 0) wp_ch_close(track);
  track = wp_ch_open((unsigned int)seed);
  if (track < 0) return -1;
  wp_ch_set(track, WP_CHP_KIND, kind);
  wp_ch_set(track, WP_CHP_DENSITY, density);
  wp_ch_set(track, WP_CHP_RATIO, ratio);
  wp_ch_set(track, WP_CHP_SNR_DB, snr_db);
  wp_ch_set(track, WP_CHP_DC_FRAC, dc_frac);
  wp_ch_set(track, WP_CHP_JITTER_FRAC, jitter_frac);
  wp_ch_set(track, WP_CHP_NOISELESS, noiseless);
  wp_ch_set(track, WP_CHP_FREQ_OFFSET, freq_offset);
  wp_ch_set(track, WP_CHP_PHASE, phase);
  wp_ch_set(track, WP_CHP_ADC_SCALE, adc_scale);
  bit_period = ratio * (1.0 + freq_offset);
  sample_count = 0;
  bits_pushed = 0;
  return track;
}

int tb_track_set(int param, double value)
{
  return wp_ch_set(track, param, value);
}

/* Collect every sample the pushed bits determine */
static void pull_samples(int drain)
{
  for (;;) {
    int got;
    if (sample_count + 65536 > sample_cap) {
      sample_cap = sample_cap ? 2 * sample_cap : (1 << 20);
      samples = (signed char *)realloc(samples, (size_t)sample_cap);
    }
    got = drain ? wp_ch_drain(track, (char *)&samples[sample_count], 65536)
                : wp_ch_pull(track, (char *)&samples[sample_count], 65536);
    if (got <= 0) break;
    sample_count += got;
  }
}

/* Push gap bits and the built sector; returns the sample index of the sector's first bit */
long long tb_track_add(int gap_bits, int seed)
{
  static char gap[TB_GAP_MAX];
  unsigned int state = (unsigned int)seed * 2246822519u + 7u;
  long long first;

  if (track < 0 || gap_bits > TB_GAP_MAX) return -1;
  for (int i = 0; i < gap_bits; i++) {
    state = state * 1103515245u + 12345u;
    gap[i] = (char)((state >> 16) & 1);
  }
  if (gap_bits > 0) wp_ch_push(track, gap, gap_bits);
  bits_pushed += gap_bits;
  first = (long long)ceil((double)bits_pushed * bit_period);
  wp_ch_push(track, nrz, nrz_len);
  bits_pushed += nrz_len;
  pull_samples(0);
  return first;
}

/* Push idle bits, zeros or random, to move the track forward */
void tb_track_skip(long long bits, int random_bits, int seed)
{
  static char idle[TB_GAP_MAX];
  unsigned int state = (unsigned int)seed * 2246822519u + 11u;
  if (track < 0) return;
  while (bits > 0) {
    int n = bits > TB_GAP_MAX ? TB_GAP_MAX : (int)bits;
    for (int i = 0; i < n; i++) {
      state = state * 1103515245u + 12345u;
      idle[i] = random_bits ? (char)((state >> 16) & 1) : 0;
    }
    wp_ch_push(track, idle, n);
    bits_pushed += n;
    bits -= n;
  }
  pull_samples(0);
}

/* Add white noise of sigma ADC steps to track samples first .. last - 1, rounded and clipped
   to the ADC range, for stretches of heavy noise that the channel's own noise cannot give */
void tb_track_noise(long long first, long long last, double sigma, int seed)
{
  unsigned long long state = (unsigned long long)(unsigned int)seed * 6364136223846793005ull + 1ull;
  if (first < 0) first = 0;
  if (last > sample_count) last = sample_count;
  for (long long i = first; i < last; i++) {
    double u1, u2, v;
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    u1 = ((double)(state >> 11) + 1.0) / 9007199254740993.0;
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    u2 = (double)(state >> 11) / 9007199254740992.0;
    v = samples[i] + sigma * sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
    v = floor(v + 0.5);
    samples[i] = (signed char)(v > 31.0 ? 31 : (v < -32.0 ? -32 : (int)v));
  }
}

/* Sample index of a bit of the track */
long long tb_track_bit_sample(long long bit)
{
  return (long long)ceil((double)bit * bit_period);
}

long long tb_track_bits(void)
{
  return bits_pushed;
}

/* Close the track with idle bits and take the remaining samples */
void tb_track_finish(int idle_bits)
{
  static char idle[TB_GAP_MAX];
  if (track < 0) return;
  memset(idle, 0, sizeof(idle));
  if (idle_bits > TB_GAP_MAX) idle_bits = TB_GAP_MAX;
  wp_ch_push(track, idle, idle_bits);
  bits_pushed += idle_bits;
  pull_samples(1);
}

long long tb_track_samples(void)
{
  return sample_count;
}

/* ADC word of a cycle, zero past the end of the track */
int tb_track_word(long long cycle)
{
  unsigned int word = 0;
  for (int j = 0; j < 4; j++) {
    long long i = 4 * cycle + j;
    int v = i < sample_count ? samples[i] : 0;
    word |= ((unsigned int)v & 0x3Fu) << (6 * j);
  }
  return (int)word;
}

/* Restart the front-end model as the device leaves reset */
void tb_fe_reset(void)
{
  if (fe >= 0) wp_fe_close(fe);
  fe = wp_fe_open();
  memset(fe_cfg, 0, sizeof(fe_cfg));
  memset(&current, 0, sizeof(current));
  record_count = 0;
  delivering = 0;
  eq_err_sum = eq_err_count = phase_err_sum = phase_err_count = 0;
  previous_valid = 0;
  current.ordinal = -1;
  memset(dut_beats, 0, sizeof(dut_beats));
  memset(dut_llr_seen, 0, sizeof(dut_llr_seen));
}

/* Load the active front-end settings from the fe_cfg words */
void tb_fe_config(const int *words)
{
  wp_fe_cfg_from_words((const unsigned int *)words, fe_cfg);
}

/* Signed lane of a packed beat */
static int lane(int beat, int j)
{
  return (int)(signed char)((beat >> (8 * j)) & 0xFF);
}

static unsigned int saturate32(unsigned long long value)
{
  return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : (unsigned int)value;
}

/* Add one cycle's equalized beat to the front-end metric sums */
static void metric_cycle(const int *out)
{
  int gate = out[WP_FO_EQ_GATE] & 1;
  if (!gate)
    previous_valid = 0;
  if (!out[WP_FO_EQ_VALID])
    return;

  /* Squared error over non-erased samples of every beat */
  for (int j = 0; j < 4; j++) {
    int e = lane(out[WP_FO_EQ_DATA], j) - lane(out[WP_FO_EQ_IDEAL], j);
    if ((out[WP_FO_EQ_ERASE] >> j) & 1)
      continue;
    eq_err_sum += (unsigned long long)(e * e);
    eq_err_count++;
  }
  if (!gate)
    return;

  /* Timing-detector magnitude over gated beats with a clean predecessor */
  if (previous_valid && !previous_erase && (out[WP_FO_EQ_ERASE] & 0xF) == 0) {
    long long e = 0;
    int y_prev = previous_y, z_prev = previous_z;
    for (int j = 0; j < 4; j++) {
      int y = lane(out[WP_FO_EQ_DATA], j), z = lane(out[WP_FO_EQ_IDEAL], j);
      e += (long long)y * z_prev - (long long)y_prev * z;
      y_prev = y;
      z_prev = z;
    }
    phase_err_sum += (unsigned long long)(e < 0 ? -e : e);
    phase_err_count++;
  }
  previous_valid = 1;
  previous_y = lane(out[WP_FO_EQ_DATA], 3);
  previous_z = lane(out[WP_FO_EQ_IDEAL], 3);
  previous_erase = (out[WP_FO_EQ_ERASE] >> 3) & 1;
}

/* Run one cycle; returns the record id of a finished sector or -1 */
int tb_fe_cycle(int adc_word, int rgate)
{
  int done = -1;
  if (fe < 0) return -1;
  wp_fe_cycle(fe, fe_cfg, adc_word, rgate, fe_out);
  metric_cycle(fe_out);

  /* Collect codeword beats */
  if (fe_out[WP_FO_BEAT_VALID]) {
    int b = fe_out[WP_FO_BEAT_INDEX];
    if (b == 0) current.ordinal = delivering++;
    for (int j = 0; j < 4 && 4 * b + j < WP_CW_BITS_MAX; j++) {
      current.sample[4 * b + j] = (char)fe_out[WP_FO_BEAT_DATA0 + j];
      current.erase[4 * b + j] = (char)((fe_out[WP_FO_BEAT_ERASE] >> j) & 1);
    }
    current.beats = b + 1;
  }

  /* Close the sector on its done pulse */
  if (fe_out[WP_FO_DONE_VALID]) {
    tb_record_t *r = &records[record_count % TB_RECORDS];
    current.status = fe_out[WP_FO_DONE_STATUS];
    current.backup = fe_out[WP_FO_DONE_BACKUP];
    current.ta = fe_out[WP_FO_DONE_TA];
    current.sync_err = fe_out[WP_FO_SYNC_ERR];
    current.primary_k = current.backup ? -1 : fe_out[WP_FO_SYNC_K];
    current.hit_k = fe_out[WP_FO_SYNC_K];
    current.metric[TB_MET_EQ_ERR_SUM] = saturate32(eq_err_sum);
    current.metric[TB_MET_EQ_ERR_COUNT] = saturate32(eq_err_count);
    current.metric[TB_MET_SYNC_ERR] = (unsigned int)fe_out[WP_FO_SYNC_ERR] & 0xFu;
    current.metric[TB_MET_FREQ] = (unsigned int)fe_out[WP_FO_TL_FREQ] & 0xFFFFu;
    current.metric[TB_MET_AGC_GAIN] = (unsigned int)fe_out[WP_FO_AGC_GAIN] & 0xFFFu;
    current.metric[TB_MET_PHASE_ERR_SUM] = saturate32(phase_err_sum);
    current.metric[TB_MET_PHASE_ERR_COUNT] = saturate32(phase_err_count);
    eq_err_sum = eq_err_count = phase_err_sum = phase_err_count = 0;
    memcpy(r, &current, sizeof(*r));
    memset(&current, 0, sizeof(current));
    current.ordinal = -1;
    current.primary_k = -1;
    done = record_count++;
  }
  return done;
}

int tb_fe_out(int index)
{
  return index >= 0 && index < WP_FO_COUNT ? fe_out[index] : 0;
}

/* Field of a finished front-end sector: status, backup, ta, sync errors, beats, ordinal,
   primary k, and k of the hit of either mark */
int tb_record_field(int id, int what)
{
  const tb_record_t *r = &records[id % TB_RECORDS];
  if (id < 0 || id >= record_count || id + TB_RECORDS < record_count) return -1;
  switch (what) {
    case 0: return r->status;
    case 1: return r->backup;
    case 2: return r->ta;
    case 3: return r->sync_err;
    case 4: return r->beats;
    case 5: return r->ordinal;
    case 6: return r->primary_k;
    default: return r->hit_k;
  }
}

/* Erased codeword bits of a finished sector, with the first and last of them (-1 without any);
   returns -1 if the record is gone */
int tb_record_erasure(int id, int *first, int *last)
{
  const tb_record_t *r = &records[id % TB_RECORDS];
  int count = 0;

  *first = -1;
  *last = -1;
  if (id < 0 || id >= record_count || id + TB_RECORDS < record_count) return -1;
  for (int i = 0; i < 4 * r->beats && i < WP_CW_BITS_MAX; i++) {
    if (!r->erase[i]) continue;
    if (*first < 0) *first = i;
    *last = i;
    count++;
  }
  return count;
}

/* Equalizer register tap of a zone designed for a channel, target and sample amplitude */
int tb_zone_eq_tap(int kind, double density, int amplitude, int g0, int g1, int g2, int g3,
                   int g4, int tap)
{
  int target[5] = {g0, g1, g2, g3, g4};
  int taps[10];
  if (tap < 0 || tap >= 10 || wp_eq_design(kind, density, (double)amplitude, target, taps) < 0)
    return -1000;
  return taps[tap];
}

/* AGC target of a zone: the preamble RMS at the sample amplitude, rounded */
int tb_zone_agc_target(int kind, double density, int amplitude)
{
  return (int)floor(wp_preamble_rms(kind, density, (double)amplitude) + 0.5);
}

/* Front-end metric of a finished sector, -1 if the record is gone */
long long tb_record_metric(int id, int what)
{
  const tb_record_t *r = &records[id % TB_RECORDS];
  if (id < 0 || id >= record_count || id + TB_RECORDS < record_count || what < 0 ||
      what >= TB_MET_COUNT)
    return -1;
  return (long long)r->metric[what];
}

/* Device codeword beat seen at the buffer input */
void tb_dut_beat(int ordinal, int index, int data, int erase)
{
  int s = ordinal % TB_LLR_SECTORS;
  if (ordinal < 0 || index < 0 || 4 * index + 3 >= WP_CW_BITS_MAX) return;
  if (index == 0) {
    dut_beats[s] = 0;
    memset(dut_llr_seen[s], 0, WP_CW_BITS_MAX);
  }
  for (int j = 0; j < 4; j++) {
    dut_sample[s][4 * index + j] = (char)((data >> (8 * j)) & 0xFF);
    dut_erase[s][4 * index + j] = (char)((erase >> j) & 1);
  }
  dut_beats[s] = index + 1;
}

/* Device first-pass LLR word, six bits per position */
void tb_dut_llr(int ordinal, int word, const unsigned int *data)
{
  int s = ordinal % TB_LLR_SECTORS;
  if (ordinal < 0 || word < 0 || 32 * word + 31 >= WP_CW_BITS_MAX) return;
  for (int i = 0; i < 32; i++) {
    int bit = 6 * i, w = bit / 32;
    unsigned long long pair = data[w];
    unsigned int v;
    if (w + 1 < 6) pair |= (unsigned long long)data[w + 1] << 32;
    v = (unsigned int)(pair >> (bit % 32)) & 0x3Fu;
    dut_llr[s][32 * word + i] = (signed char)(v >= 32 ? (int)v - 64 : (int)v);
    dut_llr_seen[s][32 * word + i] = 1;
  }
}

/* Count device samples that differ from the model's, -1 if the beat counts differ */
int tb_compare_beats(int id)
{
  const tb_record_t *r = &records[id % TB_RECORDS];
  int s = r->ordinal % TB_LLR_SECTORS, bad = 0;
  if (r->ordinal < 0) return 0;
  if (dut_beats[s] != r->beats) return -1;
  for (int i = 0; i < 4 * r->beats; i++) {
    if (dut_sample[s][i] != r->sample[i] || dut_erase[s][i] != r->erase[i]) {
      if (bad < 4)
        printf("tb_top:     codeword bit %d: model sample %d erase %d, device sample %d erase %d\n", i,
               r->sample[i], r->erase[i], dut_sample[s][i], dut_erase[s][i]);
      bad++;
    }
  }
  return bad;
}

/* Replay the back end on the device's own codeword samples */
int tb_expect_device(int id, int code_h, int book_h, int bt_h, const int *bind, int scr_en,
                     int scr_seed, int d, int lbud, int glob, int loc)
{
  unsigned int table[WP_BT_POS];
  int cfg[WP_DC_COUNT];
  const tb_record_t *r = &records[id % TB_RECORDS];
  int s = r->ordinal % TB_LLR_SECTORS;

  memset(expect_status, 0, sizeof(expect_status));
  memset(expect_beats, 0, sizeof(expect_beats));
  if (id < 0 || id >= record_count || r->ordinal < 0) return -1;
  for (int p = 0; p < WP_BT_POS; p++) table[p] = bt_h >= 0 ? (unsigned int)wp_dpi_branch_word(bt_h, p) : 0;
  wp_det_cfg_from_bind((const unsigned int *)bind, 1, bt_h >= 0 ? table : NULL, cfg);
  return wp_dpi_replay(code_h, book_h, cfg, scr_en, scr_seed, d, lbud, glob, loc, dut_sample[s],
                       dut_erase[s], (long long *)expect_beats, expect_llr, expect_status);
}

/* Replay a finished sector; bind holds the binding record as nine words */
int tb_expect(int id, int code_h, int book_h, int bt_h, const int *bind, int scr_en, int scr_seed,
              int d, int lbud, int glob, int loc)
{
  unsigned int table[WP_BT_POS];
  int cfg[WP_DC_COUNT];
  const tb_record_t *r = &records[id % TB_RECORDS];

  memset(expect_status, 0, sizeof(expect_status));
  memset(expect_beats, 0, sizeof(expect_beats));
  if (id < 0 || id >= record_count) return -1;
  for (int p = 0; p < WP_BT_POS; p++) table[p] = bt_h >= 0 ? (unsigned int)wp_dpi_branch_word(bt_h, p) : 0;
  wp_det_cfg_from_bind((const unsigned int *)bind, 1, bt_h >= 0 ? table : NULL, cfg);
  return wp_dpi_replay(code_h, book_h, cfg, scr_en, scr_seed, d, lbud, glob, loc, r->sample,
                       r->erase, (long long *)expect_beats, expect_llr, expect_status);
}

long long tb_expect_beat(int i)
{
  return (long long)expect_beats[i];
}

int tb_expect_status(int field)
{
  return field >= 0 && field < WP_RS_COUNT ? expect_status[field] : -1;
}

/* Compare device first-pass LLRs with the last replay; returns mismatches, -1 if none seen */
int tb_compare_llr(int id, int n, int *seen)
{
  const tb_record_t *r = &records[id % TB_RECORDS];
  int s = r->ordinal % TB_LLR_SECTORS, bad = 0;
  *seen = 0;
  if (r->ordinal < 0) return 0;
  for (int i = 0; i < n && i < WP_CW_BITS_MAX; i++) {
    if (!dut_llr_seen[s][i]) continue;
    (*seen)++;
    if (dut_llr[s][i] != expect_llr[i]) bad++;
  }
  return bad;
}

/* Model-only run of a planned track: gates, front end and replay to convergence */
#define TB_PLAN_MAX 128
#define TB_PLAN_STATUS 0
#define TB_PLAN_GLOBAL 1
#define TB_PLAN_LOCAL 2
#define TB_PLAN_CONVERGED 3
#define TB_PLAN_UNSAT 4
#define TB_PLAN_FIELDS 5

static long long plan_rise[TB_PLAN_MAX], plan_fall[TB_PLAN_MAX];
static int plan_result[TB_PLAN_MAX][TB_PLAN_FIELDS];
static int plan_gates;
static double plan_err_sum;
static long long plan_err_count;

void tb_plan_reset(void)
{
  plan_gates = 0;
  memset(plan_result, 0, sizeof(plan_result));
}

int tb_plan_gate(long long rise, long long fall)
{
  if (plan_gates == TB_PLAN_MAX) return -1;
  plan_rise[plan_gates] = rise;
  plan_fall[plan_gates] = fall;
  return plan_gates++;
}

/* Step a fresh front-end model over the track as the formatter plays it from cycle 0, taking
   the zone settings from the cycle after each rising edge, and replay every sector with a
   codeword up to gbud global iterations; returns the number of sectors the front end finished */
int tb_plan_run_cfg(const int *zone_cfg, const int *det_cfg, int code_h, int book_h, int scr_en,
                    int scr_seed, int d, int lbud, int gbud)
{
  static char sample[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX];
  static long long beats[WP_D_4K / 64];
  static char llr[WP_CW_BITS_MAX];
  int cfg[WP_FC_COUNT], out[WP_FO_COUNT];
  int status[WP_RS_COUNT];
  int h = wp_fe_open(), gate = 0, finished = 0, previous = 0, configure = 0, current = -1;
  long long end, c;

  if (h < 0 || plan_gates == 0) return -1;
  memset(cfg, 0, sizeof(cfg));
  end = plan_fall[plan_gates - 1] + 4096;
  plan_err_sum = 0.0;
  plan_err_count = 0;

  for (c = 0; c < end && finished < plan_gates; c++) {
    int level;

    /* Raise and drop the gates as the formatter does */
    if (current < 0 && gate < plan_gates && plan_rise[gate] <= c) current = gate++;
    level = current >= 0 && c < plan_fall[current];
    if (current >= 0 && c >= plan_fall[current]) current = -1;
    if (level && !previous) configure = 1;
    previous = level;

    wp_fe_cycle(h, cfg, tb_track_word(c), level, out);
    if (configure && level) {
      memcpy(cfg, zone_cfg, sizeof(cfg));
      configure = 0;
    }

    /* Sum the squared equalizer error over gated samples that are not erased */
    if (out[WP_FO_EQ_VALID] && (out[WP_FO_EQ_GATE] & 1)) {
      for (int j = 0; j < 4; j++) {
        int e = lane(out[WP_FO_EQ_DATA], j) - lane(out[WP_FO_EQ_IDEAL], j);
        if ((out[WP_FO_EQ_ERASE] >> j) & 1) continue;
        plan_err_sum += (double)(e * e);
        plan_err_count++;
      }
    }

    /* Collect the codeword and replay it when the sector is done */
    if (out[WP_FO_BEAT_VALID]) {
      int b = out[WP_FO_BEAT_INDEX];
      for (int j = 0; j < 4 && 4 * b + j < WP_CW_BITS_MAX; j++) {
        sample[4 * b + j] = (char)out[WP_FO_BEAT_DATA0 + j];
        erase[4 * b + j] = (char)((out[WP_FO_BEAT_ERASE] >> j) & 1);
      }
    }
    if (out[WP_FO_DONE_VALID]) {
      int *r = plan_result[finished];
      r[TB_PLAN_STATUS] = out[WP_FO_DONE_STATUS];
      if (r[TB_PLAN_STATUS] == 0 &&
          wp_dpi_replay(code_h, book_h, det_cfg, scr_en, scr_seed, d, lbud, gbud, -1, sample,
                        erase, beats, llr, status) >= 0) {
        r[TB_PLAN_GLOBAL] = status[WP_RS_GLOBAL];
        r[TB_PLAN_LOCAL] = status[WP_RS_ITERS];
        r[TB_PLAN_CONVERGED] = status[WP_RS_CONVERGED];
        r[TB_PLAN_UNSAT] = status[WP_RS_UNSAT];
      }
      memset(sample, 0, sizeof(sample));
      memset(erase, 0, sizeof(erase));
      finished++;
    }
  }
  wp_fe_close(h);
  return finished;
}

/* Mean square equalizer error of the last planned run over its gated samples, -1 without one */
double tb_plan_error(void)
{
  return plan_err_count > 0 ? plan_err_sum / (double)plan_err_count : -1.0;
}

/* The same with the settings as fe_cfg and binding-record words */
int tb_plan_run(const int *fe_words, const int *bind, int code_h, int book_h, int bt_h,
                int scr_en, int scr_seed, int d, int lbud, int gbud)
{
  unsigned int table[WP_BT_POS];
  int zone_cfg[WP_FC_COUNT], det_cfg[WP_DC_COUNT];
  wp_fe_cfg_from_words((const unsigned int *)fe_words, zone_cfg);
  for (int p = 0; p < WP_BT_POS; p++) table[p] = bt_h >= 0 ? (unsigned int)wp_dpi_branch_word(bt_h, p) : 0;
  wp_det_cfg_from_bind((const unsigned int *)bind, 1, bt_h >= 0 ? table : NULL, det_cfg);
  return tb_plan_run_cfg(zone_cfg, det_cfg, code_h, book_h, scr_en, scr_seed, d, lbud, gbud);
}

/* Field of a planned sector: front-end status, global and local iterations, converged, unsatisfied */
int tb_plan_result(int i, int what)
{
  if (i < 0 || i >= plan_gates || what < 0 || what >= TB_PLAN_FIELDS) return -1;
  return plan_result[i][what];
}

#ifdef __cplusplus
}
#endif
