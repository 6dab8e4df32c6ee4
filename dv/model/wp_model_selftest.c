/* Reference model self-test */
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "wp_model.h"
#include "wp_zone_settings.h"

#define NAMES_MAX 512

static int passed, failed;
static const char *case_dir = "tests/cases";
static char seen[NAMES_MAX][64];
static int seen_count;

/* Report one named check, with the reason on a failure */
static void check(int ok, const char *name, const char *why, ...)
{
  char reason[256];
  va_list args;
  int i;

  for (i = 0; i < seen_count; i++)
    if (strcmp(seen[i], name) == 0) {
      ok = 0;
      why = "test name used twice";
    }
  if (seen_count < NAMES_MAX)
    snprintf(seen[seen_count++], sizeof(seen[0]), "%s", name);

  va_start(args, why);
  vsnprintf(reason, sizeof(reason), why, args);
  va_end(args);
  if (ok) {
    passed++;
    printf("TEST %s PASS\n", name);
  } else {
    failed++;
    printf("TEST %s FAIL %s\n", name, reason);
  }
  fflush(stdout);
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
  check(ok, "layout_pper0", "media columns differ from the worked sequence");
  ok = wp_layout(16, 4, 3, col, kind) == 16;
  for (b = 0; b < 16; b++)
    ok = ok && col[b] == pper3[b] && kind[b] == (pper3[b] >= 12);
  check(ok, "layout_pper3", "media columns differ from the worked sequence");
  ok = wp_layout(16, 4, 5, col, kind) == 16;
  for (b = 0; b < 16; b++)
    ok = ok && col[b] == pper5[b];
  check(ok, "layout_pper5", "media columns differ from the worked sequence");
  check(wp_layout_sys_index(16, 4, 3, 3 * WP_Z + 7) == -1, "layout_parity_index",
        "parity bit has a systematic index");
  check(wp_layout_sys_index(16, 4, 3, 4 * WP_Z + 7) == 3 * WP_Z + 7, "layout_systematic_index",
        "wrong systematic index");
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
  check(period == 65535, "scrambler_period", "period %d", period);

  /* The register starts all ones, so the first 16 bits are ones */
  for (i = 0; i < 16; i++)
    ok = ok && bits[i] == 1;
  check(ok, "scrambler_zero_seed", "first 16 bits are not all ones");
  memset(copy, 0, sizeof(copy));
  wp_scramble(copy, 16, 0xffff);
  check(memcmp(copy, bits, 16) == 0, "scrambler_seed_ffff", "seed ffff differs from seed 0");

  for (i = 0; i < WP_D_4K; i++)
    bits[i] = copy[i] = (unsigned char)(next_random() & 1);
  wp_scramble(bits, WP_D_4K, 0x1234);
  check(memcmp(bits, copy, WP_D_4K) != 0, "scrambler_changes_data", "output equals input");
  wp_scramble(bits, WP_D_4K, 0x1234);
  check(memcmp(bits, copy, WP_D_4K) == 0, "scrambler_round_trip", "data not restored");
}

/* Encode random sectors and check their syndromes */
static void test_encoder(const char *name, int d, const int *ppers, int n_pper)
{
  static wp_code_t code;
  static unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX];
  char what[128];
  int p, i, coded, syndrome;

  printf("model_selftest: encoder %s\n", name);
  snprintf(what, sizeof(what), "encoder_%s_load", name);
  check(load_case_code(&code, name) == 0, what, "cannot load %s", name);
  for (p = 0; p < n_pper; p++) {
    code.pper = ppers[p];
    for (i = 0; i < d; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, NULL, 1, 0xace1, u, d, c);
    wp_parity_pattern_apply(&code, c);
    syndrome = wp_ldpc_syndrome(&code, c);
    snprintf(what, sizeof(what), "encoder_%s_pper%d_syndrome", name, ppers[p]);
    check(coded == d && syndrome == 0, what, "CODED %d, %d unsatisfied checks", coded, syndrome);

    /* A single flipped bit breaks exactly its column weight in checks */
    c[WP_Z + 5] ^= 1;
    syndrome = wp_ldpc_syndrome(&code, c);
    snprintf(what, sizeof(what), "encoder_%s_pper%d_flip", name, ppers[p]);
    check(syndrome >= 2, what, "flipped bit breaks only %d checks", syndrome);
  }
}

static void reference_decode(const wp_code_t *code, int coded, int limit, int patterned,
                             const signed char *llr, signed char *ext, unsigned char *hard,
                             int *iters, int *unsat);

/* Decode noiseless and noisy LLRs of valid codewords */
static void test_decoder(const char *name, const char *bad_name, int d, int pper, double mean,
                         double sigma)
{
  static wp_code_t code, bad;
  static unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX], hard[WP_CW_BITS_MAX];
  static unsigned char m[WP_CW_BITS_MAX], hard_bad[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX], ext_bad[WP_CW_BITS_MAX];
  wp_ldpc_result_t res, res_bad;
  char what[128];
  int n, i, coded, errors, trial, ok, iters, unsat;

  printf("model_selftest: decoder %s\n", name);
  if (load_case_code(&code, name) != 0 || load_case_code(&bad, bad_name) != 0) {
    snprintf(what, sizeof(what), "decoder_%s_load", name);
    check(0, what, "cannot load %s or %s", name, bad_name);
    return;
  }
  code.pper = bad.pper = pper;
  n = code.nb * WP_Z;
  for (i = 0; i < d; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, NULL, 1, 0, u, d, m);
  memcpy(c, m, (size_t)n);
  wp_parity_pattern_apply(&code, c);

  /* Noiseless input converges in one iteration */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  wp_ldpc_decode(&code, coded, 8, -1, llr, ext, hard, &res);
  snprintf(what, sizeof(what), "decoder_%s_noiseless", name);
  check(res.converged && res.iters == 1 && res.unsat == 0 && memcmp(hard, c, (size_t)n) == 0,
        what, "%d iterations, %d unsatisfied", res.iters, res.unsat);
  ok = 1;
  for (i = 0; i < n; i++)
    ok = ok && (m[i] ? ext[i] <= 0 : ext[i] >= 0);
  snprintf(what, sizeof(what), "decoder_%s_noiseless_extrinsic", name);
  check(ok, what, "an extrinsic sign disagrees with the written bits");

  /* Pad positions write +31 extrinsic */
  ok = 1;
  for (i = 0; i < n; i++) {
    int s = wp_layout_sys_index(code.nb, code.mb, pper, i);
    if (s >= coded)
      ok = ok && ext[i] == WP_LLR_MAX && hard[i] == 0;
  }
  snprintf(what, sizeof(what), "decoder_%s_pad_extrinsic", name);
  check(ok, what, "a pad position is not +31 with decision 0");

  /* Zero iterations leave zero extrinsic outside the pad */
  wp_ldpc_decode(&code, coded, 8, 0, llr, ext, hard, &res);
  ok = res.iters == 0 && res.converged;
  for (i = 0; i < n; i++)
    if (wp_layout_sys_index(code.nb, code.mb, pper, i) < coded)
      ok = ok && ext[i] == 0;
  snprintf(what, sizeof(what), "decoder_%s_cut_zero", name);
  check(ok, what, "%d iterations or a nonzero extrinsic", res.iters);

  /* Noisy LLRs: errors corrected, and edge order within a layer is irrelevant */
  for (trial = 0; trial < 3; trial++) {
    errors = 0;
    for (i = 0; i < n; i++) {
      double v = (m[i] ? -mean : mean) + sigma * next_gaussian();
      int q = (int)lrint(v);
      if (q > WP_LLR_MAX)
        q = WP_LLR_MAX;
      if (q < -WP_LLR_MAX)
        q = -WP_LLR_MAX;
      llr[i] = (signed char)q;
      errors += (q < 0) != m[i];
    }
    wp_ldpc_decode(&code, coded, 15, -1, llr, ext, hard, &res);
    wp_ldpc_decode(&bad, coded, 15, -1, llr, ext_bad, hard_bad, &res_bad);
    printf("model_selftest: %s trial %d, %d channel errors, %d iterations, %d unsatisfied\n",
           name, trial, errors, res.iters, res.unsat);
    snprintf(what, sizeof(what), "decoder_%s_noisy%d", name, trial);
    check(errors > 0 && res.converged && memcmp(hard, c, (size_t)n) == 0, what,
          "%d channel errors, converged %d, %d unsatisfied", errors, res.converged, res.unsat);
    snprintf(what, sizeof(what), "decoder_%s_order%d", name, trial);
    check(res.iters == res_bad.iters && res.unsat == res_bad.unsat &&
              memcmp(ext, ext_bad, (size_t)n) == 0 && memcmp(hard, hard_bad, (size_t)n) == 0,
          what, "%d against %d iterations, or outputs differ", res.iters, res_bad.iters);
  }

  /* Hopeless input fails, and the budget and cut bound the iterations */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)((int)(next_random() % 63) - 31);
  wp_ldpc_decode(&code, coded, 6, -1, llr, ext, hard, &res);
  reference_decode(&code, coded, 6, 1, llr, ext_bad, hard_bad, &iters, &unsat);
  snprintf(what, sizeof(what), "decoder_%s_random_fails", name);
  check(!res.converged && res.iters == 6 && res.unsat == unsat &&
            res.unsat >= wp_ldpc_syndrome(&code, hard) && res.unsat > 0,
        what, "converged %d after %d iterations, %d unsatisfied, the reference counts %d",
        res.converged, res.iters, res.unsat, unsat);
  wp_ldpc_decode(&code, coded, 6, 2, llr, ext, hard, &res);
  snprintf(what, sizeof(what), "decoder_%s_cut_two", name);
  check(res.iters == 2 && !res.converged, what, "%d iterations, converged %d", res.iters,
        res.converged);
}

/* Round-trip both MTR codebooks and flag words outside them */
static void test_codebooks(void)
{
  static wp_codebook_t book;
  static unsigned char v[WP_D_512], coded[8000], back[WP_D_512];
  static const char *names[2] = {"mtr_a.cb", "mtr_b.cb"};
  char what[128];
  int b, i, coded_bits, invalid, first_word;

  for (b = 0; b < 2; b++) {
    printf("model_selftest: codebook %s\n", names[b]);
    if (load_case_book(&book, names[b]) != 0) {
      snprintf(what, sizeof(what), "codebook_%c_load", 'a' + b);
      check(0, what, "cannot load %s", names[b]);
      continue;
    }
    for (i = 0; i < WP_D_512; i++)
      v[i] = (unsigned char)(next_random() & 1);
    coded_bits = wp_block_encode(&book, v, WP_D_512, coded);
    snprintf(what, sizeof(what), "codebook_%c_coded", 'a' + b);
    check(coded_bits == 683 * 8, what, "CODED %d", coded_bits);
    invalid = wp_block_decode(&book, coded, WP_D_512, back);
    snprintf(what, sizeof(what), "codebook_%c_round_trip", 'a' + b);
    check(invalid == 0 && memcmp(v, back, WP_D_512) == 0, what, "%d invalid words or data differ",
          invalid);

    /* The all-ones word has a run of eight, so it is never a codeword */
    first_word = 0;
    for (i = 0; i < 8; i++)
      first_word = (first_word << 1) | coded[i];
    for (i = 0; i < 8; i++)
      coded[8 + i] = 1;
    invalid = wp_block_decode(&book, coded, WP_D_512, back);
    snprintf(what, sizeof(what), "codebook_%c_invalid", 'a' + b);
    check(invalid == 1 && back[6] == 0 && back[7] == 0 && back[11] == 0 &&
              book.inverse[first_word] == (v[0] << 5 | v[1] << 4 | v[2] << 3 | v[3] << 2 |
                                           v[4] << 1 | v[5]),
          what, "%d invalid words, or the word did not decode to zeros", invalid);
  }

  /* A duplicate codeword is reported */
  memset(&book, 0, sizeof(book));
  book.m = 1;
  book.n = 2;
  book.entries = 2;
  check(wp_codebook_put(&book, 0, 1) == 0 && wp_codebook_put(&book, 1, 1) == 1,
        "codebook_duplicate", "duplicate codeword not reported");
}

/* Invalid-codeword flag of each beat around corrupted words */
static void test_invalid_beats(void)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], flags[WP_D_512 / 64];
  static const int corrupt[3] = {10, 100, 682};
  static const int first_beat[3] = {0, 9, 63};
  char what[128];
  int t, i, b, invalid, ok;

  printf("model_selftest: invalid-codeword flag per beat\n");
  if (load_case_code(&code, "code_mtr") != 0 || load_case_book(&book, "mtr_a.cb") != 0) {
    check(0, "invalid_beats_load", "cannot load the MTR inputs");
    return;
  }
  code.pper = 0;
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  wp_write_codeword(&code, &book, 1, 0x0bad, u, WP_D_512, c);
  invalid = wp_release_invalid_beats(&code, &book, c, WP_D_512, flags);
  ok = invalid == 0;
  for (b = 0; b < WP_D_512 / 64; b++)
    ok = ok && flags[b] == 0;
  check(ok, "invalid_beats_clean", "%d invalid words in a clean sector", invalid);

  /* Word 10 straddles beats 0 and 1, word 100 starts in beat 9, word 682 is the last */
  for (t = 0; t < 3; t++) {
    wp_write_codeword(&code, &book, 1, 0x0bad, u, WP_D_512, c);
    for (i = 0; i < book.n; i++)
      c[corrupt[t] * book.n + i] = 1;
    invalid = wp_release_invalid_beats(&code, &book, c, WP_D_512, flags);
    ok = invalid == 1;
    for (b = 0; b < WP_D_512 / 64; b++)
      ok = ok && flags[b] == (b >= first_beat[t]);
    snprintf(what, sizeof(what), "invalid_beats_word%d", corrupt[t]);
    check(ok, what, "%d invalid words, flag of beats %d and %d is %d and %d", invalid,
          first_beat[t] - 1, first_beat[t], first_beat[t] > 0 ? flags[first_beat[t] - 1] : -1,
          flags[first_beat[t]]);
  }

  /* The block code bypassed never flags */
  invalid = wp_release_invalid_beats(&code, NULL, c, WP_D_512, flags);
  ok = invalid == 0;
  for (b = 0; b < WP_D_512 / 64; b++)
    ok = ok && flags[b] == 0;
  check(ok, "invalid_beats_bypass", "%d invalid words with the block code bypassed", invalid);
}

/* Check the branch table and checker on hand-made sequences */
static int violation_of(const wp_branch_table_t *table, const char *c_text, int offset)
{
  unsigned char c[64], x[64];
  int pos[64], n = (int)strlen(c_text), k;

  memset(c, 0, sizeof(c));
  for (k = 0; k < n && k < 64; k++)
    c[k] = (unsigned char)(c_text[k] == '1');
  wp_precode(c, n, 0, x);
  for (k = 0; k < n; k++)
    pos[k] = k >= 4 ? (k + offset) % table->len : -1;
  return wp_branch_violation(table, x, pos, n);
}

static void test_branch_table(void)
{
  static wp_branch_table_t table;
  char what[128];
  int k, count, index;

  printf("model_selftest: branch table\n");
  if (load_case_table(&table, "mtr_branch.bt") != 0 || table.len != 8) {
    check(0, "branch_table_load", "cannot load mtr_branch.bt with 8 positions");
    return;
  }

  /* Each position disables two branches per excluded transition pattern */
  count = 0;
  for (k = 0; k < 32; k++)
    count += !((table.enable[0] >> k) & 1);
  check(count == 4, "branch_table_y7", "%d branches excluded", count);
  count = 0;
  for (k = 0; k < 32; k++)
    count += !((table.enable[1] >> k) & 1);
  check(count == 2, "branch_table_y6", "%d branches excluded", count);
  count = 0;
  for (k = 0; k < 32; k++)
    count += !((table.enable[5] >> k) & 1);
  check(count == 6, "branch_table_inner", "%d branches excluded", count);

  /* Alternating NRZ 01010 is four transitions and always disabled */
  index = 0x0a;
  for (k = 0; k < 8; k++) {
    snprintf(what, sizeof(what), "branch_table_alternating%d", k);
    check(!((table.enable[k] >> index) & 1) && !((table.enable[k] >> (index ^ 0x1f)) & 1), what,
          "position %d enables four transitions", k);
  }

  /* Words worked by hand: codeword boundaries every eight bits */
  check(violation_of(&table, "0010010100100101", 0) == -1, "checker_j2_data", "violation flagged");
  check(violation_of(&table, "0001001100010010", 0) == -1, "checker_x1_x0_y7", "violation flagged");
  check(violation_of(&table, "0001001011000100", 0) == -1, "checker_x0_y7_y6", "violation flagged");
  check(violation_of(&table, "0011100000000000", 0) == 4, "checker_run_inside", "not flagged at step 4");
  check(violation_of(&table, "0001001111000100", 0) == 9, "checker_run_four", "not flagged at step 9");
  check(violation_of(&table, "0001000011100100", 0) == 10, "checker_y7_y6_y5", "not flagged at step 10");
  check(violation_of(&table, "0001000011100100", 7) == -1, "checker_position",
        "violation flagged after the position shift");
}

/* Write MTR sectors and check the precoded media against the table */
static void test_mtr_sector(void)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static wp_branch_table_t table;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], x[WP_CW_BITS_MAX], back[WP_D_512];
  static int pos[WP_CW_BITS_MAX];
  static const int ppers[3] = {0, 3, 5};
  char what[128];
  int p, i, coded;

  printf("model_selftest: MTR sector\n");
  if (load_case_code(&code, "code_mtr") != 0 || load_case_book(&book, "mtr_b.cb") != 0 ||
      load_case_table(&table, "mtr_branch.bt") != 0) {
    check(0, "mtr_sector_load", "cannot load the MTR inputs");
    return;
  }
  for (p = 0; p < 3; p++) {
    code.pper = ppers[p];
    for (i = 0; i < WP_D_512; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, &book, 1, 0x5a5a, u, WP_D_512, c);
    wp_precode(c, code.nb * WP_Z, 1, x);
    wp_branch_positions(&code, coded, table.len, pos);
    wp_parity_pattern_apply(&code, c);
    snprintf(what, sizeof(what), "mtr_sector_pper%d_syndrome", ppers[p]);
    check(coded == 5464 && wp_ldpc_syndrome(&code, c) == 0, what, "CODED %d, %d unsatisfied",
          coded, wp_ldpc_syndrome(&code, c));
    snprintf(what, sizeof(what), "mtr_sector_pper%d_table", ppers[p]);
    check(wp_branch_violation(&table, x, pos, code.nb * WP_Z) == -1, what,
          "forbidden branch at step %d", wp_branch_violation(&table, x, pos, code.nb * WP_Z));
    snprintf(what, sizeof(what), "mtr_sector_pper%d_release", ppers[p]);
    check(wp_release_data(&code, &book, 1, 0x5a5a, coded, c, WP_D_512, back) == 0 &&
              memcmp(u, back, WP_D_512) == 0,
          what, "released data differ");
  }
}

/* Make a channel with a common setup for the tests below */
static int open_channel(unsigned int seed, int kind, double ratio, double snr, double dc_frac,
                        double jitter_frac, int noiseless)
{
  int h = wp_ch_open(seed);
  wp_ch_set(h, WP_CHP_KIND, kind);
  wp_ch_set(h, WP_CHP_DENSITY, kind == WP_CH_TANH ? 1.5 : 2.5);
  wp_ch_set(h, WP_CHP_RATIO, ratio);
  wp_ch_set(h, WP_CHP_SNR_DB, snr);
  wp_ch_set(h, WP_CHP_DC_FRAC, dc_frac);
  wp_ch_set(h, WP_CHP_JITTER_FRAC, jitter_frac);
  wp_ch_set(h, WP_CHP_NOISELESS, noiseless);
  return h;
}

