// ============================================================================
// pa_lsr_regs.h : Paita-LSR register map for software
// ============================================================================

#ifndef PA_LSR_REGS_H
#define PA_LSR_REGS_H

// ============================================================================
// Global registers
// ============================================================================
#define PA_ID                          0x0000u
#define PA_VERSION                     0x0004u
#define PA_CTRL                        0x0008u
#define PA_STATUS                      0x000Cu
#define PA_DISP_HACT                   0x0010u
#define PA_DISP_HTOT                   0x0014u
#define PA_DISP_VACT                   0x0018u
#define PA_DISP_VTOT                   0x001Cu
#define PA_LATCH_LEAD                  0x0020u

#define PA_ID_RESET                    0x50414C53u
#define PA_VERSION_RESET               0x00010000u
#define PA_CTRL_RESET                  0x00000000u
#define PA_STATUS_RESET                0x00000000u
#define PA_DISP_HACT_RESET             768u
#define PA_DISP_HTOT_RESET             780u
#define PA_DISP_VACT_RESET             3072u
#define PA_DISP_VTOT_RESET             3100u
#define PA_LATCH_LEAD_RESET            1560u

#define PA_VERSION_MINOR_SHIFT         0u
#define PA_VERSION_MINOR_MASK          0x0000FFFFu
#define PA_VERSION_MAJOR_SHIFT         16u
#define PA_VERSION_MAJOR_MASK          0xFFFF0000u

#define PA_CTRL_DISP_EN_SHIFT          0u
#define PA_CTRL_DISP_EN_MASK           0x00000001u
#define PA_CTRL_EYE0_EN_SHIFT          1u
#define PA_CTRL_EYE0_EN_MASK           0x00000002u
#define PA_CTRL_EYE1_EN_SHIFT          2u
#define PA_CTRL_EYE1_EN_MASK           0x00000004u

#define PA_STATUS_DISP_RUNNING_SHIFT   0u
#define PA_STATUS_DISP_RUNNING_MASK    0x00000001u
#define PA_STATUS_EYE0_FRAME_SHIFT     1u
#define PA_STATUS_EYE0_FRAME_MASK      0x00000002u
#define PA_STATUS_EYE1_FRAME_SHIFT     2u
#define PA_STATUS_EYE1_FRAME_MASK      0x00000004u

#define PA_DISP_HACT_SHIFT             0u
#define PA_DISP_HACT_MASK              0x000003FFu
#define PA_DISP_HTOT_SHIFT             0u
#define PA_DISP_HTOT_MASK              0x00000FFFu
#define PA_DISP_VACT_SHIFT             0u
#define PA_DISP_VACT_MASK              0x00000FFFu
#define PA_DISP_VTOT_SHIFT             0u
#define PA_DISP_VTOT_MASK              0x00000FFFu
#define PA_LATCH_LEAD_SHIFT            0u
#define PA_LATCH_LEAD_MASK             0x00001FFFu

// ============================================================================
// Per-eye register blocks
// ============================================================================
#define PA_EYES                        2u
#define PA_EYE_BASE(e)                 (0x1000u * ((e) + 1u))

// Shadow set
#define PA_COMMIT                      0x000u
#define PA_PREFETCH                    0x004u
#define PA_EB_BASE_LO                  0x010u
#define PA_EB_BASE_HI                  0x014u
#define PA_HDR_BASE_LO                 0x018u
#define PA_HDR_BASE_HI                 0x01Cu
#define PA_SRC_SIZE                    0x020u
#define PA_BORDER_MODE                 0x024u
#define PA_BORDER_COLOR                0x028u
#define PA_FALLBACK_COLOR              0x02Cu
#define PA_MESH_BASE_LO                0x030u
#define PA_MESH_BASE_HI                0x034u
#define PA_MESH_CTRL                   0x038u
#define PA_DITHER                      0x03Cu

// Layer l from 1 to 3
#define PA_LAYERS                      3u
#define PA_LAYER_BLOCK(l)              (0x040u + 0x20u * ((l) - 1u))
#define PA_LAYER_CTRL(l)               (PA_LAYER_BLOCK(l) + 0x00u)
#define PA_LAYER_BASE_LO(l)            (PA_LAYER_BLOCK(l) + 0x04u)
#define PA_LAYER_BASE_HI(l)            (PA_LAYER_BLOCK(l) + 0x08u)
#define PA_LAYER_STRIDE(l)             (PA_LAYER_BLOCK(l) + 0x0Cu)
#define PA_LAYER_POS(l)                (PA_LAYER_BLOCK(l) + 0x10u)
#define PA_LAYER_SIZE(l)               (PA_LAYER_BLOCK(l) + 0x14u)

#define PA_SHADOW_RESET                0x00000000u

#define PA_COMMIT_SHIFT                0u
#define PA_COMMIT_MASK                 0x00000001u

