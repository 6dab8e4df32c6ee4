/* Timing bench channel and model access */
#include <stdlib.h>
#include <string.h>
#include "wp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SAMPLE_BUF 4096

static int channel = -1;
static char samples[SAMPLE_BUF];
static int sample_count;
static int sample_next;
static int model = -1;
static int model_cfg[WP_FC_COUNT];
static int model_out[WP_FO_COUNT];

/* Open a channel for one trial with the given rate, offset and phase */
int tb_ch_open(int seed, double ratio, double offset, double phase, double snr_db)
{
  if (channel >= 0)
    wp_ch_close(channel);
  channel = wp_ch_open((unsigned int)seed);
  if (channel < 0)
    return -1;
  wp_ch_set(channel, WP_CHP_RATIO, ratio);
  wp_ch_set(channel, WP_CHP_FREQ_OFFSET, offset);
  wp_ch_set(channel, WP_CHP_PHASE, phase);
  wp_ch_set(channel, WP_CHP_SNR_DB, snr_db);
  sample_count = 0;
  sample_next = 0;
  return 0;
}

/* Append one NRZ bit */
int tb_ch_push(int bit)
{
  char b = (char)(bit & 1);
  return wp_ch_push(channel, &b, 1);
}

/* Next ADC sample, or -100 when the pushed bits do not yet determine it */
int tb_ch_sample(void)
{
  if (sample_next == sample_count) {
    sample_count = wp_ch_pull(channel, samples, SAMPLE_BUF);
    sample_next = 0;
    if (sample_count == 0)
      return -100;
  }
  return samples[sample_next++];
}

/* Reset the front-end model */
int tb_fe_open(void)
{
  if (model >= 0)
    wp_fe_close(model);
  model = wp_fe_open();
  return model;
}

/* Set the model settings from fe_cfg given as 32-bit words */
void tb_fe_cfg(const int *words)
{
  wp_fe_cfg_from_words((const unsigned int *)words, model_cfg);
}

/* Advance the model by one cycle */
int tb_fe_cycle(int adc_word, int rgate)
{
  return wp_fe_cycle(model, model_cfg, adc_word, rgate, model_out);
}

/* One model output of the last cycle */
int tb_fe_out(int index)
{
  return model_out[index];
}

#ifdef __cplusplus
}
#endif
