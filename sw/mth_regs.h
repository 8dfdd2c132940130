#ifndef MTH_REGS_H
#define MTH_REGS_H

/* SCALAR REGISTERS */
#define MTH_ID_OFFSET          0x000u
#define MTH_BUILD_OFFSET       0x004u
#define MTH_CTRL_OFFSET        0x008u
#define MTH_CMD_OFFSET         0x00Cu
#define MTH_STATUS_OFFSET      0x010u
#define MTH_BLOCK_COUNT_OFFSET 0x014u
#define MTH_CONFIG_OFFSET      0x018u
#define MTH_ALIGN_OFFSET       0x01Cu
#define MTH_LANE_DLY0_OFFSET   0x020u
#define MTH_LANE_DLY1_OFFSET   0x024u
#define MTH_IRQ_RAW_OFFSET     0x028u
#define MTH_IRQ_EN_OFFSET      0x02Cu

/* BLOCK RESULTS */
/* Result 0 is R'ss and result i (1 to M-1) is d_i. */
#define MTH_RESULT_LO_OFFSET(i)  (0x080u + 8u * (unsigned)(i))
#define MTH_RESULT_HI_OFFSET(i)  (0x084u + 8u * (unsigned)(i))
#define MTH_RESULT_CNT_OFFSET(i) (0x100u + 4u * (unsigned)(i))

/* CHANNEL REGISTERS */
/* Channel c + 1 of the sub-ADC is at index c. */
#define MTH_FACT_OFFSET_OFFSET(c)  (0x200u + 16u * (unsigned)(c))
#define MTH_FACT_GAIN_OFFSET(c)    (0x204u + 16u * (unsigned)(c))
#define MTH_FACT_DT_OFFSET(c)      (0x208u + 16u * (unsigned)(c))
#define MTH_FACT_CODE_OFFSET(c)    (0x20Cu + 16u * (unsigned)(c))
#define MTH_RB_OFFSET_OFFSET(c)    (0x300u + 16u * (unsigned)(c))
#define MTH_RB_GAIN_OFFSET(c)      (0x304u + 16u * (unsigned)(c))
#define MTH_RB_DT_STATE_OFFSET(c)  (0x308u + 16u * (unsigned)(c))
#define MTH_RB_CODE_OFFSET(c)      (0x30Cu + 16u * (unsigned)(c))

/* ID */
#define MTH_ID_VALUE 0x4D544801u

/* BUILD */
#define MTH_BUILD_M_SHIFT    0u
#define MTH_BUILD_M_MASK     0x0000001Fu
#define MTH_BUILD_IN_W_SHIFT 8u
#define MTH_BUILD_IN_W_MASK  0x00001F00u
#define MTH_BUILD_TAPS_SHIFT 16u
#define MTH_BUILD_TAPS_MASK  0x001F0000u
#define MTH_BUILD_D2_SHIFT   24u
#define MTH_BUILD_D2_MASK    0x01000000u
#define MTH_BUILD_DMAX_SHIFT 26u
#define MTH_BUILD_DMAX_MASK  0x0C000000u

/* CTRL */
#define MTH_CTRL_MODE_SHIFT 0u
#define MTH_CTRL_MODE_MASK  0x00000007u
#define MTH_MODE_OFF        0u
#define MTH_MODE_BYPASS     1u
#define MTH_MODE_ACQUIRE    2u
#define MTH_MODE_TRACK      3u
#define MTH_MODE_HOLD       4u

/* CMD */
#define MTH_CMD_COMMIT_MASK 0x00000001u
#define MTH_CMD_LOAD_MASK   0x00000002u
#define MTH_CMD_CAPT_MASK   0x00000004u

/* STATUS */
#define MTH_STATUS_CFGP_MASK   0x00000001u
#define MTH_STATUS_LOADP_MASK  0x00000002u
#define MTH_STATUS_CAPTP_MASK  0x00000004u
#define MTH_STATUS_BMODE_SHIFT 4u
#define MTH_STATUS_BMODE_MASK  0x00000070u

/* CONFIG */
#define MTH_CONFIG_LLOG_SHIFT 0u
#define MTH_CONFIG_LLOG_MASK  0x0000001Fu
#define MTH_CONFIG_MUK_SHIFT  8u
#define MTH_CONFIG_MUK_MASK   0x00000F00u
#define MTH_CONFIG_X2EN_SHIFT 16u
#define MTH_CONFIG_X2EN_MASK  0x00010000u
#define MTH_CONFIG_TLAT_SHIFT 24u
#define MTH_CONFIG_TLAT_MASK  0x7F000000u
#define MTH_LLOG_MIN          10u
#define MTH_LLOG_MAX          16u

/* ALIGN */
#define MTH_ALIGN_ROT_SHIFT 0u
#define MTH_ALIGN_ROT_MASK  0x0000001Fu

/* LANE_DLY0 holds lanes 0 to 15 and LANE_DLY1 lanes 16 to 31. */
#define MTH_LANE_DLY_LANES      16u
#define MTH_LANE_DLY_SHIFT(l)   (2u * ((unsigned)(l) % MTH_LANE_DLY_LANES))
#define MTH_LANE_DLY_MASK(l)    (0x3u << MTH_LANE_DLY_SHIFT(l))
#define MTH_LANE_DLY_OFFSET(l)  \
  (((unsigned)(l) < MTH_LANE_DLY_LANES) ? MTH_LANE_DLY0_OFFSET : MTH_LANE_DLY1_OFFSET)

/* IRQ_RAW and IRQ_EN */
#define MTH_IRQ_BLK_MASK  0x00000001u
#define MTH_IRQ_CAPT_MASK 0x00000002u

/* RESULT_HI holds bits 47:32, sign-extended. */
#define MTH_RESULT_HI_MASK  0x0000FFFFu
#define MTH_RESULT_CNT_MASK 0x0001FFFFu

/* FACT and RB fields, signed ones sign-extended on a read */
#define MTH_OFFSET_MASK   0x0000FFFFu
#define MTH_GAIN_MASK     0x00FFFFFFu
#define MTH_GAIN_ONE      0x00400000u
#define MTH_DT_MASK       0x0003FFFFu
#define MTH_DT_STATE_MASK 0x00FFFFFFu
#define MTH_CODE_MASK     0x0000007Fu

/* RESET VALUES */
#define MTH_CTRL_RESET        MTH_MODE_BYPASS
#define MTH_BLOCK_COUNT_RESET 0x00000000u
#define MTH_CONFIG_RESET(d2)  (0x0000060Du | (((d2) ? 1u : 0u) << MTH_CONFIG_X2EN_SHIFT))
#define MTH_ALIGN_RESET       0x00000000u
#define MTH_LANE_DLY_RESET    0x00000000u
#define MTH_IRQ_RAW_RESET     0x00000000u
#define MTH_IRQ_EN_RESET      0x00000000u
#define MTH_RESULT_RESET      0x00000000u
#define MTH_FACT_OFFSET_RESET 0x00000000u
#define MTH_FACT_GAIN_RESET   MTH_GAIN_ONE
#define MTH_FACT_DT_RESET     0x00000000u
#define MTH_FACT_CODE_RESET   0x00000000u
#define MTH_RB_OFFSET_RESET   0x00000000u
#define MTH_RB_GAIN_RESET     MTH_GAIN_ONE
#define MTH_RB_DT_STATE_RESET 0x00000000u
#define MTH_RB_CODE_RESET     0x00000000u

#endif