#define PA_PREFETCH_LEAD_SHIFT         0u
#define PA_PREFETCH_LEAD_MASK          0x0000000Fu
#define PA_PREFETCH_RESET              0x00000004u

#define PA_BASE_LO_SHIFT               0u
#define PA_BASE_HI_SHIFT               0u
#define PA_BASE_HI_MASK                0x000000FFu
#define PA_EB_BASE_LO_MASK             0xFFFFFF00u
#define PA_HDR_BASE_LO_MASK            0xFFFFFFE0u
#define PA_MESH_BASE_LO_MASK           0xFFFFFFE0u
#define PA_LAYER_BASE_LO_MASK          0xFFFFFFE0u

#define PA_SRC_SIZE_WIDTH_SHIFT        0u
#define PA_SRC_SIZE_WIDTH_MASK         0x00001FFFu
#define PA_SRC_SIZE_HEIGHT_SHIFT       16u
#define PA_SRC_SIZE_HEIGHT_MASK        0x1FFF0000u

#define PA_BORDER_MODE_SHIFT           0u
#define PA_BORDER_MODE_MASK            0x00000001u
#define PA_BORDER_MODE_CLAMP           0u
#define PA_BORDER_MODE_COLOR           1u

// RGB 10:10:10 in BORDER_COLOR and FALLBACK_COLOR
#define PA_RGB_R_SHIFT                 0u
#define PA_RGB_R_MASK                  0x000003FFu
#define PA_RGB_G_SHIFT                 10u
#define PA_RGB_G_MASK                  0x000FFC00u
#define PA_RGB_B_SHIFT                 20u
#define PA_RGB_B_MASK                  0x3FF00000u

#define PA_MESH_CTRL_EN_SHIFT          0u
#define PA_MESH_CTRL_EN_MASK           0x00000001u
#define PA_MESH_CTRL_CELL_W_SHIFT      8u
#define PA_MESH_CTRL_CELL_W_MASK       0x00007F00u
#define PA_MESH_CTRL_CELL_H_SHIFT      16u
#define PA_MESH_CTRL_CELL_H_MASK       0x007F0000u

#define PA_DITHER_SHIFT                0u
#define PA_DITHER_MASK                 0x00000003u
#define PA_DITHER_10BIT                0u
#define PA_DITHER_8BIT                 1u
#define PA_DITHER_6BIT                 2u

#define PA_LAYER_CTRL_EN_SHIFT         0u
#define PA_LAYER_CTRL_EN_MASK          0x00000001u
#define PA_LAYER_STRIDE_SHIFT          0u
#define PA_LAYER_STRIDE_MASK           0x0000FFE0u
#define PA_LAYER_POS_QX0_SHIFT         0u
#define PA_LAYER_POS_QX0_MASK          0x000003FFu
#define PA_LAYER_POS_Y0_SHIFT          16u
#define PA_LAYER_POS_Y0_MASK           0x0FFF0000u
#define PA_LAYER_SIZE_QW_SHIFT         0u
#define PA_LAYER_SIZE_QW_MASK          0x000003FFu
#define PA_LAYER_SIZE_H_SHIFT          16u
#define PA_LAYER_SIZE_H_MASK           0x0FFF0000u

// Pose mailbox, coefficient k from 0 (a) to 8 (i)
#define PA_POSE_COEFS                  9u
#define PA_POSE_COEF(k)                (0x100u + 4u * (k))
#define PA_POSE_A                      0x100u
#define PA_POSE_B                      0x104u
#define PA_POSE_C                      0x108u
#define PA_POSE_D                      0x10Cu
#define PA_POSE_E                      0x110u
#define PA_POSE_F                      0x114u
#define PA_POSE_G                      0x118u
#define PA_POSE_H                      0x11Cu
#define PA_POSE_I                      0x120u
#define PA_POSE_TAG                    0x124u
#define PA_POSE_COMMIT                 0x128u
#define PA_POSE_COMMITTED              0x12Cu
#define PA_POSE_LATCHED0               0x130u
#define PA_POSE_LATCHED1               0x134u

#define PA_POSE_UNITY                  0x00010000u
#define PA_POSE_A_RESET                PA_POSE_UNITY
#define PA_POSE_E_RESET                PA_POSE_UNITY
#define PA_POSE_I_RESET                PA_POSE_UNITY
#define PA_POSE_OTHER_RESET            0x00000000u

#define PA_POSE_TAG_SHIFT              0u
#define PA_POSE_TAG_MASK               0x0000FFFFu
#define PA_POSE_COMMIT_SHIFT           0u
#define PA_POSE_COMMIT_MASK            0x00000001u
#define PA_POSE_LATCHED_TAG_SHIFT      0u
#define PA_POSE_LATCHED_TAG_MASK       0x0000FFFFu
#define PA_POSE_LATCHED_SLICE_SHIFT    16u
#define PA_POSE_LATCHED_SLICE_MASK     0x00FF0000u
#define PA_POSE_LATCHED_VALID_SHIFT    31u
#define PA_POSE_LATCHED_VALID_MASK     0x80000000u

