/* Layered min-sum LDPC decoder model */
#include <string.h>

#include "wp_model.h"

#define MAG_MAX 31

static int sat(int x, int limit)
{
  if (x > limit)
    return limit;
  if (x < -limit)
    return -limit;
  return x;
}

/* Normalize a check magnitude by three quarters */
static int norm(int m)
{
  return (3 * m) >> 2;
}

int wp_apriori(int ext, int sdec)
{
  int scaled = ext * sdec;

  /* Shift arithmetically so that negative values floor */
  scaled = scaled >= 0 ? scaled >> 3 : -((-scaled + 7) >> 3);
  return sat(scaled, WP_LLR_MAX);
}

void wp_ldpc_decode(const wp_code_t *code, int coded_bits, int lbud, int stop_after,
                    const signed char *llr_media, signed char *ext_media,
                    unsigned char *hard_media, wp_ldpc_result_t *res)
{
  static short app[WP_NB_MAX][WP_Z];
  static short input[WP_NB_MAX][WP_Z];
  static signed char msg[WP_EDGE_MAX][WP_Z];
  static short t_val[WP_LAYER_EDGE_MAX][WP_Z];
  static unsigned char flip[WP_CW_BITS_MAX];
  static unsigned char hard_cols[WP_CW_BITS_MAX], zero_cols[WP_CW_BITS_MAX];
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int ksys = code->nb - code->mb;
  int limit, iter, b, r;

  /* Load APP, with pad bits as certain zeros and patterned parity lanes negated */
  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  wp_parity_pattern_media(code, flip);
  for (b = 0; b < code->nb; b++) {
    int c = media_col[b];
    for (r = 0; r < WP_Z; r++) {
      int v = llr_media[b * WP_Z + r];
      if (flip[b * WP_Z + r])
        v = -v;
      if (c < ksys && c * WP_Z + r >= coded_bits)
        v = WP_APP_MAX;
      app[c][r] = (short)v;
      input[c][r] = (short)v;
    }
  }
  memset(msg, 0, sizeof(msg));

  /* Run local iterations up to the budget or the cut */
  limit = lbud;
  if (stop_after >= 0 && stop_after < limit)
    limit = stop_after;
  if (limit < 0)
    limit = 0;
  for (iter = 0; iter < limit;) {
    int converged = 1, first = 0;

    while (first < code->n_edges) {
      int last = first, n, k;
      while (!code->layer_end[last])
        last++;
      n = last - first + 1;

      for (r = 0; r < WP_Z; r++) {
        int min1 = MAG_MAX + 1, min2 = MAG_MAX + 1, idx = 0, sign = 0, parity = 0;

        /* Read the layer and find its two smallest magnitudes */
        for (k = 0; k < n; k++) {
          int edge = first + k;
          int q = app[code->col[edge]][(r + code->shift[edge]) % WP_Z];
          int t = sat(q - msg[edge][r], WP_APP_MAX);
          int mag = t < 0 ? -t : t;
          if (mag > MAG_MAX)
            mag = MAG_MAX;
          t_val[k][r] = (short)t;
          parity ^= q < 0;
          sign ^= t < 0;
          if (mag < min1) {
            min2 = min1;
            min1 = mag;
            idx = k;
          } else if (mag < min2) {
            min2 = mag;
          }
        }
        /* A zero q counts as a 0 here. Only a zero written back keeps the iteration from
           converging, because the write-back of a zero q gives that bit its value. */
        if (parity)
          converged = 0;
        if (min2 > MAG_MAX)
          min2 = MAG_MAX;

        /* Write the new messages and APP values back */
        for (k = 0; k < n; k++) {
          int edge = first + k;
          int t = t_val[k][r];
          int mag = norm(k == idx ? min2 : min1);
          int neg = sign ^ (t < 0);
          int new_msg = neg ? -mag : mag;
          short *slot = &app[code->col[edge]][(r + code->shift[edge]) % WP_Z];
          int updated = sat(t + new_msg, WP_APP_MAX);
          if ((updated < 0) != (*slot < 0) || updated == 0)
            converged = 0;
          msg[edge][r] = (signed char)new_msg;
          *slot = (short)updated;
        }
      }
      first = last + 1;
    }
    iter++;
    if (converged)
      break;
  }

  /* Final pass: extrinsic of the written bits and codeword decisions in media order */
  for (b = 0; b < code->nb; b++) {
    int c = media_col[b];
    for (r = 0; r < WP_Z; r++) {
      int pad = c < ksys && c * WP_Z + r >= coded_bits;
      int ext = sat(app[c][r] - input[c][r], WP_LLR_MAX);
      if (flip[b * WP_Z + r])
        ext = -ext;
      ext_media[b * WP_Z + r] = (signed char)(pad ? WP_LLR_MAX : ext);
      hard_media[b * WP_Z + r] = app[c][r] < 0;
      hard_cols[c * WP_Z + r] = app[c][r] < 0;
      zero_cols[c * WP_Z + r] = app[c][r] == 0;
    }
  }

  /* Count the unsatisfied rows, and the columns outside every row that hold a zero */
  res->iters = iter;
  res->unsat = wp_ldpc_unsat_rows(code, hard_cols, zero_cols) +
               wp_ldpc_unsat_columns(code, zero_cols);
  res->converged = res->unsat == 0;
}
