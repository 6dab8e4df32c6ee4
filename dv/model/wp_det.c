/* SOVA detector model */
#include <string.h>

#include "wp_model.h"

#define STATES 16
#define BRANCHES 32
#define WINDOW 512
#define WARMUP 32
#define SEAM_BITS 4
#define MASK_STEPS 8
#define CARRY_EVERY 8
#define WINDOWS_MAX ((WP_CW_BITS_MAX + WINDOW - 1) / WINDOW)
#define REL_MAX 255
#define MEMORY_MAX (64 + 2)

typedef struct {
  unsigned short metric[STATES];
  unsigned char valid[STATES];
  unsigned char decision[STATES];
  unsigned char bits[STATES][MEMORY_MAX];
  unsigned char rel[STATES][MEMORY_MAX];
} trellis_t;

/* Shift right rounding toward minus infinity */
static int floor_shift(int value, int shift)
{
  return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
}

static int clamp(int value, int low, int high)
{
  return value < low ? low : (value > high ? high : value);
}

/* Metric difference as a signed 16-bit number */
static int diff16(unsigned short a, unsigned short b)
{
  return (int)(short)(unsigned short)(a - b);
}

/* Ideal sample of branch j */
int wp_det_ideal(const int *cfg, int j)
{
  int sum = 0, i;

  for (i = 0; i < 5; i++)
    sum += cfg[WP_DC_G0 + i] * (((j >> i) & 1) ? 1 : -1);
  return sum;
}

/* Label of a branch or path bit from the bit and its predecessor */
int wp_det_label(const int *cfg, int bit, int before)
{
  return cfg[WP_DC_PRE_EN] ? (bit ^ before) & 1 : bit & 1;
}

/* Systematic index of every media bit, -1 for parity */
void wp_det_systematic_index(const int *cfg, int *sys)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX], b, r;
  int nb = cfg[WP_DC_NB];

  wp_layout(nb, cfg[WP_DC_MB], cfg[WP_DC_PPER], media_col, media_kind);
  for (b = 0; b < nb; b++)
    for (r = 0; r < WP_Z; r++)
      sys[b * WP_Z + r] = media_kind[b] == WP_BLOCK_SYS ? media_col[b] * WP_Z + r : -1;
}

/* Enables of step k: all branches unless the five newest bits are coded */
unsigned int wp_det_step_enables(const int *cfg, const int *sys, int k)
{
  int i;

  if (!cfg[WP_DC_BT_EN] || k < 4)
    return 0xffffffffu;
  for (i = 0; i < 5; i++)
    if (sys[k - i] < 0 || sys[k - i] >= cfg[WP_DC_CODED])
      return 0xffffffffu;
  return (unsigned int)cfg[WP_DC_BT_TABLE + sys[k] % cfg[WP_DC_BT_LEN]];
}

/* Branch metric BM(j, z) of step k */
static int branch_metric(const int *cfg, int j, int z, int y_now, int y_before, int erased,
                         int apriori)
{
  int set = j & 7, jp = (z << 4) | (j >> 1);
  int e1 = y_now - wp_det_ideal(cfg, j), e0 = y_before - wp_det_ideal(cfg, jp);
  int big = 32 * e1 - cfg[WP_DC_DDNP + 3 * set] * e0;
  int v = clamp(floor_shift(big * cfg[WP_DC_DDNP + 3 * set + 1], 9), -127, 127);
  int noise = erased ? 0 : ((v * v) >> 4) + cfg[WP_DC_DDNP + 3 * set + 2];
  int u = wp_det_label(cfg, j & 1, (j >> 1) & 1);

  return u ? noise + 4 * apriori : noise;
}

/* Best valid state by 16-bit metric difference, ties to the lower state */
static int best_state(const trellis_t *tr)
{
  int best = -1, t;

  for (t = 0; t < STATES; t++)
    if (tr->valid[t] && (best < 0 || diff16(tr->metric[t], tr->metric[best]) < 0))
      best = t;
  return best < 0 ? 0 : best;
}

