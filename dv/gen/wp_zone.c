/* Zone settings file reader */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/wp_regs.h"
#include "../model/wp_model.h"
#include "wp_zone.h"

/* Keep C linkage when the bench build compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define ZONE_HANDLES 16
#define LINE_MAX_LEN 256

typedef struct {
  const char *name;
  unsigned int offset;
  int shift, width, is_signed;
} zone_field_t;

/* Register fields, named after the register map */
static const zone_field_t fields[] = {
    {"SIZE4K", WP_Z_FORMAT, WP_FORMAT_SIZE4K_SHIFT, WP_FORMAT_SIZE4K_WIDTH, 0},
    {"NB", WP_Z_FORMAT, WP_FORMAT_NB_SHIFT, WP_FORMAT_NB_WIDTH, 0},
    {"MB", WP_Z_FORMAT, WP_FORMAT_MB_SHIFT, WP_FORMAT_MB_WIDTH, 0},
    {"PPER", WP_Z_FORMAT, WP_FORMAT_PPER_SHIFT, WP_FORMAT_PPER_WIDTH, 0},
    {"EBANK", WP_Z_FORMAT, WP_FORMAT_EBANK_SHIFT, WP_FORMAT_EBANK_WIDTH, 0},
    {"BC_EN", WP_Z_FORMAT, WP_FORMAT_BC_EN_SHIFT, WP_FORMAT_BC_EN_WIDTH, 0},
    {"BC_BANK", WP_Z_FORMAT, WP_FORMAT_BC_BANK_SHIFT, WP_FORMAT_BC_BANK_WIDTH, 0},
    {"BT_EN", WP_Z_FORMAT, WP_FORMAT_BT_EN_SHIFT, WP_FORMAT_BT_EN_WIDTH, 0},
    {"BT_BANK", WP_Z_FORMAT, WP_FORMAT_BT_BANK_SHIFT, WP_FORMAT_BT_BANK_WIDTH, 0},
    {"SCR_EN", WP_Z_FORMAT, WP_FORMAT_SCR_EN_SHIFT, WP_FORMAT_SCR_EN_WIDTH, 0},
    {"PRE_EN", WP_Z_FORMAT, WP_FORMAT_PRE_EN_SHIFT, WP_FORMAT_PRE_EN_WIDTH, 0},
    {"BC_M", WP_Z_BCODE, WP_BCODE_BC_M_SHIFT, WP_BCODE_BC_M_WIDTH, 0},
    {"BC_N", WP_Z_BCODE, WP_BCODE_BC_N_SHIFT, WP_BCODE_BC_N_WIDTH, 0},
    {"BT_LEN", WP_Z_BCODE, WP_BCODE_BT_LEN_SHIFT, WP_BCODE_BT_LEN_WIDTH, 0},
    {"SCR_SEED", WP_Z_BCODE, WP_BCODE_SCR_SEED_SHIFT, WP_BCODE_SCR_SEED_WIDTH, 0},
    {"CODED", WP_Z_CODED, WP_CODED_SHIFT, WP_CODED_WIDTH, 0},
    {"TARGET_G0", WP_Z_TARGET, 0, WP_TARGET_TAP_WIDTH, 1},
    {"TARGET_G1", WP_Z_TARGET, 6, WP_TARGET_TAP_WIDTH, 1},
    {"TARGET_G2", WP_Z_TARGET, 12, WP_TARGET_TAP_WIDTH, 1},
    {"TARGET_G3", WP_Z_TARGET, 18, WP_TARGET_TAP_WIDTH, 1},
    {"TARGET_G4", WP_Z_TARGET, 24, WP_TARGET_TAP_WIDTH, 1},
#define DDNP_FIELDS(c)                                                                   \
  {"DDNP" #c "_PRED", WP_Z_DDNP(c), WP_DDNP_PRED_SHIFT, WP_DDNP_PRED_WIDTH, 1},          \
      {"DDNP" #c "_WEIGHT", WP_Z_DDNP(c), WP_DDNP_WEIGHT_SHIFT, WP_DDNP_WEIGHT_WIDTH, 0}, \
      {"DDNP" #c "_BIAS", WP_Z_DDNP(c), WP_DDNP_BIAS_SHIFT, WP_DDNP_BIAS_WIDTH, 1}
    DDNP_FIELDS(0),
    DDNP_FIELDS(1),
    DDNP_FIELDS(2),
    DDNP_FIELDS(3),
    DDNP_FIELDS(4),
    DDNP_FIELDS(5),
    DDNP_FIELDS(6),
    DDNP_FIELDS(7),
    {"PMEM", WP_Z_DET, WP_DET_PMEM_SHIFT, WP_DET_PMEM_WIDTH, 0},
    {"SDET", WP_Z_DET, WP_DET_SDET_SHIFT, WP_DET_SDET_WIDTH, 0},
    {"SDEC", WP_Z_DET, WP_DET_SDEC_SHIFT, WP_DET_SDEC_WIDTH, 0},
    {"GBUD", WP_Z_DET, WP_DET_GBUD_SHIFT, WP_DET_GBUD_WIDTH, 0},
    {"LBUD", WP_Z_DET, WP_DET_LBUD_SHIFT, WP_DET_LBUD_WIDTH, 0},
    {"DC_SHIFT", WP_Z_COND, WP_COND_DC_SHIFT_SHIFT, WP_COND_DC_SHIFT_WIDTH, 0},
    {"MRA", WP_Z_COND, WP_COND_MRA_SHIFT, WP_COND_MRA_WIDTH, 1},
    {"TA_THR", WP_Z_COND, WP_COND_TA_THR_SHIFT, WP_COND_TA_THR_WIDTH, 0},
    {"TA_EXT", WP_Z_COND, WP_COND_TA_EXT_SHIFT, WP_COND_TA_EXT_WIDTH, 0},
    {"BLC_SHIFT", WP_Z_COND, WP_COND_BLC_SHIFT_SHIFT, WP_COND_BLC_SHIFT_WIDTH, 0},
    {"EQ_GEAR", WP_Z_ADAPT, WP_ADAPT_EQ_GEAR_SHIFT, WP_ADAPT_EQ_GEAR_WIDTH, 0},
    {"EQ_GLEN", WP_Z_ADAPT, WP_ADAPT_EQ_GLEN_SHIFT, WP_ADAPT_EQ_GLEN_WIDTH, 0},
    {"STEP", WP_Z_TIMING, WP_TIMING_STEP_SHIFT, WP_TIMING_STEP_WIDTH, 0},
    {"KP_ACQ", WP_Z_TIMING, WP_TIMING_KP_ACQ_SHIFT, WP_TIMING_KP_ACQ_WIDTH, 0},
    {"KI_ACQ", WP_Z_TIMING, WP_TIMING_KI_ACQ_SHIFT, WP_TIMING_KI_ACQ_WIDTH, 0},
    {"KP_TRK", WP_Z_TIMING, WP_TIMING_KP_TRK_SHIFT, WP_TIMING_KP_TRK_WIDTH, 0},
    {"KI_TRK", WP_Z_TIMING, WP_TIMING_KI_TRK_SHIFT, WP_TIMING_KI_TRK_WIDTH, 0},
    {"ACQ_LEN", WP_Z_GAIN, WP_GAIN_ACQ_LEN_SHIFT, WP_GAIN_ACQ_LEN_WIDTH, 0},
    {"AGC_TGT", WP_Z_GAIN, WP_GAIN_AGC_TGT_SHIFT, WP_GAIN_AGC_TGT_WIDTH, 0},
    {"AGC_SHIFT", WP_Z_GAIN, WP_GAIN_AGC_SHIFT_SHIFT, WP_GAIN_AGC_SHIFT_WIDTH, 0},
    {"EQ_MU", WP_Z_GAIN, WP_GAIN_EQ_MU_SHIFT, WP_GAIN_EQ_MU_WIDTH, 0},
    {"EQ_FREEZE", WP_Z_GAIN, WP_GAIN_EQ_FREEZE_SHIFT, WP_GAIN_EQ_FREEZE_WIDTH, 0},
    {"MRK_LEN", WP_Z_GAIN, WP_GAIN_MRK_LEN_SHIFT, WP_GAIN_MRK_LEN_WIDTH, 0},
#define EQ_FIELD(t) \
  {"EQ_TAP" #t, WP_Z_EQTAP(WP_EQTAP_REG(t)), WP_EQTAP_SHIFT(t), WP_EQTAP_TAP_WIDTH, 1}
    EQ_FIELD(0),
    EQ_FIELD(1),
    EQ_FIELD(2),
    EQ_FIELD(3),
    EQ_FIELD(4),
    EQ_FIELD(5),
    EQ_FIELD(6),
    EQ_FIELD(7),
    EQ_FIELD(8),
    EQ_FIELD(9),
    {"SYNC_PRI", WP_Z_SYNC, WP_SYNC_PRI_SHIFT, WP_SYNC_PRI_WIDTH, 0},
    {"SYNC_BAK", WP_Z_SYNC, WP_SYNC_BAK_SHIFT, WP_SYNC_BAK_WIDTH, 0},
    {"PRE_LEN", WP_Z_FRAME, WP_FRAME_PRE_LEN_SHIFT, WP_FRAME_PRE_LEN_WIDTH, 0},
    {"SYNC_TOL", WP_Z_FRAME, WP_FRAME_SYNC_TOL_SHIFT, WP_FRAME_SYNC_TOL_WIDTH, 0},
    {"SYNC_WIN", WP_Z_FRAME, WP_FRAME_SYNC_WIN_SHIFT, WP_FRAME_SYNC_WIN_WIDTH, 0},
    {"BAK_OFF", WP_Z_FRAME, WP_FRAME_BAK_OFF_SHIFT, WP_FRAME_BAK_OFF_WIDTH, 0},
    {"LEAD", WP_Z_LEAD, WP_LEAD_SHIFT, WP_LEAD_WIDTH, 0},
    {"START", WP_Z_START, WP_START_SHIFT, WP_START_WIDTH, 0},
};

#define FIELD_COUNT ((int)(sizeof(fields) / sizeof(fields[0])))

static const char *channel_names[WP_ZC_COUNT] = {
    "CH_KIND", "CH_DENSITY", "CH_RATE", "CH_ADC_SCALE",
    "CH_SNR_DB", "CH_DC_FRAC", "CH_JITTER_FRAC", "CH_GATE_LEAD"};

typedef struct {
  int value[FIELD_COUNT];
  double channel[WP_ZC_COUNT];
} zone_t;

static zone_t *zone_handle[ZONE_HANDLES];

int wp_zone_field_count(void)
{
  return FIELD_COUNT;
}

const char *wp_zone_field_name(int i)
{
  return i >= 0 && i < FIELD_COUNT ? fields[i].name : "";
}

static int field_index(const char *name)
{
  for (int i = 0; i < FIELD_COUNT; i++)
    if (strcmp(fields[i].name, name) == 0) return i;
  return -1;
}

static int channel_index(const char *name)
{
  for (int i = 0; i < WP_ZC_COUNT; i++)
    if (strcmp(channel_names[i], name) == 0) return i;
  return -1;
}

static zone_t *zone_of(int h)
{
  return h >= 0 && h < ZONE_HANDLES ? zone_handle[h] : NULL;
}

/* Parse one "NAME value" line into the zone; returns 0 or -1 */
static int parse_line(zone_t *zone, unsigned char *seen, const char *path, int number,
                      char *line)
{
  char name[64], *end, *text;
  long value;
  int f, c;

  /* Strip the comment and skip blank lines */
  text = strchr(line, '#');
  if (text) *text = '\0';
  text = line;
  while (isspace((unsigned char)*text)) text++;
  if (*text == '\0') return 0;

  if (sscanf(text, "%63s", name) != 1) return 0;
  text += strlen(name);
  while (isspace((unsigned char)*text)) text++;

  /* Channel lines take a real number, register fields an integer */
  c = channel_index(name);
  if (c >= 0) {
    if (strcmp(name, "CH_KIND") == 0 && strncmp(text, "tanh", 4) == 0) {
      zone->channel[c] = WP_CH_TANH;
    } else if (strcmp(name, "CH_KIND") == 0 && strncmp(text, "lorentz", 7) == 0) {
      zone->channel[c] = WP_CH_LORENTZ;
    } else {
      zone->channel[c] = strtod(text, &end);
      if (end == text) goto bad_value;
    }
    return 0;
  }
  f = field_index(name);
  if (f < 0) {
    fprintf(stderr, "%s:%d: unknown field %s\n", path, number, name);
    return -1;
  }
  value = strtol(text, &end, 0);
  if (end == text) goto bad_value;

  /* Check the value against the field width */
  if (fields[f].is_signed ? value < -(1L << (fields[f].width - 1)) ||
                                value >= (1L << (fields[f].width - 1))
                          : value < 0 || value >= (1L << fields[f].width)) {
    fprintf(stderr, "%s:%d: %s value %ld does not fit %d bits\n", path, number, name, value,
            fields[f].width);
    return -1;
  }
  zone->value[f] = (int)value;
  seen[f] = 1;
  return 0;

bad_value:
  fprintf(stderr, "%s:%d: %s has no value\n", path, number, name);
  return -1;
}

int wp_zone_open(const char *path)
{
  char line[LINE_MAX_LEN];
  unsigned char seen[FIELD_COUNT];
  zone_t *zone;
  FILE *file;
  int h, number = 0, bad = 0;

  for (h = 0; h < ZONE_HANDLES; h++)
    if (!zone_handle[h]) break;
  if (h == ZONE_HANDLES) return -1;
  file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "%s: cannot open\n", path);
    return -1;
  }
  zone = (zone_t *)calloc(1, sizeof(zone_t));
  if (!zone) {
    fclose(file);
    return -1;
  }
  memset(seen, 0, sizeof(seen));
  while (fgets(line, sizeof(line), file)) {
    number++;
    if (parse_line(zone, seen, path, number, line) != 0) bad = 1;
  }
  fclose(file);

  /* Every register field must be given */
  for (int f = 0; f < FIELD_COUNT; f++) {
    if (!seen[f]) {
      fprintf(stderr, "%s: field %s missing\n", path, fields[f].name);
      bad = 1;
    }
  }
  if (bad) {
    free(zone);
    return -1;
  }
  zone_handle[h] = zone;
  return h;
}

int wp_zone_field(int h, const char *name)
{
  zone_t *zone = zone_of(h);
  int f = field_index(name);

  if (!zone || f < 0) {
    fprintf(stderr, "zone %d: no field %s\n", h, name);
    return 0;
  }
  return zone->value[f];
}

double wp_zone_channel(int h, const char *name)
{
  zone_t *zone = zone_of(h);
  int c = channel_index(name);

  if (!zone || c < 0) {
    fprintf(stderr, "zone %d: no channel line %s\n", h, name);
    return 0.0;
  }
  return zone->channel[c];
}

int wp_zone_reg(int h, int offset)
{
  zone_t *zone = zone_of(h);
  uint32_t word = 0;

  if (!zone) return 0;
  for (int f = 0; f < FIELD_COUNT; f++) {
    uint32_t mask = ((1u << fields[f].width) - 1u) << fields[f].shift;
    if (fields[f].offset == (unsigned int)offset)
      word |= ((uint32_t)zone->value[f] << fields[f].shift) & mask;
  }
  return (int)word;
}

void wp_zone_fe_cfg(int h, int *cfg)
{
  static const char *targets[5] = {"TARGET_G0", "TARGET_G1", "TARGET_G2", "TARGET_G3",
                                   "TARGET_G4"};
  char name[16];

  memset(cfg, 0, sizeof(int) * WP_FC_COUNT);
  if (!zone_of(h)) return;
  cfg[WP_FC_DC_SHIFT] = wp_zone_field(h, "DC_SHIFT");
  cfg[WP_FC_MRA] = wp_zone_field(h, "MRA");
  cfg[WP_FC_TA_THR] = wp_zone_field(h, "TA_THR");
  cfg[WP_FC_TA_EXT] = wp_zone_field(h, "TA_EXT");
  cfg[WP_FC_STEP] = wp_zone_field(h, "STEP");
  cfg[WP_FC_KP_ACQ] = wp_zone_field(h, "KP_ACQ");
  cfg[WP_FC_KI_ACQ] = wp_zone_field(h, "KI_ACQ");
  cfg[WP_FC_KP_TRK] = wp_zone_field(h, "KP_TRK");
  cfg[WP_FC_KI_TRK] = wp_zone_field(h, "KI_TRK");
  cfg[WP_FC_ACQ_LEN] = wp_zone_field(h, "ACQ_LEN");
  cfg[WP_FC_AGC_TGT] = wp_zone_field(h, "AGC_TGT");
  cfg[WP_FC_AGC_SHIFT] = wp_zone_field(h, "AGC_SHIFT");
  cfg[WP_FC_EQ_MU] = wp_zone_field(h, "EQ_MU");
  cfg[WP_FC_EQ_FREEZE] = wp_zone_field(h, "EQ_FREEZE");
  for (int i = 0; i < 10; i++) {
    snprintf(name, sizeof(name), "EQ_TAP%d", i);
    cfg[WP_FC_EQ_TAP0 + i] = wp_zone_field(h, name);
  }
  for (int i = 0; i < 5; i++) cfg[WP_FC_G0 + i] = wp_zone_field(h, targets[i]);
  cfg[WP_FC_PRE_LEN] = wp_zone_field(h, "PRE_LEN");
  cfg[WP_FC_SYNC_PRI] = wp_zone_field(h, "SYNC_PRI");
  cfg[WP_FC_SYNC_BAK] = wp_zone_field(h, "SYNC_BAK");
  cfg[WP_FC_SYNC_TOL] = wp_zone_field(h, "SYNC_TOL");
  cfg[WP_FC_SYNC_WIN] = wp_zone_field(h, "SYNC_WIN");
  cfg[WP_FC_BAK_OFF] = wp_zone_field(h, "BAK_OFF");
  cfg[WP_FC_LEAD] = wp_zone_field(h, "LEAD");
  cfg[WP_FC_NB] = wp_zone_field(h, "NB");
  cfg[WP_FC_BLC_SHIFT] = wp_zone_field(h, "BLC_SHIFT");
  cfg[WP_FC_EQ_GEAR] = wp_zone_field(h, "EQ_GEAR");
  cfg[WP_FC_EQ_GLEN] = wp_zone_field(h, "EQ_GLEN");
  cfg[WP_FC_MRK_LEN] = wp_zone_field(h, "MRK_LEN");
}

void wp_zone_det_cfg(int h, int first, const unsigned int *bt_table, int *cfg)
{
  char name[24];

  memset(cfg, 0, sizeof(int) * WP_DC_COUNT);
  if (!zone_of(h)) return;
  for (int i = 0; i < 5; i++) {
    snprintf(name, sizeof(name), "TARGET_G%d", i);
    cfg[WP_DC_G0 + i] = wp_zone_field(h, name);
  }
  for (int c = 0; c < 8; c++) {
    snprintf(name, sizeof(name), "DDNP%d_PRED", c);
    cfg[WP_DC_DDNP + 3 * c] = wp_zone_field(h, name);
    snprintf(name, sizeof(name), "DDNP%d_WEIGHT", c);
    cfg[WP_DC_DDNP + 3 * c + 1] = wp_zone_field(h, name);
    snprintf(name, sizeof(name), "DDNP%d_BIAS", c);
    cfg[WP_DC_DDNP + 3 * c + 2] = wp_zone_field(h, name);
  }
  cfg[WP_DC_PRE_EN] = wp_zone_field(h, "PRE_EN");
  cfg[WP_DC_START] = wp_zone_field(h, "START");
  cfg[WP_DC_PMEM] = wp_zone_field(h, "PMEM");
  cfg[WP_DC_SDET] = wp_zone_field(h, "SDET");
  cfg[WP_DC_SDEC] = wp_zone_field(h, "SDEC");
  cfg[WP_DC_FIRST] = first;
  cfg[WP_DC_BT_EN] = wp_zone_field(h, "BT_EN");
  cfg[WP_DC_BT_LEN] = wp_zone_field(h, "BT_LEN");
  cfg[WP_DC_NB] = wp_zone_field(h, "NB");
  cfg[WP_DC_MB] = wp_zone_field(h, "MB");
  cfg[WP_DC_PPER] = wp_zone_field(h, "PPER");
  cfg[WP_DC_CODED] = wp_zone_field(h, "CODED");
  for (int p = 0; p < WP_BT_POS; p++) cfg[WP_DC_BT_TABLE + p] = bt_table ? (int)bt_table[p] : 0;
}

void wp_zone_close(int h)
{
  if (!zone_of(h)) return;
  free(zone_handle[h]);
  zone_handle[h] = NULL;
}

#ifdef __cplusplus
}
#endif
