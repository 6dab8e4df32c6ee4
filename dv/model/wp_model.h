/* Waipu-RDC reference model */
#ifndef WP_MODEL_H
#define WP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Code geometry */
#define WP_Z 384
#define WP_NB_MAX 96
#define WP_MB_MAX 8
#define WP_EDGE_MAX 512
#define WP_LAYER_EDGE_MAX 64
#define WP_CW_BITS_MAX (WP_NB_MAX * WP_Z)

/* LLR and APP ranges */
#define WP_LLR_MAX 31
#define WP_APP_MAX 255

/* Detector LLRs of smaller magnitude count as low reliability */
#define WP_LOWREL_MAG 4

/* User data sizes in bits */
#define WP_D_4K 32768
#define WP_D_512 4096

/* Block code and branch table limits */
#define WP_CB_ENTRIES 256
#define WP_INV_ENTRIES 1024
#define WP_BT_POS 20

/* Sector outcomes and TUSER fields */
#define WP_OUT_GOOD 0
#define WP_OUT_NOCONV 1
#define WP_OUT_NOSYNC 2
#define WP_OUT_TRUNC 3
#define WP_OUT_OVERRUN 4
#define WP_OUT_FLUSHED 5

/* Media block kinds */
#define WP_BLOCK_SYS 0
#define WP_BLOCK_PARITY 1

/* Code record; pper is the media layout used by the decode and encode calls */
typedef struct {
  int nb, mb, n_edges, pshift, prow;
  int col[WP_EDGE_MAX], shift[WP_EDGE_MAX], layer_end[WP_EDGE_MAX];
  int pper;
} wp_code_t;

typedef struct {
  int converged, iters, unsat;
} wp_ldpc_result_t;

/* Block code tables: forward codewords and the inverse with valid flags */
typedef struct {
  int m, n, entries;
  int forward[WP_CB_ENTRIES];
  int inverse[WP_INV_ENTRIES];
  unsigned char inverse_valid[WP_INV_ENTRIES];
} wp_codebook_t;

/* Branch-enable table: len positions, bit k of enable[p] enables branch k */
typedef struct {
  int len;
  unsigned int enable[WP_BT_POS];
} wp_branch_table_t;

/* ---- Codes and layout ---- */

/* Load a code file; returns 0 or -1 with a message on stderr */
int wp_code_load(wp_code_t *code, const char *path);
/* Check a code against the edge limits and the dual-diagonal form; 0 if valid */
int wp_code_check(const wp_code_t *code);
/* APB word of edge i for the edge-list window */
unsigned int wp_code_edge_word(const wp_code_t *code, int i);
/* APB word for EDGE_PARAM (PSHIFT, PROW) */
unsigned int wp_code_param_word(const wp_code_t *code);
/* Fill column and kind of each media block for a layout; returns nb or -1 */
int wp_layout(int nb, int mb, int pper, int *media_col, int *media_kind);
/* Systematic-region index of a media bit, or -1 for a parity bit */
int wp_layout_sys_index(int nb, int mb, int pper, int media_bit);

/* ---- LDPC ---- */
/* Parity pattern bit q(n) for n below WP_MB_MAX * WP_Z, else -1 */
int wp_parity_pattern(int n);
/* p(k) of every media bit: q of its lane in a parity block, 0 in a systematic block */
void wp_parity_pattern_media(const wp_code_t *code, unsigned char *p_media);
/* Flip the media bits with p(k) = 1, turning codeword bits c into written bits m and back */
void wp_parity_pattern_apply(const wp_code_t *code, unsigned char *bits_media);


/* Bit-true layered min-sum decode of LLRs of the written bits, giving their extrinsic LLRs and
   decisions of the codeword bits; stop_after < 0 means no cut */
void wp_ldpc_decode(const wp_code_t *code, int coded_bits, int lbud, int stop_after,
                    const signed char *llr_media, signed char *ext_media,
                    unsigned char *hard_media, wp_ldpc_result_t *res);
