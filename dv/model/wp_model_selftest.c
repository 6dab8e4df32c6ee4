/* Reference model self-test */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_model.h"

static int passed, failed;
static const char *case_dir = "tests/cases";

static void check(int ok, const char *what)
{
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("model_selftest: FAIL %s\n", what);
  }
}

/* Small deterministic generator for test data */
static unsigned int rng_state = 12345u;

static unsigned int next_random(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static double next_gaussian(void)
{
  double u1 = (next_random() + 1.0) / 4294967297.0;
  double u2 = (next_random() + 1.0) / 4294967297.0;
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

static int load_case_code(wp_code_t *code, const char *name)
{
  char path[512];
  snprintf(path, sizeof(path), "%s/%s.code", case_dir, name);
  return wp_code_load(code, path);
}

static int load_case_book(wp_codebook_t *book, const char *name)
{
  char path[512];
  snprintf(path, sizeof(path), "%s/%s", case_dir, name);
  return wp_codebook_load(book, path);
}

static int load_case_table(wp_branch_table_t *table, const char *name)
{
  char path[512];
  snprintf(path, sizeof(path), "%s/%s", case_dir, name);
  return wp_branch_load(table, path);
}

/* Check the layout against sequences worked by hand */
static void test_layout(void)
{
  int col[WP_NB_MAX], kind[WP_NB_MAX], b, ok;
  static const int pper3[16] = {0, 1, 2, 12, 3, 4, 5, 13, 6, 7, 8, 14, 9, 10, 11, 15};
  static const int pper5[16] = {0, 1, 2, 3, 4, 12, 5, 6, 7, 8, 9, 13, 10, 11, 14, 15};

  printf("model_selftest: layout\n");
  ok = wp_layout(16, 4, 0, col, kind) == 16;
  for (b = 0; b < 16; b++)
    ok = ok && col[b] == b && kind[b] == (b >= 12);
  check(ok, "layout pper 0");
  ok = wp_layout(16, 4, 3, col, kind) == 16;
  for (b = 0; b < 16; b++)
    ok = ok && col[b] == pper3[b] && kind[b] == (pper3[b] >= 12);
  check(ok, "layout pper 3");
  ok = wp_layout(16, 4, 5, col, kind) == 16;
  for (b = 0; b < 16; b++)
    ok = ok && col[b] == pper5[b];
  check(ok, "layout pper 5");
  check(wp_layout_sys_index(16, 4, 3, 3 * WP_Z + 7) == -1, "layout parity index");
  check(wp_layout_sys_index(16, 4, 3, 4 * WP_Z + 7) == 3 * WP_Z + 7, "layout systematic index");
}

/* Check the scrambler period and round trip */
static void test_scrambler(void)
{
  static unsigned char bits[200000], copy[200000];
  int i, period = 0, ok = 1;

  printf("model_selftest: scrambler\n");

  /* A maximal-length 16-bit LFSR repeats after 65535 bits */
  memset(bits, 0, sizeof(bits));
  wp_scramble(bits, 3 * 65535, 0);
  for (i = 1; i <= 65535 && !period; i++)
    if (memcmp(bits, bits + i, 65535) == 0)
      period = i;
  check(period == 65535, "scrambler period 65535");

  /* The register starts all ones, so the first 16 bits are ones */
  for (i = 0; i < 16; i++)
    ok = ok && bits[i] == 1;
  check(ok, "scrambler zero seed loads all ones");
  memset(copy, 0, sizeof(copy));
  wp_scramble(copy, 16, 0xffff);
  check(memcmp(copy, bits, 16) == 0, "scrambler seed ffff equals zero seed");

  for (i = 0; i < WP_D_4K; i++)
    bits[i] = copy[i] = (unsigned char)(next_random() & 1);
  wp_scramble(bits, WP_D_4K, 0x1234);
  check(memcmp(bits, copy, WP_D_4K) != 0, "scrambler changes data");
  wp_scramble(bits, WP_D_4K, 0x1234);
  check(memcmp(bits, copy, WP_D_4K) == 0, "scrambler round trip");
}

/* Encode random sectors and check their syndromes */
static void test_encoder(const char *name, int d, const int *ppers, int n_pper)
{
  static wp_code_t code;
  static unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX];
  char what[128];
  int p, i, coded;

  printf("model_selftest: encoder %s\n", name);
  check(load_case_code(&code, name) == 0, "code loads");
  for (p = 0; p < n_pper; p++) {
    code.pper = ppers[p];
    for (i = 0; i < d; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, NULL, 1, 0xace1, u, d, c);
    snprintf(what, sizeof(what), "%s pper %d zero syndrome", name, ppers[p]);
    check(coded == d && wp_ldpc_syndrome(&code, c) == 0, what);

    /* A single flipped bit breaks exactly its column weight in checks */
    c[WP_Z + 5] ^= 1;
    snprintf(what, sizeof(what), "%s pper %d flipped bit seen", name, ppers[p]);
    check(wp_ldpc_syndrome(&code, c) >= 2, what);
  }
}

/* Decode noiseless and noisy LLRs of valid codewords */
static void test_decoder(const char *name, const char *bad_name, int d, int pper, double mean,
                         double sigma)
{
  static wp_code_t code, bad;
  static unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX], hard[WP_CW_BITS_MAX];
  static unsigned char hard_bad[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX], ext_bad[WP_CW_BITS_MAX];
  wp_ldpc_result_t res, res_bad;
  char what[128];
  int n, i, coded, errors, trial, ok;

  printf("model_selftest: decoder %s\n", name);
  if (load_case_code(&code, name) != 0 || load_case_code(&bad, bad_name) != 0) {
    check(0, "decoder codes load");
    return;
  }
  code.pper = bad.pper = pper;
  n = code.nb * WP_Z;
  for (i = 0; i < d; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, NULL, 1, 0, u, d, c);

  /* Noiseless input converges in one iteration */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(c[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  wp_ldpc_decode(&code, coded, 8, -1, llr, ext, hard, &res);
  snprintf(what, sizeof(what), "%s noiseless decode exact", name);
  check(res.converged && res.iters == 1 && res.unsat == 0 && memcmp(hard, c, (size_t)n) == 0,
        what);
  ok = 1;
  for (i = 0; i < n; i++)
    ok = ok && (c[i] ? ext[i] <= 0 : ext[i] >= 0);
  snprintf(what, sizeof(what), "%s noiseless extrinsic agrees", name);
  check(ok, what);

  /* Pad positions write +31 extrinsic */
  ok = 1;
  for (i = 0; i < n; i++) {
    int s = wp_layout_sys_index(code.nb, code.mb, pper, i);
    if (s >= coded)
      ok = ok && ext[i] == WP_LLR_MAX && hard[i] == 0;
  }
  snprintf(what, sizeof(what), "%s pad extrinsic", name);
  check(ok, what);

  /* Zero iterations leave zero extrinsic outside the pad */
  wp_ldpc_decode(&code, coded, 8, 0, llr, ext, hard, &res);
  ok = res.iters == 0 && res.converged;
  for (i = 0; i < n; i++)
    if (wp_layout_sys_index(code.nb, code.mb, pper, i) < coded)
      ok = ok && ext[i] == 0;
  snprintf(what, sizeof(what), "%s cut before the first iteration", name);
  check(ok, what);

  /* Noisy LLRs: errors corrected, and edge order within a layer is irrelevant */
  for (trial = 0; trial < 3; trial++) {
    errors = 0;
    for (i = 0; i < n; i++) {
      double v = (c[i] ? -mean : mean) + sigma * next_gaussian();
      int q = (int)lrint(v);
      if (q > WP_LLR_MAX)
        q = WP_LLR_MAX;
      if (q < -WP_LLR_MAX)
        q = -WP_LLR_MAX;
      llr[i] = (signed char)q;
      errors += (q < 0) != c[i];
    }
    wp_ldpc_decode(&code, coded, 15, -1, llr, ext, hard, &res);
    wp_ldpc_decode(&bad, coded, 15, -1, llr, ext_bad, hard_bad, &res_bad);
    printf("model_selftest: %s trial %d, %d channel errors, %d iterations, %d unsatisfied\n",
           name, trial, errors, res.iters, res.unsat);
    snprintf(what, sizeof(what), "%s noisy decode corrects %d errors", name, errors);
    check(errors > 0 && res.converged && memcmp(hard, c, (size_t)n) == 0, what);
    snprintf(what, sizeof(what), "%s edge order does not change the result", name);
    check(res.iters == res_bad.iters && res.unsat == res_bad.unsat &&
              memcmp(ext, ext_bad, (size_t)n) == 0 && memcmp(hard, hard_bad, (size_t)n) == 0,
          what);
  }

  /* Hopeless input fails, and the budget and cut bound the iterations */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)((int)(next_random() % 63) - 31);
  wp_ldpc_decode(&code, coded, 6, -1, llr, ext, hard, &res);
  snprintf(what, sizeof(what), "%s random input does not converge", name);
  check(!res.converged && res.iters == 6 && res.unsat == wp_ldpc_syndrome(&code, hard) &&
            res.unsat > 0,
        what);
  wp_ldpc_decode(&code, coded, 6, 2, llr, ext, hard, &res);
  snprintf(what, sizeof(what), "%s cut after two iterations", name);
  check(res.iters == 2 && !res.converged, what);
}

/* Check the a priori scaling against worked values */
static void test_apriori(void)
{
  printf("model_selftest: a priori scaling\n");
  check(wp_apriori(-31, 8) == -31 && wp_apriori(31, 8) == 31, "apriori unity");
  check(wp_apriori(-1, 1) == -1 && wp_apriori(1, 1) == 0, "apriori floors");
  check(wp_apriori(31, 15) == 31 && wp_apriori(-31, 15) == -31, "apriori saturates");
  check(wp_apriori(-9, 4) == -5 && wp_apriori(9, 4) == 4, "apriori rounding");
}

/* Pack a status and compare with the field positions */
static void test_tuser(void)
{
  unsigned int lo = wp_tuser_lo(WP_OUT_NOCONV, 1, 0, 1, 0, 1, 0xa5, 4, 9, 0xabc);
  printf("model_selftest: status word\n");
  check(lo == (1u | 1u << 3 | 1u << 5 | 1u << 7 | 0xa5u << 8 | 4u << 16 | 9u << 19 |
               (0xabcu & 0x1ff) << 23),
        "tuser low word");
  check(wp_tuser_hi(0xabc) == (0xabcu >> 9), "tuser high bits");
}

int main(int argc, char **argv)
{
  static const int ppers_4k[] = {0, 11, 7};
  static const int ppers_512[] = {0, 3, 5};
  static const int ppers_mtr[] = {0, 4};

  if (argc > 1)
    case_dir = argv[1];
  printf("model_selftest: test inputs from %s\n", case_dir);

  test_layout();
  test_scrambler();
  test_encoder("code_4k", WP_D_4K, ppers_4k, 3);
  test_encoder("code_4k_bad", WP_D_4K, ppers_4k, 3);
  test_encoder("code_512", WP_D_512, ppers_512, 3);
  test_encoder("code_512_bad", WP_D_512, ppers_512, 3);
  test_encoder("code_mtr", WP_D_512, ppers_mtr, 2);
  test_decoder("code_512", "code_512_bad", WP_D_512, 3, 10.0, 6.0);
  test_decoder("code_4k", "code_4k_bad", WP_D_4K, 11, 12.0, 5.0);
  test_apriori();
  test_tuser();

  printf("model_selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
