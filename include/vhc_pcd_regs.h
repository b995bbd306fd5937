/* Vihren-CAL photon-counting correction engine register map */

#ifndef VHC_PCD_REGS_H
#define VHC_PCD_REGS_H

/* Register offsets are byte offsets on the APB4 port. Field masks are given in place. */

/* Identification and build parameters */
#define VHC_PCD_ID_OFFSET 0x000u
#define VHC_PCD_ID_RESET 0x56484401u
#define VHC_PCD_ID_SHIFT 0
#define VHC_PCD_ID_MASK 0xFFFFFFFFu
#define VHC_PCD_MAX_ROW_LEN_OFFSET 0x004u
#define VHC_PCD_MAX_ROW_LEN_SHIFT 0
#define VHC_PCD_MAX_ROW_LEN_MASK 0x0000FFFFu
#define VHC_PCD_MAX_PIXELS_OFFSET 0x008u
#define VHC_PCD_MAX_PIXELS_SHIFT 0
#define VHC_PCD_MAX_PIXELS_MASK 0x0001FFFFu

/* Enable, taken when a header is accepted */
#define VHC_PCD_CTRL_OFFSET 0x010u
#define VHC_PCD_CTRL_RESET 0x00000000u
#define VHC_PCD_CTRL_ENABLE_SHIFT 0
#define VHC_PCD_CTRL_ENABLE_MASK 0x00000001u

#define VHC_PCD_STATUS_OFFSET 0x014u
#define VHC_PCD_STATUS_RESET 0x00000001u
#define VHC_PCD_STATUS_IDLE_SHIFT 0
#define VHC_PCD_STATUS_IDLE_MASK 0x00000001u
#define VHC_PCD_STATUS_SWAP_PENDING_SHIFT 1
#define VHC_PCD_STATUS_SWAP_PENDING_MASK 0x00000002u
#define VHC_PCD_STATUS_SHADOW_BUSY_SHIFT 2
#define VHC_PCD_STATUS_SHADOW_BUSY_MASK 0x00000004u
#define VHC_PCD_STATUS_ACTIVE_VALID_SHIFT 3
#define VHC_PCD_STATUS_ACTIVE_VALID_MASK 0x00000008u
#define VHC_PCD_STATUS_SHADOW_VALID_SHIFT 4
#define VHC_PCD_STATUS_SHADOW_VALID_MASK 0x00000010u
#define VHC_PCD_STATUS_VIEW_OPEN_SHIFT 5
#define VHC_PCD_STATUS_VIEW_OPEN_MASK 0x00000020u
#define VHC_PCD_STATUS_ACTIVE_SET_SHIFT 6
#define VHC_PCD_STATUS_ACTIVE_SET_MASK 0x00000040u

/* View geometry and rate scale, taken when a header is accepted. A write that breaks */
/* ROW_LEN_MIN <= ROW_LEN <= MAX_ROW_LEN, NUM_ROWS >= 1 or ROW_LEN * NUM_ROWS <= MAX_PIXELS */
/* is refused with pslverr. The reset values are MAX_ROW_LEN and MAX_PIXELS / MAX_ROW_LEN. */
#define VHC_PCD_ROW_LEN_OFFSET 0x018u
#define VHC_PCD_ROW_LEN_SHIFT 0
#define VHC_PCD_ROW_LEN_MASK 0x0000FFFFu
#define VHC_PCD_ROW_LEN_MIN 2u
#define VHC_PCD_NUM_ROWS_OFFSET 0x01Cu
#define VHC_PCD_NUM_ROWS_SHIFT 0
#define VHC_PCD_NUM_ROWS_MASK 0x0000FFFFu
#define VHC_PCD_NUM_ROWS_MIN 1u
#define VHC_PCD_RATE_SCALE_OFFSET 0x020u
#define VHC_PCD_RATE_SCALE_RESET 0x00000000u
#define VHC_PCD_RATE_SCALE_SHIFT 0
#define VHC_PCD_RATE_SCALE_MASK 0x0000FFFFu

/* Table sets. Writes go to the shadow set and are refused while it is busy or a swap */
/* is pending. */
#define VHC_PCD_TABLE_ID_OFFSET 0x024u
#define VHC_PCD_TABLE_ID_RESET 0x00000000u
#define VHC_PCD_TABLE_ID_SHIFT 0
#define VHC_PCD_TABLE_ID_MASK 0xFFFFFFFFu
#define VHC_PCD_ACTIVE_TABLE_ID_OFFSET 0x028u
#define VHC_PCD_ACTIVE_TABLE_ID_RESET 0x00000000u
#define VHC_PCD_ACTIVE_TABLE_ID_SHIFT 0
#define VHC_PCD_ACTIVE_TABLE_ID_MASK 0xFFFFFFFFu
#define VHC_PCD_SWAP_OFFSET 0x02Cu
#define VHC_PCD_SWAP_RESET 0x00000000u
#define VHC_PCD_SWAP_REQUEST_SHIFT 0
#define VHC_PCD_SWAP_REQUEST_MASK 0x00000001u
#define VHC_PCD_TABLE_SEL_OFFSET 0x030u
#define VHC_PCD_TABLE_SEL_RESET 0x00000000u
#define VHC_PCD_TABLE_SEL_SHIFT 0
#define VHC_PCD_TABLE_SEL_MASK 0x00000003u
#define VHC_PCD_TABLE_SEL_PIXEL 0u
#define VHC_PCD_TABLE_SEL_CURVE 1u
#define VHC_PCD_TABLE_SEL_COEF 2u
#define VHC_PCD_TABLE_ADDR_OFFSET 0x034u
#define VHC_PCD_TABLE_ADDR_RESET 0x00000000u
#define VHC_PCD_TABLE_ADDR_SHIFT 0
#define VHC_PCD_TABLE_ADDR_MASK 0x0000FFFFu
#define VHC_PCD_TABLE_DATA_OFFSET 0x038u
#define VHC_PCD_TABLE_DATA_RESET 0x00000000u
#define VHC_PCD_TABLE_VALID_OFFSET 0x03Cu
#define VHC_PCD_TABLE_VALID_RESET 0x00000000u
#define VHC_PCD_TABLE_VALID_VALID_SHIFT 0
#define VHC_PCD_TABLE_VALID_VALID_MASK 0x00000001u

