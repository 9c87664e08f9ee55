/* Wilberforce-NPU registers and descriptor layout */

#ifndef WF_NPU_REGS_H
#define WF_NPU_REGS_H

#include <stdint.h>

/* Register offsets */
#define WF_REG_ID           0x000u
#define WF_REG_VERSION      0x004u
#define WF_REG_CTRL         0x008u
#define WF_REG_STATUS       0x00Cu
#define WF_REG_IRQ_STATUS   0x010u
#define WF_REG_IRQ_ENABLE   0x014u
#define WF_REG_JOB_ADDR     0x018u
#define WF_REG_JOB_PUSH     0x01Cu
#define WF_REG_ERR_INFO     0x020u
#define WF_REG_JOBS_DONE    0x024u
#define WF_REG_CONST_TERMS  0x030u
#define WF_REG_CONST_SIZE   0x034u
#define WF_REG_CONST_ARRAY  0x038u

#define WF_ID_VALUE         0x57464E50u

/* CTRL */
#define WF_CTRL_ENABLE      (1u << 0)
#define WF_CTRL_ABORT       (1u << 1)
#define WF_CTRL_PWR_EN      (1u << 8)

/* STATUS */
#define WF_STATUS_BUSY      (1u << 0)
#define WF_STATUS_DRAIN     (1u << 1)
#define WF_STATUS_BLOCK     (1u << 2)
#define WF_STATUS_QLEVEL(v) (((v) >> 4) & 0x7u)

/* IRQ_STATUS and IRQ_ENABLE */
#define WF_IRQ_JOB          (1u << 0)
#define WF_IRQ_ERROR        (1u << 1)
#define WF_IRQ_ABORT        (1u << 2)
#define WF_IRQ_PUSH         (1u << 3)

/* ERR_INFO */
#define WF_ERR_CODE(v)      ((v) & 0xFFu)
#define WF_ERR_LAYER(v)     (((v) >> 8) & 0xFFu)
#define WF_ERR_JOB(v)       (((v) >> 24) & 0xFFu)

/* Error codes */
#define WF_CODE_OK          0x00u
#define WF_CODE_AXI_RD      0x01u
#define WF_CODE_AXI_WR      0x02u
#define WF_CODE_BAD_OP      0x10u
#define WF_CODE_BAD_KERNEL  0x11u
#define WF_CODE_BAD_SHAPE   0x12u
#define WF_CODE_BAD_TILE    0x13u
#define WF_CODE_SLOT_CLASH  0x14u
#define WF_CODE_OVERLAP     0x15u
#define WF_CODE_CASCADE     0x16u
#define WF_CODE_ALIGN       0x17u
#define WF_CODE_WGT_FIT     0x18u

/* Layer types */
#define WF_OP_CONV          0u
#define WF_OP_DWCONV        1u
#define WF_OP_FC            2u

/* LCFG word fields */
#define WF_LCFG_OP(v)       ((uint32_t)(v) & 0x3u)
#define WF_LCFG_ACT16       (1u << 4)
#define WF_LCFG_WGT16       (1u << 5)
#define WF_LCFG_OUT16       (1u << 6)
#define WF_LCFG_RELU        (1u << 7)
#define WF_LCFG_POOL        (1u << 8)
#define WF_LCFG_STRIDE2     (1u << 9)
#define WF_LCFG_CASIN       (1u << 10)
#define WF_LCFG_CASOUT      (1u << 11)
#define WF_LCFG_KH(v)       (((uint32_t)(v) & 0x7u) << 12)
#define WF_LCFG_KW(v)       (((uint32_t)(v) & 0x7u) << 16)
#define WF_LCFG_PADT(v)     (((uint32_t)(v) & 0x3u) << 20)
#define WF_LCFG_PADB(v)     (((uint32_t)(v) & 0x3u) << 22)
#define WF_LCFG_PADL(v)     (((uint32_t)(v) & 0x3u) << 24)
#define WF_LCFG_PADR(v)     (((uint32_t)(v) & 0x3u) << 26)

/* LSHAPE, LCHAN, LTILE and LPITCH word fields */
#define WF_LSHAPE(w, h)     (((uint32_t)(w) & 0x3FFu) | (((uint32_t)(h) & 0x3FFu) << 16))
#define WF_LCHAN(ci, co)    (((uint32_t)(ci) & 0x3FFFu) | (((uint32_t)(co) & 0x3FFFu) << 16))
#define WF_LTILE_ROWS(v)    ((uint32_t)(v) & 0xFFu)
#define WF_LTILE_GROUPS(v)  (((uint32_t)(v) & 0xFFu) << 8)
#define WF_LTILE_IN_A(v)    (((uint32_t)(v) & 0x3u) << 16)
#define WF_LTILE_IN_B(v)    (((uint32_t)(v) & 0x3u) << 18)
#define WF_LTILE_IN_DBL     (1u << 20)
#define WF_LTILE_OUT_A(v)   (((uint32_t)(v) & 0x3u) << 24)
#define WF_LTILE_OUT_B(v)   (((uint32_t)(v) & 0x3u) << 26)
#define WF_LTILE_OUT_DBL    (1u << 28)
#define WF_LPITCH(in_row, out_row, out_pix) \
  (((uint32_t)(in_row) & 0xFFFu) | (((uint32_t)(out_row) & 0xFFFu) << 12) | \
   (((uint32_t)(out_pix) & 0xFFu) << 24))

/* Layer descriptor, 64-byte aligned */
typedef struct {
  uint32_t lcfg;
  uint32_t lshape;
  uint32_t lchan;
  uint32_t ltile;
  uint32_t in_addr;
  uint32_t wgt_addr;
  uint32_t out_addr;
  uint32_t lpitch;
  uint32_t stat_code;
  uint32_t stat_total;
  uint32_t stat_stepping;
  uint32_t stat_dma_wait;
  uint32_t stat_post_wait;
  uint32_t stat_steps;
  uint32_t stat_pairs_lo;
  uint32_t stat_pairs_hi;
} wf_layer_desc_t;

#endif