/* One add-compare-select step with the survivor and Hagenauer update */
static void acs_step(const int *cfg, trellis_t *tr, unsigned int enables, const int *bm0,
                     const int *bm1, int depth)
{
  static trellis_t next;
  int t, m;

  for (t = 0; t < STATES; t++) {
    int a = t >> 1, b = (t >> 1) + 8;
    int bma = tr->decision[a] ? bm1[t] : bm0[t];
    int bmb = tr->decision[b] ? bm1[t + 16] : bm0[t + 16];
    unsigned short ca = (unsigned short)(tr->metric[a] + bma);
    unsigned short cb = (unsigned short)(tr->metric[b] + bmb);
    int va = tr->valid[a] && ((enables >> t) & 1);
    int vb = tr->valid[b] && ((enables >> (t + 16)) & 1);
    int s = diff16(cb, ca);
    int d = vb && (!va || s < 0);
    int dm = va && vb ? (s < 0 ? -s : s) : REL_MAX;
    int from = d ? b : a, other = d ? a : b;

    next.decision[t] = (unsigned char)d;
    next.metric[t] = d ? cb : ca;
    next.valid[t] = (unsigned char)(va || vb);
    if (dm > REL_MAX)
      dm = REL_MAX;

    /* Append the new bit to the chosen survivor */
    next.bits[t][0] = (unsigned char)(t & 1);
    next.rel[t][0] = REL_MAX;
    for (m = 1; m <= depth + 1; m++) {
      next.bits[t][m] = tr->bits[from][m - 1];
      next.rel[t][m] = tr->rel[from][m - 1];
    }

    /* Lower the reliability of bits whose labels differ between the candidates */
    if (va && vb) {
      for (m = 0; m <= depth; m++) {
        int mine = wp_det_label(cfg, next.bits[t][m], next.bits[t][m + 1]);
        int bit_other = m == 0 ? (t & 1) : tr->bits[other][m - 1];
        int before_other = tr->bits[other][m];
        int theirs = wp_det_label(cfg, bit_other, before_other);
        if (mine != theirs && next.rel[t][m] > dm)
          next.rel[t][m] = (unsigned char)dm;
      }
    }
  }
  memcpy(tr, &next, sizeof(next));
}

/* Scale one soft output to an LLR */
static char output_llr(const int *cfg, int label, int rel, int apriori, int erased)
{
  int p = label ? -rel : rel;
  int x = p - 4 * apriori;

  if (erased)
    return 0;
  return (char)clamp(floor_shift(x * cfg[WP_DC_SDET], 5), -WP_LLR_MAX, WP_LLR_MAX);
}

/* End masks of steps e - 7 to e, formed backward from the end state sigma */
static void end_masks(const int *cfg, const int *sys, int last, int sigma, unsigned int *mask)
{
  int m, a, x;

  mask[MASK_STEPS - 1] = 1u << sigma;
  for (m = MASK_STEPS - 1; m > 0; m--) {
    unsigned int enables = wp_det_step_enables(cfg, sys, last - (MASK_STEPS - 1) + m);
    unsigned int before = 0;
    for (a = 0; a < STATES; a++)
      for (x = 0; x < 2; x++) {
        int j = (a << 1) | x;
        if (((enables >> j) & 1) && ((mask[m] >> (j & 15)) & 1))
          before |= 1u << a;
      }
    mask[m - 1] = before;
  }
}

/* Is window w of a pass carried: a later pass, and w a nonzero multiple of eight */
static int carried_window(const int *cfg, int window)
{
  return !cfg[WP_DC_FIRST] && window > 0 && window % CARRY_EVERY == 0;
}

