/* Windowed-sinc interpolation weights */
#ifndef WP_SINC_H
#define WP_SINC_H

#include <math.h>

#define WP_SINC_TAPS 8
#define WP_SINC_PI 3.14159265358979323846

/* Unrounded weights of the interpolator's window at a fractional delay, the sinc stretched by a
   factor */
static inline void wp_sinc_weights(double mu, double stretch, double *w)
{
  double total = 0.0;
  int q;

  for (q = 0; q < WP_SINC_TAPS; q++) {
    double d = q - 3 - mu, x = d / stretch;
    double sinc = fabs(x) < 1e-12 ? 1.0 : sin(WP_SINC_PI * x) / (WP_SINC_PI * x);
    w[q] = sinc * (0.5 + 0.5 * cos(WP_SINC_PI * d / 4.0));
    total += w[q];
  }
  for (q = 0; q < WP_SINC_TAPS; q++)
    w[q] /= total;
}

#endif
