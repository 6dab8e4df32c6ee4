/* Zone file settings of the model's own programs */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "wp_zone_settings.h"

int wp_zone_settings(const char *path, wp_zone_settings_t *zone)
{
  static const struct {
    const char *key;
    int index;
  } fields[] = {
      {"DC_SHIFT", WP_FC_DC_SHIFT}, {"MRA", WP_FC_MRA},           {"STEP", WP_FC_STEP},
      {"KP_ACQ", WP_FC_KP_ACQ},     {"KI_ACQ", WP_FC_KI_ACQ},     {"KP_TRK", WP_FC_KP_TRK},
      {"KI_TRK", WP_FC_KI_TRK},     {"ACQ_LEN", WP_FC_ACQ_LEN},   {"AGC_TGT", WP_FC_AGC_TGT},
      {"AGC_SHIFT", WP_FC_AGC_SHIFT}, {"EQ_MU", WP_FC_EQ_MU},     {"EQ_FREEZE", WP_FC_EQ_FREEZE},
      {"EQ_TAP0", WP_FC_EQ_TAP0},   {"EQ_TAP1", WP_FC_EQ_TAP0 + 1}, {"EQ_TAP2", WP_FC_EQ_TAP0 + 2},
      {"EQ_TAP3", WP_FC_EQ_TAP0 + 3}, {"EQ_TAP4", WP_FC_EQ_TAP0 + 4}, {"EQ_TAP5", WP_FC_EQ_TAP0 + 5},
      {"EQ_TAP6", WP_FC_EQ_TAP0 + 6}, {"EQ_TAP7", WP_FC_EQ_TAP0 + 7}, {"EQ_TAP8", WP_FC_EQ_TAP0 + 8},
      {"EQ_TAP9", WP_FC_EQ_TAP0 + 9}, {"TARGET_G0", WP_FC_G0},    {"TARGET_G1", WP_FC_G0 + 1},
      {"TARGET_G2", WP_FC_G0 + 2},  {"TARGET_G3", WP_FC_G0 + 3},  {"TARGET_G4", WP_FC_G0 + 4},
      {"PRE_LEN", WP_FC_PRE_LEN},   {"SYNC_PRI", WP_FC_SYNC_PRI}, {"SYNC_BAK", WP_FC_SYNC_BAK},
      {"SYNC_TOL", WP_FC_SYNC_TOL}, {"SYNC_WIN", WP_FC_SYNC_WIN}, {"BAK_OFF", WP_FC_BAK_OFF},
      {"LEAD", WP_FC_LEAD},         {"NB", WP_FC_NB},             {"BLC_SHIFT", WP_FC_BLC_SHIFT},
      {"EQ_GEAR", WP_FC_EQ_GEAR},   {"EQ_GLEN", WP_FC_EQ_GLEN},   {"MRK_LEN", WP_FC_MRK_LEN}};
  static const char *lines[WP_ZS_LINES] = {"CH_DENSITY", "CH_ADC_SCALE", "CH_DC_FRAC",
                                           "CH_JITTER_FRAC", "CH_KIND"};
  int field_count = (int)(sizeof(fields) / sizeof(fields[0])), f;
  char line[256], key[64], value[64];
  FILE *in = fopen(path, "r");

  if (!in)
    return -1;
  memset(zone, 0, sizeof(*zone));
  for (f = 0; f < WP_ZS_LINES; f++)
    zone->channel[f] = -1.0;
  zone->fields_total = field_count;

  /* Match each line against the channel lines and the front-end fields */
  while (fgets(line, sizeof(line), in)) {
    if (line[0] == '#' || sscanf(line, "%63s %63s", key, value) != 2)
      continue;
    for (f = 0; f < WP_ZS_LINES; f++)
      if (strcmp(key, lines[f]) == 0) {
        if (f == WP_ZS_KIND)
          zone->channel[f] = strcmp(value, "lorentz") == 0 ? WP_CH_LORENTZ
                             : strcmp(value, "tanh") == 0  ? WP_CH_TANH
                                                           : -1;
        else
          zone->channel[f] = atof(value);
        zone->line_count[f]++;
      }
    for (f = 0; f < field_count; f++)
      if (strcmp(key, fields[f].key) == 0) {
        zone->fe_cfg[fields[f].index] = (int)strtol(value, NULL, 0);
        zone->fields_seen++;
      }
  }
  fclose(in);
  return 0;
}
