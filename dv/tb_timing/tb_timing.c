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
int tb_ch_open(int seed, int kind, double density, double ratio, double offset, double phase,
               double snr_db)
{
  if (channel >= 0)
    wp_ch_close(channel);
  channel = wp_ch_open((unsigned int)seed);
  if (channel < 0)
    return -1;
  wp_ch_set(channel, WP_CHP_KIND, (double)kind);
  wp_ch_set(channel, WP_CHP_DENSITY, density);
  wp_ch_set(channel, WP_CHP_RATIO, ratio);
  wp_ch_set(channel, WP_CHP_FREQ_OFFSET, offset);
  wp_ch_set(channel, WP_CHP_PHASE, phase);
  if (snr_db >= 100.0)
    wp_ch_set(channel, WP_CHP_NOISELESS, 1.0);
  else
    wp_ch_set(channel, WP_CHP_SNR_DB, snr_db);
  sample_count = 0;
  sample_next = 0;
  return 0;
}

/* Set one channel parameter of the open channel, such as its asymmetry */
int tb_ch_set(int param, double value)
{
  return wp_ch_set(channel, param, value);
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

/* Equalizer register taps for a channel and a target, tap i at bits 8i+7:8i */
long long tb_eq_taps(int kind, double density, int amplitude, int g0, int g1, int g2, int g3, int g4)
{
  int target[5] = {g0, g1, g2, g3, g4};
  int taps[10];
  unsigned long long word = 0;
  int i;

  if (wp_eq_design(kind, density, (double)amplitude, target, taps) < 0)
    return -1;
  for (i = 0; i < 8; i++)
    word |= (unsigned long long)(taps[i] & 0xff) << (8 * i);
  return (long long)word;
}

/* Upper two equalizer register taps, tap 8 in bits 7:0 */
int tb_eq_taps_high(int kind, double density, int amplitude, int g0, int g1, int g2, int g3, int g4)
{
  int target[5] = {g0, g1, g2, g3, g4};
  int taps[10];

  if (wp_eq_design(kind, density, (double)amplitude, target, taps) < 0)
    return -1;
  return (taps[8] & 0xff) | ((taps[9] & 0xff) << 8);
}

/* Cursor delay in bits of the equalizer design for a channel and a target */
int tb_eq_delay(int kind, double density, int amplitude, int g0, int g1, int g2, int g3, int g4)
{
  int target[5] = {g0, g1, g2, g3, g4};
  int taps[10];
  double gains[10];
  int delay;

  if (wp_eq_design_real(kind, density, (double)amplitude, target, taps, gains, &delay) < 0)
    return -1;
  return delay;
}

/* RMS of the preamble at the bit centres for a channel */
double tb_preamble_rms(int kind, double density, int amplitude)
{
  return wp_preamble_rms(kind, density, (double)amplitude);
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
