/* =============================================================================
 * erc_regs.h : Electrum-ROC register map for software
 * ============================================================================= */

#ifndef ERC_REGS_H
#define ERC_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Global registers (read and write, triplicated)
 * ----------------------------------------------------------------------------- */
#define ERC_REG_CTRL             0x0000u
#define ERC_REG_LATENCY          0x0001u
#define ERC_REG_WINDOW           0x0002u
#define ERC_REG_SPACING          0x0003u
#define ERC_REG_HIT_LIMIT        0x0004u
#define ERC_REG_COL_LIMIT        0x0005u
#define ERC_REG_EVB_TIMEOUT      0x0006u
#define ERC_REG_STORM_THR        0x0007u
#define ERC_REG_STORM_HOLDOFF    0x0008u
#define ERC_REG_RATE_THR         0x0009u
#define ERC_REG_GUARD_WINDOW     0x000Au
#define ERC_REG_AUTOMASK_BUDGET  0x000Bu
#define ERC_REG_FLUSH_TIMEOUT    0x000Cu
#define ERC_REG_CTRL_CAP         0x000Du
#define ERC_REG_ALIGN_PERIOD     0x000Eu
#define ERC_REG_STATUS_PERIOD    0x000Fu

/* -----------------------------------------------------------------------------
 * Pixel configuration, counter clear and identification
 * ----------------------------------------------------------------------------- */
#define ERC_REG_PIXCFG           0x0010u
#define ERC_REG_PIXCFG_RDATA     0x0011u
#define ERC_REG_CNT_CLEAR        0x0012u
#define ERC_REG_VERSION          0x00FEu
#define ERC_REG_CHIP_ID          0x00FFu

/* -----------------------------------------------------------------------------
 * Counters (read only)
 * ----------------------------------------------------------------------------- */
#define ERC_REG_CMD_STATUS       0x0100u
#define ERC_REG_CMD_INVALID      0x0101u
#define ERC_REG_CMD_CRC          0x0102u
#define ERC_REG_CMD_MALFORMED    0x0103u
#define ERC_REG_CMD_LOCK_LOSS    0x0104u
#define ERC_REG_CMD_UNLOCKED     0x0105u

#define ERC_REG_TRIG_RECEIVED    0x0110u
#define ERC_REG_TRIG_ACCEPTED    0x0111u
#define ERC_REG_TRIG_REJ_SPACE   0x0112u
#define ERC_REG_TRIG_REJ_CAP     0x0113u
#define ERC_REG_TRIG_EVQ_OVF     0x0114u

#define ERC_REG_HITS_ACCEPTED    0x0120u
#define ERC_REG_DROP_FULL        0x0121u
#define ERC_REG_DROP_ALIAS       0x0122u /* STREAM: region age drops */
#define ERC_REG_DROP_PURGE       0x0123u /* STREAM: storm drops */
#define ERC_REG_DROP_FLUSH       0x0124u
#define ERC_REG_STORMS           0x0125u
#define ERC_REG_HOT_REGIONS      0x0126u
#define ERC_REG_STUCK_REGIONS    0x0127u
#define ERC_REG_BUDGET_USED      0x0128u
#define ERC_REG_BCID_ERR         0x0129u
#define ERC_REG_ERRQ_OVF         0x012Au

#define ERC_REG_EVENTS           0x0130u
#define ERC_REG_TRUNCATED        0x0131u
#define ERC_REG_TIMEOUTS         0x0132u

#define ERC_REG_SEU_CORR         0x0140u
#define ERC_REG_RDBK_DROP        0x0141u
#define ERC_REG_BCID_DERR        0x0142u

/* STREAM build only, 0 in TRIG */
#define ERC_REG_SORT_FRAMES      0x0150u
#define ERC_REG_SORT_LATE        0x0151u
#define ERC_REG_SORT_DROP_AGE    0x0152u
#define ERC_REG_EOC_OVF          0x0153u
#define ERC_REG_SORT_STALLS      0x0154u

/* -----------------------------------------------------------------------------
 * Values and limits
 * ----------------------------------------------------------------------------- */
#define ERC_CHIP_ID_VALUE        0xE7C00001u
#define ERC_VERSION_VALUE        0x00000102u
#define ERC_CTRL_TOT_DROP        0x00000001u
#define ERC_CTRL_FT_EN           0x00000002u
#define ERC_LATENCY_MIN          24u
#define ERC_LATENCY_MAX          511u
#define ERC_WINDOW_MAX           8u
#define ERC_CMD_STATUS_LOCKED    0x00000001u

/* STREAM frames and region age limits, in crossings */
#define ERC_FRAME_FULL_PERIOD    32u
#define ERC_FRAME_DELTA_MAX      255u
#define ERC_STR_AGE_MAX          384u
#define ERC_SORT_AGE_DROP        480u

#define ERC_RESET_LATENCY        500u
#define ERC_RESET_WINDOW         1u
#define ERC_RESET_SPACING        1u
#define ERC_RESET_HIT_LIMIT      0xFFFFu
#define ERC_RESET_COL_LIMIT      0x3FFFu
#define ERC_RESET_EVB_TIMEOUT    512u
#define ERC_RESET_STORM_THR      2048u
#define ERC_RESET_STORM_HOLDOFF  16u
#define ERC_RESET_RATE_THR       128u
#define ERC_RESET_GUARD_WINDOW   4096u
#define ERC_RESET_AUTOMASK_BUDGET 32u
#define ERC_RESET_FLUSH_TIMEOUT  32u
#define ERC_RESET_CTRL_CAP       8u
#define ERC_RESET_ALIGN_PERIOD   1024u
#define ERC_RESET_STATUS_PERIOD  0u

