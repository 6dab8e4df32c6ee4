/* Detector decision store */
#include <string.h>

#include "../model/wp_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PATH_SLOTS 4
#define PATH_MISSING 2
#define PATH_TWICE 3

static unsigned char path_bit[PATH_SLOTS][WP_CW_BITS_MAX];
static int path_extra[PATH_SLOTS];

/* Forget the decisions of a slot as its next pass starts */
void wp_det_path_clear(int slot)
{
  if (slot < 0 || slot >= PATH_SLOTS) return;
  memset(path_bit[slot], PATH_MISSING, sizeof(path_bit[slot]));
  path_extra[slot] = 0;
}

/* Record one emitted decision, marking a bit decided twice */
void wp_det_path_bit(int slot, int position, int bit)
{
  if (slot < 0 || slot >= PATH_SLOTS) return;
  if (position < 0 || position >= WP_CW_BITS_MAX) {
    path_extra[slot]++;
    return;
  }
  path_bit[slot][position] = path_bit[slot][position] == PATH_MISSING ? (unsigned char)(bit & 1)
                                                                       : PATH_TWICE;
}

/* Decision of a bit: 0 or 1, 2 if never emitted, 3 if emitted twice */
int wp_det_path_get(int slot, int position)
{
  if (slot < 0 || slot >= PATH_SLOTS || position < 0 || position >= WP_CW_BITS_MAX)
    return PATH_MISSING;
  return path_bit[slot][position];
}

/* Decisions that fell outside the codeword store */
int wp_det_path_extra(int slot)
{
  return slot >= 0 && slot < PATH_SLOTS ? path_extra[slot] : 0;
}

#ifdef __cplusplus
}
#endif