/* Parity from the dual-diagonal recursion; bits in media order, parity blocks overwritten with
   codeword bits, without the pattern */
void wp_ldpc_encode(const wp_code_t *code, unsigned char *bits_media);
/* Number of odd-parity check rows of hard decisions in media order */
int wp_ldpc_syndrome(const wp_code_t *code, const unsigned char *bits_media);
/* Number of unsatisfied check rows of column-ordered decisions: odd parity, or a bit flagged
   in zero_cols (a zero APP value); zero_cols NULL flags none */
int wp_ldpc_unsat_rows(const wp_code_t *code, const unsigned char *hard_cols,
                       const unsigned char *zero_cols);
/* Number of columns below nb that no edge names and that hold a bit flagged in zero_cols */
int wp_ldpc_unsat_columns(const wp_code_t *code, const unsigned char *zero_cols);
/* Detector a priori from an extrinsic LLR: sat6((ext * sdec) >>> 3) */
int wp_apriori(int ext, int sdec);

/* ---- Write and release chains ---- */

/* Scramble or descramble n bits in place; seed 0 loads 16'hFFFF */
void wp_scramble(unsigned char *bits, int n, int seed);
/* Load a codebook file; returns 0 or -1 */
int wp_codebook_load(wp_codebook_t *book, const char *path);
/* Add one forward entry and its inverse; returns 1 on a duplicate codeword */
int wp_codebook_put(wp_codebook_t *book, int data, int codeword);
/* Block-encode d bits; returns CODED, the number of bits written to coded */
int wp_block_encode(const wp_codebook_t *book, const unsigned char *v, int d,
                    unsigned char *coded);
/* Block-decode into d bits; returns the number of invalid words */
int wp_block_decode(const wp_codebook_t *book, const unsigned char *coded, int d,
                    unsigned char *v);
/* Written codeword bits m in media order for user bits u, that is the codeword with the parity
   pattern applied (book NULL bypasses the block code); returns CODED or -1 */
int wp_write_codeword(const wp_code_t *code, const wp_codebook_t *book, int scr_en,
                      int scr_seed, const unsigned char *u, int d, unsigned char *m_media);
/* Precoder x_k = c_k ^ x_(k-1) starting from x_prev; in place allowed */
void wp_precode(const unsigned char *c, int n, int x_prev, unsigned char *x);
/* User bits from decisions in media order; returns the number of invalid words */
int wp_release_data(const wp_code_t *code, const wp_codebook_t *book, int scr_en,
                    int scr_seed, int coded_bits, const unsigned char *c_media, int d,
                    unsigned char *u);
/* Invalid-codeword flag of each beat, the OR over the words whose first data bit is in
   that beat or an earlier one; returns the number of invalid words */
int wp_release_invalid_beats(const wp_code_t *code, const wp_codebook_t *book,
                             const unsigned char *c_media, int d, unsigned char *flags);
/* Pack user bits into 64-bit beats, bit i at beat i/64 bit i%64 */
void wp_pack_beats(const unsigned char *u, int d, unsigned long long *beats);
/* TUSER low word (bits 31:0) from the status fields */
unsigned int wp_tuser_lo(int outcome, int cut, int backup, int ta, int retry, int invalid,
                         int seq, int glob, int loc, int unsat);
/* TUSER high byte (bits 39:32) from the unsatisfied-check count */
unsigned int wp_tuser_hi(int unsat);

/* ---- MTR codebooks and branch tables ---- */

/* Load a branch table file; returns 0 or -1 */
int wp_branch_load(wp_branch_table_t *table, const char *path);
/* Branch index of the NRZ bits x[k-4..k], newest bit x[k] as bit 0 */
int wp_branch_index(const unsigned char *x, int k);
/* First step k that takes a disabled branch, or -1; pos[k] < 0 means no constraint */
int wp_branch_violation(const wp_branch_table_t *table, const unsigned char *x,
                        const int *pos, int n);
/* Table position of each media bit (-1 outside systematic data, see documentation) */
void wp_branch_positions(const wp_code_t *code, int coded_bits, int bt_len, int *pos);