/* Check the channel against levels, noise powers and rates it must show */
static void test_channel(void)
{
  static char bits[40000], samples[120000], other[120000];
  double sum, power, expect;
  int h, g, i, n, m, ok;

  printf("model_selftest: channel\n");

  /* Saturated tanh levels map to plus and minus the ADC scale */
  h = open_channel(1, WP_CH_TANH, 2.4 / 1.5, 20.0, 0.1, 0.15, 1);
  for (i = 0; i < 400; i++)
    bits[i] = (char)(i >= 200);
  wp_ch_push(h, bits, 400);
  n = wp_ch_drain(h, samples, 2000);
  check(n == (int)ceil(400 * 1.6) && samples[10] == -16 && samples[n - 10] == 16,
        "channel_tanh_levels", "%d samples, levels %d and %d", n, samples[10], samples[n - 10]);

  /* The step crosses zero at the transition */
  ok = 1;
  for (i = 0; i < n; i++) {
    double t = i / 1.6;
    if (t < 199.0)
      ok = ok && samples[i] < 0;
    if (t > 201.0)
      ok = ok && samples[i] > 0;
  }
  check(ok && fabs(wp_ch_ideal(h, 200.0)) < 1e-9, "channel_tanh_crossing",
        "step does not cross zero at bit 200");
  wp_ch_close(h);

  /* An isolated Lorentzian transition peaks at one */
  h = open_channel(1, WP_CH_LORENTZ, 1.0, 20.0, 0.1, 0.15, 1);
  wp_ch_push(h, bits, 400);
  n = wp_ch_drain(h, samples, 2000);
  check(n == 400 && samples[200] == 16 && samples[199] == 10 && samples[100] == 0,
        "channel_lorentz_peak", "samples %d %d %d", samples[199], samples[200], samples[100]);
  wp_ch_close(h);

  /* White noise carries its share of the bit-rate band power */
  h = open_channel(7, WP_CH_LORENTZ, 2.0, 10.0, 0.0, 0.15, 0);
  memset(bits, 0, sizeof(bits));
  wp_ch_push(h, bits, 30000);
  n = wp_ch_drain(h, samples, (int)sizeof(samples));
  sum = power = 0.0;
  for (i = 0; i < n; i++) {
    sum += samples[i];
    power += (double)samples[i] * samples[i];
  }
  power = (power - sum * sum / n) / n / 256.0;
  expect = 0.85 * 0.1 * 2.0 + 1.0 / 12.0 / 256.0;
  printf("model_selftest: white noise power %.5f, expected %.5f\n", power, expect);
  check(fabs(power / expect - 1.0) < 0.05, "channel_white_power", "power %.5f against %.5f", power,
        expect);
  wp_ch_close(h);

  /* Jitter alone gives the requested power on random data */
  for (i = 0; i < 30000; i++)
    bits[i] = (char)(next_random() & 1);
  h = open_channel(9, WP_CH_TANH, 1.0, 16.0, 0.0, 1.0, 0);
  g = open_channel(9, WP_CH_TANH, 1.0, 16.0, 0.0, 1.0, 1);
  wp_ch_set(h, WP_CHP_ADC_SCALE, 12.0);
  wp_ch_set(g, WP_CHP_ADC_SCALE, 12.0);
  wp_ch_push(h, bits, 30000);
  wp_ch_push(g, bits, 30000);
  n = wp_ch_drain(h, samples, (int)sizeof(samples));
  m = wp_ch_drain(g, other, (int)sizeof(other));
  power = 0.0;
  for (i = 0; i < n && i < m; i++)
    power += (double)(samples[i] - other[i]) * (samples[i] - other[i]);
  power = power / n / 144.0;
  expect = pow(10.0, -1.6) + 2.0 / 12.0 / 144.0;
  printf("model_selftest: jitter noise power %.5f, expected %.5f\n", power, expect);
  check(n == m && fabs(power / expect - 1.0) < 0.15, "channel_jitter_power",
        "power %.5f against %.5f", power, expect);
  wp_ch_close(h);
  wp_ch_close(g);

  /* Frequency offset stretches the sample count, and seeds repeat */
  h = open_channel(3, WP_CH_TANH, 2.4 / 2.2, 18.0, 0.1, 0.15, 0);
  g = open_channel(3, WP_CH_TANH, 2.4 / 2.2, 18.0, 0.1, 0.15, 0);
  wp_ch_set(h, WP_CHP_FREQ_OFFSET, 0.003);
  wp_ch_set(g, WP_CHP_FREQ_OFFSET, 0.003);
  wp_ch_set(h, WP_CHP_PHASE, 0.37);
  wp_ch_set(g, WP_CHP_PHASE, 0.37);
  wp_ch_push(h, bits, 20000);
  wp_ch_push(g, bits, 20000);
  n = wp_ch_pull(h, samples, (int)sizeof(samples));
  n += wp_ch_drain(h, samples + n, (int)sizeof(samples) - n);
  m = wp_ch_drain(g, other, (int)sizeof(other));
  expect = 20000 * 2.4 / 2.2 * 1.003;
  check(fabs(n - expect) <= 1.0, "channel_offset_count", "%d samples against %.1f", n, expect);
  check(n == m && memcmp(samples, other, (size_t)n) == 0, "channel_seed_repeat",
        "samples differ between runs of one seed");
  wp_ch_close(h);
  wp_ch_close(g);

  /* A thermal asperity lifts the samples after its start */
  h = open_channel(5, WP_CH_TANH, 2.0, 30.0, 0.0, 0.15, 0);
  wp_ch_set(h, WP_CHP_TA_START, 1000.0);
  wp_ch_set(h, WP_CHP_TA_AMP, 1.5);
  wp_ch_push(h, bits, 3000);
  n = wp_ch_drain(h, samples, (int)sizeof(samples));
  sum = power = 0.0;
  for (i = 1000; i < 1900; i++)
    sum += samples[i];
  for (i = 2040; i < 2940; i++)
    power += samples[i];
  check(power / 900.0 - sum / 900.0 > 8.0, "channel_ta_offset", "lift %.2f", (power - sum) / 900.0);
  wp_ch_close(h);

  check(wp_adc_word("\x01\x3f\x20\x1f") == (0x01 | 0x3f << 6 | 0x20 << 12 | 0x1f << 18),
        "channel_adc_word", "wrong packing");
}

/* Build a sector's NRZ bits and check the marks and the precoder */
static void test_sector_nrz(void)
{
  static char c[1000], nrz[2000];
  int n, i, ok, x;

  printf("model_selftest: sector bits\n");
  for (i = 0; i < 1000; i++)
    c[i] = (char)(next_random() & 1);
  n = wp_sector_nrz(128, 0x1234, 0xabcd, 40, c, 1000, 1, 20, nrz);
  check(n == 128 + 40 + 16 + 1000 + 20, "sector_length", "length %d", n);
  ok = nrz[0] == 1 && nrz[1] == 1 && nrz[2] == 0 && nrz[3] == 0 && nrz[127] == 0;
  for (i = 0; i < 16; i++)
    ok = ok && nrz[128 + i] == ((0x1234 >> (15 - i)) & 1) &&
         nrz[168 + i] == ((0xabcd >> (15 - i)) & 1);
  check(ok, "sector_marks", "preamble or marks differ");
  ok = 1;
  x = 1;
  for (i = 0; i < 1000; i++) {
    x ^= c[i];
    ok = ok && nrz[184 + i] == x;
  }
  check(ok, "sector_precoder", "precoded bits differ");
}

/* Detector settings for PR(12321) with flat noise prediction */
static void detector_cfg(int *cfg, const wp_code_t *code, int coded, int pmem, int predictor,
                         int weight, const wp_branch_table_t *table)
{
  static const int target[5] = {8, 16, 24, 16, 8};
  int i;

  memset(cfg, 0, sizeof(int) * WP_DC_COUNT);
  for (i = 0; i < 5; i++)
    cfg[WP_DC_G0 + i] = target[i];
  for (i = 0; i < 8; i++) {
    cfg[WP_DC_DDNP + 3 * i] = predictor;
    cfg[WP_DC_DDNP + 3 * i + 1] = weight;
    cfg[WP_DC_DDNP + 3 * i + 2] = 0;
  }
  cfg[WP_DC_PRE_EN] = 1;
  cfg[WP_DC_START] = 0xd;
  cfg[WP_DC_PMEM] = pmem;
  cfg[WP_DC_SDET] = 8;
  cfg[WP_DC_SDEC] = 8;
  cfg[WP_DC_FIRST] = 1;
  cfg[WP_DC_NB] = code->nb;
  cfg[WP_DC_MB] = code->mb;
  cfg[WP_DC_PPER] = code->pper;
  cfg[WP_DC_CODED] = coded;
  cfg[WP_DC_BT_EN] = table != NULL;
  cfg[WP_DC_BT_LEN] = table ? table->len : 1;
  for (i = 0; table && i < table->len; i++)
    cfg[WP_DC_BT_TABLE + i] = (int)table->enable[i];
}

/* Ideal PR(12321) samples of precoded bits with additive noise */
static void detector_samples(const int *cfg, const unsigned char *c, int n, double sigma,
                             unsigned char *x, char *samples)
{
  int k, i;

  wp_precode(c, n, cfg[WP_DC_START] & 1, x);
  for (k = 0; k < n; k++) {
    double y = 0.0;
    int q;
    for (i = 0; i < 5; i++) {
      int bit = k - i >= 0 ? x[k - i] : (cfg[WP_DC_START] >> (i - k - 1)) & 1;
      y += cfg[WP_DC_G0 + i] * (bit ? 1 : -1);
    }
    q = (int)lrint(y + sigma * next_gaussian());
    samples[k] = (char)(q > 127 ? 127 : (q < -128 ? -128 : q));
  }
}

/* Count hard-decision errors of detector LLRs against codeword bits */
static int llr_errors(const char *llr, const unsigned char *c, int n)
{
  int errors = 0, k;
  for (k = 0; k < n; k++)
    errors += (llr[k] < 0) != c[k];
  return errors;
}

/* Later passes with a noisy a priori: seams and carried starts join without a conflict */
static void test_detector_seams(void)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static wp_branch_table_t table;
  static unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX], x[WP_CW_BITS_MAX];
  static char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static char llr[WP_CW_BITS_MAX], nrz[WP_CW_BITS_MAX];
  static int pos[WP_CW_BITS_MAX];
  int cfg[WP_DC_COUNT], n, i, coded, trial, conflicts = 0, violations = 0, passes = 0;
  int seams = 0, carried = 0, first_bad = -1;

  printf("model_selftest: detector seams in later passes\n");
  rng_state = 90210u;
  if (load_case_code(&code, "code_mtr") != 0 || load_case_book(&book, "mtr_a.cb") != 0 ||
      load_case_table(&table, "mtr_branch.bt") != 0) {
    check(0, "detector_seams_load", "cannot load the MTR inputs");
    return;
  }
  memset(erase, 0, sizeof(erase));

  /* MTR sectors at high noise with an a priori that is often wrong */
  for (trial = 0; trial < 40; trial++) {
    int windows, result, bad;
    code.pper = trial % 2 ? 4 : 0;
    n = code.nb * WP_Z;
    for (i = 0; i < WP_D_512; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, &book, 1, 0, u, WP_D_512, c);
    detector_cfg(cfg, &code, coded, 24 + 8 * (trial % 3), 0, 11, &table);
    cfg[WP_DC_FIRST] = 0;
    detector_samples(cfg, c, n, 13.0, x, samples);
    for (i = 0; i < n; i++) {
      int a = (int)lrint((c[i] ? -4.0 : 4.0) + 9.0 * next_gaussian());
      ext[i] = (char)(a > WP_LLR_MAX ? WP_LLR_MAX : (a < -WP_LLR_MAX ? -WP_LLR_MAX : a));
    }
    result = wp_det_pass(cfg, samples, erase, ext, llr, nrz);
    wp_branch_positions(&code, coded, table.len, pos);
    bad = wp_branch_violation(&table, (const unsigned char *)nrz, pos, n);
    windows = (n + 511) / 512;
    conflicts += result != 0;
    violations += bad != -1;
    if (bad != -1 && first_bad < 0)
      first_bad = trial;
    passes++;
    seams += windows - 1 - (windows - 1) / 8;
    carried += (windows - 1) / 8;
  }
  printf("model_selftest: %d MTR later passes, %d given ends, %d carried starts\n", passes, seams,
         carried);
  check(conflicts == 0 && violations == 0 && carried > 0, "detector_seams_mtr",
        "%d passes with a conflict, %d with a forbidden branch (first in trial %d)", conflicts,
        violations, first_bad);

  /* A 4 KiB later pass has a carried window every eighth */
  if (load_case_code(&code, "code_4k") != 0) {
    check(0, "detector_seams_4k", "cannot load the 4 KiB code");
    return;
  }
  n = code.nb * WP_Z;
  for (i = 0; i < WP_D_4K; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, NULL, 1, 0, u, WP_D_4K, c);
  detector_cfg(cfg, &code, coded, 32, 0, 11, NULL);
  cfg[WP_DC_FIRST] = 0;
  detector_samples(cfg, c, n, 0.0, x, samples);
  memset(ext, 0, sizeof(ext));
  conflicts = wp_det_pass(cfg, samples, erase, ext, llr, nrz);
  first_bad = -1;
  for (i = 0; i < n && first_bad < 0; i++)
    if (nrz[i] != x[i])
      first_bad = i;
  check(conflicts == 0 && first_bad < 0 && llr_errors(llr, c, n) == 0, "detector_seams_4k",
        "%d conflicts, first wrong bit %d, %d errors", conflicts, first_bad, llr_errors(llr, c, n));
}

/* Path memory comparison: sample sizes fixed before the run, noise in sample units.
   The long run's size comes from the 300-sector run (cost 4.1%, standard error
   1.2%): 4,000 sectors give a standard error near 0.33%, enough for the upper
   bound to fall under 5% with about 90% probability if the cost is near 4%. */
#define PMEM_SECTORS 300
#define PMEM_LONG_SECTORS 4000
#define PMEM_SIGMA 7.0
#define PMEM_TARGET 0.05
#define Z_95_ONE_SIDED 1.645
#define Z_95_TWO_SIDED 1.960

/* Check the detector on noiseless, noisy, erased and MTR-constrained input */
static void test_detector(void)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static wp_branch_table_t table;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], x[WP_CW_BITS_MAX];
  static char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static char llr[WP_CW_BITS_MAX], nrz[WP_CW_BITS_MAX], llr_long[WP_CW_BITS_MAX];
  static int pos[WP_CW_BITS_MAX];
  int cfg[WP_DC_COUNT], n, i, coded, conflicts, ok, trial;
  char what[128];

  printf("model_selftest: detector\n");
  rng_state = 5464u;
  if (load_case_code(&code, "code_mtr") != 0 || load_case_book(&book, "mtr_a.cb") != 0 ||
      load_case_table(&table, "mtr_branch.bt") != 0) {
    check(0, "detector_load", "cannot load the MTR inputs");
    return;
  }
  code.pper = 4;
  n = code.nb * WP_Z;
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, &book, 1, 0, u, WP_D_512, c);
  memset(erase, 0, sizeof(erase));
  memset(ext, 0, sizeof(ext));

  /* Noiseless samples are detected exactly, with and without prediction */
  detector_cfg(cfg, &code, coded, 24, 0, 16, NULL);
  detector_samples(cfg, c, n, 0.0, x, samples);
  conflicts = wp_det_pass(cfg, samples, erase, ext, llr, nrz);
  ok = conflicts == 0 && llr_errors(llr, c, n) == 0;
  for (i = 0; i < n; i++)
    ok = ok && nrz[i] == x[i] && llr[i] != 0;
  check(ok, "detector_noiseless", "%d conflicts, %d errors", conflicts, llr_errors(llr, c, n));
  detector_cfg(cfg, &code, coded, 64, 12, 16, &table);
  conflicts = wp_det_pass(cfg, samples, erase, ext, llr, nrz);
  check(conflicts == 0 && llr_errors(llr, c, n) == 0, "detector_noiseless_table",
        "%d conflicts, %d errors", conflicts, llr_errors(llr, c, n));

  /* Erased samples give zero LLRs and leave the rest decodable */
  for (i = 3000; i < 3100; i++)
    erase[i] = 1;
  conflicts = wp_det_pass(cfg, samples, erase, ext, llr, nrz);
  ok = conflicts == 0;
  for (i = 3000; i < 3100; i++)
    ok = ok && llr[i] == 0;
  check(ok && llr_errors(llr, c, 3000) == 0 && llr_errors(llr + 3100, c + 3100, n - 3100) == 0,
        "detector_erasure", "erased LLR nonzero or errors outside the erasure");
  memset(erase, 0, sizeof(erase));

  /* A strong a priori overrides the samples */
  for (i = 0; i < n; i++)
    ext[i] = (char)(c[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  cfg[WP_DC_FIRST] = 0;
  cfg[WP_DC_BT_EN] = 0;
  wp_det_pass(cfg, samples, erase, ext, llr, nrz);
  ok = 1;
  for (i = 0; i < n; i++)
    ok = ok && (c[i] ? llr[i] < 0 : llr[i] > 0);
  check(ok, "detector_apriori", "an extrinsic sign disagrees with the a priori");
  memset(ext, 0, sizeof(ext));

  /* Noisy MTR sectors: the output obeys the table */
  for (trial = 0; trial < 2; trial++) {
    for (i = 0; i < WP_D_512; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, &book, 1, 0, u, WP_D_512, c);
    detector_cfg(cfg, &code, coded, 24, 0, 11, &table);
    detector_samples(cfg, c, n, 11.0, x, samples);
    conflicts = wp_det_pass(cfg, samples, erase, ext, llr, nrz);
    wp_branch_positions(&code, coded, table.len, pos);
    snprintf(what, sizeof(what), "detector_table%d_pmem24", trial);
    check(conflicts == 0 && wp_branch_violation(&table, (const unsigned char *)nrz, pos, n) == -1,
          what, "%d conflicts, forbidden branch at step %d", conflicts,
          wp_branch_violation(&table, (const unsigned char *)nrz, pos, n));
    cfg[WP_DC_PMEM] = 64;
    wp_det_pass(cfg, samples, erase, ext, llr_long, nrz);
    snprintf(what, sizeof(what), "detector_table%d_pmem64", trial);
    check(wp_branch_violation(&table, (const unsigned char *)nrz, pos, n) == -1, what,
          "forbidden branch at step %d",
          wp_branch_violation(&table, (const unsigned char *)nrz, pos, n));
  }
}

/* Bit error rate of path memory 24 against 64 on the MTR format near 2e-3 */
static void test_path_memory(int sectors, unsigned int seed, int bound_check)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static wp_branch_table_t table;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], x[WP_CW_BITS_MAX];
  static char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static char llr[WP_CW_BITS_MAX], nrz[WP_CW_BITS_MAX];
  static int short_errors[PMEM_LONG_SECTORS], long_errors[PMEM_LONG_SECTORS];
  int cfg[WP_DC_COUNT], n, i, coded, trial;
  long errors_short = 0, errors_long = 0, bits = 0;
  double ratio, spread = 0.0, error, upper, lower, two_sided, confidence;
  time_t started, ended;

  printf("model_selftest: path memory, %d sectors fixed in advance, noise sigma %.1f\n",
         sectors, PMEM_SIGMA);
  if (sectors > PMEM_LONG_SECTORS) {
    check(0, "path_memory_size", "%d sectors exceed the largest run of %d", sectors,
          PMEM_LONG_SECTORS);
    return;
  }
  started = time(NULL);
  rng_state = seed;
  if (load_case_code(&code, "code_mtr") != 0 || load_case_book(&book, "mtr_a.cb") != 0 ||
      load_case_table(&table, "mtr_branch.bt") != 0) {
    check(0, "path_memory_load", "cannot load the MTR inputs");
    return;
  }
  code.pper = 4;
  n = code.nb * WP_Z;
  memset(erase, 0, sizeof(erase));
  memset(ext, 0, sizeof(ext));

  /* Detect every sector at both memories from the same samples */
  for (trial = 0; trial < sectors; trial++) {
    for (i = 0; i < WP_D_512; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, &book, 1, 0, u, WP_D_512, c);
    detector_cfg(cfg, &code, coded, 24, 0, 16, &table);
    detector_samples(cfg, c, n, PMEM_SIGMA, x, samples);
    wp_det_pass(cfg, samples, erase, ext, llr, nrz);
    short_errors[trial] = llr_errors(llr, c, n);
    cfg[WP_DC_PMEM] = 64;
    wp_det_pass(cfg, samples, erase, ext, llr, nrz);
    long_errors[trial] = llr_errors(llr, c, n);
    errors_short += short_errors[trial];
    errors_long += long_errors[trial];
    bits += n;
    if ((trial + 1) % 100 == 0) {
      printf("model_selftest: path memory %d sectors, %ld and %ld errors\n", trial + 1,
             errors_short, errors_long);
      fflush(stdout);
    }
  }

  /* Bound the ratio with the sector as the unit, because errors come in bursts */
  ratio = errors_long > 0 ? (double)errors_short / errors_long : 0.0;
  for (trial = 0; trial < sectors; trial++) {
    double z = short_errors[trial] - ratio * long_errors[trial];
    spread += z * z;
  }
  spread = sqrt(spread / (sectors - 1));
  error = errors_long > 0 ? spread * sqrt((double)sectors) / errors_long : 1.0;
  upper = ratio + Z_95_ONE_SIDED * error;
  lower = ratio - Z_95_TWO_SIDED * error;
  two_sided = ratio + Z_95_TWO_SIDED * error;
  confidence = 0.5 * erfc(-(1.0 + PMEM_TARGET - ratio) / (error * sqrt(2.0)));
  ended = time(NULL);
  printf("model_selftest: %ld bits, BER %.3e at memory 24, %.3e at 64\n", bits,
         (double)errors_short / bits, (double)errors_long / bits);
  printf("model_selftest: cost %.2f%%, 95%% interval %.2f%% to %.2f%%, standard error %.2f%%, "
         "one-sided 95%% upper bound %.2f%%, confidence %.2f%% that the cost is at most %.0f%%\n",
         100.0 * (ratio - 1.0), 100.0 * (lower - 1.0), 100.0 * (two_sided - 1.0), 100.0 * error,
         100.0 * (upper - 1.0), 100.0 * confidence, 100.0 * PMEM_TARGET);
  printf("model_selftest: path memory run took %.0f s\n", difftime(ended, started));
  check(errors_long > 100 && ratio <= 1.0 + PMEM_TARGET,
        bound_check ? "path_memory_long_cost" : "path_memory_cost",
        "memory 24 costs %.1f%% against a target of %.0f%% (%ld and %ld errors)",
        100.0 * (ratio - 1.0), 100.0 * PMEM_TARGET, errors_short, errors_long);
  if (bound_check)
    check(errors_long > 100 && upper <= 1.0 + PMEM_TARGET, "path_memory_long_bound",
          "one-sided 95%% upper bound %.2f%% against a target of %.0f%%", 100.0 * (upper - 1.0),
          100.0 * PMEM_TARGET);
}

