/* Zone file settings of the model's own programs */
#ifndef WP_ZONE_SETTINGS_H
#define WP_ZONE_SETTINGS_H

#include "wp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Channel lines of a zone file */
enum { WP_ZS_DENSITY, WP_ZS_ADC_SCALE, WP_ZS_DC_FRAC, WP_ZS_JITTER_FRAC, WP_ZS_KIND, WP_ZS_LINES };

/* Front-end fields (WP_FC_* indices, unnamed ones zero), channel values (-1 when absent, CH_KIND
   as WP_CH_TANH, WP_CH_LORENTZ or -1), how often each channel line was read and how many field
   lines were read against the number of fields */
typedef struct {
  int fe_cfg[WP_FC_COUNT];
  double channel[WP_ZS_LINES];
  int line_count[WP_ZS_LINES];
  int fields_seen, fields_total;
} wp_zone_settings_t;

/* Read a zone file, KEY VALUE a line; returns -1 when it cannot be opened */
int wp_zone_settings(const char *path, wp_zone_settings_t *zone);

#ifdef __cplusplus
}
#endif

#endif