/* ---- Channel ---- */

#define WP_CH_TANH 0
#define WP_CH_LORENTZ 1

/* Channel parameters for wp_ch_set */
#define WP_CHP_KIND 0
#define WP_CHP_DENSITY 1
#define WP_CHP_SNR_DB 2
#define WP_CHP_DC_FRAC 3
#define WP_CHP_JITTER_FRAC 4
#define WP_CHP_RATIO 5
#define WP_CHP_FREQ_OFFSET 6
#define WP_CHP_PHASE 7
#define WP_CHP_ADC_SCALE 8
#define WP_CHP_MRA 9
#define WP_CHP_NOISELESS 10
#define WP_CHP_TA_START 11
#define WP_CHP_TA_AMP 12
#define WP_CHP_TA_RISE 13
#define WP_CHP_TA_DECAY 14
#define WP_CHP_COUNT 15

/* Open a channel with defaults and a seed; returns a handle or -1 */
int wp_ch_open(unsigned int seed);
/* Set one channel parameter; noise and geometry only before the first push */
int wp_ch_set(int h, int param, double value);
/* Read one channel parameter */
double wp_ch_get(int h, int param);
/* Append NRZ bits (0 or 1) to the channel input; each push draws a new DC level */
int wp_ch_push(int h, const char *nrz, int n);
/* Produce up to max ADC samples that the pushed bits determine; returns the count */
int wp_ch_pull(int h, char *samples, int max);
/* Produce the remaining samples up to the end of the pushed bits, holding the last bit */
int wp_ch_drain(int h, char *samples, int max);
/* Drain as wp_ch_drain, with each sample also in ADC steps before rounding and clipping */
int wp_ch_drain_analog(int h, char *samples, double *analog, int max);
/* Pack four ADC samples into one adc_data word, sample 0 in bits 5:0 */
int wp_adc_word(const char *four);
/* Noiseless head signal at time t in bit periods, for tests */
double wp_ch_ideal(int h, double t);
/* Release a channel handle */
void wp_ch_close(int h);
/* Least-squares equalizer register taps (gain tap/32) for a channel, target and sample amplitude */
int wp_eq_design(int kind, double density, double amplitude, const int *target, int *taps);
/* The same design, also giving the unrounded gains and the cursor delay in bits */
int wp_eq_design_real(int kind, double density, double amplitude, const int *target, int *taps,
                      double *gains, int *delay);
/* RMS of the 1100 preamble at bit centres for a channel and sample amplitude */
double wp_preamble_rms(int kind, double density, double amplitude);
/* NRZ bits of a sector: preamble, marks, (precoded) codeword, postamble; returns the length */
int wp_sector_nrz(int pre_len, int sync_pri, int sync_bak, int bak_off, const char *c_media,
                  int n, int pre_en, int post_len, char *nrz);
/* Move the primary mark of a sector's NRZ bits, with the four bits before it, some bits later.
   The preamble runs on in their place and the filler after the mark shortens, so the backup
   mark and the codeword stay in place; returns 0 or -1 */
int wp_sector_delay_primary(int pre_len, int sync_pri, int bak_off, int bits, char *nrz);

/* ---- Detector ---- */

/* Detector settings array: indices into the int array the detector calls take */
#define WP_DC_G0 0
#define WP_DC_DDNP 5
#define WP_DC_PRE_EN 29
#define WP_DC_START 30
#define WP_DC_PMEM 31
#define WP_DC_SDET 32
#define WP_DC_SDEC 33
#define WP_DC_FIRST 34
#define WP_DC_BT_EN 35
#define WP_DC_BT_LEN 36
#define WP_DC_NB 37
#define WP_DC_MB 38
#define WP_DC_PPER 39
#define WP_DC_CODED 40
#define WP_DC_BT_TABLE 41
#define WP_DC_COUNT 61

