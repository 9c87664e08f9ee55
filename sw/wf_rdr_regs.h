/* Wilberforce radar chain registers and memory layouts */

#ifndef WF_RDR_REGS_H
#define WF_RDR_REGS_H

#include <stdint.h>

/* Register offsets */
#define WF_RDR_REG_ID           0x000u
#define WF_RDR_REG_VERSION      0x004u
#define WF_RDR_REG_CTRL         0x008u
#define WF_RDR_REG_STATUS       0x00Cu
#define WF_RDR_REG_IRQ_STATUS   0x010u
#define WF_RDR_REG_IRQ_ENABLE   0x014u
#define WF_RDR_REG_FRAME_ADDR   0x018u
#define WF_RDR_REG_FRAME_PUSH   0x01Cu
#define WF_RDR_REG_ERR_INFO     0x020u
#define WF_RDR_REG_FRAMES_DONE  0x024u
#define WF_RDR_REG_CREDITS      0x028u
#define WF_RDR_REG_CONST_SIZE   0x030u
#define WF_RDR_REG_CONST_MEM    0x034u

#define WF_RDR_ID_VALUE         0x57465244u
#define WF_RDR_VERSION_VALUE    0x00010000u

/* CTRL */
#define WF_RDR_CTRL_ENABLE      (1u << 0)
#define WF_RDR_CTRL_ABORT       (1u << 1)
#define WF_RDR_CTRL_CREDIT_CLR  (1u << 2)
#define WF_RDR_CTRL_PWR_EN      (1u << 8)

/* STATUS */
#define WF_RDR_STATUS_BUSY      (1u << 0)
#define WF_RDR_STATUS_DRAIN     (1u << 1)
#define WF_RDR_STATUS_BLOCK     (1u << 2)
#define WF_RDR_STATUS_QLEVEL(v) (((v) >> 4) & 0x3u)
#define WF_RDR_STATUS_PASS(v)   (((v) >> 8) & 0x7u)
#define WF_RDR_STATUS_AXI_IDLE  (1u << 12)

/* IRQ_STATUS and IRQ_ENABLE */
#define WF_RDR_IRQ_FRAME        (1u << 0)
#define WF_RDR_IRQ_ERROR        (1u << 1)
#define WF_RDR_IRQ_ABORT        (1u << 2)
#define WF_RDR_IRQ_PUSH         (1u << 3)

/* FRAME_ADDR keeps bits 31:3 */
#define WF_RDR_FRAME_ADDR_MASK  0xFFFFFFF8u

/* ERR_INFO */
#define WF_RDR_ERR_CODE(v)      ((v) & 0xFFu)
#define WF_RDR_ERR_FIELD(v)     (((v) >> 8) & 0xFFu)
#define WF_RDR_ERR_PASS(v)      (((v) >> 16) & 0x7u)
#define WF_RDR_ERR_FRAME(v)     (((v) >> 24) & 0xFFu)
#define WF_RDR_FIELD_NONE       0xFFu

/* CREDITS */
#define WF_RDR_CREDITS_COUNT(v) ((v) & 0xFFFFu)
#define WF_RDR_CREDITS_DEBT(v)  (((v) >> 16) & 0xFFFFu)

/* CONST_SIZE and CONST_MEM */
#define WF_RDR_CONST_LOG2_NMAX(v)  ((v) & 0xFu)
#define WF_RDR_CONST_LOG2_DMAX(v)  (((v) >> 4) & 0xFu)
#define WF_RDR_CONST_CMAX(v)       (((v) >> 8) & 0x7u)
#define WF_RDR_CONST_LOG2_NAMAX(v) (((v) >> 12) & 0xFu)
#define WF_RDR_CONST_DETMAX(v)     (((v) >> 16) & 0x1FFu)
#define WF_RDR_CONST_CUBE(v)       ((v) & 0xFFFFu)
#define WF_RDR_CONST_MAP(v)        (((v) >> 16) & 0xFFFFu)

/* Passes, as STATUS.PASS and ERR_INFO.PASS */
#define WF_RDR_PASS_NONE        0u
#define WF_RDR_PASS_WINDOW      1u
#define WF_RDR_PASS_RANGE       2u
#define WF_RDR_PASS_DOPPLER     3u
#define WF_RDR_PASS_CFAR        4u
#define WF_RDR_PASS_STATUS      5u

/* Error codes */
#define WF_RDR_CODE_OK          0x00u
#define WF_RDR_CODE_RD_ERR      0x01u
#define WF_RDR_CODE_WR_ERR      0x02u
#define WF_RDR_CODE_ABORT       0x03u
#define WF_RDR_CODE_CREDIT_OVF  0x04u
#define WF_RDR_CODE_BAD_N       0x10u
#define WF_RDR_CODE_BAD_D       0x11u
#define WF_RDR_CODE_BAD_C       0x12u
#define WF_RDR_CODE_BAD_RB      0x13u
#define WF_RDR_CODE_CUBE        0x14u
#define WF_RDR_CODE_MAP         0x15u
#define WF_RDR_CODE_BAD_NA      0x16u
#define WF_RDR_CODE_ALIGN       0x17u
#define WF_RDR_CODE_MAP_PITCH   0x18u
#define WF_RDR_CODE_CFAR_CFG    0x19u
#define WF_RDR_CODE_CFAR_LINE   0x1Au
#define WF_RDR_CODE_DET_MAX     0x1Bu