/* Replay sectors end to end from noisy samples to user data */
static void test_replay(void)
{
  static wp_code_t code;
  static wp_codebook_t book;
  static wp_branch_table_t table;
  static unsigned char u[WP_D_4K], c[WP_CW_BITS_MAX], x[WP_CW_BITS_MAX], back[WP_D_4K];
  static char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX], llr[WP_CW_BITS_MAX];
  int cfg[WP_DC_COUNT], status[WP_RS_COUNT], again[WP_RS_COUNT], i, coded;

  printf("model_selftest: sector replay\n");
  if (load_case_code(&code, "code_mtr") != 0 || load_case_book(&book, "mtr_b.cb") != 0 ||
      load_case_table(&table, "mtr_branch.bt") != 0) {
    check(0, "replay_load", "cannot load the MTR inputs");
    return;
  }
  code.pper = 5;
  memset(erase, 0, sizeof(erase));
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, &book, 1, 0x2468, u, WP_D_512, c);
  detector_cfg(cfg, &code, coded, 32, 0, 11, &table);
  detector_samples(cfg, c, code.nb * WP_Z, 10.0, x, samples);

  /* Run freely, then replay with the counts it reported */
  wp_replay_sector(&code, &book, cfg, 1, 0x2468, WP_D_512, 8, 4, -1, samples, erase, back, llr,
                   status);
  printf("model_selftest: replay G %d L %d unsatisfied %d, first pass %d LLR errors\n",
         status[WP_RS_GLOBAL], status[WP_RS_ITERS], status[WP_RS_UNSAT],
         llr_errors(llr, c, code.nb * WP_Z));
  check(status[WP_RS_CONVERGED] && !status[WP_RS_INVALID] &&
            llr_errors(llr, c, code.nb * WP_Z) > 0 && memcmp(u, back, WP_D_512) == 0,
        "replay_decode", "converged %d, invalid %d, data %s", status[WP_RS_CONVERGED],
        status[WP_RS_INVALID], memcmp(u, back, WP_D_512) == 0 ? "equal" : "differ");
  wp_replay_sector(&code, &book, cfg, 1, 0x2468, WP_D_512, 8, status[WP_RS_GLOBAL],
                   status[WP_RS_ITERS], samples, erase, back, NULL, again);
  check(again[WP_RS_CONVERGED] && !again[WP_RS_MISMATCH] && memcmp(u, back, WP_D_512) == 0,
        "replay_repeat", "converged %d, mismatch %d", again[WP_RS_CONVERGED],
        again[WP_RS_MISMATCH]);

  /* Count low-reliability LLRs of the first pass by hand */
  if (status[WP_RS_GLOBAL] == 1) {
    int low = 0;
    for (i = 0; i < code.nb * WP_Z; i++)
      if (abs(llr[i]) < WP_LOWREL_MAG)
        low++;
    check(status[WP_RS_LOWREL] == low && again[WP_RS_LOWREL] == low, "replay_lowrel",
          "replay counts %d and %d, first pass holds %d", status[WP_RS_LOWREL],
          again[WP_RS_LOWREL], low);
  } else {
    check(status[WP_RS_LOWREL] == again[WP_RS_LOWREL] && status[WP_RS_LOWREL] > 0,
          "replay_lowrel", "replay counts %d and %d over %d passes", status[WP_RS_LOWREL],
          again[WP_RS_LOWREL], status[WP_RS_GLOBAL]);
  }

  /* A cut before the last local iteration leaves unsatisfied checks */
  for (i = 0; i < code.nb * WP_Z; i++)
    samples[i] = (char)(samples[i] + (int)lrint(14.0 * next_gaussian()));
  wp_replay_sector(&code, &book, cfg, 1, 0x2468, WP_D_512, 8, 1, 1, samples, erase, back, NULL,
                   status);
  check(!status[WP_RS_CONVERGED] && status[WP_RS_UNSAT] > 0 && status[WP_RS_ITERS] == 1,
        "replay_cut", "converged %d after %d iterations", status[WP_RS_CONVERGED],
        status[WP_RS_ITERS]);
}

/* Floating-point chain against noiseless input and against the fixed-point detector */
static void test_float_chain(void)
{
  static wp_code_t code;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], x[WP_CW_BITS_MAX], hard[WP_CW_BITS_MAX];
  static unsigned char codeword[WP_CW_BITS_MAX];
  static char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX], zero[WP_CW_BITS_MAX];
  static char llr[WP_CW_BITS_MAX], nrz[WP_CW_BITS_MAX], fixed[WP_CW_BITS_MAX];
  static char bits[8000], adc[40000];
  static double real[WP_CW_BITS_MAX], llr_real[WP_CW_BITS_MAX], ext_real[WP_CW_BITS_MAX];
  static double analog[40000];
  static const int target[5] = {8, 16, 24, 16, 8};
  double ddnp[24], power_fixed = 0.0, power_real = 0.0, ideal;
  int cfg[WP_DC_COUNT], taps[WP_FP_EQ_TAPS], n, i, k, coded, errors, agree, h, count, ok;
  wp_ldpc_result_t res;
  wp_path_t path;

  printf("model_selftest: floating-point chain\n");
  if (load_case_code(&code, "code_512") != 0) {
    check(0, "float_load", "cannot load code_512");
    return;
  }
  code.pper = 3;
  n = code.nb * WP_Z;
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, NULL, 1, 0x7171, u, WP_D_512, c);
  memcpy(codeword, c, (size_t)n);
  wp_parity_pattern_apply(&code, codeword);
  memset(erase, 0, sizeof(erase));
  memset(zero, 0, sizeof(zero));

  /* Noiseless LLRs decode in one iteration */
  for (i = 0; i < n; i++)
    llr_real[i] = c[i] ? -20.0 : 20.0;
  wp_float_ldpc_decode(&code, coded, 8, llr_real, ext_real, hard, &res);
  check(res.converged && res.iters == 1 && memcmp(hard, codeword, (size_t)n) == 0,
        "float_ldpc_noiseless", "%d iterations, %d unsatisfied", res.iters, res.unsat);

  /* Noisy LLRs with about 3% channel errors still decode */
  errors = 0;
  for (i = 0; i < n; i++) {
    llr_real[i] = (c[i] ? -6.0 : 6.0) + 3.2 * next_gaussian();
    errors += (llr_real[i] < 0.0) != c[i];
  }
  wp_float_ldpc_decode(&code, coded, 15, llr_real, ext_real, hard, &res);
  check(res.converged && memcmp(hard, codeword, (size_t)n) == 0, "float_ldpc_noisy",
        "%d channel errors, %d iterations, %d unsatisfied", errors, res.iters, res.unsat);

  /* Noiseless detector input is detected exactly */
  detector_cfg(cfg, &code, coded, 32, 0, 16, NULL);
  for (i = 0; i < 8; i++) {
    ddnp[3 * i] = 0.0;
    ddnp[3 * i + 1] = 16.0;
    ddnp[3 * i + 2] = 0.0;
  }
  detector_samples(cfg, c, n, 0.0, x, samples);
  for (i = 0; i < n; i++)
    real[i] = samples[i];
  k = wp_float_det_pass(cfg, ddnp, real, erase, ext_real, llr_real, nrz);
  errors = 0;
  for (i = 0; i < n; i++)
    errors += (llr_real[i] < 0.0) != c[i] || llr_real[i] == 0.0;
  check(k == 0 && errors == 0, "float_detector_noiseless", "%d conflicts, %d errors", k, errors);

  /* On noisy integer samples both detectors take nearly the same decisions */
  detector_samples(cfg, c, n, 9.0, x, samples);
  for (i = 0; i < n; i++)
    real[i] = samples[i];
  wp_det_pass(cfg, samples, erase, zero, llr, NULL);
  wp_float_det_pass(cfg, ddnp, real, erase, ext_real, llr_real, NULL);
  agree = 0;
  errors = 0;
  for (i = 0; i < n; i++) {
    agree += (llr[i] < 0) == (llr_real[i] < 0.0);
    errors += (llr[i] < 0) != c[i];
  }
  check(errors > 0 && agree >= n - n / 200, "float_detector_agrees",
        "%d of %d decisions agree, %d fixed-point errors", agree, n, errors);

  /* Both sample paths reproduce the target response of a noiseless channel */
  memset(&path, 0, sizeof(path));
  path.bit_period = 2.4 / 2.2;
  path.phase = 0.3;
  path.dc_shift = 10;
  path.agc_gain = 256;
  wp_eq_design_real(WP_CH_TANH, 1.5, 64.0, target, taps, path.eq_gains, &path.eq_delay);
  for (i = 0; i < WP_FP_EQ_TAPS; i++)
    path.eq_w[i] = (int)lrint(128.0 * path.eq_gains[i]);
  for (i = 0; i < 8000; i++)
    bits[i] = (char)(next_random() & 1);
  h = wp_ch_open(21);
  wp_ch_set(h, WP_CHP_NOISELESS, 1);
  wp_ch_set(h, WP_CHP_PHASE, path.phase);
  wp_ch_set(h, WP_CHP_ADC_SCALE, 16.0);
  wp_ch_push(h, bits, 8000);
  count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
  wp_ch_close(h);
  ok = wp_path_samples(&path, adc, analog, count, 512, 6144, fixed, real) == 0;
  for (k = 0; k < 6144; k++) {
    ideal = 0.0;
    for (i = 0; i < 5; i++)
      ideal += target[i] * (2.0 * bits[512 + k - i] - 1.0);
    power_fixed += (fixed[k] - ideal) * (fixed[k] - ideal);
    power_real += (real[k] - ideal) * (real[k] - ideal);
  }
  power_fixed = sqrt(power_fixed / 6144);
  power_real = sqrt(power_real / 6144);
  check(ok && power_real < 2.0 && power_fixed < 3.5, "path_samples_noiseless",
        "residual %.2f floating point, %.2f fixed point", power_real, power_fixed);
}

/* Lorentzian zone at 2.2 Gb/s through the floating-point chain */
#define LZ_SECTORS 32
#define LZ_SNR_DB 26.0
#define LZ_PHASE 2.02
/* Detector weight that the loss sweep's calibration gives at 26 dB */
#define LZ_WEIGHT 24.0
#define LZ_LEAD 300
#define LZ_FAIL_MAX 1
#define LZ_WRAP_MIN (LZ_SECTORS / 2)

/* Front-end fields of a zone file and the channel it was tuned for */
static int load_zone_front_end(const char *name, int *cfg, double *channel)
{
  wp_zone_settings_t zone;
  char path[512];
  int found = 0, f;

  snprintf(path, sizeof(path), "%s/zones/%s.zone", case_dir, name);
  if (wp_zone_settings(path, &zone) != 0)
    return -1;
  memcpy(cfg, zone.fe_cfg, sizeof(zone.fe_cfg));
  for (f = WP_ZS_DENSITY; f <= WP_ZS_JITTER_FRAC; f++) {
    channel[f] = zone.channel[f];
    found += zone.line_count[f];
  }
  return zone.fields_seen == zone.fields_total && found == 4 ? 0 : -1;
}

/* Read sectors of the Lorentzian zone at an ADC phase where the zero-phase start's phase
   estimate lies close to the one-bit wrap, so that about half of them jump by nearly a whole
   bit, and decode them through the floating-point chain */
static void test_float_front_end_lorentz(void)
{
  static const wp_float_fe_t latency = {66, 24.0, 6.0, 16.0, 56.0};
  static wp_code_t code;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], hard[WP_CW_BITS_MAX], back[WP_D_512];
  static char nrz[2 * LZ_LEAD + 1024 + WP_CW_BITS_MAX], adc[4 * 65536], erase[WP_CW_BITS_MAX];
  static double analog[4 * 65536], codes[4 * 65536], samples[WP_CW_BITS_MAX];
  static double llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  double channel[4], ddnp[24], period;
  int fe_cfg[WP_FC_COUNT], cfg[WP_DC_COUNT], n, coded, length, total, count, gate_cycle;
  int failures = 0, wraps = 0, nosync = 0, sector, g, i, h;
  wp_ldpc_result_t res;

  printf("model_selftest: floating-point front end on the Lorentzian zone\n");
  if (load_case_code(&code, "code_512") != 0 ||
      load_zone_front_end("lorentz_2200_512", fe_cfg, channel) != 0) {
    check(0, "float_fe_lorentz_load", "cannot load code_512 or the lorentz_2200_512 zone");
    return;
  }
  code.pper = 0;
  n = code.nb * WP_Z;
  fe_cfg[WP_FC_NB] = code.nb;
  period = fe_cfg[WP_FC_STEP] / 16384.0;
  memset(erase, 0, sizeof(erase));

  /* Set the detector as the loss sweep does, with a flat predictor */
  memset(cfg, 0, sizeof(cfg));
  for (i = 0; i < 5; i++)
    cfg[WP_DC_G0 + i] = fe_cfg[WP_FC_G0 + i];
  cfg[WP_DC_START] = fe_cfg[WP_FC_SYNC_BAK] & 15;
  cfg[WP_DC_PMEM] = 32;
  cfg[WP_DC_SDET] = 8;
  cfg[WP_DC_SDEC] = 8;
  cfg[WP_DC_NB] = code.nb;
  cfg[WP_DC_MB] = code.mb;
  cfg[WP_DC_PPER] = code.pper;
  cfg[WP_DC_CODED] = WP_D_512;
  cfg[WP_DC_BT_LEN] = 1;
  for (i = 0; i < 8; i++) {
    ddnp[3 * i] = 0.0;
    ddnp[3 * i + 1] = LZ_WEIGHT;
    ddnp[3 * i + 2] = 0.0;
  }

  rng_state = 0x4c5a2600u;
  for (sector = 0; sector < LZ_SECTORS; sector++) {
    int failed_sector;

    /* Write random data with its preamble and marks between random runs */
    for (i = 0; i < WP_D_512; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, NULL, 1, 0x2b2b, u, WP_D_512, c);
    for (i = 0; i < n; i++)
      c[i] &= 1;
    for (i = 0; i < LZ_LEAD; i++)
      nrz[i] = (char)(next_random() & 1);
    length = wp_sector_nrz(fe_cfg[WP_FC_PRE_LEN], fe_cfg[WP_FC_SYNC_PRI], fe_cfg[WP_FC_SYNC_BAK],
                           fe_cfg[WP_FC_BAK_OFF], (const char *)c, n, 0, 64, nrz + LZ_LEAD);
    total = LZ_LEAD + length + LZ_LEAD;
    for (i = LZ_LEAD + length; i < total; i++)
      nrz[i] = (char)(next_random() & 1);

    /* Record it at the sweep's noise with the chosen phase and no frequency offset */
    h = wp_ch_open(7100u + (unsigned int)sector);
    wp_ch_set(h, WP_CHP_KIND, WP_CH_LORENTZ);
    wp_ch_set(h, WP_CHP_DENSITY, channel[0]);
    wp_ch_set(h, WP_CHP_SNR_DB, LZ_SNR_DB);
    wp_ch_set(h, WP_CHP_DC_FRAC, channel[2]);
    wp_ch_set(h, WP_CHP_JITTER_FRAC, channel[3]);
    wp_ch_set(h, WP_CHP_RATIO, period);
    wp_ch_set(h, WP_CHP_PHASE, LZ_PHASE);
    wp_ch_set(h, WP_CHP_ADC_SCALE, channel[1]);
    wp_ch_push(h, nrz, total);
    count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
    wp_ch_close(h);
    for (i = 0; i < count; i++)
      codes[i] = adc[i];

    /* Run the front end on the ADC codes, the gate rising in the first four preamble bits */
    gate_cycle = (int)ceil((LZ_LEAD * period - LZ_PHASE) / 4.0);
    failed_sector = wp_float_front_end(fe_cfg, &latency, codes, count, gate_cycle, n, samples) != 0;
    wraps += wp_float_fe_jump() > 0.9;
    nosync += failed_sector;

    /* Run the global iterations of the floating-point detector and decoder */
    memset(ext, 0, sizeof(ext));
    for (g = 1; g <= 4 && !failed_sector; g++) {
      cfg[WP_DC_FIRST] = g == 1;
      wp_float_det_pass(cfg, ddnp, samples, erase, ext, llr, NULL);
      wp_float_ldpc_decode(&code, coded, 5, llr, ext, hard, &res);
      if (res.converged)
        break;
    }
    if (!failed_sector) {
      wp_release_data(&code, NULL, 1, 0x2b2b, coded, hard, WP_D_512, back);
      failed_sector = !res.converged || memcmp(back, u, WP_D_512) != 0;
    }
    failures += failed_sector;
  }

  /* Require the jump, without which the case tests nothing */
  check(wraps >= LZ_WRAP_MIN, "float_fe_lorentz_wrap",
        "%d of %d sectors jump by more than 0.9 bit, %d needed", wraps, LZ_SECTORS, LZ_WRAP_MIN);
  check(failures <= LZ_FAIL_MAX, "float_fe_lorentz_floor",
        "%d of %d sectors fail (%d without a mark), at most %d allowed", failures, LZ_SECTORS,
        nosync, LZ_FAIL_MAX);
}

/* A noiseless Lorentzian sector through the floating-point front end, its primary mark written
   some bits late; returns what the front end returned */
static int float_front_end_late(const wp_code_t *code, const int *fe_cfg, const double *channel,
                                int late)
{
  static const wp_float_fe_t latency = {66, 24.0, 6.0, 16.0, 56.0};
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX];
  static char nrz[2 * LZ_LEAD + 1024 + WP_CW_BITS_MAX], adc[4 * 65536];
  static double analog[4 * 65536], samples[WP_CW_BITS_MAX];
  double period = fe_cfg[WP_FC_STEP] / 16384.0;
  int n = code->nb * WP_Z, length, count, h, i;

  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  wp_write_codeword(code, NULL, 1, 0x2b2b, u, WP_D_512, c);
  memset(nrz, 0, sizeof(nrz));
  length = wp_sector_nrz(fe_cfg[WP_FC_PRE_LEN], fe_cfg[WP_FC_SYNC_PRI], fe_cfg[WP_FC_SYNC_BAK],
                         fe_cfg[WP_FC_BAK_OFF], (const char *)c, n, 0, 64, nrz + LZ_LEAD);
  if (late > 0)
    wp_sector_delay_primary(fe_cfg[WP_FC_PRE_LEN], fe_cfg[WP_FC_SYNC_PRI], fe_cfg[WP_FC_BAK_OFF],
                            late, nrz + LZ_LEAD);
  h = wp_ch_open(7300u);
  wp_ch_set(h, WP_CHP_KIND, WP_CH_LORENTZ);
  wp_ch_set(h, WP_CHP_DENSITY, channel[0]);
  wp_ch_set(h, WP_CHP_NOISELESS, 1);
  wp_ch_set(h, WP_CHP_RATIO, period);
  wp_ch_set(h, WP_CHP_PHASE, 0.4);
  wp_ch_set(h, WP_CHP_ADC_SCALE, channel[1]);
  wp_ch_push(h, nrz, 2 * LZ_LEAD + length);
  count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
  wp_ch_close(h);
  for (i = 0; i < count; i++)
    analog[i] = adc[i];
  return wp_float_front_end(fe_cfg, &latency, analog, count,
                            (int)ceil((LZ_LEAD * period - 0.4) / 4.0), n, samples);
}