/* Ideal sample of 5-bit branch pattern j under the settings' target */
int wp_det_ideal(const int *cfg, int j);
/* Branch or path label of a bit and its predecessor, with the precoder option */
int wp_det_label(const int *cfg, int bit, int before);
/* Systematic index of every media bit, -1 for parity */
void wp_det_systematic_index(const int *cfg, int *sys);
/* Branch enables of step k from the branch table, all ones where suspended */
unsigned int wp_det_step_enables(const int *cfg, const int *sys, int k);
/* One detector window over sector arrays (N bits); returns the seam conflict flag or -1 */
int wp_det_window(const int *cfg, const char *samples, const char *erase, const char *ext,
                  int window, int sigma_in, char *llr_out, char *nrz_out, int *seam_out);
/* The same with a carried start from rho_in (-1 for none), giving the end state used; returns
   the conflicts at its end and start or -1 */
int wp_det_window_run(const int *cfg, const char *samples, const char *erase, const char *ext,
                      int window, int sigma_in, int rho_in, char *llr_out, char *nrz_out,
                      int *seam_out, int *end_out);
/* A whole detector pass, windows chained by their seam states and carried starts; returns seam
   conflicts */
int wp_det_pass(const int *cfg, const char *samples, const char *erase, const char *ext,
                char *llr_out, char *nrz_out);
/* Fill the detector settings from a binding record given as 32-bit words, bit 0 first */
void wp_det_cfg_from_bind(const unsigned int *bind, int first, const unsigned int *bt_table,
                          int *cfg);

/* ---- Read front end ---- */

/* Front-end settings array (fe_cfg fields), indices into the int array */
#define WP_FC_DC_SHIFT 0
#define WP_FC_MRA 1
#define WP_FC_TA_THR 2
#define WP_FC_TA_EXT 3
#define WP_FC_STEP 4
#define WP_FC_KP_ACQ 5
#define WP_FC_KI_ACQ 6
#define WP_FC_KP_TRK 7
#define WP_FC_KI_TRK 8
#define WP_FC_ACQ_LEN 9
#define WP_FC_AGC_TGT 10
#define WP_FC_AGC_SHIFT 11
#define WP_FC_EQ_MU 12
#define WP_FC_EQ_FREEZE 13
#define WP_FC_EQ_TAP0 14
#define WP_FC_G0 24
#define WP_FC_PRE_LEN 29
#define WP_FC_SYNC_PRI 30
#define WP_FC_SYNC_BAK 31
#define WP_FC_SYNC_TOL 32
#define WP_FC_SYNC_WIN 33
#define WP_FC_BAK_OFF 34
#define WP_FC_LEAD 35
#define WP_FC_NB 36
#define WP_FC_BLC_SHIFT 37
#define WP_FC_EQ_GEAR 38
#define WP_FC_EQ_GLEN 39
#define WP_FC_MRK_LEN 40
#define WP_FC_COUNT 41

/* Front-end outputs of one cycle; packed beats hold lane i at bits 8i+7:8i */
#define WP_FO_CND_DATA 0
#define WP_FO_CND_ERASE 1
#define WP_FO_CND_GATE 2
#define WP_FO_IP_VALID 3
#define WP_FO_IP_DATA 4
#define WP_FO_IP_ERASE 5
#define WP_FO_IP_GATE 6
#define WP_FO_ZPS_VALID 7
#define WP_FO_ZPS_BIT 8
#define WP_FO_ZPS_FREQ 9
#define WP_FO_AG_VALID 10
#define WP_FO_AG_DATA 11
#define WP_FO_AG_ERASE 12
#define WP_FO_AG_GATE 13
#define WP_FO_AGC_GAIN 14
#define WP_FO_EQ_VALID 15
#define WP_FO_EQ_DATA 16
#define WP_FO_EQ_IDEAL 17
#define WP_FO_EQ_DEC 18
#define WP_FO_EQ_ERASE 19
#define WP_FO_EQ_GATE 20
#define WP_FO_TL_ADJ 21
#define WP_FO_TL_LOCK 22
#define WP_FO_TL_FREQ 23
#define WP_FO_BEAT_VALID 24
#define WP_FO_BEAT_DATA0 25
#define WP_FO_BEAT_ERASE 29
#define WP_FO_BEAT_INDEX 30
#define WP_FO_BEAT_LAST 31
#define WP_FO_DONE_VALID 32
#define WP_FO_DONE_STATUS 33
#define WP_FO_DONE_BACKUP 34
#define WP_FO_DONE_TA 35
#define WP_FO_SYNC_ERR 36
#define WP_FO_LEAD 37
#define WP_FO_EQ_TONE 38
#define WP_FO_SYNC_K 39
#define WP_FO_EQ_BASE_VALID 40
#define WP_FO_EQ_BASE_ERROR 41
#define WP_FO_COUNT 42