/* Table words. A curve segment is stored when its word 7 is written. */
#define VHC_PCD_PIXEL_DEAD_TIME_SHIFT 0
#define VHC_PCD_PIXEL_DEAD_TIME_MASK 0x00000FFFu
#define VHC_PCD_PIXEL_BAD_SHIFT 12
#define VHC_PCD_PIXEL_BAD_MASK 0x00001000u
#define VHC_PCD_CURVE_WORDS 2048u
#define VHC_PCD_CURVE_ADDR(segment, threshold, is_step) \
  (8u * (unsigned)(segment) + 2u * (unsigned)(threshold) + ((is_step) ? 1u : 0u))
#define VHC_PCD_CURVE_VALUE_SHIFT 0
#define VHC_PCD_CURVE_VALUE_MASK 0x0003FFFFu
#define VHC_PCD_COEF_WORDS 32u
#define VHC_PCD_COEF_M_ADDR(row, column) (4u * (unsigned)(row) + (unsigned)(column))
#define VHC_PCD_COEF_K_ADDR(row, column) (16u + 4u * (unsigned)(row) + (unsigned)(column))
#define VHC_PCD_COEF_VALUE_SHIFT 0
#define VHC_PCD_COEF_VALUE_MASK 0x0000FFFFu

/* Interrupts, one bit per event (see VHC_PCD_EVT_*), status cleared by writing 1 */
#define VHC_PCD_IRQ_STATUS_OFFSET 0x100u
#define VHC_PCD_IRQ_STATUS_RESET 0x00000000u
#define VHC_PCD_IRQ_STATUS_SHIFT 0
#define VHC_PCD_IRQ_STATUS_MASK 0x0003FFFFu
#define VHC_PCD_IRQ_ENABLE_OFFSET 0x104u
#define VHC_PCD_IRQ_ENABLE_RESET 0x00000000u
#define VHC_PCD_IRQ_ENABLE_SHIFT 0
#define VHC_PCD_IRQ_ENABLE_MASK 0x0003FFFFu

/* Saturating event counters at 0x200 + 4 i for event i, each cleared by any write */
#define VHC_PCD_COUNT_0_OFFSET 0x200u
#define VHC_PCD_COUNT_STRIDE 4u
#define VHC_PCD_COUNT_OFFSET(event) (VHC_PCD_COUNT_0_OFFSET + VHC_PCD_COUNT_STRIDE * (unsigned)(event))
#define VHC_PCD_COUNT_RESET 0x00000000u

/* Events */
#define VHC_PCD_NUM_EVENTS 18
#define VHC_PCD_EVT_VIEW_IN 0
#define VHC_PCD_EVT_VIEW_OUT 1
#define VHC_PCD_EVT_VIEW_DROPPED 2
#define VHC_PCD_EVT_CRC_ERROR 3
#define VHC_PCD_EVT_GAP 4
#define VHC_PCD_EVT_SHORT 5
#define VHC_PCD_EVT_LONG 6
#define VHC_PCD_EVT_UNTERMINATED 7
#define VHC_PCD_EVT_ORPHAN 8
#define VHC_PCD_EVT_PIXEL_IN 9
#define VHC_PCD_EVT_BAD 10
#define VHC_PCD_EVT_SATURATED 11
#define VHC_PCD_EVT_ORDER 12
#define VHC_PCD_EVT_RANGE 13
#define VHC_PCD_EVT_UNRECOVERED 14
#define VHC_PCD_EVT_CLIPPED 15
#define VHC_PCD_EVT_SWAP 16
#define VHC_PCD_EVT_REFUSED 17

/* Output pixel flags, bits 127:112 of a pixel beat */
#define VHC_PCD_FLAG_BAD (1u << 0)
#define VHC_PCD_FLAG_SATURATED (1u << 1)
#define VHC_PCD_FLAG_ORDER (1u << 2)
#define VHC_PCD_FLAG_RANGE (1u << 3)
#define VHC_PCD_FLAG_INTERPOLATED (1u << 4)
#define VHC_PCD_FLAG_UNRECOVERED (1u << 5)
#define VHC_PCD_FLAG_SUBSTITUTED (1u << 6)
#define VHC_PCD_FLAG_CLIPPED (1u << 7)
#define VHC_PCD_FLAG_NO_CAL (1u << 8)

/* View status, bits 7:0 of a trailer beat */
#define VHC_PCD_VIEW_CRC_ERROR (1u << 0)
#define VHC_PCD_VIEW_GAP (1u << 1)
#define VHC_PCD_VIEW_SHORT (1u << 2)
#define VHC_PCD_VIEW_LONG (1u << 3)
#define VHC_PCD_VIEW_UNTERMINATED (1u << 4)
#define VHC_PCD_VIEW_NO_CAL (1u << 5)

#endif
