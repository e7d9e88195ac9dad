#ifndef SKF_REGS_H
#define SKF_REGS_H

#include <stdint.h>

#define SKF_NUM_SURF 16u
#define SKF_ID_VALUE UINT32_C(0x534B4601)
#define SKF_PAGE_SHIFT 12u
#define SKF_PAGE_BYTES UINT32_C(4096)

/* CONTROL REGISTERS */
#define SKF_REG_ID 0x000u
#define SKF_REG_CTRL 0x004u
#define SKF_REG_INVAL_MASK 0x008u
#define SKF_REG_STATUS 0x00Cu
#define SKF_REG_IRQ_STATUS 0x010u
#define SKF_REG_IRQ_ENABLE 0x014u
#define SKF_REG_ERR_LOG 0x018u
#define SKF_REG_QOS 0x01Cu
#define SKF_REG_WFLOOR 0x020u
#define SKF_REG_FETCH_LEAD 0x024u
#define SKF_REG_POOL_BASE 0x028u
#define SKF_REG_POOL_PAGES 0x02Cu
#define SKF_REG_POOL_LEAK 0x030u
#define SKF_REG_POOL_LOG 0x034u
#define SKF_REG_TEX_FETCH_LEAD 0x038u
#define SKF_REG_TEX_AR_AGE 0x03Cu

/* SURFACE DESCRIPTORS */
#define SKF_SURF_BLOCK 0x100u
#define SKF_SURF_STRIDE 0x20u
#define SKF_REG_SURF_CFG(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x00u)
#define SKF_REG_SURF_BASE(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x04u)
#define SKF_REG_SURF_SIZE(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x08u)
#define SKF_REG_SURF_HDR(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x0Cu)
#define SKF_REG_SURF_BODY(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x10u)
#define SKF_REG_SURF_SIG(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x14u)
#define SKF_REG_SURF_EPOCH(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x18u)
#define SKF_REG_SURF_PLANE(s) (SKF_SURF_BLOCK + SKF_SURF_STRIDE * (uint32_t)(s) + 0x1Cu)

/* COUNTERS */
#define SKF_COUNT_BLOCK 0x400u
#define SKF_COUNT_STRIDE 0x10u
#define SKF_REG_SAVED_LO(s) (SKF_COUNT_BLOCK + SKF_COUNT_STRIDE * (uint32_t)(s) + 0x0u)
#define SKF_REG_SAVED_HI(s) (SKF_COUNT_BLOCK + SKF_COUNT_STRIDE * (uint32_t)(s) + 0x4u)
#define SKF_REG_ELIM(s) (SKF_COUNT_BLOCK + SKF_COUNT_STRIDE * (uint32_t)(s) + 0x8u)
#define SKF_REG_TILE_ELIM(s) (SKF_COUNT_BLOCK + SKF_COUNT_STRIDE * (uint32_t)(s) + 0xCu)

/* RING REGISTERS, one group per block class */
#define SKF_NUM_CLASSES 10u
#define SKF_RING_BLOCK 0x600u
#define SKF_RING_STRIDE 0x20u
#define SKF_REG_RING_BASE_LO(c) (SKF_RING_BLOCK + SKF_RING_STRIDE * (uint32_t)(c) + 0x00u)
#define SKF_REG_RING_BASE_HI(c) (SKF_RING_BLOCK + SKF_RING_STRIDE * (uint32_t)(c) + 0x04u)
#define SKF_REG_RING_SIZE(c) (SKF_RING_BLOCK + SKF_RING_STRIDE * (uint32_t)(c) + 0x08u)
#define SKF_REG_RING_HEAD(c) (SKF_RING_BLOCK + SKF_RING_STRIDE * (uint32_t)(c) + 0x0Cu)
#define SKF_REG_RING_TAIL(c) (SKF_RING_BLOCK + SKF_RING_STRIDE * (uint32_t)(c) + 0x10u)

/* CTRL */
#define SKF_CTRL_FRAME (UINT32_C(1) << 0)
#define SKF_CTRL_INVALIDATE (UINT32_C(1) << 1)

/* INVAL_MASK */
#define SKF_INVAL_MASK_MASK UINT32_C(0x0000FFFF)

/* STATUS */
#define SKF_STATUS_IDLE (UINT32_C(1) << 0)
#define SKF_STATUS_HOLD (UINT32_C(1) << 1)
#define SKF_STATUS_RESET UINT32_C(0x00000001)

/* IRQ_STATUS AND IRQ_ENABLE */
#define SKF_IRQ_RD_HDR_ERR (UINT32_C(1) << 0)
#define SKF_IRQ_MERGE_HDR_ERR (UINT32_C(1) << 1)
#define SKF_IRQ_MST_WR_ERR (UINT32_C(1) << 2)
#define SKF_IRQ_MST_RD_ERR (UINT32_C(1) << 3)
#define SKF_IRQ_ILLEGAL (UINT32_C(1) << 4)
#define SKF_IRQ_FRAME_DONE (UINT32_C(1) << 5)
#define SKF_IRQ_POOL_EMPTY (UINT32_C(1) << 6)
#define SKF_IRQ_POOL_ERR (UINT32_C(1) << 7)
#define SKF_IRQ_ALL UINT32_C(0x000000FF)