/* The floating-point front end rejects a primary mark that the backup mark contradicts */
static void test_float_front_end_late(void)
{
  static wp_code_t code;
  double channel[4];
  int fe_cfg[WP_FC_COUNT], in_place, one_late, two_late;

  printf("model_selftest: floating-point front end with a late primary mark\n");
  if (load_case_code(&code, "code_512") != 0 ||
      load_zone_front_end("lorentz_2200_512", fe_cfg, channel) != 0) {
    check(0, "float_fe_late_load", "cannot load code_512 or the lorentz_2200_512 zone");
    return;
  }
  code.pper = 0;
  fe_cfg[WP_FC_NB] = code.nb;
  rng_state = 0x1a7e0001u;
  in_place = float_front_end_late(&code, fe_cfg, channel, 0);
  one_late = float_front_end_late(&code, fe_cfg, channel, 1);
  two_late = float_front_end_late(&code, fe_cfg, channel, 2);
  check(in_place == 0 && one_late == 1 && two_late == 1, "float_fe_late_primary",
        "returned %d with the mark in place, %d and %d with it one and two bits late", in_place,
        one_late, two_late);
}

/* Front-end settings for the tanh channel at 2.2 Gb/s and PR(12321) */
#define FE_ADC_SCALE 14.0
#define FE_GATE_BIT 300.0
static const int pr12321[5] = {8, 16, 24, 16, 8};

static void front_end_cfg(int *cfg, int nb, int pri, int bak, int bak_off)
{
  const int *target = pr12321;
  int taps[10], i;

  memset(cfg, 0, sizeof(int) * WP_FC_COUNT);
  cfg[WP_FC_STEP] = (int)lrint(2.4 / 2.2 * 16384.0);
  cfg[WP_FC_KP_ACQ] = 6;
  cfg[WP_FC_KI_ACQ] = 10;
  cfg[WP_FC_KP_TRK] = 8;
  cfg[WP_FC_KI_TRK] = 12;
  cfg[WP_FC_ACQ_LEN] = 128;
  cfg[WP_FC_AGC_TGT] = (int)lrint(wp_preamble_rms(WP_CH_TANH, 1.5, 4.0 * FE_ADC_SCALE));
  cfg[WP_FC_AGC_SHIFT] = 6;
  cfg[WP_FC_EQ_MU] = 4;
  wp_eq_design(WP_CH_TANH, 1.5, 4.0 * FE_ADC_SCALE, target, taps);
  for (i = 0; i < 10; i++)
    cfg[WP_FC_EQ_TAP0 + i] = taps[i];
  for (i = 0; i < 5; i++)
    cfg[WP_FC_G0 + i] = target[i];
  cfg[WP_FC_PRE_LEN] = 128;
  cfg[WP_FC_SYNC_PRI] = pri;
  cfg[WP_FC_SYNC_BAK] = bak;
  /* Keep the tolerance at 2, because the primary reference fits the backup mark one bit
     early to within 3/8 of its energy and would take a corrupted primary's place */
  cfg[WP_FC_SYNC_TOL] = 2;
  cfg[WP_FC_SYNC_WIN] = 160;
  cfg[WP_FC_BAK_OFF] = bak_off;
  cfg[WP_FC_LEAD] = 1000;
  cfg[WP_FC_NB] = nb;
}

/* Front-end run of one sector: what the framer delivered */
typedef struct {
  int done, status, backup, ta, sync_err, beats, lead_beat, last_seen, cnd_ok;
  int gate_rise, ip_rise, eq_rise, zps, flagged;
  int gated_beats, tone_early, tone_preamble, tone_data, data_beats;
  char samples[WP_CW_BITS_MAX], erase[WP_CW_BITS_MAX];
} fe_run_t;

/* Channel of a front-end run; noise is white in ADC steps, and the asperity starts at sector bit
   ta_start when that is not negative */
typedef struct {
  int kind;
  double density, adc_scale, noise;
  double ta_start, ta_amp, ta_decay;
} fe_media_t;

static void run_front_end_on(const int *cfg, const fe_media_t *media, const char *c, int n,
                             int pri, int bak, int late, int gate_bits, fe_run_t *run);

/* Write a sector through the noiseless tanh channel and read it through the front-end model */
static void run_front_end(const int *cfg, const char *c, int n, int pri, int bak, int late,
                          int gate_bits, double ta_start, fe_run_t *run)
{
  fe_media_t media = {WP_CH_TANH, 1.5, FE_ADC_SCALE, 0.0, ta_start, 1.5, 60.0};

  run_front_end_on(cfg, &media, c, n, pri, bak, late, gate_bits, run);
}

static void run_front_end_on(const int *cfg, const fe_media_t *media, const char *c, int n,
                             int pri, int bak, int late, int gate_bits, fe_run_t *run)
{
  static char nrz[60000], adc[160000];
  double ratio = 2.4 / 2.2;
  int out[WP_FO_COUNT], len = 0, sector, h, fe, count, cycle, i;

  /* Gap, sector, gap on the media */
  memset(nrz, 0, 300);
  len = 300;
  sector = wp_sector_nrz(128, pri, bak, cfg[WP_FC_BAK_OFF], c, n, 0, 64, nrz + len);
  if (late > 0)
    wp_sector_delay_primary(128, pri, cfg[WP_FC_BAK_OFF], late, nrz + len);
  len += sector + 300;
  memset(nrz + len - 300, 0, 300);
  h = wp_ch_open(11);
  wp_ch_set(h, WP_CHP_KIND, media->kind);
  wp_ch_set(h, WP_CHP_DENSITY, media->density);
  if (media->noise > 0.0) {
    /* Size the white noise, the only noise, so that the ADC sees its sigma */
    double white = pow(media->noise / media->adc_scale, 2.0) / ratio;
    wp_ch_set(h, WP_CHP_SNR_DB, -10.0 * log10(white));
    wp_ch_set(h, WP_CHP_DC_FRAC, 0.0);
    wp_ch_set(h, WP_CHP_JITTER_FRAC, 0.0);
  } else {
    wp_ch_set(h, WP_CHP_NOISELESS, 1);
  }
  wp_ch_set(h, WP_CHP_PHASE, 0.3);
  wp_ch_set(h, WP_CHP_ADC_SCALE, media->adc_scale);
  if (media->ta_start >= 0.0) {
    wp_ch_set(h, WP_CHP_TA_START, 300 + media->ta_start);
    wp_ch_set(h, WP_CHP_TA_AMP, media->ta_amp);
    wp_ch_set(h, WP_CHP_TA_DECAY, media->ta_decay);
  }
  wp_ch_push(h, nrz, len);
  count = wp_ch_drain(h, adc, (int)sizeof(adc));
  wp_ch_close(h);

  /* Raise the gate over the first four bits of the preamble */
  memset(run, 0, sizeof(*run));
  run->lead_beat = -1;
  run->cnd_ok = 1;
  fe = wp_fe_open();
  for (cycle = 0; cycle < count / 4 + 200; cycle++) {
    double bit = cycle * 4.0 / ratio;
    int gate = bit >= FE_GATE_BIT && bit < FE_GATE_BIT + gate_bits;
    int word = cycle < count / 4 ? wp_adc_word(adc + 4 * cycle) : 0;
    wp_fe_cycle(fe, cfg, word, gate, out);
    if (gate && !run->gate_rise)
      run->gate_rise = cycle;
    if (out[WP_FO_IP_GATE] && !run->ip_rise)
      run->ip_rise = cycle;
    if (out[WP_FO_EQ_GATE] && !run->eq_rise)
      run->eq_rise = cycle;
    run->zps += out[WP_FO_ZPS_VALID];
    for (i = 0; i < 4; i++)
      run->flagged += (out[WP_FO_CND_ERASE] >> i) & 1;

    /* Tone flags of the gated eq beats: the first three, the preamble and the data */
    if (out[WP_FO_EQ_VALID] && out[WP_FO_EQ_GATE]) {
      int b = run->gated_beats++;
      if (b < 3)
        run->tone_early |= out[WP_FO_EQ_TONE];
      else if (b < 24)
        run->tone_preamble += out[WP_FO_EQ_TONE];
      else if (b >= 60 && b < 60 + n / 4) {
        run->tone_data += out[WP_FO_EQ_TONE];
        run->data_beats++;
      }
    }

    /* Without DC, MRA or TA the conditioned sample is four ADC steps */
    if (cycle >= 5 && cycle - 5 < count / 4 && cfg[WP_FC_TA_THR] == 0)
      for (i = 0; i < 4; i++)
        run->cnd_ok = run->cnd_ok &&
                      (signed char)((out[WP_FO_CND_DATA] >> (8 * i)) & 0xff) ==
                          4 * adc[4 * (cycle - 5) + i];
    if (out[WP_FO_BEAT_VALID]) {
      int b = out[WP_FO_BEAT_INDEX];
      for (i = 0; i < 4 && 4 * b + i < n; i++) {
        run->samples[4 * b + i] = (char)out[WP_FO_BEAT_DATA0 + i];
        run->erase[4 * b + i] = (char)((out[WP_FO_BEAT_ERASE] >> i) & 1);
      }
      if (out[WP_FO_LEAD])
        run->lead_beat = b;
      run->last_seen |= out[WP_FO_BEAT_LAST];
      run->beats++;
    }
    if (out[WP_FO_DONE_VALID]) {
      run->done++;
      run->status = out[WP_FO_DONE_STATUS];
      run->backup = out[WP_FO_DONE_BACKUP];
      run->ta = out[WP_FO_DONE_TA];
      run->sync_err = out[WP_FO_SYNC_ERR];
    }
  }
  wp_fe_close(fe);
}

/* Sector end report fields for a failure reason */
#define FE_END_WHY "%d done pulses, status %d, %d beats, gate rise %d, ip %d, eq %d, %d ZPS reports"
#define FE_END_ARGS(r) \
  (r).done, (r).status, (r).beats, (r).gate_rise, (r).ip_rise, (r).eq_rise, (r).zps

/* One done pulse, gates delayed as specified, and beats consistent with the status */
static int front_end_consistent(const fe_run_t *run, int n)
{
  int beats_ok = run->status == WP_FE_OK       ? run->beats == n / 4 && run->last_seen
                 : run->status == WP_FE_NOSYNC ? run->beats == 0
                                               : run->beats < n / 4 && !run->last_seen;
  return run->done == 1 && beats_ok && run->ip_rise == run->gate_rise + 45 &&
         run->eq_rise == run->gate_rise + 56 && run->zps == 1;
}

/* Equalizer output stream of one gated preamble and mark, every valid beat from reset */
#define TRAIN_BEATS 200
typedef struct {
  int beats;
  int y[4 * TRAIN_BEATS], d[4 * TRAIN_BEATS];
  int gated[TRAIN_BEATS];
} eq_stream_t;

static void run_preamble(const int *cfg, double snr, int noiseless, unsigned int seed,
                         double phase, eq_stream_t *stream)
{
  static char nrz[2000], adc[4000];
  static const char mark[16] = {0, 1, 0, 0, 1, 1, 1, 0, 0, 0, 1, 1, 0, 1, 0, 1};
  int out[WP_FO_COUNT], len = 300, count, h, fe, cycle, m = -1, gate_before = 0, j;

  /* Gap, 128-bit preamble 1100, a mark and random bits */
  memset(nrz, 0, (size_t)len);
  for (j = 0; j < 128; j++)
    nrz[len++] = (char)((j & 3) < 2);
  memcpy(nrz + len, mark, sizeof(mark));
  len += (int)sizeof(mark);
  for (j = 0; j < 400; j++)
    nrz[len++] = (char)(next_random() & 1);
  h = open_channel(seed, WP_CH_TANH, 2.4 / 2.2, snr, 0.0, 0.15, noiseless);
  wp_ch_set(h, WP_CHP_PHASE, phase);
  wp_ch_set(h, WP_CHP_ADC_SCALE, FE_ADC_SCALE);
  wp_ch_push(h, nrz, len);
  count = wp_ch_drain(h, adc, (int)sizeof(adc));
  wp_ch_close(h);

  /* Gate from the first preamble bit to the end, then record each valid eq beat */
  memset(stream, 0, sizeof(*stream));
  fe = wp_fe_open();
  for (cycle = 0; cycle < count / 4 + 40; cycle++) {
    double bit = cycle * 4.0 / (2.4 / 2.2);
    int gate = bit >= 300.0 && bit < 300.0 + 128 + 16 + 300;
    int word = cycle < count / 4 ? wp_adc_word(adc + 4 * cycle) : 0;
    wp_fe_cycle(fe, cfg, word, gate, out);
    if (out[WP_FO_EQ_GATE] && !gate_before)
      m = 0;
    gate_before = out[WP_FO_EQ_GATE];
    if (!out[WP_FO_EQ_VALID] || stream->beats >= TRAIN_BEATS)
      continue;
    for (j = 0; j < 4; j++) {
      stream->y[4 * stream->beats + j] = (signed char)((out[WP_FO_EQ_DATA] >> (8 * j)) & 0xff);
      stream->d[4 * stream->beats + j] = (out[WP_FO_EQ_DEC] >> j) & 1;
    }
    stream->gated[stream->beats] = out[WP_FO_EQ_GATE] && m >= 0 ? m++ : -1;
    stream->beats++;
  }
  wp_fe_close(fe);
}

/* Tree-search decision of sample k written out from the rule, samples before 0 as zero */
static int search_decision(const int *g, const eq_stream_t *s, int k)
{
  long long best[2] = {-1, -1};
  int a[5], h, i;

  for (i = 1; i <= 4; i++)
    a[i] = k - i >= 0 && s->d[k - i + 2] ? 1 : -1;
  for (h = 0; h < 8; h++) {
    int b[3] = {(h & 4) ? 1 : -1, (h & 2) ? 1 : -1, (h & 1) ? 1 : -1};
    long long dist = 0;
    for (i = 0; i < 3; i++) {
      long long r = s->y[k + i + 2], t;
      int q;
      for (q = 0; q <= 4; q++) {
        int step = i - q;
        t = step >= 0 ? b[step] : a[-step];
        r -= g[q] * t;
      }
      dist += r * r;
    }
    if (best[b[0] > 0] < 0 || dist < best[b[0] > 0])
      best[b[0] > 0] = dist;
  }
  return best[1] < best[0];
}

/* Rotation of 1100 whose unclamped ideal response correlates best with samples k0..k0+15 */
static int best_rotation(const int *g, const eq_stream_t *s, int k0)
{
  long long best = 0;
  int r, k, i, pick = -1;

  for (r = 0; r < 4; r++) {
    long long total = 0;
    for (k = k0; k < k0 + 16; k++) {
      long long z = 0;
      for (i = 0; i <= 4; i++)
        z += g[i] * (((k - i + r) & 3) < 2 ? 1 : -1);
      total += z * (k >= 0 ? s->y[k + 2] : 0);
    }
    if (pick < 0 || total > best) {
      best = total;
      pick = r;
    }
  }
  return pick;
}

/* Check every gated beat's decisions against the training and search rules; returns trained */
static int check_decisions(const int *cfg, const eq_stream_t *s, int *wrong)
{
  int n, j, trained = 0;
  const int *g = &cfg[WP_FC_G0];
  int hr = g[0] - g[2] + g[4], hi = g[3] - g[1];

  *wrong = 0;
  for (n = 0; n + 1 < s->beats; n++) {
    int m = s->gated[n], train = m >= 4 && 4 * m < cfg[WP_FC_ACQ_LEN] && (hr || hi), r = 0;
    if (m < 0)
      continue;
    if (train) {
      r = best_rotation(g, s, 4 * n - 12);
      trained++;
    }
    for (j = 0; j < 4; j++) {
      int k = 4 * n - 2 + j;
      int expected = k < 0 ? 0 : train ? ((k + r) & 3) < 2 : search_decision(g, s, k);
      *wrong += expected != s->d[k + 2];
    }
  }
  return trained;
}

/* Preamble training of the equalizer decisions */
static void test_preamble_training(void)
{
  static eq_stream_t stream;
  static const int flat[5] = {8, 0, 8, 0, 0};
  int cfg[WP_FC_COUNT], trained, wrong, total_trained, total_wrong, i;

  printf("model_selftest: preamble training\n");
  front_end_cfg(cfg, 16, 0x4e35, 0x9a6d, 40);
  cfg[WP_FC_EQ_MU] = 8;

  /* Trained beats follow the best rotation, the others the tree search */
  run_preamble(cfg, 30.0, 1, 23, 0.6, &stream);
  trained = check_decisions(cfg, &stream, &wrong);
  check(trained == 28 && wrong == 0, "eq_train_noiseless",
        "%d trained beats of 28, %d decisions differ from the rules", trained, wrong);

  /* The same with noise at several phases, where the rotation can change from beat to beat */
  total_trained = total_wrong = 0;
  for (i = 0; i < 12; i++) {
    run_preamble(cfg, 8.0, 0, 100 + (unsigned int)i, 0.083 * i, &stream);
    trained = check_decisions(cfg, &stream, &wrong);
    total_trained += trained;
    total_wrong += wrong;
  }
  check(total_trained == 12 * 28 && total_wrong == 0, "eq_train_noisy",
        "%d trained beats of %d, %d decisions differ from the rules", total_trained, 12 * 28,
        total_wrong);

  /* ACQ_LEN 16 trains no beat */
  cfg[WP_FC_ACQ_LEN] = 16;
  run_preamble(cfg, 14.0, 0, 31, 0.2, &stream);
  trained = check_decisions(cfg, &stream, &wrong);
  check(trained == 0 && wrong == 0, "eq_train_short",
        "%d trained beats, %d decisions differ from the search", trained, wrong);

  /* A target with Hr = Hi = 0 has no phase reference and trains no beat */
  cfg[WP_FC_ACQ_LEN] = 128;
  for (i = 0; i < 5; i++)
    cfg[WP_FC_G0 + i] = flat[i];
  run_preamble(cfg, 30.0, 1, 23, 0.6, &stream);
  trained = check_decisions(cfg, &stream, &wrong);
  check(trained == 0 && wrong == 0, "eq_train_no_reference",
        "%d trained beats, %d decisions differ from the search", trained, wrong);
}