// Interrupts
#define PA_IRQ_STATUS                  0x200u
#define PA_IRQ_ENABLE                  0x204u
#define PA_IRQ_RESET                   0x00000000u

#define PA_IRQ_UNDERFLOW_SHIFT         0u
#define PA_IRQ_UNDERFLOW_MASK          0x00000001u
#define PA_IRQ_TILE_ERR_SHIFT          1u
#define PA_IRQ_TILE_ERR_MASK           0x00000002u
#define PA_IRQ_HDR_ERR_SHIFT           2u
#define PA_IRQ_HDR_ERR_MASK            0x00000004u
#define PA_IRQ_MESH_ERR_SHIFT          3u
#define PA_IRQ_MESH_ERR_MASK           0x00000008u
#define PA_IRQ_LAYER_ERR_SHIFT         4u
#define PA_IRQ_LAYER_ERR_MASK          0x00000010u
#define PA_IRQ_POSE_OVERRUN_SHIFT      5u
#define PA_IRQ_POSE_OVERRUN_MASK       0x00000020u
#define PA_IRQ_FRAME_START_SHIFT       6u
#define PA_IRQ_FRAME_START_MASK        0x00000040u
#define PA_IRQ_SLICE_LATCH_SHIFT       7u
#define PA_IRQ_SLICE_LATCH_MASK        0x00000080u

// Counters
#define PA_CNT_CLEAR                   0x300u
#define PA_CNT_CLEAR_SHIFT             0u
#define PA_CNT_CLEAR_MASK              0x00000001u
#define PA_COUNTERS                    32u
#define PA_CNT(k)                      (0x400u + 4u * (k))
#define PA_CNT_RESET                   0x00000000u

#define PA_CNT_FRAMES                  0u
#define PA_CNT_ABORTS                  1u
#define PA_CNT_UNDERFLOWS              2u
#define PA_CNT_UNDERFLOW_PIXELS        3u
#define PA_CNT_TILE_ERRORS             4u
#define PA_CNT_HDR_ERRORS              5u
#define PA_CNT_MESH_ERRORS             6u
#define PA_CNT_LAYER_ERRORS            7u
#define PA_CNT_POSE_OVERRUNS           8u
#define PA_CNT_TILE_READS              9u
#define PA_CNT_TILE_BEATS              10u
#define PA_CNT_HDR_READS               11u
#define PA_CNT_MESH_BEATS              12u
#define PA_CNT_LAYER_BEATS             13u
#define PA_CNT_LOOKUPS                 14u
#define PA_CNT_MISSES                  15u
#define PA_CNT_PREFETCH_FILLS          16u
#define PA_CNT_LOOKUP_STALLS           17u
#define PA_CNT_TICKET_WAITS            18u
#define PA_CNT_QUADS_OUT               19u
#define PA_CNT_PF_LOOKUPS              20u
#define PA_CNT_PF_DUPLICATES           21u
#define PA_CNT_PF_LATE                 22u
#define PA_CNT_PF_RETRIES              23u
#define PA_CNT_PF_RETRY_LOST           24u

// Debug window
#define PA_DBG_CTRL                    0x500u
#define PA_DBG_ADDR_LO                 0x504u
#define PA_DBG_ADDR_HI                 0x508u
#define PA_DBG_WORDS                   8u
#define PA_DBG_DATA(k)                 (0x520u + 4u * (k))
#define PA_DBG_RESET                   0x00000000u

#define PA_DBG_CTRL_START_SHIFT        0u
#define PA_DBG_CTRL_START_MASK         0x00000001u
#define PA_DBG_CTRL_TARGET_SHIFT       4u
#define PA_DBG_CTRL_TARGET_MASK        0x00000030u
#define PA_DBG_CTRL_BUSY_SHIFT         8u
#define PA_DBG_CTRL_BUSY_MASK          0x00000100u
#define PA_DBG_CTRL_DONE_SHIFT         9u
#define PA_DBG_CTRL_DONE_MASK          0x00000200u
#define PA_DBG_CTRL_ERR_SHIFT          10u
#define PA_DBG_CTRL_ERR_MASK           0x00000400u
#define PA_DBG_ADDR_HI_MASK            0x000000FFu

#define PA_DBG_TARGET_MEMORY           0u
#define PA_DBG_TARGET_TILE_STORE       1u
#define PA_DBG_TARGET_DIRECTORY        2u
#define PA_DBG_TARGET_HDR_CACHE        3u

// Field helpers
#define PA_FIELD_GET(value, shift, mask)  (((value) & (mask)) >> (shift))
#define PA_FIELD_SET(field, shift, mask)  (((field) << (shift)) & (mask))

#endif  // PA_LSR_REGS_H
