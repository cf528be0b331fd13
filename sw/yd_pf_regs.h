/* Yardarm-PF register map */

#ifndef YD_PF_REGS_H
#define YD_PF_REGS_H

/* Register offsets from the block base, 32-bit registers */
#define YD_PF_ID_OFFSET             0x000u
#define YD_PF_CTRL_OFFSET           0x004u
#define YD_PF_THRESH_OFFSET         0x008u
#define YD_PF_DEGREE_OFFSET         0x00Cu
#define YD_PF_EPOCH_OFFSET          0x010u
#define YD_PF_DEAD_OFFSET           0x014u
#define YD_PF_CONGESTION_OFFSET     0x018u
#define YD_PF_THROTTLE_OFFSET       0x01Cu
#define YD_PF_STATUS_OFFSET         0x020u

/* Reserved event counter window, answers with an error */
#define YD_PF_COUNTER_FIRST_OFFSET  0x100u
#define YD_PF_COUNTER_LAST_OFFSET   0x1FCu

/* ID */
#define YD_PF_ID_VERSION_SHIFT      0u
#define YD_PF_ID_VERSION_MASK       0x0000FFFFu
#define YD_PF_ID_PRODUCT_SHIFT      16u
#define YD_PF_ID_PRODUCT_MASK       0xFFFF0000u
#define YD_PF_ID_VERSION            0x0100u
#define YD_PF_ID_PRODUCT            0x5944u

/* CTRL */
#define YD_PF_CTRL_ENGINE_EN_SHIFT   0u
#define YD_PF_CTRL_ENGINE_EN_MASK    0x0000000Fu
#define YD_PF_CTRL_BYPASS_SHIFT      4u
#define YD_PF_CTRL_BYPASS_MASK       0x00000010u
#define YD_PF_CTRL_FLUSH_EN_SHIFT    5u
#define YD_PF_CTRL_FLUSH_EN_MASK     0x00000020u
#define YD_PF_CTRL_CLOCK_FORCE_SHIFT 6u
#define YD_PF_CTRL_CLOCK_FORCE_MASK  0x00000040u

/* Engine enable bits */
#define YD_PF_ENGINE_STREAM         0x1u
#define YD_PF_ENGINE_STRIDE         0x2u
#define YD_PF_ENGINE_SPATIAL        0x4u
#define YD_PF_ENGINE_TEMPORAL       0x8u

/* THRESH, in 1/256 units, stored as at most 256 */
#define YD_PF_THRESH_PB_SHIFT       0u
#define YD_PF_THRESH_PB_MASK        0x000001FFu
#define YD_PF_THRESH_DB_SHIFT       16u
#define YD_PF_THRESH_DB_MASK        0x01FF0000u
#define YD_PF_THRESH_MAX            256u

/* DEGREE, stored between 1 and 9 */
#define YD_PF_DEGREE_CONS_SHIFT     0u
#define YD_PF_DEGREE_CONS_MASK      0x0000000Fu
#define YD_PF_DEGREE_MIN            1u
#define YD_PF_DEGREE_MAX            9u

/* EPOCH, stored as at least 16 */
#define YD_PF_EPOCH_LEN_SHIFT       0u
#define YD_PF_EPOCH_LEN_MASK        0x000000FFu
#define YD_PF_EPOCH_LEN_MIN         16u

/* DEAD, stored as at least 1 */
#define YD_PF_DEAD_THRESHOLD_SHIFT  0u
#define YD_PF_DEAD_THRESHOLD_MASK   0x000000FFu
#define YD_PF_DEAD_THRESHOLD_MIN    1u

/* CONGESTION, clamps stored between 1 and 9 */
#define YD_PF_CONGESTION_CLAMP_SHIFT(level) (4u * (level))
#define YD_PF_CONGESTION_CLAMP_MASK(level)  (0xFu << (4u * (level)))
#define YD_PF_CONGESTION_CLAMP0_SHIFT       0u
#define YD_PF_CONGESTION_CLAMP0_MASK        0x0000000Fu
#define YD_PF_CONGESTION_CLAMP1_SHIFT       4u
#define YD_PF_CONGESTION_CLAMP1_MASK        0x000000F0u
#define YD_PF_CONGESTION_CLAMP2_SHIFT       8u
#define YD_PF_CONGESTION_CLAMP2_MASK        0x00000F00u
#define YD_PF_CONGESTION_CLAMP3_SHIFT       12u
#define YD_PF_CONGESTION_CLAMP3_MASK        0x0000F000u
#define YD_PF_CONGESTION_LLC_SHIFT          16u
#define YD_PF_CONGESTION_LLC_MASK           0x00030000u
#define YD_PF_CONGESTION_CLAMP_MIN          1u
#define YD_PF_CONGESTION_CLAMP_MAX          9u