/* Front-end sector end status */
#define WP_FE_OK 0
#define WP_FE_NOSYNC 1
#define WP_FE_TRUNC 2

/* Fill front-end settings from the fe_cfg vector given as 32-bit words, bit 0 first */
void wp_fe_cfg_from_words(const unsigned int *words, int *cfg);
/* Open a front-end model in its reset state; returns a handle or -1 */
int wp_fe_open(void);
/* Advance one cycle with the port values of that cycle and fill the outputs */
int wp_fe_cycle(int h, const int *cfg, int adc_word, int rgate, int *out);
/* Interpolator coefficient of a phase and tap */
int wp_fe_coef(int phase, int tap);
/* Coefficient of the band-limited preview table hb of slow zones */
int wp_fe_coef_hb(int phase, int tap);
/* Release a front-end handle */
void wp_fe_close(int h);

/* Front-end stages that the accuracy sweep can replace by their floating-point form */
#define WP_FS_COND 1
#define WP_FS_ZPS 2
#define WP_FS_INTERP 4
#define WP_FS_TIMING 8
#define WP_FS_GAIN 16
#define WP_FS_FILTER 32
#define WP_FS_LMS 64
#define WP_FS_BASE 128
#define WP_FS_STAGES 8

/* Other equalizer gain forms that the sweep can measure in the same way, each on accumulators
   loaded exactly on a gain step at the gate edge: gains rounded from their accumulators,
   carried with two more fraction bits, or truncated as in the design (the load of earlier
   revisions) */
#define WP_FV_TAP_ROUND 256
#define WP_FV_TAP_WIDE 512
#define WP_FV_TAP_STEP 1024

/* What a front end knows of every codeword sample it delivers */
typedef struct {
  double instant[WP_CW_BITS_MAX]; /* interpolation instant in ADC samples from the first */
  double gain[WP_CW_BITS_MAX];    /* gain applied to the sample */
  double dc[WP_CW_BITS_MAX];      /* DC and baseline correction in conditioned sample units */
  double taps[WP_CW_BITS_MAX][10];/* equalizer gains that filtered the sample */
} wp_fe_trace_t;

/* Replace the stages of a mask by their floating-point form, the values at the stage
   boundaries kept at the datapath widths, or apply a proposed change (WP_FV_*); 0, the
   reset value, is the bit-true model */
void wp_fe_substitute(int h, int stages);
/* Record the trace of the delivered codeword samples, or nothing with NULL */
void wp_fe_trace(int h, wp_fe_trace_t *trace);

/* ---- Floating-point chain and the matching fixed-point sample path ---- */

#define WP_FP_EQ_TAPS 10

/* Sample path with the bit instants known: conditioning, interpolator, fixed gain, FIR */
typedef struct {
  double bit_period;               /* ADC samples per written bit */
  double phase;                    /* time of ADC sample 0 in sample periods */
  int dc_shift;                    /* DC loop shift, 0 freezes the loop */
  int agc_gain;                    /* fixed gain g >> 8, 256 for one */
  int eq_w[WP_FP_EQ_TAPS];         /* adapted taps W, 10-bit signed, gain W/128 */
  double eq_gains[WP_FP_EQ_TAPS];  /* unrounded gains of the same design */
  int eq_delay;                    /* bits from a written bit to its equalized sample */
} wp_path_t;