/* -----------------------------------------------------------------------------
 * PIXCFG request word
 * ----------------------------------------------------------------------------- */
#define ERC_PIXCFG_OP_WRITE      0u
#define ERC_PIXCFG_OP_READ       1u
#define ERC_PIXCFG_OP_CLR_AUTO   2u
#define ERC_PIXCFG_OP_NOP        3u

#define ERC_PIXCFG_OP_SHIFT      26u
#define ERC_PIXCFG_OP_MASK       0x0C000000u
#define ERC_PIXCFG_DC_ALL        0x02000000u
#define ERC_PIXCFG_DC_SHIFT      17u
#define ERC_PIXCFG_DC_MASK       0x01FE0000u
#define ERC_PIXCFG_ROW_ALL       0x00010000u
#define ERC_PIXCFG_ROW_SHIFT     8u
#define ERC_PIXCFG_ROW_MASK      0x0000FF00u
#define ERC_PIXCFG_PIX_MASK_SHIFT 4u
#define ERC_PIXCFG_PIX_MASK_MASK 0x000000F0u
#define ERC_PIXCFG_INJ_SHIFT     0u
#define ERC_PIXCFG_INJ_MASK      0x0000000Fu

static inline uint32_t erc_pixcfg_word(uint32_t op, int dc_all, uint32_t dc, int row_all,
                                       uint32_t row, uint32_t mask, uint32_t inj)
{
    return ((op << ERC_PIXCFG_OP_SHIFT) & ERC_PIXCFG_OP_MASK) |
           (dc_all ? ERC_PIXCFG_DC_ALL : 0u) |
           ((dc << ERC_PIXCFG_DC_SHIFT) & ERC_PIXCFG_DC_MASK) |
           (row_all ? ERC_PIXCFG_ROW_ALL : 0u) |
           ((row << ERC_PIXCFG_ROW_SHIFT) & ERC_PIXCFG_ROW_MASK) |
           ((mask << ERC_PIXCFG_PIX_MASK_SHIFT) & ERC_PIXCFG_PIX_MASK_MASK) |
           ((inj << ERC_PIXCFG_INJ_SHIFT) & ERC_PIXCFG_INJ_MASK);
}

/* -----------------------------------------------------------------------------
 * PIXCFG_RDATA fields
 * ----------------------------------------------------------------------------- */
#define ERC_RDATA_VALID          0x80000000u
#define ERC_RDATA_STUCK          0x00002000u
#define ERC_RDATA_HOT            0x00001000u
#define ERC_RDATA_AUTOMASK_SHIFT 8u
#define ERC_RDATA_AUTOMASK_MASK  0x00000F00u
#define ERC_RDATA_PIX_MASK_SHIFT 4u
#define ERC_RDATA_PIX_MASK_MASK  0x000000F0u
#define ERC_RDATA_INJ_SHIFT      0u
#define ERC_RDATA_INJ_MASK       0x0000000Fu

/* -----------------------------------------------------------------------------
 * Command code: fixed symbols and frame CRC
 * ----------------------------------------------------------------------------- */
#define ERC_SYM_IDLE             0x0213u
#define ERC_SYM_SYNC             0x04BFu
#define ERC_SYM_BCR              0x0816u
#define ERC_SYM_ECR              0x0A05u
#define ERC_SYM_WRITE            0x0C03u
#define ERC_SYM_READ             0x0E10u
#define ERC_SYNC_PERIOD          32u

#define ERC_CRC_POLY             0x1021u
#define ERC_CRC_INIT             0xFFFFu

/* Codeword of 11 data bits: {data, check[3:0], even parity}. */
static inline uint16_t erc_encode_symbol(uint16_t data)
{
    static const uint8_t column[11] = {0x3, 0x5, 0x6, 0x7, 0x9, 0xA, 0xB, 0xC, 0xD, 0xE, 0xF};
    uint16_t word;
    uint8_t check = 0;
    int parity = 0;
    int i;

    data &= 0x7FFu;
    for (i = 0; i < 11; i++) {
        if (data & (1u << i)) {
            check ^= column[i];
        }
    }
    word = (uint16_t)((data << 5) | ((uint16_t)check << 1));
    for (i = 0; i < 16; i++) {
        parity ^= (word >> i) & 1;
    }
    return (uint16_t)(word | (uint16_t)parity);
}

static inline uint16_t erc_frame_crc(const uint8_t *bytes, unsigned count)
{
    uint16_t crc = ERC_CRC_INIT;
    unsigned i;
    int bit;

    for (i = 0; i < count; i++) {
        crc ^= (uint16_t)(bytes[i] << 8);
        for (bit = 0; bit < 8; bit++) {
            crc = (crc & 0x8000u) ? (uint16_t)((crc << 1) ^ ERC_CRC_POLY) : (uint16_t)(crc << 1);
        }
    }
    return crc;
}

#endif /* ERC_REGS_H */