/* Frame descriptor: 80 bytes, 8-byte aligned, byte offsets of its words */
#define WF_RDR_DESC_BYTES       80u
#define WF_RDR_DESC_ADC_ADDR    0x00u
#define WF_RDR_DESC_CHIRP_PITCH 0x04u
#define WF_RDR_DESC_CHAN_PITCH  0x08u
#define WF_RDR_DESC_SHAPE       0x0Cu
#define WF_RDR_DESC_RWIN_ADDR   0x10u
#define WF_RDR_DESC_DWIN_ADDR   0x14u
#define WF_RDR_DESC_SCALE       0x18u
#define WF_RDR_DESC_MAP_ADDR    0x1Cu
#define WF_RDR_DESC_MAP_CFG     0x20u
#define WF_RDR_DESC_MAP_LEVEL   0x24u
#define WF_RDR_DESC_CFAR        0x28u
#define WF_RDR_DESC_DET_ADDR    0x2Cu
#define WF_RDR_DESC_DET_MAX     0x30u
#define WF_RDR_DESC_STAT_ADDR   0x34u
#define WF_RDR_DESC_CAL(c)      (0x38u + 4u * (uint32_t)(c))

/* SHAPE word */
#define WF_RDR_SHAPE_LOG2N(v)   ((uint32_t)(v) & 0xFu)
#define WF_RDR_SHAPE_LOG2D(v)   (((uint32_t)(v) & 0xFu) << 4)
#define WF_RDR_SHAPE_C(v)       (((uint32_t)(v) & 0x7u) << 8)
#define WF_RDR_SHAPE_LOG2RB(v)  (((uint32_t)(v) & 0xFu) << 12)
#define WF_RDR_SHAPE_CPLX       (1u << 16)
#define WF_RDR_SHAPE_TICK       (1u << 17)
#define WF_RDR_SHAPE_LOG2NA(v)  (((uint32_t)(v) & 0x7u) << 20)

/* SCALE word: bit s of a mask halves stage s */
#define WF_RDR_SCALE_RMASK(v)   ((uint32_t)(v) & 0xFFu)
#define WF_RDR_SCALE_DMASK(v)   (((uint32_t)(v) & 0xFFu) << 8)
#define WF_RDR_SCALE_AMASK(v)   (((uint32_t)(v) & 0xFFu) << 16)

/* MAP_CFG word */
#define WF_RDR_MAP_PITCH(v)     ((uint32_t)(v) & 0xFFFFu)
#define WF_RDR_MAP_MAP16        (1u << 16)
#define WF_RDR_MAP_PERCHAN      (1u << 17)
#define WF_RDR_MAP_CENTRE       (1u << 18)
#define WF_RDR_MAP_SHIFT(v)     (((uint32_t)(v) & 0xFu) << 20)

/* MAP_LEVEL word: OFFSET is signed, THRESH unsigned */
#define WF_RDR_LEVEL_OFFSET(v)  ((uint32_t)(uint16_t)(v))
#define WF_RDR_LEVEL_THRESH(v)  (((uint32_t)(v) & 0xFFFFu) << 16)

/* CFAR word */
#define WF_RDR_CFAR_DIR_RANGE   1u
#define WF_RDR_CFAR_DIR_DOPPLER 2u
#define WF_RDR_CFAR_DIR_BOTH    3u
#define WF_RDR_CFAR_MODE_CA     (0u << 2)
#define WF_RDR_CFAR_MODE_GO     (1u << 2)
#define WF_RDR_CFAR_MODE_SO     (2u << 2)
#define WF_RDR_CFAR_G(v)        (((uint32_t)(v) & 0x7u) << 4)
#define WF_RDR_CFAR_TCODE(v)    (((uint32_t)(v) & 0x3u) << 8)
#define WF_RDR_CFAR_PEAK        (1u << 12)

/* DET_MAX word */
#define WF_RDR_DET_MAX(v)       ((uint32_t)(v) & 0x1FFu)

/* Calibration word: Q1.15 real part low, imaginary part high */
#define WF_RDR_CAL(re, im)      (((uint32_t)(uint16_t)(re)) | ((uint32_t)(uint16_t)(im) << 16))

/* Detection record: one 64-bit word */
#define WF_RDR_DET_RANGE(v)     ((uint32_t)((v) & 0xFFu))
#define WF_RDR_DET_DOPPLER(v)   ((int8_t)(((v) >> 8) & 0xFFu))
#define WF_RDR_DET_ANGLE(v)     ((int8_t)(((v) >> 16) & 0xFFu))
#define WF_RDR_DET_POWER(v)     ((uint16_t)(((v) >> 32) & 0xFFFFu))
#define WF_RDR_DET_MARGIN(v)    ((int16_t)(((v) >> 48) & 0xFFFFu))

/* Status record: 32 bytes written as one burst */
typedef struct {
  uint32_t frame;
  uint32_t found_written;
  uint32_t sat;
  uint32_t code;
  uint32_t cyc_range;
  uint32_t cyc_doppler;
  uint32_t cyc_cfar;
  uint32_t cyc_angle;
} wf_rdr_status_t;

#define WF_RDR_STAT_BYTES       32u
#define WF_RDR_STAT_FOUND(v)    ((v) & 0xFFFFu)
#define WF_RDR_STAT_WRITTEN(v)  (((v) >> 16) & 0xFFFFu)

#endif