/* ERR_LOG */
#define SKF_ERR_LOG_SB_SHIFT 0u
#define SKF_ERR_LOG_SB_MASK UINT32_C(0x000FFFFF)
#define SKF_ERR_LOG_SURF_SHIFT 24u
#define SKF_ERR_LOG_SURF_MASK UINT32_C(0x0F000000)
#define SKF_ERR_LOG_TEXTURE (UINT32_C(1) << 28) /* found on the texture port */
#define SKF_ERR_LOG_VALID (UINT32_C(1) << 31)

/* QOS */
#define SKF_QOS_DISPLAY_AR_SHIFT 0u
#define SKF_QOS_DISPLAY_AR_MASK UINT32_C(0x0000000F)
#define SKF_QOS_COMMIT_AW_SHIFT 4u
#define SKF_QOS_COMMIT_AW_MASK UINT32_C(0x000000F0)
#define SKF_QOS_URGENT_AW_SHIFT 8u
#define SKF_QOS_URGENT_AW_MASK UINT32_C(0x00000F00)
#define SKF_QOS_WRITE_AR_SHIFT 12u
#define SKF_QOS_WRITE_AR_MASK UINT32_C(0x0000F000)
#define SKF_QOS_TEXTURE_AR_SHIFT 16u
#define SKF_QOS_TEXTURE_AR_MASK UINT32_C(0x000F0000)
#define SKF_QOS_RESET UINT32_C(0x00004C08)

/* WFLOOR */
#define SKF_WFLOOR_WINDOW_SHIFT 0u
#define SKF_WFLOOR_WINDOW_MASK UINT32_C(0x0000FFFF)
#define SKF_WFLOOR_FLOOR_SHIFT 16u
#define SKF_WFLOOR_FLOOR_MASK UINT32_C(0xFFFF0000)
#define SKF_WFLOOR_RESET UINT32_C(0x00000400)

/* FETCH_LEAD */
#define SKF_FETCH_LEAD_MASK UINT32_C(0x000000FF)
#define SKF_FETCH_LEAD_RESET UINT32_C(0x00000040)

/* TEX_FETCH_LEAD */
#define SKF_TEX_FETCH_LEAD_MASK UINT32_C(0x000000FF)
#define SKF_TEX_FETCH_LEAD_RESET UINT32_C(0x00000040)

/* TEX_AR_AGE: cycles a texture AR waits before it ranks with display reads */
#define SKF_TEX_AR_AGE_MASK UINT32_C(0x000000FF)
#define SKF_TEX_AR_AGE_RESET UINT32_C(0x00000010)

/* SURF_CFG */
#define SKF_SURF_CFG_ENABLE (UINT32_C(1) << 0)
#define SKF_SURF_CFG_FORMAT_SHIFT 1u
#define SKF_SURF_CFG_FORMAT_MASK UINT32_C(0x0000000E)
#define SKF_SURF_CFG_ELIM_EN (UINT32_C(1) << 4)
#define SKF_SURF_CFG_TILE_ELIM (UINT32_C(1) << 5) /* three body regions per SB, partial commits */
#define SKF_SURF_CFG_COMPACT (UINT32_C(1) << 6) /* bodies in pool blocks, tile_elim ignored */

/* SURF_BASE, SURF_HDR, SURF_BODY, SURF_SIG */
#define SKF_SURF_PAGE_MASK UINT32_C(0x0FFFFFFF) /* address bits 39:12 */
#define SKF_SURF_PAGE(addr) ((uint32_t)((uint64_t)(addr) >> SKF_PAGE_SHIFT) & SKF_SURF_PAGE_MASK)

/* SURF_SIZE */
#define SKF_SURF_SIZE_MASK UINT32_C(0x0000FFFF)

/* SURF_EPOCH */
#define SKF_SURF_EPOCH_MASK UINT32_C(0x000000FF)

/* SURF_PLANE: chroma plane start in 4 KB pages from the surface base */
#define SKF_SURF_PLANE_MASK UINT32_C(0x0000FFFF)

/* POOL_BASE, POOL_PAGES */
#define SKF_POOL_BASE_MASK UINT32_C(0x0FFFFFFF) /* address bits 39:12 */
#define SKF_POOL_PAGES_MASK UINT32_C(0x003FFFFF)
#define SKF_POOL_PAGES_MAX (UINT32_C(1) << 21)

/* POOL_LOG */
#define SKF_POOL_LOG_SB_SHIFT 0u
#define SKF_POOL_LOG_SB_MASK UINT32_C(0x000FFFFF)
#define SKF_POOL_LOG_SURF_SHIFT 24u
#define SKF_POOL_LOG_SURF_MASK UINT32_C(0x0F000000)
#define SKF_POOL_LOG_CAUSE_SHIFT 28u
#define SKF_POOL_LOG_CAUSE_MASK UINT32_C(0x30000000)
#define SKF_POOL_LOG_CAUSE_EMPTY 0u /* allocation failed, the write was lost */
#define SKF_POOL_LOG_CAUSE_OLD 1u   /* old header faulty or unreadable, its block leaked */
#define SKF_POOL_LOG_VALID (UINT32_C(1) << 31)

