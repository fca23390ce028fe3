/* Jacinth-VENC register map */

#ifndef JV_REGS_H
#define JV_REGS_H

/* Register offsets in bytes */
#define JV_ID                 0x000u
#define JV_BUILD              0x004u
#define JV_CTRL               0x008u
#define JV_STATUS             0x00Cu
#define JV_IRQ_STATUS         0x010u
#define JV_IRQ_ENABLE         0x014u
#define JV_ERR_CAUSE          0x018u
#define JV_ERR_ADDR_LO        0x01Cu
#define JV_ERR_ADDR_HI        0x020u
#define JV_MD_BUDGET          0x030u
#define JV_RC_LIMITS          0x034u
#define JV_PIC_SIZE           0x040u
#define JV_PIC_CTRL           0x044u
#define JV_PIC_QP             0x048u
#define JV_PIC_BITS           0x04Cu
#define JV_SRC_LUMA_LO        0x050u
#define JV_SRC_LUMA_HI        0x054u
#define JV_SRC_CHROMA_LO      0x058u
#define JV_SRC_CHROMA_HI      0x05Cu
#define JV_REF_LUMA_LO        0x060u
#define JV_REF_LUMA_HI        0x064u
#define JV_REF_CHROMA_LO      0x068u
#define JV_REF_CHROMA_HI      0x06Cu
#define JV_REC_LUMA_LO        0x070u
#define JV_REC_LUMA_HI        0x074u
#define JV_REC_CHROMA_LO      0x078u
#define JV_REC_CHROMA_HI      0x07Cu
#define JV_SIDE_LO            0x080u
#define JV_SIDE_HI            0x084u
#define JV_SRC_STRIDE         0x088u
#define JV_REF_STRIDE         0x08Cu
#define JV_REC_STRIDE         0x090u
#define JV_CMD                0x0A0u
#define JV_STAGE_LAST(n)      (0x0C0u + 4u * (unsigned)(n))
#define JV_STAGE_MAX(n)       (0x0E0u + 4u * (unsigned)(n))
#define JV_MD_PASSES          0x100u
#define JV_PIC_DONE_COUNT     0x108u
#define JV_CTU_DONE_COUNT     0x10Cu

/* Reset and fixed values */
#define JV_ID_VALUE           0x4A560001u
#define JV_QUEUE_DEPTH        4u
#define JV_MD_BUDGET_RESET    2900u
#define JV_MD_BUDGET_MAX      2900u
#define JV_RC_LIMITS_RESET    0x00023374u

/* Stage numbers of STAGE_LAST and STAGE_MAX */
#define JV_STAGE_LOAD         0u
#define JV_STAGE_SEARCH       1u
#define JV_STAGE_REFINE       2u
#define JV_STAGE_DECIDE       3u
#define JV_STAGE_RECON        4u
#define JV_STAGES             5u

/* BUILD */
#define JV_BUILD_STREAM_SHIFT        0u
#define JV_BUILD_STREAM_MASK         0x00000001u
#define JV_BUILD_QUEUE_DEPTH_SHIFT   8u
#define JV_BUILD_QUEUE_DEPTH_MASK    0x0000FF00u

/* CTRL */
#define JV_CTRL_ABORT_SHIFT          0u
#define JV_CTRL_ABORT_MASK           0x00000001u
#define JV_CTRL_STATS_CLEAR_SHIFT    1u
#define JV_CTRL_STATS_CLEAR_MASK     0x00000002u

/* STATUS */
#define JV_STATUS_BUSY_SHIFT         0u
#define JV_STATUS_BUSY_MASK          0x00000001u
#define JV_STATUS_ABORTING_SHIFT     1u
#define JV_STATUS_ABORTING_MASK      0x00000002u
#define JV_STATUS_REF_VALID_SHIFT    2u
#define JV_STATUS_REF_VALID_MASK     0x00000004u
#define JV_STATUS_FORCED_INTRA_SHIFT 3u
#define JV_STATUS_FORCED_INTRA_MASK  0x00000008u
#define JV_STATUS_QUEUE_LEVEL_SHIFT  4u
#define JV_STATUS_QUEUE_LEVEL_MASK   0x00000070u
#define JV_STATUS_PIC_INDEX_SHIFT    8u
#define JV_STATUS_PIC_INDEX_MASK     0x0000FF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define JV_IRQ_FRAME_DONE_SHIFT      0u
#define JV_IRQ_FRAME_DONE_MASK       0x00000001u
#define JV_IRQ_ERROR_SHIFT           1u
#define JV_IRQ_ERROR_MASK            0x00000002u
#define JV_IRQ_ABORT_DONE_SHIFT      2u
#define JV_IRQ_ABORT_DONE_MASK       0x00000004u