int wp_det_window_run(const int *cfg, const char *samples, const char *erase, const char *ext,
                      int window, int sigma_in, int rho_in, char *llr_out, char *nrz_out,
                      int *seam_out, int *end_out)
{
  static trellis_t tr;
  static int sys[WP_CW_BITS_MAX];
  unsigned int mask[MASK_STEPS];
  int n = cfg[WP_DC_NB] * WP_Z;
  int depth = cfg[WP_DC_PMEM];
  int out_first = window * WINDOW;
  int last = (out_first + WINDOW < n ? out_first + WINDOW : n) - 1;
  int first = window == 0 ? 0 : out_first - WARMUP;
  int carried = window > 0 && rho_in >= 0;
  int emit_first = window == 0 || carried ? out_first : out_first - SEAM_BITS;
  int given = sigma_in >= 0 && sigma_in < STATES;
  int pref_hist[2] = {0, 0};
  int seam = 0, conflicts = 0, sigma, k, t, j, m;

  if (depth < 16 || depth > 64 || out_first >= n || window < 0 || rho_in >= STATES)
    return -1;
  wp_det_systematic_index(cfg, sys);
  if (given)
    end_masks(cfg, sys, last, sigma_in, mask);

  /* Start from START alone in window 0, from every state elsewhere */
  memset(&tr, 0, sizeof(tr));
  for (t = 0; t < STATES; t++) {
    tr.valid[t] = (unsigned char)(window != 0 || t == (cfg[WP_DC_START] & 15));
    for (m = 0; m <= depth + 1; m++) {
      tr.bits[t][m] = (unsigned char)(m < 4 ? (t >> m) & 1 : 0);
      tr.rel[t][m] = REL_MAX;
    }
  }

  for (k = first; k <= last; k++) {
    int bm0[BRANCHES], bm1[BRANCHES];
    int y_now = (signed char)samples[k];
    int y_before = k == first ? 0 : (signed char)samples[k - 1];
    int apriori = cfg[WP_DC_FIRST] ? 0 : wp_apriori((signed char)ext[k], cfg[WP_DC_SDEC]);
    int i = k - depth;

    /* Branch metrics for both values of the bit older than the state */
    for (j = 0; j < BRANCHES; j++) {
      bm0[j] = branch_metric(cfg, j, 0, y_now, y_before, erase[k] & 1, apriori);
      bm1[j] = branch_metric(cfg, j, 1, y_now, y_before, erase[k] & 1, apriori);
    }
    acs_step(cfg, &tr, wp_det_step_enables(cfg, sys, k), bm0, bm1, depth);

    /* Continue a carried window from the end state of the window before */
    if (carried && k == out_first - 1) {
      if (tr.valid[rho_in]) {
        for (t = 0; t < STATES; t++)
          if (t != rho_in)
            tr.valid[t] = 0;
      } else {
        conflicts++;
      }
    }

    /* Emission rule, steered by the end mask over the last eight steps */
    if (i >= emit_first) {
      unsigned int steer = 0xffffu;
      int pref = pref_hist[0], agree = 0, bit, best;
      if (given && k > last - MASK_STEPS) {
        unsigned int masked = mask[k - (last - MASK_STEPS + 1)];
        for (t = 0; t < STATES; t++)
          if (tr.valid[t] && ((masked >> t) & 1))
            steer = masked;
      }
      for (t = 0; t < STATES; t++)
        if (tr.valid[t] && ((steer >> t) & 1) && tr.bits[t][depth] == pref)
          agree = 1;
      bit = agree ? pref : !pref;
      for (t = 0; t < STATES; t++)
        if (tr.bits[t][depth] != bit)
          tr.valid[t] = 0;
      best = best_state(&tr);
      if (i >= out_first) {
        int lab = wp_det_label(cfg, tr.bits[best][depth], tr.bits[best][depth + 1]);
        int apr_i = cfg[WP_DC_FIRST] ? 0 : wp_apriori((signed char)ext[i], cfg[WP_DC_SDEC]);
        llr_out[i] = output_llr(cfg, lab, tr.rel[best][depth], apr_i, erase[i] & 1);
        if (nrz_out)
          nrz_out[i] = (char)tr.bits[best][depth];
      } else {
        seam = (seam << 1 | bit) & 15;
      }
    }

    /* Keep the preferred bit for two steps ahead */
    pref_hist[0] = pref_hist[1];
    pref_hist[1] = tr.bits[best_state(&tr)][depth - 2];
  }

  /* Fix the end state and flush the last bits from its survivor */
  sigma = sigma_in;
  if (!given || !tr.valid[sigma]) {
    conflicts += given;
    sigma = best_state(&tr);
  }
  for (m = depth - 1; m >= 0; m--) {
    int i = last - m;
    int lab = wp_det_label(cfg, tr.bits[sigma][m], tr.bits[sigma][m + 1]);
    int rel = tr.rel[sigma][m];
    int apr_i = cfg[WP_DC_FIRST] ? 0 : wp_apriori((signed char)ext[i], cfg[WP_DC_SDEC]);
    if (i < out_first)
      continue;
    for (t = 0; t < STATES; t++) {
      if (t == sigma || !tr.valid[t])
        continue;
      if (wp_det_label(cfg, tr.bits[t][m], tr.bits[t][m + 1]) != lab) {
        int gap = clamp(diff16(tr.metric[t], tr.metric[sigma]), 0, REL_MAX);
        if (gap < rel)
          rel = gap;
      }
    }
    llr_out[i] = output_llr(cfg, lab, rel, apr_i, erase[i] & 1);
    if (nrz_out)
      nrz_out[i] = (char)tr.bits[sigma][m];
  }
  if (seam_out)
    *seam_out = window == 0 || carried ? -1 : seam;
  if (end_out)
    *end_out = sigma;
  return conflicts;
}

