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
#define SKF_IRQ_ALL UINT32_C(0x0000003F)

/* ERR_LOG */
#define SKF_ERR_LOG_SB_SHIFT 0u
#define SKF_ERR_LOG_SB_MASK UINT32_C(0x000FFFFF)
#define SKF_ERR_LOG_SURF_SHIFT 24u
#define SKF_ERR_LOG_SURF_MASK UINT32_C(0x0F000000)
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

/* SURF_CFG */
#define SKF_SURF_CFG_ENABLE (UINT32_C(1) << 0)
#define SKF_SURF_CFG_FORMAT_SHIFT 1u
#define SKF_SURF_CFG_FORMAT_MASK UINT32_C(0x0000000E)
#define SKF_SURF_CFG_ELIM_EN (UINT32_C(1) << 4)
#define SKF_SURF_CFG_TILE_ELIM (UINT32_C(1) << 5) /* three body regions per SB, partial commits */

/* SURF_BASE, SURF_HDR, SURF_BODY, SURF_SIG */
#define SKF_SURF_PAGE_MASK UINT32_C(0x0FFFFFFF) /* address bits 39:12 */
#define SKF_SURF_PAGE(addr) ((uint32_t)((uint64_t)(addr) >> SKF_PAGE_SHIFT) & SKF_SURF_PAGE_MASK)

/* SURF_SIZE */
#define SKF_SURF_SIZE_MASK UINT32_C(0x0000FFFF)

/* SURF_EPOCH */
#define SKF_SURF_EPOCH_MASK UINT32_C(0x000000FF)

/* SURF_PLANE: chroma plane start in 4 KB pages from the surface base */
#define SKF_SURF_PLANE_MASK UINT32_C(0x0000FFFF)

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