/* ERR_CAUSE */
#define JV_ERR_AXI_READ_SHIFT        0u
#define JV_ERR_AXI_READ_MASK         0x00000001u
#define JV_ERR_AXI_WRITE_SHIFT       1u
#define JV_ERR_AXI_WRITE_MASK        0x00000002u
#define JV_ERR_LINE_LENGTH_SHIFT     2u
#define JV_ERR_LINE_LENGTH_MASK      0x00000004u
#define JV_ERR_EARLY_SOF_SHIFT       3u
#define JV_ERR_EARLY_SOF_MASK        0x00000008u
#define JV_ERR_BITS_SHIFT            4u
#define JV_ERR_BITS_MASK             0x00000010u

/* ERR_ADDR_HI and the HI word of every base address */
#define JV_ADDR_HI_SHIFT             0u
#define JV_ADDR_HI_MASK              0x000000FFu

/* MD_BUDGET */
#define JV_MD_BUDGET_CYCLES_SHIFT    0u
#define JV_MD_BUDGET_CYCLES_MASK     0x00000FFFu

/* RC_LIMITS, QP fields are signed 7 bits */
#define JV_RC_LIMITS_QP_MIN_SHIFT    0u
#define JV_RC_LIMITS_QP_MIN_MASK     0x0000007Fu
#define JV_RC_LIMITS_QP_MAX_SHIFT    8u
#define JV_RC_LIMITS_QP_MAX_MASK     0x00007F00u
#define JV_RC_LIMITS_QP_STEP_SHIFT   16u
#define JV_RC_LIMITS_QP_STEP_MASK    0x000F0000u

/* PIC_SIZE */
#define JV_PIC_SIZE_WIDTH_SHIFT      0u
#define JV_PIC_SIZE_WIDTH_MASK       0x00000FFFu
#define JV_PIC_SIZE_HEIGHT_SHIFT     16u
#define JV_PIC_SIZE_HEIGHT_MASK      0x0FFF0000u

/* PIC_CTRL */
#define JV_PIC_CTRL_TYPE_SHIFT           0u
#define JV_PIC_CTRL_TYPE_MASK            0x00000001u
#define JV_PIC_CTRL_TEN_BIT_SHIFT        1u
#define JV_PIC_CTRL_TEN_BIT_MASK         0x00000002u
#define JV_PIC_CTRL_REF_COMPLETE_SHIFT   2u
#define JV_PIC_CTRL_REF_COMPLETE_MASK    0x00000004u
#define JV_PIC_CTRL_REFRESH_SHIFT        3u
#define JV_PIC_CTRL_REFRESH_MASK         0x00000008u
#define JV_PIC_CTRL_RATE_CONTROL_SHIFT   4u
#define JV_PIC_CTRL_RATE_CONTROL_MASK    0x00000010u
#define JV_PIC_CTRL_REFRESH_COLUMN_SHIFT 16u
#define JV_PIC_CTRL_REFRESH_COLUMN_MASK  0x003F0000u
#define JV_PIC_CTRL_REFRESH_WIDTH_SHIFT  24u
#define JV_PIC_CTRL_REFRESH_WIDTH_MASK   0x0F000000u
#define JV_PIC_TYPE_I                    0u
#define JV_PIC_TYPE_P                    1u

/* PIC_QP, signed 7 bits */
#define JV_PIC_QP_SHIFT              0u
#define JV_PIC_QP_MASK               0x0000007Fu

/* SRC_STRIDE, REF_STRIDE and REC_STRIDE */
#define JV_STRIDE_LUMA_SHIFT         0u
#define JV_STRIDE_LUMA_MASK          0x0000FFFFu
#define JV_STRIDE_CHROMA_SHIFT       16u
#define JV_STRIDE_CHROMA_MASK        0xFFFF0000u

/* CMD */
#define JV_CMD_PUSH_SHIFT            0u
#define JV_CMD_PUSH_MASK             0x00000001u

/* STAGE_LAST and STAGE_MAX */
#define JV_STAGE_CYCLES_SHIFT        0u
#define JV_STAGE_CYCLES_MASK         0x0000FFFFu

/* MD_PASSES */
#define JV_MD_PASSES_PASS1_SHIFT     0u
#define JV_MD_PASSES_PASS1_MASK      0x000003FFu
#define JV_MD_PASSES_PASS2_SHIFT     10u
#define JV_MD_PASSES_PASS2_MASK      0x000FFC00u
#define JV_MD_PASSES_PASS3_SHIFT     20u
#define JV_MD_PASSES_PASS3_MASK      0x3FF00000u

/* Field access */
#define JV_FIELD_GET(value, field)   (((value) & field##_MASK) >> field##_SHIFT)
#define JV_FIELD_SET(value, field)   (((unsigned)(value) << field##_SHIFT) & field##_MASK)

#endif