/* Read noiseless sectors through channel, front end, detector and decoder */
static void test_front_end(void)
{
  static wp_code_t code;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], back[WP_D_512];
  static char cm[WP_CW_BITS_MAX];
  static fe_run_t run;
  static const int ppers[1] = {0};
  const int pri = 0x4e35, bak = 0x9a6d, bak_off = 40;
  int cfg[WP_FC_COUNT], det[WP_DC_COUNT], status[WP_RS_COUNT], n, i, coded, ok;

  printf("model_selftest: front end\n");
  if (load_case_code(&code, "code_512") != 0) {
    check(0, "front_end_load", "cannot load code_512");
    return;
  }
  code.pper = ppers[0];
  n = code.nb * WP_Z;
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, NULL, 1, 0x1357, u, WP_D_512, c);
  for (i = 0; i < n; i++)
    cm[i] = (char)c[i];
  front_end_cfg(cfg, code.nb, pri, bak, bak_off);
  detector_cfg(det, &code, coded, 32, 0, 16, NULL);
  for (i = 0; i < 5; i++)
    det[WP_DC_G0 + i] = pr12321[i];
  det[WP_DC_PRE_EN] = 0;
  det[WP_DC_START] = bak & 15;

  /* Interpolator table matches the documented phases 0, 1 and 33 */
  check(wp_fe_coef(0, 3) == 256 && wp_fe_coef(0, 2) == 0 && wp_fe_coef(1, 1) == 1 &&
            wp_fe_coef(1, 2) == -3 && wp_fe_coef(33, 3) == 151 && wp_fe_coef(33, 4) == 162,
        "interp_coef", "table differs from the documented phases");

  /* A whole sector is delivered and decodes exactly */
  run_front_end(cfg, cm, n, pri, bak, 0, 128 + 56 + n + 40, -1.0, &run);
  printf("model_selftest: front end status %d, %d beats, sync mismatches %d, backup %d\n",
         run.status, run.beats, run.sync_err, run.backup);
  check(run.cnd_ok, "fe_cnd_pass", "conditioned sample is not four ADC steps five cycles on");
  check(front_end_consistent(&run, n), "fe_clean_end", FE_END_WHY, FE_END_ARGS(run));
  check(run.status == WP_FE_OK && run.lead_beat == (n - 1000) / 4, "fe_clean_deliver",
        "status %d, %d beats, lead beat %d", run.status, run.beats, run.lead_beat);
  check(!run.tone_early && run.tone_preamble == 21 && run.tone_data * 20 < run.data_beats,
        "fe_tone_flag", "tone on the first three beats %d, on %d of 21 preamble beats, on %d of %d "
        "data beats", run.tone_early, run.tone_preamble, run.tone_data, run.data_beats);
  wp_replay_sector(&code, NULL, det, 1, 0x1357, WP_D_512, 8, 4, -1, run.samples, run.erase,
                   back, NULL, status);
  check(status[WP_RS_CONVERGED] && memcmp(u, back, WP_D_512) == 0, "fe_clean_decode",
        "converged %d with %d unsatisfied", status[WP_RS_CONVERGED], status[WP_RS_UNSAT]);

  /* With QUAL = 0 the search starts at q = 3. The marks end at positions 146 and 186 in
     this run, so a window of 143 finds the primary and a window of 142 finds neither */
  cfg[WP_FC_PRE_LEN] = 16;
  cfg[WP_FC_SYNC_WIN] = 143;
  run_front_end(cfg, cm, n, pri, bak, 0, 128 + 56 + n + 40, -1.0, &run);
  i = run.status;
  ok = run.status == WP_FE_OK && !run.backup;
  cfg[WP_FC_SYNC_WIN] = 142;
  run_front_end(cfg, cm, n, pri, bak, 0, 128 + 56 + n + 40, -1.0, &run);
  check(ok && run.status == WP_FE_NOSYNC, "fe_qual_zero",
        "status %d with window 143 and %d with window 142", i, run.status);
  front_end_cfg(cfg, code.nb, pri, bak, bak_off);

  /* A corrupted primary mark is replaced by the backup */
  run_front_end(cfg, cm, n, pri ^ 0x0f0f, bak, 0, 128 + 56 + n + 40, -1.0, &run);
  wp_replay_sector(&code, NULL, det, 1, 0x1357, WP_D_512, 8, 4, -1, run.samples, run.erase,
                   back, NULL, status);
  check(front_end_consistent(&run, n), "fe_backup_end", FE_END_WHY, FE_END_ARGS(run));
  check(run.status == WP_FE_OK && run.backup && status[WP_RS_CONVERGED] &&
            memcmp(u, back, WP_D_512) == 0,
        "fe_backup_decode", "status %d, backup %d, converged %d", run.status, run.backup,
        status[WP_RS_CONVERGED]);

  /* Both marks wrong gives no sync and no beats */
  run_front_end(cfg, cm, n, pri ^ 0x0f0f, bak ^ 0xf0f0, 0, 128 + 56 + n + 40, -1.0, &run);
  check(front_end_consistent(&run, n) && run.status == WP_FE_NOSYNC && run.sync_err == 0,
        "fe_nosync", FE_END_WHY, FE_END_ARGS(run));

  /* A primary mark written one or two bits late frames nothing, because the backup mark fits
     better where it was written */
  for (i = 1; i <= 2; i++) {
    run_front_end(cfg, cm, n, pri, bak, i, 128 + 56 + n + 40, -1.0, &run);
    check(front_end_consistent(&run, n) && run.status == WP_FE_NOSYNC && run.sync_err == 0 &&
              !run.backup,
          i == 1 ? "fe_late_primary_1" : "fe_late_primary_2", FE_END_WHY ", sync mismatches %d",
          FE_END_ARGS(run), run.sync_err);
  }

  /* A gate dropped mid-codeword truncates */
  run_front_end(cfg, cm, n, pri, bak, 0, 128 + 56 + n / 2, -1.0, &run);
  check(front_end_consistent(&run, n), "fe_trunc_end", FE_END_WHY, FE_END_ARGS(run));
  check(run.status == WP_FE_TRUNC && run.beats > 0, "fe_trunc", "status %d, %d beats", run.status,
        run.beats);

  /* A thermal asperity is flagged, erased and still decodes (a mean of 15 ADC steps) */
  cfg[WP_FC_TA_THR] = 30;
  cfg[WP_FC_TA_EXT] = 16;
  run_front_end(cfg, cm, n, pri, bak, 0, 128 + 56 + n + 40, 1500.0, &run);
  ok = 0;
  for (i = 0; i < n; i++)
    ok += run.erase[i];
  printf("model_selftest: thermal asperity flagged %d samples, erased %d in the codeword\n",
         run.flagged, ok);
  check(run.flagged > 0 && front_end_consistent(&run, n), "fe_ta_detect",
        "%d samples flagged, " FE_END_WHY, run.flagged, FE_END_ARGS(run));
  wp_replay_sector(&code, NULL, det, 1, 0x1357, WP_D_512, 8, 4, -1, run.samples, run.erase,
                   back, NULL, status);
  check(run.status == WP_FE_OK && run.ta && ok > 0 && status[WP_RS_CONVERGED] &&
            memcmp(u, back, WP_D_512) == 0,
        "fe_ta_decode", "status %d, TA %d, %d erased in the codeword, converged %d", run.status,
        run.ta, ok, status[WP_RS_CONVERGED]);
}

/* Per-cycle outputs of one front-end run over an ADC stream */
#define RULE_CYCLES 3000
typedef struct {
  int cycles;
  char adc[4 * RULE_CYCLES];
  int out[RULE_CYCLES][WP_FO_COUNT];
} fe_trace_t;

/* ADC stream of a 512-byte sector on the tanh channel, with an optional offset in ADC steps */
static int rule_stream(const int *cfg, const char *c, int n, double snr, int noiseless,
                       double offset, fe_trace_t *trace)
{
  static char nrz[60000], adc[4 * RULE_CYCLES + 64];
  static double analog[4 * RULE_CYCLES + 64];
  int len = 300, sector, h, count, i;

  memset(nrz, 0, 300);
  sector = wp_sector_nrz(128, cfg[WP_FC_SYNC_PRI], cfg[WP_FC_SYNC_BAK], cfg[WP_FC_BAK_OFF], c, n,
                         0, 64, nrz + len);
  len += sector + 300;
  memset(nrz + len - 300, 0, 300);
  h = wp_ch_open(77);
  wp_ch_set(h, WP_CHP_NOISELESS, noiseless);
  wp_ch_set(h, WP_CHP_SNR_DB, snr);
  wp_ch_set(h, WP_CHP_DC_FRAC, 0.0);
  wp_ch_set(h, WP_CHP_PHASE, 0.3);
  wp_ch_set(h, WP_CHP_ADC_SCALE, FE_ADC_SCALE);
  wp_ch_push(h, nrz, len);
  count = wp_ch_drain_analog(h, adc, analog, (int)sizeof(adc));
  wp_ch_close(h);
  if (count > 4 * RULE_CYCLES)
    count = 4 * RULE_CYCLES;

  /* Add the offset before the ADC's rounding and clipping */
  for (i = 0; i < count; i++) {
    double v = floor(analog[i] + offset + 0.5);
    trace->adc[i] = (char)(v > 31 ? 31 : (v < -32 ? -32 : v));
  }
  trace->cycles = count / 4;
  return count / 4;
}

/* Run the front-end model over a trace's ADC words with the gate over the sector */
static void rule_run(const int *cfg, fe_trace_t *trace)
{
  int fe = wp_fe_open(), cycle;
  double ratio = 2.4 / 2.2;

  for (cycle = 0; cycle < trace->cycles; cycle++) {
    double bit = cycle * 4.0 / ratio;
    int gate = bit >= FE_GATE_BIT && bit < FE_GATE_BIT + 128 + 56 + 4096 + 40;
    wp_fe_cycle(fe, cfg, wp_adc_word(trace->adc + 4 * cycle), gate, trace->out[cycle]);
  }
  wp_fe_close(fe);
}

/* Arithmetic shift right that rounds toward minus infinity */
static long long shift_down(long long value, int shift)
{
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

/* Gated equalizer beat at which two runs first differ, or -1 */
static int first_gated_difference(const fe_trace_t *a, const fe_trace_t *b, int count)
{
  int t, gated = -1;
  for (t = 0; t < count; t++) {
    if (a->out[t][WP_FO_EQ_VALID] && a->out[t][WP_FO_EQ_GATE])
      gated++;
    if (memcmp(a->out[t], b->out[t], sizeof(a->out[t])) != 0)
      return gated;
  }
  return -1;
}

static int lane8(int word, int i)
{
  return (signed char)((word >> (8 * i)) & 0xff);
}

/* Settings, asperity threshold, baseline loop and LMS gear of the conditioning and
   equalizer chapters, each checked from the unit outputs */
static void test_front_end_rules(void)
{
  static wp_code_t code;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX];
  static char cm[WP_CW_BITS_MAX];
  static fe_trace_t trace, other;
  static long long dc_ref[RULE_CYCLES];
  unsigned int words[9];
  int cfg[WP_FC_COUNT], out[WP_FO_COUNT], n, i, t, fe, bad, first_bad, count, flagged[2];
  int quiet_hist[16], history = 0, gated = -1, valid_seen = 0, gate_prev = 0;
  double late[2];

  printf("model_selftest: front-end rules\n");

  /* Fields after NB: BLC_SHIFT [275:272], EQ_GEAR [277:276], EQ_GLEN [283:278] */
  memset(words, 0, sizeof(words));
  words[8] = 96u << 9 | 9u << 16 | 2u << 20 | 37u << 22;
  wp_fe_cfg_from_words(words, cfg);
  check(cfg[WP_FC_NB] == 96 && cfg[WP_FC_BLC_SHIFT] == 9 && cfg[WP_FC_EQ_GEAR] == 2 &&
            cfg[WP_FC_EQ_GLEN] == 37,
        "fe_cfg_new_fields", "NB %d, BLC_SHIFT %d, EQ_GEAR %d, EQ_GLEN %d", cfg[WP_FC_NB],
        cfg[WP_FC_BLC_SHIFT], cfg[WP_FC_EQ_GEAR], cfg[WP_FC_EQ_GLEN]);

  /* TA_THR counts half ADC steps: a cycle mean of 26 steps exceeds 25.5 but not 26 */
  for (t = 0; t < 2; t++) {
    memset(cfg, 0, sizeof(cfg));
    cfg[WP_FC_STEP] = 17873;
    cfg[WP_FC_TA_THR] = 51 + t;
    fe = wp_fe_open();
    flagged[t] = 0;
    bad = 0;
    for (i = 0; i < 70; i++) {
      char four[4];
      int level = i < 20 ? 25 : (i < 40 ? 26 : -26);
      memset(four, level, sizeof(four));
      wp_fe_cycle(fe, cfg, i < 60 ? wp_adc_word(four) : 0, i < 60, out);
      if (i >= 5 && i < 65) {
        int hit = (out[WP_FO_CND_ERASE] & 15) == 15;
        flagged[t] += hit;
        bad += (out[WP_FO_CND_ERASE] & 15) != 0 && (out[WP_FO_CND_ERASE] & 15) != 15;
        if (t == 0)
          bad += hit != (i - 5 >= 20);
      }
    }
    wp_fe_close(fe);
    flagged[t] += 1000 * bad;
  }
  check(flagged[0] == 40 && flagged[1] == 0, "fe_ta_half_steps",
        "%d cycles flagged at TA_THR 51 (40 expected), %d at TA_THR 52 (0 expected)", flagged[0],
        flagged[1]);

  /* A noisy sector with a DC offset of 3 ADC steps */
  if (load_case_code(&code, "code_512") != 0) {
    check(0, "fe_rules_load", "cannot load code_512");
    return;
  }
  code.pper = 0;
  n = code.nb * WP_Z;
  for (i = 0; i < WP_D_512; i++)
    u[i] = (unsigned char)(next_random() & 1);
  wp_write_codeword(&code, NULL, 1, 0x2468, u, WP_D_512, c);
  for (i = 0; i < n; i++)
    cm[i] = (char)c[i];
  front_end_cfg(cfg, code.nb, 0x4e35, 0x9a6d, 40);
  cfg[WP_FC_BLC_SHIFT] = 4;
  count = rule_stream(cfg, cm, n, 24.0, 0, 3.0, &trace);
  rule_run(cfg, &trace);

  /* Baseline error from the published equalizer outputs, one cycle after its beat */
  bad = 0;
  first_bad = -1;
  for (t = 0; t + 1 < count; t++) {
    const int *o = trace.out[t];
    int expect_valid = 0, expect_error = 0, quiet = 1, erased = 0;
    if (!o[WP_FO_EQ_VALID]) {
      bad += trace.out[t + 1][WP_FO_EQ_BASE_VALID] != 0;
      continue;
    }
    if (o[WP_FO_EQ_GATE] && !gate_prev)
      gated = 0;
    else if (o[WP_FO_EQ_GATE])
      gated++;
    gate_prev = o[WP_FO_EQ_GATE];
    for (i = 0; i < 4; i++) {
      quiet_hist[(4 * history + i) % 16] = (o[WP_FO_EQ_DEC] >> i) & 1;
      expect_error += lane8(o[WP_FO_EQ_DATA], i) - lane8(o[WP_FO_EQ_IDEAL], i);
      erased |= (o[WP_FO_EQ_ERASE] >> i) & 1;
    }
    history++;
    for (i = 0; i < 16; i++)
      quiet = quiet && history >= 4 && quiet_hist[i] == quiet_hist[0];
    expect_valid = o[WP_FO_EQ_GATE] && !quiet && !erased && 4 * gated >= cfg[WP_FC_ACQ_LEN];
    valid_seen += expect_valid;
    if (trace.out[t + 1][WP_FO_EQ_BASE_VALID] != expect_valid ||
        trace.out[t + 1][WP_FO_EQ_BASE_ERROR] != (expect_valid ? expect_error : 0)) {
      bad++;
      if (first_bad < 0)
        first_bad = t;
    }
  }
  check(bad == 0 && valid_seen > 800, "fe_base_error",
        "%d beats differ (first in cycle %d), %d valid errors", bad, first_bad, valid_seen);

  /* Conditioned samples from the DC accumulator rebuilt from the published errors, with the
     256-cycle wait, the window around the sector's start value and the 21-bit bound */
  cfg[WP_FC_BLC_SHIFT] = 2;
  rule_run(cfg, &trace);
  bad = 0;
  first_bad = -1;
  {
    long long start = 0;
    int run = 0, gate_last = 0, waited = 0, held = 0, bounded = 0;
    for (t = 0; t + 5 < count; t++) {
      int shift = 0, j, gate_on = 0, gate_now = trace.out[t + 5][WP_FO_CND_GATE];
      long long v = 0, before = t > 0 ? dc_ref[t - 1] : 0, old = t >= 4 ? dc_ref[t - 4] : 0;
      for (j = 0; j <= t; j++)
        gate_on |= trace.out[j + 5][WP_FO_CND_GATE];
      shift = gate_on ? cfg[WP_FC_BLC_SHIFT] : 0;
      if (gate_now && !gate_last)
        start = before;
      gate_last = gate_now;
      run = gate_now ? run + 1 : 0;
      if (shift && t + 3 < count && trace.out[t + 3][WP_FO_EQ_BASE_VALID]) {
        long long e = (long long)trace.out[t + 3][WP_FO_EQ_BASE_ERROR] * 4096;
        if (run < 256) {
          waited++;
        } else {
          long long moved = before - start;
          v = shift_down(e, shift);
          if ((moved >= (1LL << 18) && v > 0) || (moved < -(1LL << 18) && v < 0)) {
            v = 0;
            held++;
          }
        }
      }
      dc_ref[t] = before + v;
      if (dc_ref[t] > (1 << 20) - 1)
        dc_ref[t] = (1 << 20) - 1, bounded++;
      if (dc_ref[t] < -(1 << 20))
        dc_ref[t] = -(1 << 20), bounded++;
      for (i = 0; i < 4; i++) {
        long long b = 4 * trace.adc[4 * t + i] - (old >= 0 ? old >> 16 : -((-old + 65535) >> 16));
        b = b > 127 ? 127 : (b < -128 ? -128 : b);
        if (lane8(trace.out[t + 5][WP_FO_CND_DATA], i) != b) {
          bad++;
          if (first_bad < 0)
            first_bad = t;
        }
      }
    }
    printf("model_selftest: baseline loop rebuilt with %d errors in the wait, %d steps held by "
           "the window, %d cycles at the bound\n",
           waited, held, bounded);
    check(bad == 0 && waited > 20 && held > 20, "fe_baseline_loop",
          "%d conditioned samples differ (first from cycle %d), %d errors in the wait, %d held",
          bad, first_bad, waited, held);
  }

  /* The window lets one sector take out about one ADC step (4 conditioned steps) of the
     offset and not all 12 of it; mean conditioned sample over the second half of the gate, with
     the taps held so that the adaptation cannot take up part of it */
  cfg[WP_FC_EQ_FREEZE] = 1;
  cfg[WP_FC_BLC_SHIFT] = 4;
  rule_run(cfg, &trace);
  cfg[WP_FC_BLC_SHIFT] = 0;
  other.cycles = trace.cycles;
  memcpy(other.adc, trace.adc, sizeof(other.adc));
  rule_run(cfg, &other);
  cfg[WP_FC_BLC_SHIFT] = 4;
  for (t = 0; t < 2; t++) {
    fe_trace_t *run = t ? &trace : &other;
    long long sum = 0;
    int gated_cycles = 0, seen_cycles = 0, samples = 0;
    for (i = 0; i < count; i++)
      gated_cycles += run->out[i][WP_FO_CND_GATE];
    for (i = 0; i < count; i++) {
      if (!run->out[i][WP_FO_CND_GATE])
        continue;
      if (++seen_cycles > gated_cycles / 2)
        for (int j = 0; j < 4; j++, samples++)
          sum += lane8(run->out[i][WP_FO_CND_DATA], j);
    }
    late[t] = (double)sum / (samples > 0 ? samples : 1);
  }
  printf("model_selftest: an offset of 12 conditioned steps leaves %.2f without the baseline "
         "loop and %.2f with BLC_SHIFT 4\n",
         late[0], late[1]);
  check(late[0] > 6.0 && late[0] - late[1] > 2.0 && late[1] > 4.0,
        "fe_baseline_window", "mean conditioned sample %.2f without the loop and %.2f with it",
        late[0], late[1]);

  /* The DC correction stops at 4 ADC steps: a constant input of 10 steps leaves 6 */
  for (t = 0; t < 2; t++) {
    char four[4];
    int sign = t ? -1 : 1, expect = t ? -40 + 16 : 40 - 15;
    memset(cfg, 0, sizeof(cfg));
    cfg[WP_FC_STEP] = 17873;
    cfg[WP_FC_DC_SHIFT] = 4;
    memset(four, 10 * sign, sizeof(four));
    fe = wp_fe_open();
    for (i = 0; i < 400; i++)
      wp_fe_cycle(fe, cfg, wp_adc_word(four), 1, out);
    wp_fe_close(fe);
    bad = 0;
    for (i = 0; i < 4; i++)
      bad += lane8(out[WP_FO_CND_DATA], i) != expect;
    check(bad == 0, t ? "fe_dc_bound_low" : "fe_dc_bound_high",
          "%d lanes differ from %d after 400 cycles at %d ADC steps", bad, expect, 10 * sign);
  }
  front_end_cfg(cfg, code.nb, 0x4e35, 0x9a6d, 40);
  cfg[WP_FC_BLC_SHIFT] = 4;

  /* The gear with EQ_GLEN 0 is the step EQ_MU - EQ_GEAR from the gate edge */
  cfg[WP_FC_EQ_FREEZE] = 0;
  cfg[WP_FC_BLC_SHIFT] = 0;
  cfg[WP_FC_EQ_MU] = 4;
  cfg[WP_FC_EQ_GEAR] = 2;
  cfg[WP_FC_EQ_GLEN] = 0;
  rule_run(cfg, &trace);
  cfg[WP_FC_EQ_MU] = 2;
  cfg[WP_FC_EQ_GEAR] = 0;
  other.cycles = trace.cycles;
  memcpy(other.adc, trace.adc, sizeof(other.adc));
  rule_run(cfg, &other);
  bad = 0;
  for (t = 0; t < count; t++)
    bad += memcmp(trace.out[t], other.out[t], sizeof(trace.out[t])) != 0;
  check(bad == 0, "fe_eq_gear_from_edge", "%d cycles differ between EQ_MU 4 with EQ_GEAR 2 and "
        "EQ_MU 2", bad);

  /* With EQ_GLEN 4 the gear starts at gated beat 128, and not before */
  cfg[WP_FC_EQ_MU] = 4;
  cfg[WP_FC_EQ_GEAR] = 0;
  rule_run(cfg, &trace);
  cfg[WP_FC_EQ_GEAR] = 2;
  cfg[WP_FC_EQ_GLEN] = 4;
  rule_run(cfg, &other);
  valid_seen = first_gated_difference(&trace, &other, count);
  printf("model_selftest: EQ_GLEN 4 first changes the output at gated eq beat %d\n", valid_seen);
  check(valid_seen > 128 && valid_seen < 160, "fe_eq_gear_length",
        "first change at gated eq beat %d, expected soon after beat 128", valid_seen);
  front_end_cfg(cfg, code.nb, 0x4e35, 0x9a6d, 40);

  /* Phase 0 of the band-limited preview table */
  {
    static const int phase0[8] = {-4, 0, 69, 126, 69, 0, -4, 0};
    bad = 0;
    for (i = 0; i < 8; i++)
      bad += wp_fe_coef_hb(0, i) != phase0[i];
    for (t = 0; t < 64; t++) {
      int sum = 0;
      for (i = 0; i < 8; i++)
        sum += wp_fe_coef_hb(t, i);
      bad += sum != 256;
    }
    check(bad == 0, "interp_coef_hb", "%d values of hb differ from phase 0 or a sum of 256", bad);
  }

  /* The timing loop's updates reach tl_adj five cycles after their eq beat */
  rule_run(cfg, &trace);
  bad = 0;
  valid_seen = 0;
  for (t = 6; t < count; t++)
    if (trace.out[t - 1][WP_FO_TL_LOCK] && trace.out[t][WP_FO_TL_LOCK] &&
        trace.out[t][WP_FO_TL_ADJ] != trace.out[t - 1][WP_FO_TL_ADJ]) {
      valid_seen++;
      bad += !(trace.out[t - 5][WP_FO_EQ_VALID] && trace.out[t - 5][WP_FO_EQ_GATE]);
    }
  check(bad == 0 && valid_seen > 500, "fe_loop_latency",
        "%d of %d tl_adj changes not five cycles after a gated eq beat", bad, valid_seen);

  /* Tracking updates of tl_adj follow the detector output scaled by STEP >> 10, with the
     integral step rounded */
  {
    int scale = cfg[WP_FC_STEP] >> 10, beat = -1, prev_y = 0, prev_z = 0, quiet_run[16];
    int decisions = 0, last_beat = -9, last_cycle = 0, checked = 0, unscaled = 0, gate_last = 0;
    long long last_r = 0, last_r16 = 0;
    long long half = cfg[WP_FC_KI_TRK] > 0 ? 1LL << (cfg[WP_FC_KI_TRK] - 1) : 0;
    bad = 0;
    for (t = 0; t + 5 < count; t++) {
      const int *o = trace.out[t];
      long long e = 0, r, r16, delta;
      int erased = 0, quiet = 1, tracking, y, z, y_before, z_before;
      if (!o[WP_FO_EQ_VALID])
        continue;
      for (i = 0; i < 4; i++) {
        y = lane8(o[WP_FO_EQ_DATA], i);
        z = lane8(o[WP_FO_EQ_IDEAL], i);
        y_before = i ? lane8(o[WP_FO_EQ_DATA], i - 1) : prev_y;
        z_before = i ? lane8(o[WP_FO_EQ_IDEAL], i - 1) : prev_z;
        e += (long long)y * z_before - (long long)y_before * z;
        erased |= (o[WP_FO_EQ_ERASE] >> i) & 1;
        quiet_run[(4 * decisions + i) % 16] = (o[WP_FO_EQ_DEC] >> i) & 1;
      }
      decisions++;
      for (i = 0; i < 16; i++)
        quiet = quiet && decisions >= 4 && quiet_run[i] == quiet_run[0];
      prev_y = lane8(o[WP_FO_EQ_DATA], 3);
      prev_z = lane8(o[WP_FO_EQ_IDEAL], 3);
      if (!o[WP_FO_EQ_GATE]) {
        gate_last = 0;
        continue;
      }
      beat = gate_last ? beat + 1 : 0;
      gate_last = 1;
      tracking = 4 * beat >= cfg[WP_FC_ACQ_LEN] + 64 && trace.out[t + 5][WP_FO_TL_LOCK];
      if (erased || quiet || !tracking) {
        last_beat = -9;
        continue;
      }
      r = shift_down(e * scale * 16, cfg[WP_FC_KP_TRK]);
      r16 = shift_down(e * 256, cfg[WP_FC_KP_TRK]);
      if (last_beat == beat - 1) {
        delta = trace.out[t + 5][WP_FO_TL_ADJ] - (long long)trace.out[last_cycle + 5][WP_FO_TL_ADJ];
        checked++;
        bad += delta != shift_down(e * scale + half, cfg[WP_FC_KI_TRK]) + r - last_r;
        unscaled += delta == shift_down(e * 16 + half, cfg[WP_FC_KI_TRK]) + r16 - last_r16;
      }
      last_beat = beat;
      last_cycle = t;
      last_r = r;
      last_r16 = r16;
    }
    printf("model_selftest: %d tracking updates checked at STEP >> 10 = %d, %d would also fit "
           "the unscaled detector\n",
           checked, scale, unscaled);
    check(bad == 0 && checked > 500 && unscaled < checked / 2, "fe_loop_scaled",
          "%d of %d tracking updates differ from the scaled rule (%d fit the unscaled one)", bad,
          checked, unscaled);
  }

  /* Both paths filter with hb at STEP >= 24576, so a tone at half the ADC rate is stopped in
     the main path too */
  for (t = 0; t < 2; t++) {
    static const char tone[4] = {20, -20, 20, -20};
    double power = 0.0;
    int samples = 0, step_cfg[WP_FC_COUNT];
    memcpy(step_cfg, cfg, sizeof(step_cfg));
    step_cfg[WP_FC_STEP] = 24576 - t;
    fe = wp_fe_open();
    for (i = 0; i < 700; i++) {
      wp_fe_cycle(fe, step_cfg, wp_adc_word(tone), i >= 20 && i < 600, out);
      if (out[WP_FO_IP_VALID] && out[WP_FO_IP_GATE])
        for (n = 0; n < 4; n++, samples++)
          power += (double)lane8(out[WP_FO_IP_DATA], n) * lane8(out[WP_FO_IP_DATA], n);
    }
    wp_fe_close(fe);
    late[t] = sqrt(power / (samples > 0 ? samples : 1));
  }
  printf("model_selftest: a tone at half the ADC rate of amplitude 80 leaves %.1f rms in the "
         "main path at STEP 24576 and %.1f at 24575\n",
         late[0], late[1]);
  check(late[0] < 8.0 && late[1] > 30.0, "fe_main_path_hb",
        "main-path rms %.1f at STEP 24576 and %.1f at 24575", late[0], late[1]);
  n = code.nb * WP_Z;

  /* The mark gear is the tracking gains less 1 and 2 up to ACQ_LEN + 64*MRK_LEN */
  cfg[WP_FC_KP_TRK] = 8;
  cfg[WP_FC_KI_TRK] = 12;
  cfg[WP_FC_MRK_LEN] = 4;
  rule_run(cfg, &trace);
  cfg[WP_FC_KP_TRK] = 7;
  cfg[WP_FC_KI_TRK] = 10;
  cfg[WP_FC_MRK_LEN] = 0;
  rule_run(cfg, &other);
  valid_seen = first_gated_difference(&trace, &other, count);
  printf("model_selftest: the mark gear of 256 bits first differs from the tracking gains less "
         "1 and 2 at gated eq beat %d\n",
         valid_seen);
  check(valid_seen >= (128 + 256) / 4 && valid_seen < (128 + 256) / 4 + 12, "fe_mark_gear",
        "first difference at gated eq beat %d, expected soon after beat %d", valid_seen,
        (128 + 256) / 4);
  front_end_cfg(cfg, code.nb, 0x4e35, 0x9a6d, 40);
}