int wp_det_window(const int *cfg, const char *samples, const char *erase, const char *ext,
                  int window, int sigma_in, char *llr_out, char *nrz_out, int *seam_out)
{
  int result = wp_det_window_run(cfg, samples, erase, ext, window, sigma_in, -1, llr_out, nrz_out,
                                 seam_out, NULL);
  return result < 0 ? -1 : result > 0;
}

int wp_det_pass(const int *cfg, const char *samples, const char *erase, const char *ext,
                char *llr_out, char *nrz_out)
{
  int n = cfg[WP_DC_NB] * WP_Z;
  int windows = (n + WINDOW - 1) / WINDOW, conflicts = 0, w;
  int seam[WINDOWS_MAX], end[WINDOWS_MAX], done[WINDOWS_MAX];

  if (windows > WINDOWS_MAX)
    return -1;
  memset(done, 0, sizeof(done));

  /* The window before a carried window ends free, and its end state starts the carried one */
  for (w = 0; w + 1 < windows; w++) {
    if (!carried_window(cfg, w + 1))
      continue;
    int result = wp_det_window_run(cfg, samples, erase, ext, w, -1, -1, llr_out, nrz_out,
                                   &seam[w], &end[w]);
    if (result < 0)
      return -1;
    conflicts += result;
    done[w] = 1;
  }

  /* Run the others from the end, so that each knows its neighbour's seam state */
  for (w = windows - 1; w >= 0; w--) {
    int sigma = w == windows - 1 || carried_window(cfg, w + 1) ? -1 : seam[w + 1];
    int rho = carried_window(cfg, w) ? end[w - 1] : -1;
    int result;
    if (done[w])
      continue;
    result = wp_det_window_run(cfg, samples, erase, ext, w, sigma, rho, llr_out, nrz_out, &seam[w],
                               &end[w]);
    if (result < 0)
      return -1;
    conflicts += result;
  }
  return conflicts;
}

/* Unsigned field of a bit vector held in 32-bit words */
static int field(const unsigned int *bits, int lsb, int width)
{
  int value = 0, i;

  for (i = width - 1; i >= 0; i--)
    value = (value << 1) | (int)((bits[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1);
  return value;
}

/* Signed field of a bit vector */
static int signed_field(const unsigned int *bits, int lsb, int width)
{
  int value = field(bits, lsb, width);
  return value >= (1 << (width - 1)) ? value - (1 << width) : value;
}

void wp_det_cfg_from_bind(const unsigned int *bind, int first, const unsigned int *bt_table,
                          int *cfg)
{
  int i;

  memset(cfg, 0, sizeof(int) * WP_DC_COUNT);
  for (i = 0; i < 5; i++)
    cfg[WP_DC_G0 + i] = signed_field(bind, 75 + 6 * i, 6);
  for (i = 0; i < 8; i++) {
    cfg[WP_DC_DDNP + 3 * i] = signed_field(bind, 105 + 18 * i, 6);
    cfg[WP_DC_DDNP + 3 * i + 1] = field(bind, 105 + 18 * i + 6, 6);
    cfg[WP_DC_DDNP + 3 * i + 2] = signed_field(bind, 105 + 18 * i + 12, 6);
  }
  cfg[WP_DC_NB] = field(bind, 1, 7);
  cfg[WP_DC_MB] = field(bind, 8, 4);
  cfg[WP_DC_PPER] = field(bind, 12, 7);
  cfg[WP_DC_BT_EN] = field(bind, 30, 1);
  cfg[WP_DC_BT_LEN] = field(bind, 32, 5);
  cfg[WP_DC_PRE_EN] = field(bind, 54, 1);
  cfg[WP_DC_START] = field(bind, 55, 4);
  cfg[WP_DC_CODED] = field(bind, 59, 16);
  cfg[WP_DC_PMEM] = field(bind, 249, 7);
  cfg[WP_DC_SDET] = field(bind, 263, 4);
  cfg[WP_DC_SDEC] = field(bind, 267, 4);
  cfg[WP_DC_FIRST] = first;
  for (i = 0; i < WP_BT_POS; i++)
    cfg[WP_DC_BT_TABLE + i] = bt_table ? (int)bt_table[i] : -1;
}
