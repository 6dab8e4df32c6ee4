/* Sector replay through the back end */
#include <string.h>

#include "wp_model.h"

int wp_replay_sector(const wp_code_t *code, const wp_codebook_t *book, const int *cfg,
                     int scr_en, int scr_seed, int d, int lbud, int glob, int loc,
                     const char *samples, const char *erase, unsigned char *u_out,
                     char *llr_first, int *status)
{
  static char ext[WP_CW_BITS_MAX], llr[WP_CW_BITS_MAX];
  static signed char ext_next[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX];
  int pass_cfg[WP_DC_COUNT];
  int n = code->nb * WP_Z, coded = cfg[WP_DC_CODED], conflicts = 0, g;
  wp_ldpc_result_t res;

  memset(status, 0, sizeof(int) * WP_RS_COUNT);
  memset(u_out, 0, (size_t)d);
  if (glob < 1)
    return 0;

  /* Run each global iteration: detector pass, then decode */
  memcpy(pass_cfg, cfg, sizeof(pass_cfg));
  memset(ext, 0, sizeof(ext));
  res.converged = res.iters = res.unsat = 0;
  for (g = 1; g <= glob; g++) {
    pass_cfg[WP_DC_FIRST] = g == 1;
    conflicts += wp_det_pass(pass_cfg, samples, erase, ext, llr, NULL);

    /* Count the pass's LLRs below the low-reliability magnitude */
    for (int i = 0; i < n; i++)
      if (llr[i] > -WP_LOWREL_MAG && llr[i] < WP_LOWREL_MAG)
        status[WP_RS_LOWREL]++;
    if (g == 1 && llr_first)
      memcpy(llr_first, llr, (size_t)n);
    wp_ldpc_decode(code, coded, lbud, g == glob ? loc : -1, (const signed char *)llr, ext_next,
                   hard, &res);
    memcpy(ext, ext_next, (size_t)n);
    status[WP_RS_GLOBAL] = g;

    /* Without given counts the sector ends at convergence */
    if (loc < 0 && res.converged)
      break;

    /* An earlier global that converged would have ended the sector */
    if (g < glob && res.converged)
      status[WP_RS_MISMATCH] = 1;
  }
  if (loc >= 0 && res.iters != loc)
    status[WP_RS_MISMATCH] = 1;

  /* Release the decisions */
  status[WP_RS_INVALID] =
      wp_release_data(code, book, scr_en, scr_seed, coded, hard, d, u_out) > 0;
  status[WP_RS_CONVERGED] = res.converged;
  status[WP_RS_ITERS] = res.iters;
  status[WP_RS_UNSAT] = res.unsat;
  status[WP_RS_CONFLICTS] = conflicts;
  return 1;
}

int wp_dpi_replay(int code_h, int book_h, const int *cfg, int scr_en, int scr_seed, int d,
                  int lbud, int glob, int loc, const char *samples, const char *erase,
                  long long *beats, char *llr_first, int *status)
{
  static wp_code_t code;
  static unsigned char u[WP_D_4K];
  const wp_codebook_t *book = book_h >= 0 ? wp_codebook_of(book_h) : NULL;
  int result, nb = wp_dpi_code_info(code_h, 1);

  if (nb < 0 || d > WP_D_4K || (book_h >= 0 && !book) || nb != cfg[WP_DC_NB])
    return -1;
  if (wp_dpi_code_copy(code_h, &code) != 0)
    return -1;
  code.pper = cfg[WP_DC_PPER];
  result = wp_replay_sector(&code, book, cfg, scr_en, scr_seed, d, lbud, glob, loc, samples,
                            erase, u, llr_first, status);
  wp_pack_beats(u, d, (unsigned long long *)beats);
  return result;
}

int wp_dpi_invalid_beats(int code_h, int book_h, int pper, int d, const char *hard_media,
                         char *flags)
{
  static wp_code_t code;
  const wp_codebook_t *book = book_h >= 0 ? wp_codebook_of(book_h) : NULL;

  if (d > WP_D_4K || (book_h >= 0 && !book) || wp_dpi_code_copy(code_h, &code) != 0)
    return -1;
  code.pper = pper;
  return wp_release_invalid_beats(&code, book, (const unsigned char *)hard_media, d,
                                  (unsigned char *)flags);
}