/* Second decoder written layer-wide: read every edge, then update every edge. With patterned
   clear it decodes the media bits as they are, for sectors written without the pattern. */
static void reference_decode(const wp_code_t *code, int coded, int limit, int patterned,
                             const signed char *llr, signed char *ext, unsigned char *hard,
                             int *iters, int *unsat)
{
  static int app[WP_CW_BITS_MAX], load[WP_CW_BITS_MAX], msg[WP_EDGE_MAX][WP_Z];
  static int q[WP_LAYER_EDGE_MAX][WP_Z], t[WP_LAYER_EDGE_MAX][WP_Z];
  static unsigned char flip[WP_CW_BITS_MAX];
  int col[WP_NB_MAX], kind[WP_NB_MAX], n = code->nb * WP_Z, ksys = code->nb - code->mb;
  int i, it, e, r, begin;

  wp_layout(code->nb, code->mb, code->pper, col, kind);
  memset(flip, 0, sizeof(flip));
  if (patterned)
    wp_parity_pattern_media(code, flip);
  for (i = 0; i < n; i++) {
    int index = col[i / WP_Z] * WP_Z + i % WP_Z;
    int pad = col[i / WP_Z] < ksys && index >= coded;
    app[index] = load[index] = pad ? 255 : (flip[i] ? -llr[i] : llr[i]);
  }
  memset(msg, 0, sizeof(msg));
  for (it = 0; it < limit; it++) {
    int clean = 1, start = 0;
    while (start < code->n_edges) {
      int end = start, count;
      while (!code->layer_end[end])
        end++;
      count = end - start + 1;

      /* Read the whole layer */
      for (e = 0; e < count; e++)
        for (r = 0; r < WP_Z; r++) {
          int v;
          q[e][r] = app[code->col[start + e] * WP_Z + (r + code->shift[start + e]) % WP_Z];
          v = q[e][r] - msg[start + e][r];
          t[e][r] = v > 255 ? 255 : (v < -255 ? -255 : v);
        }

      /* Update every row of the layer */
      for (r = 0; r < WP_Z; r++) {
        int mag[WP_LAYER_EDGE_MAX], neg = 0, parity = 0, first = -1, m1 = 99, m2 = 99;
        for (e = 0; e < count; e++) {
          mag[e] = abs(t[e][r]) < 31 ? abs(t[e][r]) : 31;
          neg ^= t[e][r] < 0;
          parity ^= q[e][r] < 0;
          if (first < 0 || mag[e] < mag[first])
            first = e;
        }
        for (e = 0; e < count; e++)
          if (e != first && mag[e] < m2)
            m2 = mag[e];
        m1 = mag[first];
        if (m2 == 99)
          m2 = 31;
        clean &= !parity;
        for (e = 0; e < count; e++) {
          int size = (3 * (e == first ? m2 : m1)) / 4;
          int value = (neg ^ (t[e][r] < 0)) ? -size : size;
          int updated = t[e][r] + value;
          int *slot = &app[code->col[start + e] * WP_Z + (r + code->shift[start + e]) % WP_Z];
          updated = updated > 255 ? 255 : (updated < -255 ? -255 : updated);
          clean &= (updated < 0) == (q[e][r] < 0) && updated != 0;
          msg[start + e][r] = value;
          *slot = updated;
        }
      }
      start = end + 1;
    }
    if (clean) {
      it++;
      break;
    }
  }
  *iters = it;
  for (i = 0; i < n; i++) {
    int index = col[i / WP_Z] * WP_Z + i % WP_Z;
    int pad = col[i / WP_Z] < ksys && index >= coded;
    int d = app[index] - load[index];
    d = d > 31 ? 31 : (d < -31 ? -31 : d);
    ext[i] = (signed char)(pad ? 31 : (flip[i] ? -d : d));
    hard[i] = app[index] < 0;
  }

  /* Count the rows with odd parity or a zero value over the final values */
  *unsat = 0;
  for (begin = 0; begin < code->n_edges;) {
    int end = begin;
    while (!code->layer_end[end])
      end++;
    for (r = 0; r < WP_Z; r++) {
      int parity = 0, erased = 0;
      for (e = begin; e <= end; e++) {
        int v = app[code->col[e] * WP_Z + (r + code->shift[e]) % WP_Z];
        parity ^= v < 0;
        erased |= v == 0;
      }
      *unsat += parity || erased;
    }
    begin = end + 1;
  }

  /* Count a column that no row reads once if any of its values is zero */
  for (i = 0; i < code->nb; i++) {
    int read = 0, erased = 0;
    for (e = 0; e < code->n_edges && !read; e++)
      read = code->col[e] == i;
    for (r = 0; r < WP_Z && !read; r++)
      erased |= app[i * WP_Z + r] == 0;
    *unsat += erased;
  }
}

/* Compare the decoder with the layer-wide reference on noisy input */
static void test_decoder_reference(void)
{
  static wp_code_t code;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], hard[WP_CW_BITS_MAX], hard_ref[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX], ext_ref[WP_CW_BITS_MAX];
  static const double sigma[4] = {5.0, 7.0, 9.0, 12.0};
  wp_ldpc_result_t res;
  char what[128];
  int trial, i, n, coded, iters, unsat;

  printf("model_selftest: decoder against the layer-wide reference\n");
  if (load_case_code(&code, "code_512") != 0) {
    check(0, "reference_load", "cannot load code_512");
    return;
  }
  code.pper = 3;
  n = code.nb * WP_Z;
  for (trial = 0; trial < 4; trial++) {
    for (i = 0; i < WP_D_512; i++)
      u[i] = (unsigned char)(next_random() & 1);
    coded = wp_write_codeword(&code, NULL, 0, 0, u, WP_D_512 - 512 * trial, c);
    for (i = 0; i < n; i++) {
      int v = (int)lrint((c[i] ? -9.0 : 9.0) + sigma[trial] * next_gaussian());
      llr[i] = (signed char)(v > 31 ? 31 : (v < -31 ? -31 : v));
    }
    wp_ldpc_decode(&code, coded, 10, trial == 3 ? 3 : -1, llr, ext, hard, &res);
    reference_decode(&code, coded, trial == 3 ? 3 : 10, 1, llr, ext_ref, hard_ref, &iters,
                     &unsat);
    printf("model_selftest: reference trial %d, %d iterations, %d unsatisfied\n", trial,
           res.iters, res.unsat);
    snprintf(what, sizeof(what), "decoder_reference%d", trial);
    check(res.iters == iters && memcmp(ext, ext_ref, (size_t)n) == 0 &&
              memcmp(hard, hard_ref, (size_t)n) == 0 && res.unsat == unsat,
          what, "%d against %d iterations, %d against %d unsatisfied, or outputs differ",
          res.iters, iters, res.unsat, unsat);
  }
}

/* Decoder input for the media bits of a stream read d bits off, with added noise */
static void misframe_llr(const unsigned char *stream, int guard, int n, int d,
                         const double *noise, signed char *llr)
{
  int k;

  for (k = 0; k < n; k++) {
    int v = (int)lrint((stream[guard + k + d] ? -12.0 : 12.0) + noise[k]);
    llr[k] = (signed char)(v > WP_LLR_MAX ? WP_LLR_MAX : (v < -WP_LLR_MAX ? -WP_LLR_MAX : v));
  }
}

/* Read written sectors d bits off. The decoder must never converge on them. The same sector
   written without the pattern, read as far off and decoded by the reference decoder with the
   pattern taken out, converges to other data on every offset up to reach bits when noiseless,
   and on at least noisy_min offsets up to 8 bits with noise. */
static void test_misframe(const char *name, int d_user, int pper, int reach, int noisy_min)
{
  static const int offsets[] = {-385, -384, -383, -8, -7, -6, -5, -4, -3, -2, -1, 0,
                                1,    2,    3,    4,  5,  6,  7,  8,  383, 384, 385};
  static wp_code_t code;
  static unsigned char u[WP_D_4K], m[WP_CW_BITS_MAX], c[WP_CW_BITS_MAX];
  static unsigned char stream[WP_CW_BITS_MAX + 1024], plain[WP_CW_BITS_MAX + 1024];
  static unsigned char hard[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static double noise[WP_CW_BITS_MAX];
  const int guard = 400, lbud = 15, count = (int)(sizeof(offsets) / sizeof(offsets[0]));
  int with[2] = {0, 0}, without[2] = {0, 0}, other_data[2] = {0, 0}, small[2] = {0, 0};
  int missed = 0, framed[2] = {0, 0};
  int n, coded, last_block, noisy, i, iters, unsat;
  char what[128];
  wp_ldpc_result_t res;

  printf("model_selftest: misframed sectors of %s, PPER %d\n", name, pper);
  if (load_case_code(&code, name) != 0) {
    snprintf(what, sizeof(what), "misframe_%s_load", name);
    check(0, what, "cannot load %s", name);
    return;
  }
  code.pper = pper;
  n = code.nb * WP_Z;

  /* Draw coded bits, zero at both ends of the block that meets the pad so that a rotated
     codeword keeps its pad zero, and scramble back to the user bits */
  last_block = (d_user - 1) / WP_Z * WP_Z;
  for (i = 0; i < d_user; i++)
    u[i] = (i < last_block + 8 || i >= d_user - 8) && i >= last_block ? 0
                                                                     : (unsigned char)(next_random() & 1);
  wp_scramble(u, d_user, 0x3c3c);
  coded = wp_write_codeword(&code, NULL, 1, 0x3c3c, u, d_user, m);
  memcpy(c, m, (size_t)n);
  wp_parity_pattern_apply(&code, c);

  /* Surround the written codeword, and the codeword itself for the plain stream, with random
     bits */
  for (i = 0; i < guard; i++) {
    stream[i] = (unsigned char)(next_random() & 1);
    stream[guard + n + i] = (unsigned char)(next_random() & 1);
  }
  memcpy(plain, stream, (size_t)(n + 2 * guard));
  memcpy(stream + guard, m, (size_t)n);
  memcpy(plain + guard, c, (size_t)n);

  for (noisy = 0; noisy < 2; noisy++) {
    for (i = 0; i < count; i++) {
      int d = offsets[i], converged_without;

      /* Decode the written stream, then the plain one without the pattern */
      for (int k = 0; k < n; k++)
        noise[k] = noisy ? 3.5 * next_gaussian() : 0.0;
      misframe_llr(stream, guard, n, d, noise, llr);
      wp_ldpc_decode(&code, coded, lbud, -1, llr, ext, hard, &res);
      if (d == 0) {
        framed[noisy] = res.converged && memcmp(hard, c, (size_t)n) == 0;
        continue;
      }
      with[noisy] += res.converged;
      misframe_llr(plain, guard, n, d, noise, llr);
      reference_decode(&code, coded, lbud, 0, llr, ext, hard, &iters, &unsat);
      converged_without = unsat == 0;
      without[noisy] += converged_without;
      if (converged_without && memcmp(hard, c, (size_t)n) != 0)
        other_data[noisy]++;
      if (converged_without && d >= -8 && d <= 8)
        small[noisy]++;
      if (!noisy && !converged_without && d >= -reach && d <= reach)
        missed++;
    }
    printf("model_selftest: %s %s, %d offsets: %d converge with the pattern, %d without it, "
           "%d of them on other data and %d of 16 within 8 bits\n",
           name, noisy ? "noisy" : "noiseless", count - 1, with[noisy], without[noisy],
           other_data[noisy], small[noisy]);
  }

  snprintf(what, sizeof(what), "misframe_%s_framed", name);
  check(framed[0] && framed[1], what, "the sector read at its own frame does not decode");
  snprintf(what, sizeof(what), "misframe_%s_never_converges", name);
  check(with[0] == 0 && with[1] == 0, what, "%d noiseless and %d noisy misframed sectors converge",
        with[0], with[1]);
  snprintf(what, sizeof(what), "misframe_%s_converges_without_pattern", name);
  check(missed == 0 && small[1] >= noisy_min && other_data[0] == without[0] &&
            other_data[1] == without[1],
        what, "%d noiseless offsets up to %d bits do not converge, %d noisy ones converge, or one "
        "converges on the written data", missed, reach, small[1]);
}

/* A zero APP value decides no bit. A codeword erased wholly or all but its first bits must not
   converge to the all-zero codeword, and a zero written back keeps an iteration from converging
   where a zero read does not. */
#define ERASE_LBUD 8
#define ERASE_KEPT 8
#define ERASE_ZERO_HEAD 16

/* Decode one erasure case with both decoders and the floating-point decoder */
typedef struct {
  wp_ldpc_result_t fixed, real;
  int ref_iters, ref_unsat, ref_same, loaded_syndrome, hard_syndrome, hard_zero, hard_exact;
  int real_exact;
} erase_run_t;

static void erase_decode(const wp_code_t *code, int coded, const signed char *llr,
                         const unsigned char *c, erase_run_t *run)
{
  static unsigned char hard[WP_CW_BITS_MAX], hard_ref[WP_CW_BITS_MAX], loaded[WP_CW_BITS_MAX];
  static signed char ext[WP_CW_BITS_MAX], ext_ref[WP_CW_BITS_MAX];
  static double llr_real[WP_CW_BITS_MAX], ext_real[WP_CW_BITS_MAX];
  static unsigned char flip[WP_CW_BITS_MAX];
  int n = code->nb * WP_Z, i;

  /* Take the decisions of the loaded values, which a parity-only rule accepts as they are */
  wp_parity_pattern_media(code, flip);
  for (i = 0; i < n; i++) {
    int sys = wp_layout_sys_index(code->nb, code->mb, code->pper, i);
    loaded[i] = sys >= coded ? 0 : (unsigned char)(flip[i] ? llr[i] > 0 : llr[i] < 0);
  }
  run->loaded_syndrome = wp_ldpc_syndrome(code, loaded);

  /* Decode with the model and the layer-wide reference */
  wp_ldpc_decode(code, coded, ERASE_LBUD, -1, llr, ext, hard, &run->fixed);
  reference_decode(code, coded, ERASE_LBUD, 1, llr, ext_ref, hard_ref, &run->ref_iters,
                   &run->ref_unsat);
  run->ref_same = run->fixed.iters == run->ref_iters && run->fixed.unsat == run->ref_unsat &&
                  memcmp(ext, ext_ref, (size_t)n) == 0 && memcmp(hard, hard_ref, (size_t)n) == 0;
  run->hard_syndrome = wp_ldpc_syndrome(code, hard);
  run->hard_exact = memcmp(hard, c, (size_t)n) == 0;
  run->hard_zero = 1;
  for (i = 0; i < n; i++)
    run->hard_zero = run->hard_zero && hard[i] == 0;

  /* Decode the same input in floating point */
  for (i = 0; i < n; i++)
    llr_real[i] = llr[i];
  wp_float_ldpc_decode(code, coded, ERASE_LBUD, llr_real, ext_real, hard, &run->real);
  run->real_exact = memcmp(hard, c, (size_t)n) == 0;
}

/* Find two edges of the first layer whose columns both appear in a later layer, but never again
   with the same shift difference, so that exactly one row reads both of their bits */
static int erase_pair_edges(const wp_code_t *code, int *edge_a, int *edge_b)
{
  int layer_of[WP_EDGE_MAX], layer = 0, first_end = 0, a, b, e, f;

  /* Number the layers */
  for (e = 0; e < code->n_edges; e++) {
    layer_of[e] = layer;
    layer += code->layer_end[e] != 0;
  }
  while (!code->layer_end[first_end])
    first_end++;

  for (a = 0; a <= first_end; a++)
    for (b = a + 1; b <= first_end; b++) {
      int diff = (code->shift[a] - code->shift[b] + WP_Z) % WP_Z;
      int later_a = 0, later_b = 0, shared = 0;

      /* Look for both columns, and a row reading both bits, in the later layers */
      for (e = first_end + 1; e < code->n_edges; e++) {
        later_a |= code->col[e] == code->col[a];
        later_b |= code->col[e] == code->col[b];
        if (code->col[e] != code->col[a])
          continue;
        for (f = first_end + 1; f < code->n_edges; f++)
          if (layer_of[f] == layer_of[e] && code->col[f] == code->col[b] &&
              (code->shift[e] - code->shift[f] + WP_Z) % WP_Z == diff)
            shared = 1;
      }
      if (later_a && later_b && !shared) {
        *edge_a = a;
        *edge_b = b;
        return 0;
      }
    }
  return -1;
}

/* Media index of bit r of column block col */
static int erase_media_bit(const wp_code_t *code, int col, int r)
{
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX], b;

  wp_layout(code->nb, code->mb, code->pper, media_col, media_kind);
  for (b = 0; b < code->nb; b++)
    if (media_col[b] == col)
      return b * WP_Z + r;
  return -1;
}

