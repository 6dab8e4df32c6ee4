/* Register header values for the bench */
#include "../../sw/wp_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Return one header value by index, or -1 past the end */
int tb_header_value(int index)
{
  static const unsigned int values[] = {
      WP_REG_ID,
      WP_REG_CTRL,
      WP_REG_CMD,
      WP_REG_STATUS,
      WP_REG_IRQ_STATUS,
      WP_REG_IRQ_ENABLE,
      WP_ZONE_SHADOW_BASE + WP_Z_FORMAT,
      WP_ZONE_SHADOW_BASE + WP_Z_DET,
      WP_ZONE_SHADOW_BASE + WP_Z_COND,
      WP_ZONE_SHADOW_BASE + WP_Z_SYNC,
      WP_ZONE_SHADOW_BASE + WP_Z_START,
      WP_ZONE_ACTIVE_BASE - WP_ZONE_SHADOW_BASE,
      WP_ZONE_RETRY_BASE - WP_ZONE_SHADOW_BASE,
      WP_REG_MET_EQ_ERR_SUM,
      WP_TBL_EDGE_BASE,
      WP_TBL_CODEBOOK_BASE,
      WP_TBL_BRANCH_BASE,
      WP_REG_EDGE_PARAM,
      WP_ID_VALUE,
      WP_CMD(WP_CMD_OP_OPEN, WP_TABLE_BRANCH, 1),
      WP_STATUS_BANK_OPEN(WP_TABLE_CODEBOOK, 1),
      WP_STATUS_TBLERR,
      WP_IRQ_TBLERR,
      WP_EDGE_LAYER_END | (5u << WP_EDGE_COLUMN_SHIFT) | 7u,
  };
  if (index < 0 || index >= (int)(sizeof(values) / sizeof(values[0]))) return -1;
  return (int)values[index];
}

#ifdef __cplusplus
}
#endif
