// ============================================================================
// check_header.c : register header offsets against the specification
// ============================================================================

#include <stdio.h>

#include "pa_lsr_regs.h"

// Values typed from the register map of the specification
_Static_assert(PA_ID == 0x0000u, "ID offset");
_Static_assert(PA_CTRL == 0x0008u, "CTRL offset");
_Static_assert(PA_LATCH_LEAD == 0x0020u, "LATCH_LEAD offset");
_Static_assert(PA_EYE_BASE(0) == 0x1000u, "eye 0 base");
_Static_assert(PA_EYE_BASE(1) == 0x2000u, "eye 1 base");
_Static_assert(PA_FALLBACK_COLOR == 0x02Cu, "FALLBACK_COLOR offset");
_Static_assert(PA_DITHER == 0x03Cu, "DITHER offset");
_Static_assert(PA_LAYER_CTRL(1) == 0x040u, "LAYER1_CTRL offset");
_Static_assert(PA_LAYER_SIZE(1) == 0x054u, "LAYER1_SIZE offset");
_Static_assert(PA_LAYER_CTRL(2) == 0x060u, "LAYER2_CTRL offset");
_Static_assert(PA_LAYER_SIZE(3) == 0x094u, "LAYER3_SIZE offset");
_Static_assert(PA_POSE_COEF(8) == 0x120u, "POSE_I offset");
_Static_assert(PA_POSE_I == 0x120u, "POSE_I offset");
_Static_assert(PA_POSE_COMMIT == 0x128u, "POSE_COMMIT offset");
_Static_assert(PA_POSE_LATCHED1 == 0x134u, "POSE_LATCHED1 offset");
_Static_assert(PA_IRQ_STATUS == 0x200u, "IRQ_STATUS offset");
_Static_assert(PA_CNT_CLEAR == 0x300u, "CNT_CLEAR offset");
_Static_assert(PA_CNT(PA_CNT_QUADS_OUT) == 0x44Cu, "QUADS_OUT offset");
_Static_assert(PA_DBG_ADDR_HI == 0x508u, "DBG_ADDR_HI offset");
_Static_assert(PA_DBG_DATA(7) == 0x53Cu, "DBG_DATA7 offset");
_Static_assert(PA_ID_RESET == 0x50414C53u, "ID reset");
_Static_assert(PA_DISP_HTOT_RESET == 780u, "DISP_HTOT reset");
_Static_assert(PA_LATCH_LEAD_RESET == 1560u, "LATCH_LEAD reset");
_Static_assert(PA_IRQ_POSE_OVERRUN_MASK == (1u << 5), "POSE_OVERRUN bit");
_Static_assert(PA_DBG_CTRL_ERR_MASK == (1u << 10), "DBG ERR bit");
_Static_assert(PA_MESH_CTRL_CELL_H_MASK == 0x007F0000u, "cell height field");

// Every mask must hold exactly its field placed at its shift
static int check_field(unsigned shift, unsigned mask, const char *name) {
  if (mask == 0u || ((mask >> shift) & 1u) == 0u || (mask & ((1u << shift) - 1u)) != 0u) {
    printf("check_header: %s mask does not start at its shift\n", name);
    return 1;
  }
  unsigned field = mask >> shift;
  if ((field & (field + 1u)) != 0u) {
    printf("check_header: %s mask is not contiguous\n", name);
    return 1;
  }
  return 0;
}

int main(void) {
  int errors = 0;
  errors += check_field(PA_CTRL_EYE1_EN_SHIFT, PA_CTRL_EYE1_EN_MASK, "EYE1_EN");
  errors += check_field(PA_SRC_SIZE_HEIGHT_SHIFT, PA_SRC_SIZE_HEIGHT_MASK, "SRC_SIZE height");
  errors += check_field(PA_RGB_B_SHIFT, PA_RGB_B_MASK, "RGB B");
  errors += check_field(PA_MESH_CTRL_CELL_W_SHIFT, PA_MESH_CTRL_CELL_W_MASK, "cell width");
  errors += check_field(PA_LAYER_POS_Y0_SHIFT, PA_LAYER_POS_Y0_MASK, "layer y0");
  errors += check_field(PA_POSE_LATCHED_SLICE_SHIFT, PA_POSE_LATCHED_SLICE_MASK, "latched slice");
  errors += check_field(PA_DBG_CTRL_TARGET_SHIFT, PA_DBG_CTRL_TARGET_MASK, "debug target");
  errors += check_field(PA_LATCH_LEAD_SHIFT, PA_LATCH_LEAD_MASK, "LATCH_LEAD");
  if (PA_FIELD_GET(0x00A50000u, PA_SRC_SIZE_HEIGHT_SHIFT, PA_SRC_SIZE_HEIGHT_MASK) != 0xA5u) {
    printf("check_header: PA_FIELD_GET\n");
    errors++;
  }
  if (PA_FIELD_SET(3u, PA_DBG_CTRL_TARGET_SHIFT, PA_DBG_CTRL_TARGET_MASK) != 0x30u) {
    printf("check_header: PA_FIELD_SET\n");
    errors++;
  }
  if (errors != 0) {
    printf("check_header: FAIL\n");
    return 1;
  }
  printf("check_header: PASS\n");
  return 0;
}