static void test_decoder_erasure(const char *name, int d, int pper)
{
  static wp_code_t code;
  static unsigned char u[WP_D_4K], m[WP_CW_BITS_MAX], c[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX];
  const int seed = 0x5a5a;
  erase_run_t run;
  char what[128];
  int n, rows, coded, burst, ones, edge_a, edge_b, bit_a = -1, bit_b = -1, row = WP_Z, i;

  printf("model_selftest: erased codewords of %s, PPER %d\n", name, pper);
  if (load_case_code(&code, name) != 0) {
    snprintf(what, sizeof(what), "erasure_%s_load", name);
    check(0, what, "cannot load %s", name);
    return;
  }
  code.pper = pper;
  n = code.nb * WP_Z;
  rows = code.mb * WP_Z;
  rng_state = 0xe7a5e000u + (unsigned int)d;

  /* Write random data whose first coded bits are zero */
  for (i = 0; i < d; i++)
    u[i] = i < ERASE_ZERO_HEAD ? 0 : (unsigned char)(next_random() & 1);
  wp_scramble(u, d, seed);
  coded = wp_write_codeword(&code, NULL, 1, seed, u, d, m);
  memcpy(c, m, (size_t)n);
  wp_parity_pattern_apply(&code, c);

  /* Erase the whole codeword. Every row holds at least two parity bits, so every message stays
     0, every erased bit keeps APP 0 and every row stays unsatisfied. */
  memset(llr, 0, sizeof(llr));
  erase_decode(&code, coded, llr, c, &run);
  printf("model_selftest: %s wholly erased: %d iterations, %d unsatisfied, floating point %d "
         "unsatisfied\n",
         name, run.fixed.iters, run.fixed.unsat, run.real.unsat);
  snprintf(what, sizeof(what), "erasure_%s_whole_fails", name);
  check(!run.fixed.converged && run.fixed.iters == ERASE_LBUD && run.fixed.unsat == rows &&
            run.ref_same,
        what, "converged %d after %d iterations, %d of %d rows unsatisfied, reference %s",
        run.fixed.converged, run.fixed.iters, run.fixed.unsat, rows,
        run.ref_same ? "agrees" : "differs");
  snprintf(what, sizeof(what), "erasure_%s_whole_parity_only", name);
  check(run.hard_zero && run.hard_syndrome == 0 && run.loaded_syndrome == 0 && !run.hard_exact,
        what, "decisions all zero %d, syndrome %d, loaded syndrome %d", run.hard_zero,
        run.hard_syndrome, run.loaded_syndrome);
  snprintf(what, sizeof(what), "erasure_%s_whole_float", name);
  check(!run.real.converged && run.real.iters == ERASE_LBUD && run.real.unsat == rows, what,
        "converged %d after %d iterations, %d of %d rows unsatisfied", run.real.converged,
        run.real.iters, run.real.unsat, rows);

  /* Keep the first bits, which are systematic zeros, and erase the rest. The parity bits are
     still erased, so the outcome is that of the whole erasure. */
  for (i = 0; i < ERASE_KEPT; i++)
    llr[i] = WP_LLR_MAX;
  erase_decode(&code, coded, llr, c, &run);
  printf("model_selftest: %s erased after bit %d: %d iterations, %d unsatisfied\n", name,
         ERASE_KEPT, run.fixed.iters, run.fixed.unsat);
  snprintf(what, sizeof(what), "erasure_%s_head_fails", name);
  check(!run.fixed.converged && run.fixed.iters == ERASE_LBUD && run.fixed.unsat == rows &&
            run.ref_same && !run.real.converged && run.real.unsat == rows,
        what, "converged %d after %d iterations, %d of %d rows unsatisfied, reference %s, "
        "floating point converged %d with %d",
        run.fixed.converged, run.fixed.iters, run.fixed.unsat, rows,
        run.ref_same ? "agrees" : "differs", run.real.converged, run.real.unsat);
  snprintf(what, sizeof(what), "erasure_%s_head_parity_only", name);
  check(run.hard_zero && run.hard_syndrome == 0 && run.loaded_syndrome == 0 && !run.hard_exact,
        what, "decisions all zero %d, syndrome %d, loaded syndrome %d", run.hard_zero,
        run.hard_syndrome, run.loaded_syndrome);

  /* Erase the zero head of a clean codeword. The head lies in one column block, so a row reads
     at most one erased bit, decides it 0 as written and writes it back positive with the other
     bits unchanged. Iteration 1 reads zero values but writes none and changes no decision, so it
     converges. */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  for (i = 0; i < ERASE_ZERO_HEAD; i++)
    llr[i] = 0;
  erase_decode(&code, coded, llr, c, &run);
  snprintf(what, sizeof(what), "erasure_%s_zero_head", name);
  check(run.fixed.converged && run.fixed.iters == 1 && run.fixed.unsat == 0 && run.hard_exact &&
            run.ref_same && run.loaded_syndrome == 0,
        what, "converged %d after %d iterations, %d unsatisfied, data %s, reference %s, loaded "
        "syndrome %d",
        run.fixed.converged, run.fixed.iters, run.fixed.unsat, run.hard_exact ? "equal" : "differ",
        run.ref_same ? "agrees" : "differs", run.loaded_syndrome);
  snprintf(what, sizeof(what), "erasure_%s_zero_head_float", name);
  check(run.real.converged && run.real.iters == 1 && run.real_exact, what,
        "converged %d after %d iterations, data %s", run.real.converged, run.real.iters,
        run.real_exact ? "equal" : "differ");

  /* Erase two zero bits that one row of the first layer reads together. That row writes both
     back as zero in iteration 1, so the iteration cannot converge although later layers give
     both bits their value without a decision change. Iteration 2 converges. */
  if (erase_pair_edges(&code, &edge_a, &edge_b) == 0) {
    for (row = 0; row < WP_Z; row++) {
      bit_a = erase_media_bit(&code, code.col[edge_a], (row + code.shift[edge_a]) % WP_Z);
      bit_b = erase_media_bit(&code, code.col[edge_b], (row + code.shift[edge_b]) % WP_Z);
      if (!c[bit_a] && !c[bit_b] &&
          wp_layout_sys_index(code.nb, code.mb, code.pper, bit_a) < coded &&
          wp_layout_sys_index(code.nb, code.mb, code.pper, bit_b) < coded)
        break;
    }
  }
  snprintf(what, sizeof(what), "erasure_%s_zero_written", name);
  if (bit_a < 0 || row == WP_Z) {
    check(0, what, "no two zero bits share exactly one row of the first layer");
  } else {
    for (i = 0; i < n; i++)
      llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
    llr[bit_a] = 0;
    llr[bit_b] = 0;
    erase_decode(&code, coded, llr, c, &run);
    printf("model_selftest: %s media bits %d and %d erased, read by row %d of the first layer: "
           "%d iterations, floating point %d\n",
           name, bit_a, bit_b, row, run.fixed.iters, run.real.iters);
    check(run.fixed.converged && run.fixed.iters == 2 && run.fixed.unsat == 0 &&
              run.hard_exact && run.ref_same && run.real.converged && run.real.iters == 2 &&
              run.real_exact,
          what, "converged %d after %d iterations, %d unsatisfied, data %s, reference %s, "
          "floating point converged %d after %d",
          run.fixed.converged, run.fixed.iters, run.fixed.unsat,
          run.hard_exact ? "equal" : "differ", run.ref_same ? "agrees" : "differs",
          run.real.converged, run.real.iters);
  }

  /* Erase a burst of zeros and ones inside one column block. An erased one is read as 0, so its
     rows have odd parity and its write-back changes the decision in iteration 1. Iteration 2
     reads every bit with its written value and converges. */
  burst = WP_Z - 2 * ERASE_KEPT;
  ones = 0;
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  for (i = WP_Z + ERASE_KEPT; i < WP_Z + ERASE_KEPT + burst; i++) {
    llr[i] = 0;
    ones += c[i];
  }
  erase_decode(&code, coded, llr, c, &run);
  printf("model_selftest: %s burst of %d erased bits, %d of them ones: %d iterations\n", name,
         burst, ones, run.fixed.iters);
  snprintf(what, sizeof(what), "erasure_%s_burst", name);
  check(ones > 0 && run.fixed.converged && run.fixed.iters == 2 && run.fixed.unsat == 0 &&
            run.hard_exact && run.ref_same,
        what, "%d ones erased, converged %d after %d iterations, %d unsatisfied, data %s, "
        "reference %s",
        ones, run.fixed.converged, run.fixed.iters, run.fixed.unsat,
        run.hard_exact ? "equal" : "differ", run.ref_same ? "agrees" : "differs");
  snprintf(what, sizeof(what), "erasure_%s_burst_float", name);
  check(run.real.converged && run.real.iters == 2 && run.real_exact, what,
        "converged %d after %d iterations, data %s", run.real.converged, run.real.iters,
        run.real_exact ? "equal" : "differ");
}

/* A column that no edge names lies in no check row, so its values stay the input LLRs. Each such
   column whose final values include a zero adds one unsatisfied check, and the stop rule looks
   at the rows alone. */
#define UNCOVERED_LBUD 8

/* Decode with the model, the layer-wide reference and the floating-point decoder, and compare
   each with the expected iterations, count and decisions */
static void uncovered_decode(const char *what, const wp_code_t *code, int coded,
                             const signed char *llr, const unsigned char *expect_hard,
                             int expect_iters, int expect_unsat)
{
  static unsigned char hard[WP_CW_BITS_MAX], hard_ref[WP_CW_BITS_MAX];
  static unsigned char hard_real[WP_CW_BITS_MAX];
  static signed char ext[WP_CW_BITS_MAX], ext_ref[WP_CW_BITS_MAX];
  static double llr_real[WP_CW_BITS_MAX], ext_real[WP_CW_BITS_MAX];
  wp_ldpc_result_t res, real;
  char name[128];
  int n = code->nb * WP_Z, iters, unsat, same, exact, i;

  /* Decode bit-true and with the reference */
  wp_ldpc_decode(code, coded, UNCOVERED_LBUD, -1, llr, ext, hard, &res);
  reference_decode(code, coded, UNCOVERED_LBUD, 1, llr, ext_ref, hard_ref, &iters, &unsat);
  same = res.iters == iters && res.unsat == unsat && memcmp(ext, ext_ref, (size_t)n) == 0 &&
         memcmp(hard, hard_ref, (size_t)n) == 0;
  exact = memcmp(hard, expect_hard, (size_t)n) == 0;

  /* Decode the same input in floating point */
  for (i = 0; i < n; i++)
    llr_real[i] = llr[i];
  wp_float_ldpc_decode(code, coded, UNCOVERED_LBUD, llr_real, ext_real, hard_real, &real);
  printf("model_selftest: %s: %d iterations, %d unsatisfied, reference %d, floating point %d, "
         "expected %d\n",
         what, res.iters, res.unsat, unsat, real.unsat, expect_unsat);

  check(res.converged == (expect_unsat == 0) && res.iters == expect_iters &&
            res.unsat == expect_unsat && exact && same,
        what, "converged %d after %d iterations, %d unsatisfied (expected %d after %d), "
        "decisions %s, reference %s",
        res.converged, res.iters, res.unsat, expect_unsat, expect_iters,
        exact ? "as expected" : "differ", same ? "agrees" : "differs");
  snprintf(name, sizeof(name), "%s_float", what);
  exact = memcmp(hard_real, expect_hard, (size_t)n) == 0;
  check(real.converged == (expect_unsat == 0) && real.iters == expect_iters &&
            real.unsat == expect_unsat && exact,
        name, "converged %d after %d iterations, %d unsatisfied (expected %d after %d), "
        "decisions %s",
        real.converged, real.iters, real.unsat, expect_unsat, expect_iters,
        exact ? "as expected" : "differ");
}

/* Remove every edge of systematic column 0 from a code and erase parts of that column */
static void test_uncovered_column(const char *name, int d, int pper)
{
  static wp_code_t full, code;
  static unsigned char u[WP_D_4K], m[WP_CW_BITS_MAX], c[WP_CW_BITS_MAX];
  static unsigned char expect[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX];
  const int seed = 0x6b6b;
  char what[128];
  int n, coded, e, layer_edges = 0, fewest = WP_LAYER_EDGE_MAX, named = 0, ones = 0;
  int one_lane = -1, i, r;

  printf("model_selftest: column 0 outside every check row, %s PPER %d\n", name, pper);
  if (load_case_code(&full, name) != 0) {
    snprintf(what, sizeof(what), "uncovered_%s_load", name);
    check(0, what, "cannot load %s", name);
    return;
  }

  /* Drop the edges of column 0 and keep every layer end */
  code = full;
  code.n_edges = 0;
  for (e = 0; e < full.n_edges; e++) {
    if (full.col[e] != 0) {
      code.col[code.n_edges] = full.col[e];
      code.shift[code.n_edges] = full.shift[e];
      code.layer_end[code.n_edges] = 0;
      code.n_edges++;
      layer_edges++;
    }
    if (full.layer_end[e]) {
      if (layer_edges > 0)
        code.layer_end[code.n_edges - 1] = 1;
      if (layer_edges < fewest)
        fewest = layer_edges;
      layer_edges = 0;
    }
  }
  code.pper = pper;
  n = code.nb * WP_Z;

  /* Write random data and check it against the stripped code */
  rng_state = 0x0c0c0000u + (unsigned int)d;
  for (i = 0; i < d; i++)
    u[i] = (unsigned char)(next_random() & 1);
  coded = wp_write_codeword(&code, NULL, 1, seed, u, d, m);
  memcpy(c, m, (size_t)n);
  wp_parity_pattern_apply(&code, c);
  snprintf(what, sizeof(what), "uncovered_%s_code", name);
  for (e = 0; e < code.n_edges; e++)
    named += code.col[e] == 0;
  check(code.n_edges < full.n_edges && named == 0 && fewest >= 2 && wp_code_check(&code) == 0 &&
            wp_ldpc_syndrome(&code, c) == 0,
        what, "%d of %d edges kept, %d name column 0, fewest %d in a layer, code check %d, "
        "syndrome %d",
        code.n_edges, full.n_edges, named, fewest, wp_code_check(&code),
        wp_ldpc_syndrome(&code, c));

  /* Decode the clean sector */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  snprintf(what, sizeof(what), "uncovered_%s_clean", name);
  uncovered_decode(what, &code, coded, llr, c, 1, 0);

  /* Erase every third lane of column 0. The rows converge in one iteration, and the erased
     ones decide 0. */
  memcpy(expect, c, (size_t)n);
  for (r = 0; r < WP_Z; r += 3) {
    int bit = erase_media_bit(&code, 0, r);
    llr[bit] = 0;
    ones += c[bit];
    expect[bit] = 0;
  }
  snprintf(what, sizeof(what), "uncovered_%s_partial", name);
  if (ones == 0)
    check(0, what, "no erased lane of column 0 holds a one");
  else
    uncovered_decode(what, &code, coded, llr, expect, 1, 1);

  /* Erase one lane holding a one */
  memcpy(expect, c, (size_t)n);
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  for (r = 0; r < WP_Z && one_lane < 0; r++)
    if (c[erase_media_bit(&code, 0, r)])
      one_lane = erase_media_bit(&code, 0, r);
  snprintf(what, sizeof(what), "uncovered_%s_one", name);
  if (one_lane < 0) {
    check(0, what, "column 0 holds no one");
  } else {
    llr[one_lane] = 0;
    expect[one_lane] = 0;
    uncovered_decode(what, &code, coded, llr, expect, 1, 1);
  }

  /* Erase the whole codeword. Every row stays unsatisfied, and column 0 adds one. */
  memset(llr, 0, sizeof(llr));
  memset(expect, 0, sizeof(expect));
  snprintf(what, sizeof(what), "uncovered_%s_whole", name);
  uncovered_decode(what, &code, coded, llr, expect, UNCOVERED_LBUD, code.mb * WP_Z + 1);
}

/* Read the 14-column code in a zone of 16 columns, so that columns 14 and 15 lie in no check
   row. The struct is built directly, because wp_code_check wants the parity part in the last
   three of the 16 columns. */
