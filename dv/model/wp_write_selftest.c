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
  static unsigned char c_gf2[WP_CW_BITS_MAX], c_walk[WP_CW_BITS_MAX];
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
    coded_gf2 = wp_write_codeword_gf2(&code, use_book, 1, 0x1d0f, u, d, c_gf2);
    coded_walk = wp_write_codeword(&code, use_book, 1, 0x1d0f, u, d, c_walk);
    snprintf(name, sizeof(name), "write_%s%s_pper%d_encoders_agree", code_name, tag, ppers[p]);
    check(coded_gf2 > 0 && coded_gf2 == coded_walk &&
              memcmp(c_gf2, c_walk, (size_t)code.nb * WP_Z) == 0,
          name, "CODED %d, or the codewords differ", coded_gf2);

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
      llr[i] = (signed char)(c_gf2[i] ? -WP_LLR_MAX : WP_LLR_MAX);
    wp_ldpc_decode(&code, coded_gf2, 5, -1, llr, ext, hard, &res);
    converged = res.converged && res.iters == 1 && memcmp(hard, c_gf2, (size_t)code.nb * WP_Z) == 0;
    snprintf(name, sizeof(name), "write_%s%s_pper%d_decodes", code_name, tag, ppers[p]);
    check(converged, name, "decoder ran %d iterations or changed bits", res.iters);
  }
}

int wp_write_selftest(const char *dir, int *passed, int *failed)
{
  static const int ppers_4k[] = {0, 11, 7};
  static const int ppers_512[] = {0, 3, 5};
  static const int ppers_mtr[] = {0, 4};

  passed_count = passed;
  failed_count = failed;
  test_scrambler_sequence();
  encode_case(dir, "code_4k", NULL, "", WP_D_4K, ppers_4k, 3);
  encode_case(dir, "code_4k_bad", NULL, "", WP_D_4K, ppers_4k, 1);
  encode_case(dir, "code_512", NULL, "", WP_D_512, ppers_512, 3);
  encode_case(dir, "code_mtr", "mtr_a.cb", "_a", WP_D_512, ppers_mtr, 2);
  encode_case(dir, "code_mtr", "mtr_b.cb", "_b", WP_D_512, ppers_mtr + 1, 1);
  return *failed;
}
