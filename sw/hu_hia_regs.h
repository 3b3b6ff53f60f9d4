/* Host interface adapter registers and descriptor layouts */
#ifndef HU_HIA_REGS_H
#define HU_HIA_REGS_H

#include <stdint.h>

/* AXI4-Lite register offsets, bytes */
#define HU_HIA_ID          0x000u
#define HU_HIA_CTRL        0x004u
#define HU_HIA_ERR_STATUS  0x008u
#define HU_HIA_INT_STATUS  0x00Cu
#define HU_HIA_INT_MASK    0x010u
#define HU_HIA_INT_CTL     0x014u
#define HU_HIA_TX_BASE_LO  0x020u
#define HU_HIA_TX_BASE_HI  0x024u
#define HU_HIA_TX_SIZE     0x028u
#define HU_HIA_TX_PROD     0x02Cu
#define HU_HIA_TX_CONS     0x030u
#define HU_HIA_RX_BASE_LO  0x040u
#define HU_HIA_RX_BASE_HI  0x044u
#define HU_HIA_RX_SIZE     0x048u
#define HU_HIA_RX_PROD     0x04Cu
#define HU_HIA_RX_CONS     0x050u

#define HU_HIA_ID_VALUE    0x48494101u

/* CTRL */
#define HU_HIA_CTRL_TX_EN    (1u << 0)
#define HU_HIA_CTRL_RX_EN    (1u << 1)
#define HU_HIA_CTRL_TX_BUSY  (1u << 8)
#define HU_HIA_CTRL_RX_BUSY  (1u << 9)
#define HU_HIA_CTRL_TX_RUN   (1u << 16)
#define HU_HIA_CTRL_RX_RUN   (1u << 17)
#define HU_HIA_CTRL_SLEEP    (1u << 24) /* router in Sleep, one cycle late */

/* ERR_STATUS */
#define HU_HIA_ERR_TX              (1u << 0)
#define HU_HIA_ERR_RX              (1u << 1)
#define HU_HIA_ERR_TX_RESP(v)      (((v) >> 4) & 0x3u)
#define HU_HIA_ERR_RX_RESP(v)      (((v) >> 6) & 0x3u)
#define HU_HIA_ERR_TX_SRC(v)       (((v) >> 8) & 0x7u)
#define HU_HIA_ERR_RX_SRC(v)       (((v) >> 12) & 0x7u)
#define HU_HIA_ERR_SRC_DESC        1u /* descriptor read */
#define HU_HIA_ERR_SRC_DATA        2u /* buffer read (TX) or write (RX) */
#define HU_HIA_ERR_SRC_WB          3u /* write-back */
#define HU_HIA_RESP_SLVERR         2u
#define HU_HIA_RESP_DECERR         3u

/* INT_STATUS and INT_MASK */
#define HU_HIA_INT_TX_DONE  (1u << 0)
#define HU_HIA_INT_RX_DONE  (1u << 1)
#define HU_HIA_INT_TX_ERR   (1u << 2)
#define HU_HIA_INT_RX_ERR   (1u << 3)
#define HU_HIA_INT_WAKE     (1u << 4) /* router left Sleep */

/* INT_CTL */
#define HU_HIA_INT_CTL_EN            (1u << 0)
#define HU_HIA_INT_CTL_HOLDOFF(c)    (((uint32_t)(c) & 0xFFFFu) << 16)

/* Ring indexes are 16 bits; a size of 0 means 65536 */
#define HU_HIA_INDEX_MASK  0xFFFFu

/* Completion status, DW7 bits 3:1 */
#define HU_HIA_ST_OK          0u
#define HU_HIA_ST_NO_PATH     1u
#define HU_HIA_ST_BAD_LENGTH  2u
#define HU_HIA_ST_BAD_ADDR    3u
#define HU_HIA_ST_POISONED    4u

#define HU_HIA_DW7_DONE       (1u << 0)
#define HU_HIA_DW7_STATUS(v)  (((v) >> 1) & 0x7u)

/* Descriptors: 32 bytes, little-endian words, 32-byte aligned */
struct hu_hia_tx_desc {
    uint32_t addr_lo; /* buffer address 31:0, bits 4:0 zero */
    uint32_t addr_hi; /* buffer address 63:32 */
    uint32_t ctl;     /* LENGTH 8:0, PDF 19:16, SUPPID 20, HOPID 30:24 */
    uint32_t flags;   /* INT 0, NOWB 1 */
    uint32_t rsvd[3];
    uint32_t status;  /* DONE 0, STATUS 3:1, written by the adapter */
};

#define HU_HIA_TX_CTL(len, pdf, suppid, hopid) \
    (((uint32_t)(len) & 0x1FFu) | (((uint32_t)(pdf) & 0xFu) << 16) | \
     (((uint32_t)(suppid) & 0x1u) << 20) | (((uint32_t)(hopid) & 0x7Fu) << 24))
#define HU_HIA_TX_FLAG_INT   (1u << 0)
#define HU_HIA_TX_FLAG_NOWB  (1u << 1)

struct hu_hia_rx_desc {
    uint32_t addr_lo; /* buffer of 256 bytes, 32-byte aligned */
    uint32_t addr_hi;
    uint32_t flags;   /* INT 0 */
    uint32_t rsvd;
    uint32_t header;  /* transport header, written by the adapter */
    uint32_t info;    /* LENGTH 8:0, IN_HOPID 22:16, IN_ADP 27:24 */
    uint32_t zero;
    uint32_t status;  /* DONE 0, STATUS 3:1 */
};

#define HU_HIA_RX_FLAG_INT       (1u << 0)
#define HU_HIA_RX_LENGTH(info)   ((info) & 0x1FFu)
#define HU_HIA_RX_IN_HOPID(info) (((info) >> 16) & 0x7Fu)
#define HU_HIA_RX_IN_ADP(info)   (((info) >> 24) & 0xFu)

/* Transport header fields */
#define HU_HIA_HDR_PDF(h)     (((h) >> 28) & 0xFu)
#define HU_HIA_HDR_SUPPID(h)  (((h) >> 27) & 0x1u)
#define HU_HIA_HDR_HOPID(h)   (((h) >> 16) & 0x7Fu)
#define HU_HIA_HDR_LENGTH(h)  (((h) >> 8) & 0xFFu)
#define HU_HIA_HDR_HEC(h)     ((h) & 0xFFu)

#endif