static void test_uncovered_zone(void)
{
  static wp_code_t narrow, wide;
  static unsigned char cols[WP_CW_BITS_MAX], c[WP_CW_BITS_MAX], m[WP_CW_BITS_MAX];
  static unsigned char expect[WP_CW_BITS_MAX];
  static signed char llr[WP_CW_BITS_MAX];
  int media_col[WP_NB_MAX], media_kind[WP_NB_MAX];
  int n, coded, narrow_syndrome, wide_syndrome, bit, one_lane = -1, zero_lane = -1, i, b, r;

  printf("model_selftest: code_512_nb14 in a zone of 16 columns, PPER 3\n");
  if (load_case_code(&narrow, "code_512_nb14") != 0) {
    check(0, "uncovered_zone_load", "cannot load code_512_nb14");
    return;
  }

  /* Encode random systematic bits in column order, which is media order at PPER 0 */
  rng_state = 0x2c0c0016u;
  narrow.pper = 0;
  memset(cols, 0, sizeof(cols));
  for (i = 0; i < (narrow.nb - narrow.mb) * WP_Z; i++)
    cols[i] = (unsigned char)(next_random() & 1);
  wp_ldpc_encode(&narrow, cols);
  narrow_syndrome = wp_ldpc_syndrome(&narrow, cols);

  /* Widen to 16 columns with random bits in the two that no edge names */
  wide = narrow;
  wide.nb = 16;
  wide.pper = 3;
  n = wide.nb * WP_Z;
  coded = (wide.nb - wide.mb) * WP_Z;
  for (i = narrow.nb * WP_Z; i < n; i++)
    cols[i] = (unsigned char)(next_random() & 1);

  /* Place the columns in the wide media order and add the wide parity pattern */
  wp_layout(wide.nb, wide.mb, wide.pper, media_col, media_kind);
  for (b = 0; b < wide.nb; b++)
    memcpy(c + b * WP_Z, cols + media_col[b] * WP_Z, WP_Z);
  memcpy(m, c, (size_t)n);
  wp_parity_pattern_apply(&wide, m);
  wide_syndrome = wp_ldpc_syndrome(&wide, c);
  printf("model_selftest: the 16-column struct %s wp_code_check\n",
         wp_code_check(&wide) == 0 ? "passes" : "fails");
  check(narrow_syndrome == 0 && wide_syndrome == 0, "uncovered_zone_code",
        "syndrome %d in 14 columns and %d in 16", narrow_syndrome, wide_syndrome);

  /* Decode the clean sector */
  for (i = 0; i < n; i++)
    llr[i] = (signed char)(m[i] ? -WP_LLR_MAX : WP_LLR_MAX);
  uncovered_decode("uncovered_zone_clean", &wide, coded, llr, c, 1, 0);

  /* Erase one lane of column 14 that holds a one */
  memcpy(expect, c, (size_t)n);
  for (r = 0; r < WP_Z && one_lane < 0; r++)
    if (c[erase_media_bit(&wide, 14, r)])
      one_lane = erase_media_bit(&wide, 14, r);
  if (one_lane < 0) {
    check(0, "uncovered_zone_one", "column 14 holds no one");
    return;
  }
  llr[one_lane] = 0;
  expect[one_lane] = 0;
  uncovered_decode("uncovered_zone_one", &wide, coded, llr, expect, 1, 1);

  /* Erase the first 40 lanes of column 15 as well, which adds one more */
  for (r = 0; r < 40; r++) {
    bit = erase_media_bit(&wide, 15, r);
    llr[bit] = 0;
    expect[bit] = 0;
  }
  uncovered_decode("uncovered_zone_two", &wide, coded, llr, expect, 1, 2);

  /* Restore column 14 and erase a zero of column 3, which its rows give back in one
     iteration, so that column 15 alone is counted */
  llr[one_lane] = (signed char)(m[one_lane] ? -WP_LLR_MAX : WP_LLR_MAX);
  expect[one_lane] = c[one_lane];
  for (r = 0; r < WP_Z && zero_lane < 0; r++)
    if (!c[erase_media_bit(&wide, 3, r)])
      zero_lane = erase_media_bit(&wide, 3, r);
  if (zero_lane < 0) {
    check(0, "uncovered_zone_covered_zero", "column 3 holds no zero");
    return;
  }
  llr[zero_lane] = 0;
  uncovered_decode("uncovered_zone_covered_zero", &wide, coded, llr, expect, 1, 1);
}

/* A thermal asperity that erases a 512-byte sector's codeword from its eighth bit on, with a
   decay time constant of the codeword and postamble length over ln 5, read through the front
   end and replayed for every TA_EXT of a sweep. The sector must end not converged. */
#define ASPERITY_RISE 200.0
#define ASPERITY_BIT 8
#define ASPERITY_POST 64
#define ASPERITY_THR 45
#define ASPERITY_EXT_FIRST 8
#define ASPERITY_EXT_LAST 37
#define ASPERITY_NOISE 0.3
#define ASPERITY_GBUD 4
#define ASPERITY_LBUD 5

static void test_asperity_chain(const char *zone_name, int kind)
{
  static wp_code_t code;
  static unsigned char u[WP_D_512], c[WP_CW_BITS_MAX], back[WP_D_512], hard[WP_CW_BITS_MAX];
  static char cm[WP_CW_BITS_MAX], llr[WP_CW_BITS_MAX], ext[WP_CW_BITS_MAX];
  static signed char ext_next[WP_CW_BITS_MAX];
  static fe_run_t run;
  const int seed = 0x2468;
  double channel[4];
  fe_media_t media;
  wp_ldpc_result_t res;
  int cfg[WP_FC_COUNT], det[WP_DC_COUNT], status[WP_RS_COUNT];
  int framed = 0, converged = 0, unsat_min = -1, old_good = 0, wrong = 0, erased_min = -1;
  int runs = ASPERITY_EXT_LAST - ASPERITY_EXT_FIRST + 1;
  int n, coded, pri, bak, extension, i;
  char what[128];

  printf("model_selftest: thermal asperity over the codeword, zone %s\n", zone_name);
  if (load_case_code(&code, "code_512") != 0 ||
      load_zone_front_end(zone_name, cfg, channel) != 0) {
    snprintf(what, sizeof(what), "asperity_%s_load", zone_name);
    check(0, what, "cannot load code_512 or the %s zone", zone_name);
    return;
  }
  code.pper = 0;
  n = code.nb * WP_Z;
  cfg[WP_FC_NB] = code.nb;
  cfg[WP_FC_TA_THR] = ASPERITY_THR;
  pri = cfg[WP_FC_SYNC_PRI];
  bak = cfg[WP_FC_SYNC_BAK];
  rng_state = 0x7a000000u + (unsigned int)kind;

  /* Write random data whose first 16 coded bits are zero */
  for (i = 0; i < WP_D_512; i++)
    u[i] = i < 16 ? 0 : (unsigned char)(next_random() & 1);
  wp_scramble(u, WP_D_512, seed);
  coded = wp_write_codeword(&code, NULL, 1, seed, u, WP_D_512, c);
  for (i = 0; i < n; i++)
    cm[i] = (char)c[i];

  /* Detect on the zone's target with flat noise prediction */
  detector_cfg(det, &code, coded, 32, 0, 16, NULL);
  for (i = 0; i < 5; i++)
    det[WP_DC_G0 + i] = cfg[WP_FC_G0 + i];
  det[WP_DC_PRE_EN] = 0;
  det[WP_DC_START] = bak & 15;

  /* Start the asperity on codeword bit 8, after the preamble and both marks */
  media.kind = kind;
  media.density = channel[0];
  media.adc_scale = channel[1];
  media.noise = ASPERITY_NOISE;
  media.ta_start = 128 + cfg[WP_FC_BAK_OFF] + 16 + ASPERITY_BIT;
  media.ta_amp = ASPERITY_RISE / channel[1];
  media.ta_decay = (n + ASPERITY_POST) / log(5.0);

  for (extension = ASPERITY_EXT_FIRST; extension <= ASPERITY_EXT_LAST; extension++) {
    int erased = 0;

    /* Read the sector and replay it as the scheduler would */
    cfg[WP_FC_TA_EXT] = extension;
    run_front_end_on(cfg, &media, cm, n, pri, bak, 0, 128 + cfg[WP_FC_BAK_OFF] + 16 + n + 40,
                     &run);
    for (i = 0; i < n; i++)
      erased += run.erase[i];
    if (erased_min < 0 || erased < erased_min)
      erased_min = erased;
    if (run.status != WP_FE_OK || !run.ta || run.done != 1)
      continue;
    framed++;
    wp_replay_sector(&code, NULL, det, 1, seed, WP_D_512, ASPERITY_LBUD, ASPERITY_GBUD, -1,
                     run.samples, run.erase, back, NULL, status);
    converged += status[WP_RS_CONVERGED];
    if (unsat_min < 0 || status[WP_RS_UNSAT] < unsat_min)
      unsat_min = status[WP_RS_UNSAT];
    wrong += memcmp(u, back, WP_D_512) != 0;

    /* Count the first decodes that a parity-only rule would release, with zero syndrome */
    memset(ext, 0, sizeof(ext));
    det[WP_DC_FIRST] = 1;
    wp_det_pass(det, run.samples, run.erase, ext, llr, NULL);
    wp_ldpc_decode(&code, coded, ASPERITY_LBUD, -1, (const signed char *)llr, ext_next, hard,
                   &res);
    old_good += wp_ldpc_syndrome(&code, hard) == 0;
  }
  printf("model_selftest: %s, TA_EXT %d to %d: %d of %d framed with TA, at least %d of %d bits "
         "erased, %d converge, at least %d unsatisfied, %d with wrong data, %d would leave good "
         "under the parity-only rule\n",
         zone_name, ASPERITY_EXT_FIRST, ASPERITY_EXT_LAST, framed, runs, erased_min, n, converged,
         unsat_min, wrong, old_good);

  snprintf(what, sizeof(what), "asperity_%s_framed", zone_name);
  check(framed == runs, what, "%d of %d sectors framed with the TA flag", framed, runs);
  snprintf(what, sizeof(what), "asperity_%s_not_converged", zone_name);
  check(framed > 0 && converged == 0 && unsat_min > 0, what,
        "%d of %d sectors converge, at least %d unsatisfied", converged, framed, unsat_min);
}

/* Check the a priori scaling against worked values */
static void test_apriori(void)
{
  printf("model_selftest: a priori scaling\n");
  check(wp_apriori(-31, 8) == -31 && wp_apriori(31, 8) == 31, "apriori_unity", "scale 8 changes values");
  check(wp_apriori(-1, 1) == -1 && wp_apriori(1, 1) == 0, "apriori_floor", "shift does not floor");
  check(wp_apriori(31, 15) == 31 && wp_apriori(-31, 15) == -31, "apriori_saturate",
        "no saturation at 31");
  check(wp_apriori(-9, 4) == -5 && wp_apriori(9, 4) == 4, "apriori_rounding",
        "%d and %d", wp_apriori(-9, 4), wp_apriori(9, 4));
}

/* Pack a status and compare with the field positions */
static void test_tuser(void)
{
  unsigned int lo = wp_tuser_lo(WP_OUT_NOCONV, 1, 0, 1, 0, 1, 0xa5, 4, 9, 0xabc);
  printf("model_selftest: status word\n");
  check(lo == (1u | 1u << 3 | 1u << 5 | 1u << 7 | 0xa5u << 8 | 4u << 16 | 9u << 19 |
               (0xabcu & 0x1ff) << 23),
        "tuser_low", "word %08x", lo);
  check(wp_tuser_hi(0xabc) == (0xabcu >> 9), "tuser_high", "bits %x", wp_tuser_hi(0xabc));
}

/* Settings record field at its bit position */
static void put_field(unsigned int *words, int lsb, int width, long long value)
{
  int i;

  for (i = 0; i < width; i++)
    if ((value >> i) & 1)
      words[(lsb + i) / 32] |= 1u << ((lsb + i) % 32);
}

/* One trial of the timing bench's slip sector on the tanh channel at 2.2 Gb/s: 11 blocks of
   codeword, EQ_MU 2, the bench's designed taps and loop gains. Returns 1 when the mark is
   found at the first opportunity and at least 80% of the judged codeword samples agree with
   the written bits, as the bench judges it. */
static int slip_trial(unsigned int seed, unsigned int data_seed, double offset, double phase,
                      double snr, int subst)
{
  static const int target[5] = {8, 16, 24, 16, 8};
  static char bits[6000];
  const int step = 17873, nb = 11, data_bits = 384 * 11;
  double period = step / 16384.0 * (1.0 + offset);
  unsigned int words[9], state = data_seed;
  int cfg[WP_FC_COUNT], out[WP_FO_COUNT], taps[10];
  int ch, fe, n = 0, i, c, code_first, gate_on, gate_off, agree = 0, judged = 0;
  int done = 0, status = -1, backup = 0;
  char samples[4096];
  int sample_count = 0, sample_next = 0;

  /* Settings as the bench sets them */
  memset(words, 0, sizeof(words));
  wp_eq_design(0, 1.5, 64.0, target, taps);
  put_field(words, 0, 4, 8);
  put_field(words, 24, 16, step);
  put_field(words, 40, 4, 5);
  put_field(words, 44, 4, 9);
  put_field(words, 48, 4, 5);
  put_field(words, 52, 4, 8);
  put_field(words, 56, 8, 112);
  put_field(words, 64, 7, lround(wp_preamble_rms(0, 1.5, 64.0) + 0.5));
  put_field(words, 71, 4, 4);
  put_field(words, 75, 4, 2);
  for (i = 0; i < 10; i++)
    put_field(words, 80 + 8 * i, 8, taps[i] & 0xff);
  for (i = 0; i < 5; i++)
    put_field(words, 160 + 6 * i, 6, target[i] & 63);
  put_field(words, 190, 8, 128);
  put_field(words, 198, 16, 0xFCB3);
  put_field(words, 214, 16, 0xD61F);
  put_field(words, 230, 3, 3);
  put_field(words, 233, 8, 160);
  put_field(words, 241, 8, 32);
  put_field(words, 249, 16, 100);
  put_field(words, 265, 7, nb);
  wp_fe_cfg_from_words(words, cfg);

  /* Lead-in, preamble, marks and codeword from the bench's data sequence */
  for (i = 0; i < 200; i++)
    bits[n++] = (state = state * 1103515245u + 12345u, (state >> 16) & 1);
  for (i = 0; i < 128; i++)
    bits[n++] = (i % 4) < 2;
  for (i = 0; i < 16; i++)
    bits[n++] = (0xFCB3 >> (15 - i)) & 1;
  for (i = 16; i < 32; i++)
    bits[n++] = 0;
  for (i = 0; i < 16; i++)
    bits[n++] = (0xD61F >> (15 - i)) & 1;
  code_first = n;
  for (i = 0; i < data_bits + 120; i++)
    bits[n++] = (state = state * 1103515245u + 12345u, (state >> 16) & 1);

  ch = wp_ch_open(seed);
  wp_ch_set(ch, WP_CHP_KIND, 0.0);
  wp_ch_set(ch, WP_CHP_DENSITY, 1.5);
  wp_ch_set(ch, WP_CHP_RATIO, step / 16384.0);
  wp_ch_set(ch, WP_CHP_FREQ_OFFSET, offset);
  wp_ch_set(ch, WP_CHP_PHASE, phase);
  wp_ch_set(ch, WP_CHP_SNR_DB, snr);
  for (i = 0; i < n; i++)
    wp_ch_push(ch, &bits[i], 1);
  fe = wp_fe_open();
  wp_fe_substitute(fe, subst);

  /* Run the gate and judge the delivered codeword samples */
  gate_on = (int)floor(((200 + 4) * period - phase) / 4.0);
  gate_off = (int)floor(((code_first + data_bits + 32) * period - phase) / 4.0);
  for (c = 0; c < gate_off + 120; c++) {
    int word = 0, j;
    for (j = 0; j < 4; j++) {
      int sample = 0;
      if (sample_next == sample_count) {
        sample_count = wp_ch_pull(ch, samples, sizeof(samples));
        sample_next = 0;
      }
      if (sample_next < sample_count)
        sample = samples[sample_next++];
      word |= (sample & 0x3f) << (6 * j);
    }
    wp_fe_cycle(fe, cfg, word, c >= gate_on && c < gate_off, out);
    for (j = 0; out[WP_FO_BEAT_VALID] && j < 4; j++) {
      int b = 4 * out[WP_FO_BEAT_INDEX] + j, ideal = 0, k;
      if (b < 8 || b >= data_bits)
        continue;
      for (k = 0; k < 5; k++)
        ideal += target[k] * (2 * bits[code_first + b - k] - 1);
      if (ideal >= 32 || ideal <= -32) {
        judged++;
        agree += (ideal > 0) == ((signed char)out[WP_FO_BEAT_DATA0 + j] > 0);
      }
    }
    if (out[WP_FO_DONE_VALID]) {
      done = 1;
      status = out[WP_FO_DONE_STATUS];
      backup = out[WP_FO_DONE_BACKUP];
    }
  }
  wp_fe_close(fe);
  wp_ch_close(ch);
  return done && status == WP_FE_OK && !backup && judged > 0 && agree >= 0.8 * judged;
}

/* Count the slip sectors lost with the accumulators loaded half a step up and on a step */
static void test_slip_scan(double snr, int trials)
{
  int t, lost[2] = {0, 0}, alone[2] = {0, 0};

  printf("model_selftest: %d slip sectors at %.1f dB, centred load against the load on a step\n",
         trials, snr);
  for (t = 0; t < trials; t++) {
    double offset = t % 2 == 0 ? 0.003 : -0.003;
    double phase = ((t * 7919) % 10000) / 10000.0 * 17873 / 16384.0;
    int held[2], form;
    for (form = 0; form < 2; form++)
      held[form] = slip_trial(900000u + t, 424242u + t, offset, phase, snr,
                              form ? WP_FV_TAP_STEP : 0);
    for (form = 0; form < 2; form++) {
      lost[form] += !held[form];
      alone[form] += !held[form] && held[1 - form];
    }
    if (held[0] != held[1])
      printf("model_selftest: trial %d (seed %u, data seed %u, offset %+.3f, phase %d/10000 "
             "of a bit) lost only with the %s\n",
             t, 900000u + t, 424242u + t, offset, (t * 7919) % 10000,
             held[0] ? "load on a step" : "centred load");
  }
  printf("model_selftest: lost %d with the centred load and %d with the load on a step, %d and "
         "%d of them alone\n",
         lost[0], lost[1], alone[0], alone[1]);
}

int main(int argc, char **argv)
{
  static const int ppers_4k[] = {0, 11, 7};
  static const int ppers_512[] = {0, 3, 5};
  static const int ppers_mtr[] = {0, 4};

  /* Run only the long path-memory comparison when asked */
  if (argc > 1 && strcmp(argv[1], "--path-memory") == 0) {
    if (argc > 2)
      case_dir = argv[2];
    printf("model_selftest: test inputs from %s\n", case_dir);
    test_path_memory(PMEM_LONG_SECTORS, 40961u, 1);
    printf("model_selftest: %d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
  }

  /* Count the slip sectors lost with each accumulator load when asked */
  if (argc > 3 && strcmp(argv[1], "--slip-scan") == 0) {
    test_slip_scan(atof(argv[2]), atoi(argv[3]));
    return 0;
  }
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
  test_decoder_reference();
  test_codebooks();
  test_invalid_beats();
  test_branch_table();
  test_mtr_sector();
  test_channel();
  test_sector_nrz();
  test_detector();
  test_detector_seams();
  test_path_memory(PMEM_SECTORS, 24064u, 0);
  test_replay();
  test_float_chain();
  test_float_front_end_lorentz();
  test_float_front_end_late();
  test_front_end();
  test_front_end_rules();
  test_preamble_training();
  test_apriori();
  test_tuser();
  /* Write chain (begin) */
  wp_write_selftest(case_dir, &passed, &failed);
  /* Write chain (end) */
  test_misframe("code_512_nb14", WP_D_512, 4, 8, 12);
  test_misframe("code_4k", WP_D_4K, 11, 1, 1);
  test_decoder_erasure("code_512", WP_D_512, 3);
  test_decoder_erasure("code_4k", WP_D_4K, 11);
  test_asperity_chain("lorentz_2200_512", WP_CH_LORENTZ);
  test_asperity_chain("tanh_2200_512", WP_CH_TANH);
  test_uncovered_column("code_512_nb14", WP_D_512, 4);
  test_uncovered_column("code_512", WP_D_512, 3);
  test_uncovered_zone();

  printf("model_selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
