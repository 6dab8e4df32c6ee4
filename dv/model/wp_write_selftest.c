/* Write chain self-test */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"

static int *passed_count, *failed_count;
static unsigned int rng_state = 0x2545f491u;

static unsigned int next_random(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static void check(int ok, const char *name, const char *why, int value)
{
  if (ok) {
    (*passed_count)++;
    printf("TEST %s PASS\n", name);
  } else {
    (*failed_count)++;
    printf("TEST %s FAIL ", name);
    printf(why, value);
    printf("\n");
  }
  fflush(stdout);
}

/* Compare the recurrence with the register form of the scrambler */
static void test_scrambler_sequence(void)
{
  static unsigned char a[70000], b[70000];
  static const int seeds[4] = {0, 0xffff, 0x2468, 0x0001};
  int k, bad = 0;

  printf("model_selftest: write scrambler\n");
  for (k = 0; k < 4; k++) {
    memset(a, 0, sizeof(a));
    wp_scramble(a, 70000, seeds[k]);
    wp_write_scrambler_sequence(seeds[k], 70000, b);
    if (memcmp(a, b, 70000) != 0)
      bad++;
  }
  check(bad == 0, "write_scrambler_sequence", "%d seeds differ from the register form", bad);

  /* Seed bit 15 is the first scrambler bit */
  wp_write_scrambler_sequence(0x8001, 16, b);
  check(b[0] == 1 && b[1] == 0 && b[14] == 0 && b[15] == 1, "write_scrambler_seed_order",
        "first bits %d differ from the seed", b[0] | b[15] << 1);
}

/* Encode random sectors with both encoders, check syndromes and release */
static void encode_case(const char *dir, const char *code_name, const char *book_name,
                        const char *tag, int d, const int *ppers, int n_pper)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static unsigned char u[WP_D_4K], back[WP_D_4K];
  static unsigned char m_gf2[WP_CW_BITS_MAX], m_walk[WP_CW_BITS_MAX], c_gf2[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static unsigned char hard[WP_CW_BITS_MAX];
  const wp_codebook_t *use_book = NULL;
  char path[512], name[160];
  int p, i;

  printf("model_selftest: write encoder %s%s%s\n", code_name, book_name ? " with " : "",
         book_name ? book_name : "");
  snprintf(path, sizeof(path), "%s/%s.code", dir, code_name);
  if (wp_code_load(&code, path) != 0) {
    snprintf(name, sizeof(name), "write_%s_load", code_name);
    check(0, name, "cannot load the code (%d)", -1);
    return;
  }
  if (book_name) {
    snprintf(path, sizeof(path), "%s/%s", dir, book_name);
    if (wp_codebook_load(&book, path) != 0) {
      snprintf(name, sizeof(name), "write_%s_book_load", code_name);
      check(0, name, "cannot load the codebook (%d)", -1);
      return;
    }
    use_book = &book;
  }

  for (p = 0; p < n_pper; p++) {
    int coded_gf2, coded_walk, unsat_model, unsat_rows, invalid, converged;
    wp_ldpc_result_t res;

    code.pper = ppers[p];
    for (i = 0; i < d; i++)
      u[i] = (unsigned char)(next_random() & 1);

    /* The elimination encoder against the dual-diagonal walk */
    coded_gf2 = wp_write_codeword_gf2(&code, use_book, 1, 0x1d0f, u, d, m_gf2);
    coded_walk = wp_write_codeword(&code, use_book, 1, 0x1d0f, u, d, m_walk);
    snprintf(name, sizeof(name), "write_%s%s_pper%d_encoders_agree", code_name, tag, ppers[p]);
    check(coded_gf2 > 0 && coded_gf2 == coded_walk &&
              memcmp(m_gf2, m_walk, (size_t)code.nb * WP_Z) == 0,
          name, "CODED %d, or the codewords differ", coded_gf2);

    /* Codeword bits under the written parity */
    memcpy(c_gf2, m_gf2, (size_t)code.nb * WP_Z);
    wp_parity_pattern_apply(&code, c_gf2);

    /* Zero syndrome by both checkers */
    unsat_model = wp_ldpc_syndrome(&code, c_gf2);
    unsat_rows = wp_write_syndrome_rows(&code, c_gf2);
    snprintf(name, sizeof(name), "write_%s%s_pper%d_syndrome", code_name, tag, ppers[p]);
    check(unsat_model == 0 && unsat_rows == 0, name, "%d unsatisfied rows", unsat_model + unsat_rows);

    /* A flipped parity bit is seen by the row checker */
    c_gf2[(code.nb - 1) * WP_Z + 17] ^= 1;
    unsat_rows = wp_write_syndrome_rows(&code, c_gf2);
    c_gf2[(code.nb - 1) * WP_Z + 17] ^= 1;
    snprintf(name, sizeof(name), "write_%s%s_pper%d_flip_seen", code_name, tag, ppers[p]);
    check(unsat_rows >= 2, name, "a flipped parity bit breaks %d rows", unsat_rows);

    /* Release recovers the user data */
    invalid = wp_release_data(&code, use_book, 1, 0x1d0f, coded_gf2, c_gf2, d, back);
    snprintf(name, sizeof(name), "write_%s%s_pper%d_release", code_name, tag, ppers[p]);
    check(invalid == 0 && memcmp(u, back, (size_t)d) == 0, name, "%d invalid words or data differ",
          invalid);

    /* Noiseless LLRs decode in one local iteration */
    for (i = 0; i < code.nb * WP_Z; i++)
      llr[i] = (signed char)(m_gf2[i] ? -WP_LLR_MAX : WP_LLR_MAX);
    wp_ldpc_decode(&code, coded_gf2, 5, -1, llr, ext, hard, &res);
    converged = res.converged && res.iters == 1 && memcmp(hard, c_gf2, (size_t)code.nb * WP_Z) == 0;
    snprintf(name, sizeof(name), "write_%s%s_pper%d_decodes", code_name, tag, ppers[p]);
    check(converged, name, "decoder ran %d iterations or changed bits", res.iters);
  }
}

/* Written sector framing against the channel model's sector builder */
static void test_sector_stream(const char *dir)
{
  static wp_code_t code;
  static unsigned char u[WP_D_512], w[WP_CW_BITS_MAX + 1024], c[WP_CW_BITS_MAX];
  static char c_text[WP_CW_BITS_MAX], nrz[WP_CW_BITS_MAX + 1024];
  int settings[WP_WS_COUNT];
  char path[512];
  int pre_len, bak_off, pre_en, s, n, i, bad_length = 0, bad_bits = 0, cases = 0;

  printf("model_selftest: write sector stream\n");
  snprintf(path, sizeof(path), "%s/code_512.code", dir);
  if (wp_code_load(&code, path) != 0) {
    check(0, "write_stream_load", "cannot load code_512 (%d)", -1);
    return;
  }
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  memset(settings, 0, sizeof(settings));
  settings[WP_WS_PPER] = 3;
  settings[WP_WS_SCR_EN] = 1;
  settings[WP_WS_SCR_SEED] = 0x2468;
  settings[WP_WS_SYNC_PRI] = 0xfcb3;
  settings[WP_WS_SYNC_BAK] = 0xd61f;

  /* Every preamble and gap length gives whole groups and the same bits as the builder */
  for (pre_len = 124; pre_len < 132; pre_len++)
    for (bak_off = 16; bak_off < 24; bak_off++)
      for (pre_en = 0; pre_en < 2; pre_en++) {
        int gap = bak_off - 16, tail = (4 - (pre_len + gap) % 4) % 4;
        settings[WP_WS_PRE_LEN] = pre_len;
        settings[WP_WS_BAK_OFF] = bak_off;
        settings[WP_WS_PRE_EN] = pre_en;
        s = wp_write_sector_bits(&code, NULL, settings, u, w, c);
        cases++;
        if (s % 4 != 0 || s != pre_len + bak_off + 16 + code.nb * WP_Z + 16 + tail)
          bad_length++;
        for (i = 0; i < code.nb * WP_Z; i++)
          c_text[i] = (char)c[i];
        n = wp_sector_nrz(pre_len, 0xfcb3, 0xd61f, bak_off, c_text, code.nb * WP_Z, pre_en,
                          16 + tail, nrz);
        if (n != s)
          bad_bits++;
        else
          for (i = 0; i < s; i++)
            if (nrz[i] != (char)w[i]) {
              bad_bits++;
              break;
            }
      }
  check(bad_length == 0, "write_stream_length", "%d framings give a wrong length", bad_length);
  check(bad_bits == 0 && cases == 128, "write_stream_bits",
        "%d framings differ from the channel model's builder", bad_bits);

  /* The precoder starts from bit 0 of the backup mark */
  settings[WP_WS_PRE_LEN] = 128;
  settings[WP_WS_BAK_OFF] = 32;
  settings[WP_WS_PRE_EN] = 1;
  s = wp_write_sector_bits(&code, NULL, settings, u, w, c);
  check(s > 0 && w[176] == ((c[0] ^ 1) & 1) && w[177] == ((c[1] ^ w[176]) & 1),
        "write_stream_precoder_start", "first codeword bit %d", s > 0 ? w[176] : -1);
}

/* Precompensation codes worked by hand */
static void test_precomp(void)
{
  static const unsigned char w[6] = {1, 0, 1, 1, 0, 0};
  static const unsigned char expected_entry[6] = {2, 5, 11, 6, 12, 8};
  unsigned char codes[6];
  unsigned int pcomp0 = 0, pcomp1 = 0;
  int i, bad = 0;

  printf("model_selftest: write precompensation\n");

  /* Code i for entries below 8 and 15 - i above, so that no two entries here share one */
  for (i = 0; i < 8; i++) {
    pcomp0 |= (unsigned int)i << (3 * i);
    pcomp1 |= (unsigned int)(7 - i) << (3 * i);
  }
  wp_write_precomp(w, 6, pcomp0, pcomp1, codes);
  for (i = 0; i < 6; i++) {
    int e = expected_entry[i];
    if (codes[i] != (e >= 8 ? 15 - e : e))
      bad++;
  }
  check(bad == 0, "write_precomp_entries", "%d codes differ from the worked entries", bad);
}

int wp_write_selftest(const char *dir, int *passed, int *failed)
{
  static const int ppers_4k[] = {0, 11, 7};
  static const int ppers_512[] = {0, 3, 5};
  static const int ppers_mtr[] = {0, 4};

  passed_count = passed;
  failed_count = failed;
  test_scrambler_sequence();
  test_sector_stream(dir);
  test_precomp();
  encode_case(dir, "code_4k", NULL, "", WP_D_4K, ppers_4k, 3);
  encode_case(dir, "code_4k_bad", NULL, "", WP_D_4K, ppers_4k, 1);
  encode_case(dir, "code_512", NULL, "", WP_D_512, ppers_512, 3);
  encode_case(dir, "code_mtr", "mtr_a.cb", "_a", WP_D_512, ppers_mtr, 2);
  encode_case(dir, "code_mtr", "mtr_b.cb", "_b", WP_D_512, ppers_mtr + 1, 1);
  return *failed;
}
