/* Zone settings files */
#ifndef WP_ZONE_H
#define WP_ZONE_H

#ifdef __cplusplus
extern "C" {
#endif

/* Channel lines of a zone file */
#define WP_ZC_KIND 0
#define WP_ZC_DENSITY 1
#define WP_ZC_RATE 2
#define WP_ZC_ADC_SCALE 3
#define WP_ZC_SNR_DB 4
#define WP_ZC_DC_FRAC 5
#define WP_ZC_JITTER_FRAC 6
#define WP_ZC_GATE_LEAD 7
#define WP_ZC_COUNT 8

/* Read a zone file; returns a handle, or -1 with a message on stderr */
int wp_zone_open(const char *path);
/* Value of a register field by its name, for example "AGC_TGT" or "EQ_TAP4" */
int wp_zone_field(int h, const char *name);
/* Value of a channel line by its name, for example "CH_ADC_SCALE" */
double wp_zone_channel(int h, const char *name);
/* Zone register word at its offset in the zone set (0x00 to 0x6C) */
int wp_zone_reg(int h, int offset);
/* Front-end model settings (WP_FC_* indices) */
void wp_zone_fe_cfg(int h, int *cfg);
/* Detector model settings (WP_DC_* indices) for a pass; bt_table may be NULL */
void wp_zone_det_cfg(int h, int first, const unsigned int *bt_table, int *cfg);
/* Release a handle */
void wp_zone_close(int h);

/* Number of register fields and the name of field i, for writers */
int wp_zone_field_count(void);
const char *wp_zone_field_name(int i);

#ifdef __cplusplus
}
#endif

#endif