/* THROTTLE, unused threshold in 1/256 of the window */
#define YD_PF_THROTTLE_WINDOW_SHIFT 0u
#define YD_PF_THROTTLE_WINDOW_MASK  0x000000FFu
#define YD_PF_THROTTLE_UNUSED_SHIFT 8u
#define YD_PF_THROTTLE_UNUSED_MASK  0x0000FF00u

/* STATUS, write one to clear */
#define YD_PF_STATUS_MD_TAG_ERROR_SHIFT 0u
#define YD_PF_STATUS_MD_TAG_ERROR_MASK  0x00000001u

/* Reset values */
#define YD_PF_ID_RESET              0x59440100u
#define YD_PF_CTRL_RESET            0x0000002Fu
#define YD_PF_THRESH_RESET          0x000D00C0u
#define YD_PF_DEGREE_RESET          0x00000003u
#define YD_PF_EPOCH_RESET           0x00000064u
#define YD_PF_DEAD_RESET            0x00000096u
#define YD_PF_CONGESTION_RESET      0x00023699u
#define YD_PF_THROTTLE_RESET        0x00004040u
#define YD_PF_STATUS_RESET          0x00000000u

/* Implemented bits of each register */
#define YD_PF_ID_BITS \
  (YD_PF_ID_VERSION_MASK | YD_PF_ID_PRODUCT_MASK)
#define YD_PF_CTRL_BITS \
  (YD_PF_CTRL_ENGINE_EN_MASK | YD_PF_CTRL_BYPASS_MASK | YD_PF_CTRL_FLUSH_EN_MASK | \
   YD_PF_CTRL_CLOCK_FORCE_MASK)
#define YD_PF_THRESH_BITS \
  (YD_PF_THRESH_PB_MASK | YD_PF_THRESH_DB_MASK)
#define YD_PF_DEGREE_BITS \
  (YD_PF_DEGREE_CONS_MASK)
#define YD_PF_EPOCH_BITS \
  (YD_PF_EPOCH_LEN_MASK)
#define YD_PF_DEAD_BITS \
  (YD_PF_DEAD_THRESHOLD_MASK)
#define YD_PF_CONGESTION_BITS \
  (YD_PF_CONGESTION_CLAMP0_MASK | YD_PF_CONGESTION_CLAMP1_MASK | \
   YD_PF_CONGESTION_CLAMP2_MASK | YD_PF_CONGESTION_CLAMP3_MASK | YD_PF_CONGESTION_LLC_MASK)
#define YD_PF_THROTTLE_BITS \
  (YD_PF_THROTTLE_WINDOW_MASK | YD_PF_THROTTLE_UNUSED_MASK)
#define YD_PF_STATUS_BITS \
  (YD_PF_STATUS_MD_TAG_ERROR_MASK)

/* Field access */
#define YD_PF_FIELD_GET(reg, field, value) \
  (((value) & YD_PF_##reg##_##field##_MASK) >> YD_PF_##reg##_##field##_SHIFT)
#define YD_PF_FIELD_SET(reg, field, value) \
  (((value) << YD_PF_##reg##_##field##_SHIFT) & YD_PF_##reg##_##field##_MASK)

/* Every register as X(name, offset, reset, implemented bits) */
#define YD_PF_REG_LIST(X) \
  X(ID, YD_PF_ID_OFFSET, YD_PF_ID_RESET, YD_PF_ID_BITS) \
  X(CTRL, YD_PF_CTRL_OFFSET, YD_PF_CTRL_RESET, YD_PF_CTRL_BITS) \
  X(THRESH, YD_PF_THRESH_OFFSET, YD_PF_THRESH_RESET, YD_PF_THRESH_BITS) \
  X(DEGREE, YD_PF_DEGREE_OFFSET, YD_PF_DEGREE_RESET, YD_PF_DEGREE_BITS) \
  X(EPOCH, YD_PF_EPOCH_OFFSET, YD_PF_EPOCH_RESET, YD_PF_EPOCH_BITS) \
  X(DEAD, YD_PF_DEAD_OFFSET, YD_PF_DEAD_RESET, YD_PF_DEAD_BITS) \
  X(CONGESTION, YD_PF_CONGESTION_OFFSET, YD_PF_CONGESTION_RESET, YD_PF_CONGESTION_BITS) \
  X(THROTTLE, YD_PF_THROTTLE_OFFSET, YD_PF_THROTTLE_RESET, YD_PF_THROTTLE_BITS) \
  X(STATUS, YD_PF_STATUS_OFFSET, YD_PF_STATUS_RESET, YD_PF_STATUS_BITS)

#endif /* YD_PF_REGS_H */