/* Fixed-point and floating-point detector samples of n_bits written bits from first_bit,
   from the ADC codes and the unrounded ADC values of the same channel run; 0 or -1 */
int wp_path_samples(const wp_path_t *path, const char *adc, const double *analog, int count,
                    int first_bit, int n_bits, char *fixed_out, double *float_out);
/* Detector a priori without rounding or saturation */
double wp_float_apriori(double ext, int sdec);
/* Detector pass in double precision; ddnp holds predictor, weight and bias of each set as
   real register values; returns seam conflicts */
int wp_float_det_pass(const int *cfg, const double *ddnp, const double *samples,
                      const char *erase, const double *ext, double *llr_out, char *nrz_out);
/* Layered normalized min-sum in double precision without saturation, with the parity pattern
   handled as in wp_ldpc_decode */
void wp_float_ldpc_decode(const wp_code_t *code, int coded_bits, int lbud,
                          const double *llr_media, double *ext_media, unsigned char *hard_media,
                          wp_ldpc_result_t *res);

/* Points of the bit-true front end that the floating-point front end copies */
typedef struct {
  int zps_bit;           /* sector bit at which the ZPS correction lands */
  double loop_cycles;    /* timing loop latency from an equalized beat to the NCO */
  double agc_acq_cycles; /* AGC latency from a gain-corrected beat to the gain stage */
  double agc_trk_cycles; /* AGC latency from an equalized beat to the gain stage */
  double base_cycles;    /* baseline loop latency from a correction to its equalized error */
} wp_float_fe_t;

/* Floating-point front end of one sector: timing recovery with zero-phase start, AGC, LMS
   equalizer and mark search on ADC values, with the read gate rising in gate_cycle; writes
   n_bits codeword samples and returns 0, 1 without a mark, or -1 */
int wp_float_front_end(const int *cfg, const wp_float_fe_t *lat, const double *analog, int count,
                       int gate_cycle, int n_bits, double *out);
/* Record the trace of the next floating-point front-end runs, or nothing with NULL */
void wp_float_fe_trace(wp_fe_trace_t *trace);

/* Forward jump of the zero-phase start in the last floating-point front-end run, in bits */
double wp_float_fe_jump(void);

/* ---- Sector replay ---- */

/* Replay status fields */
#define WP_RS_CONVERGED 0
#define WP_RS_ITERS 1
#define WP_RS_UNSAT 2
#define WP_RS_INVALID 3
#define WP_RS_CONFLICTS 4
#define WP_RS_MISMATCH 5
#define WP_RS_GLOBAL 6
#define WP_RS_LOWREL 7
#define WP_RS_COUNT 8

/* Replay glob globals, the last with loc locals; loc < 0 runs up to glob until convergence */
int wp_replay_sector(const wp_code_t *code, const wp_codebook_t *book, const int *cfg,
                     int scr_en, int scr_seed, int d, int lbud, int glob, int loc,
                     const char *samples, const char *erase, unsigned char *u_out,
                     char *llr_first, int *status);

/* ---- DPI entries (ints, char arrays and handles only) ---- */

/* Open a code file and return a handle, or -1 */
int wp_dpi_code_open(const char *path);
/* Number of edges, nb and mb of a code handle */
int wp_dpi_code_info(int h, int what);
/* APB edge word i of a code handle; i = -1 returns the EDGE_PARAM word */
int wp_dpi_code_word(int h, int i);
/* Decode with a code handle; returns converged and fills iters and unsat */
int wp_dpi_ldpc_decode(int h, int pper, int coded_bits, int lbud, int stop_after,
                       const char *llr_media, char *ext_media, char *hard_media,
                       int *iters, int *unsat);
/* Copy the code record of a handle; returns 0 or -1 */
int wp_dpi_code_copy(int h, wp_code_t *code);
/* Replay a sector with handles (book_h -1 bypasses the block code), data as 64-bit beats */
int wp_dpi_replay(int code_h, int book_h, const int *cfg, int scr_en, int scr_seed, int d,
                  int lbud, int glob, int loc, const char *samples, const char *erase,
                  long long *beats, char *llr_first, int *status);