/* RING_BASE_LO, RING_BASE_HI: a 32-byte aligned ring base */
#define SKF_RING_BASE_LO_MASK UINT32_C(0xFFFFFFE0)
#define SKF_RING_BASE_HI_MASK UINT32_C(0x000000FF)
#define SKF_RING_BASE_LO(addr) ((uint32_t)(uint64_t)(addr) & SKF_RING_BASE_LO_MASK)
#define SKF_RING_BASE_HI(addr) ((uint32_t)((uint64_t)(addr) >> 32) & SKF_RING_BASE_HI_MASK)

/* RING_SIZE: 2^n entries, the class is on for n from 3 to 20 */
#define SKF_RING_SIZE_MASK UINT32_C(0x0000001F)
#define SKF_RING_LOG_MIN 3u
#define SKF_RING_LOG_MAX 20u

/* RING_HEAD, RING_TAIL: pointers modulo 2^(n+1) */
#define SKF_RING_PTR_MASK UINT32_C(0x001FFFFF)
#define SKF_RING_FREE(head, tail, n) \
  (((uint32_t)(tail) - (uint32_t)(head)) & ((UINT32_C(2) << (n)) - 1u))
#define SKF_RING_INDEX(ptr, n) ((uint32_t)(ptr) & ((UINT32_C(1) << (n)) - 1u))

/* Ring entry: block offset from POOL_BASE in 32-byte units, bits 31:28 zero */
#define SKF_RING_ENTRY_BYTES 4u
#define SKF_RING_ENTRY_MASK UINT32_C(0x0FFFFFFF)

/* BLOCK CLASSES */
#define SKF_CLASS_BEATS(c)                                                            \
  ((c) == 0u   ? 2u                                                                   \
   : (c) == 1u ? 4u                                                                   \
   : (c) == 2u ? 6u                                                                   \
   : (c) == 3u ? 8u                                                                   \
   : (c) == 4u ? 12u                                                                  \
   : (c) == 5u ? 16u                                                                  \
   : (c) == 6u ? 24u                                                                  \
   : (c) == 7u ? 32u                                                                  \
   : (c) == 8u ? 48u                                                                  \
               : 64u)
#define SKF_CLASS_BYTES(c) (32u * SKF_CLASS_BEATS(c))
#define SKF_PAGE_BEATS 128u
/* blocks of class c carved from one 4 KB page, none across its end */
#define SKF_CLASS_PER_PAGE(c) (SKF_PAGE_BEATS / SKF_CLASS_BEATS(c))
#define SKF_BLOCK_ADDR(pool_base, offset) ((uint64_t)(pool_base) + 32u * (uint64_t)(offset))

/* Compacted compressed header: block word in bytes 22 to 25 */
#define SKF_HDR_COMPACT_BYTE 29u
#define SKF_HDR_COMPACT_BIT (1u << 6) /* header bit 238 */
#define SKF_HDR_BLOCK_BYTE 22u
#define SKF_HDR_BLOCK_OFFSET_MASK UINT32_C(0x0FFFFFFF)
#define SKF_HDR_BLOCK_CLASS_SHIFT 28u

/* SAVED_HI */
#define SKF_SAVED_HI_MASK UINT32_C(0x0000FFFF)

/* FORMAT CODES */
#define SKF_FMT_R8 0u
#define SKF_FMT_RG8 1u
#define SKF_FMT_RGB565 2u
#define SKF_FMT_RGBA8 3u
#define SKF_FMT_RGB10A2 4u
#define SKF_FMT_RGBA16F 5u
#define SKF_FMT_YUV420_8 6u
#define SKF_FMT_YUV420_10 7u

#define SKF_FMT_IS_VIDEO(fmt) ((fmt) >= SKF_FMT_YUV420_8)

/* SB size in bytes is 256 << SKF_SB_SHIFT(format, plane), plane 1 being UV */
#define SKF_SB_SHIFT(fmt, plane)                                                      \
  ((fmt) == SKF_FMT_YUV420_8    ? ((plane) ? 1u : 0u)                                 \
   : (fmt) == SKF_FMT_YUV420_10 ? ((plane) ? 2u : 1u)                                 \
   : (fmt) == SKF_FMT_R8        ? 0u                                                  \
   : (fmt) == SKF_FMT_RGBA16F   ? 3u                                                  \
   : (fmt) <= SKF_FMT_RGB565    ? 1u                                                  \
                                : 2u)
#define SKF_SB_BYTES(fmt, plane) (UINT32_C(256) << SKF_SB_SHIFT(fmt, plane))

/* single-plane formats */
#define SKF_FMT_SB_SHIFT(fmt) SKF_SB_SHIFT(fmt, 0)
#define SKF_FMT_SB_BYTES(fmt) SKF_SB_BYTES(fmt, 0)

#endif