/* Invalid-codeword flag of each beat with handles; returns the number of invalid words */
int wp_dpi_invalid_beats(int code_h, int book_h, int pper, int d, const char *hard_media,
                         char *flags);
/* Syndrome weight of hard decisions with a code handle */
int wp_dpi_ldpc_syndrome(int h, int pper, const char *bits_media);
/* Open a branch table file and return a handle, or -1 */
int wp_dpi_branch_open(const char *path);
/* Enable word of a position; pos = -1 returns the table length */
int wp_dpi_branch_word(int h, int pos);
/* Open a codebook file and return a handle, or -1 */
int wp_dpi_codebook_open(const char *path);
/* Forward codeword of a data word; data = -1 returns m | n << 8 */
int wp_dpi_codebook_word(int h, int data);
/* Codebook record of a handle, or NULL */
const wp_codebook_t *wp_codebook_of(int h);

/* ---- Write chain (begin) ---- */

/* Scrambler bits s(0) .. s(n-1) for a seed, from the sequence recurrence */
void wp_write_scrambler_sequence(int seed, int n, unsigned char *s);
/* Scrambled, block-coded systematic region with zero pad; returns CODED or -1 */
int wp_write_region(const wp_codebook_t *book, int scr_en, int scr_seed,
                    const unsigned char *u, int d, int region_bits, unsigned char *region);
/* Parity columns solved by elimination over GF(2) from column-ordered systematic bits */
int wp_write_parity(const wp_code_t *code, const unsigned char *columns, unsigned char *parity);
/* Written codeword bits m in media order from user bits with the elimination encoder and the
   parity pattern; returns CODED or -1 */
int wp_write_codeword_gf2(const wp_code_t *code, const wp_codebook_t *book, int scr_en,
                          int scr_seed, const unsigned char *u, int d, unsigned char *m_media);
/* Unsatisfied check rows of a media-order codeword, summed row by row from the edge list */
int wp_write_syndrome_rows(const wp_code_t *code, const unsigned char *c_media);
/* Bound settings of a written sector, indices into the settings array */
#define WP_WS_SIZE4K 0
#define WP_WS_PPER 1
#define WP_WS_SCR_EN 2
#define WP_WS_SCR_SEED 3
#define WP_WS_PRE_EN 4
#define WP_WS_PRE_LEN 5
#define WP_WS_SYNC_PRI 6
#define WP_WS_SYNC_BAK 7
#define WP_WS_BAK_OFF 8
#define WP_WS_PCOMP0 9
#define WP_WS_PCOMP1 10
#define WP_WS_COUNT 11

/* NRZ bits of a written sector and its written codeword bits m in media order; returns S or -1 */
int wp_write_sector_bits(const wp_code_t *code, const wp_codebook_t *book, const int *settings,
                         const unsigned char *u, unsigned char *w, unsigned char *m_media);
/* Precompensation code of every bit of a written sector from the 16-entry table */
void wp_write_precomp(const unsigned char *w, int s, unsigned int pcomp0, unsigned int pcomp1,
                      unsigned char *codes);
/* Set user beat j of the bench's next written sector */
void wp_dpi_write_user(int beat, long long data);
/* Build the expected written sector with code and codebook handles; returns S or -1 */
int wp_dpi_write_sector(int code_h, int book_h, const int *settings);
/* Written bit, precompensation code and written codeword bit m(i) of the last built sector, -1
   past the end */
int wp_dpi_write_nrz(int i);
int wp_dpi_write_precomp(int i);
int wp_dpi_write_codeword_bit(int i);
/* Write chain self-test; adds to the pass and fail counts */
int wp_write_selftest(const char *dir, int *passed, int *failed);

/* ---- Write chain (end) ---- */

#ifdef __cplusplus
}
#endif

#endif
