/* Huahine-USB4 configuration spaces as the connection manager sees them */
#ifndef HU_CFG_REGS_H
#define HU_CFG_REGS_H

#include <stdint.h>

#define HU_FIELD(value, msb, lsb) (((value) >> (lsb)) & ((1u << ((msb) - (lsb) + 1)) - 1u))

/* Transport header (USB4 v2 configuration space and tunneling, section 1).
 * HEC sits in bits 7:0 and Length in 15:8, the only order in which the HEC
 * can cover bits 31:8. */
#define HU_HDR_PDF(h)    HU_FIELD(h, 31, 28)
#define HU_HDR_SUPPID(h) HU_FIELD(h, 27, 27)
#define HU_HDR_HOPID(h)  HU_FIELD(h, 22, 16)
#define HU_HDR_LENGTH(h) HU_FIELD(h, 15, 8)
#define HU_HDR_HEC(h)    HU_FIELD(h, 7, 0)

/* Control packet types (section 6) */
enum hu_ctl_pdf {
    HU_CTL_READ = 0x1,
    HU_CTL_WRITE = 0x2,
    HU_CTL_NOTIFICATION = 0x3,
    HU_CTL_NOTIFICATION_ACK = 0x4,
    HU_CTL_HOT_PLUG = 0x5,
    HU_CTL_INTER_DOMAIN_REQ = 0x6,
    HU_CTL_INTER_DOMAIN_RESP = 0x7,
    HU_CTL_ENH_NOTIFICATION_ACK = 0x8,
};

/* Request DW3: Address, Size and Adapter Num are the standard's (table
 * 6-2); space select and sequence number are this router's own. */
#define HU_REQ_DW3(addr, size, adp, space, seq)                                   \
    ((uint32_t)((addr) & 0x1fffu) | ((uint32_t)((size) & 0x3fu) << 13) |         \
     ((uint32_t)((adp) & 0x3fu) << 19) | ((uint32_t)((space) & 0x3u) << 25) |    \
     ((uint32_t)((seq) & 0x3u) << 27))

enum hu_cfg_space {
    HU_CS_PATH = 0,
    HU_CS_ADAPTER = 1,
    HU_CS_ROUTER = 2,
    HU_CS_COUNTERS = 3,
};

/* Router space (section 3); CS_3 bit 31 and CS_4 to CS_6 are our own */
#define HU_ROUTER_CS_0 0x00 /* 15:0 Vendor ID, 31:16 Product ID */
#define HU_ROUTER_CS_1 0x01 /* 7:0 Next Cap, 13:8 Upstream Adapter, 19:14 Max Adapter, 22:20 Depth, 31:24 Revision */
#define HU_ROUTER_CS_2 0x02 /* TopologyID Low */
#define HU_ROUTER_CS_3 0x03 /* 23:0 TopologyID High, 31 TopologyID Valid */
#define HU_ROUTER_CS_4 0x04 /* 7:0 Notification Timeout (x256 cycles), 15:8 CMUV, 31:24 USB4 Version */
#define HU_ROUTER_CS_5 0x05 /* 0 Sleep, 1 Wake on Plug, 2 Wake on USB3, 31 Configuration Valid */
#define HU_ROUTER_CS_6 0x06 /* 0 Sleep Ready, 5:4 state, 8 Configuration Ready */
#define HU_ROUTER_TOPO_VALID (1u << 31)
#define HU_ROUTER_SLEEP (1u << 0)
#define HU_ROUTER_WAKE_ON_PLUG (1u << 1)
#define HU_ROUTER_WAKE_ON_USB3 (1u << 2)
#define HU_ROUTER_CONFIG_VALID (1u << 31)
#define HU_ROUTER_SLEEP_READY (1u << 0)
#define HU_ROUTER_STATE(cs6) HU_FIELD(cs6, 5, 4)
#define HU_ROUTER_CONFIG_READY (1u << 8)
#define HU_ROUTER_CAP_TMU 0x08
#define HU_ROUTER_CAP_VSEC 0x0c
#define HU_ROUTER_SPACE_DWS 0x10

enum hu_router_state {
    HU_RS_UNPLUGGED = 0,
    HU_RS_PLUGGED = 1,
    HU_RS_ENUMERATED = 2,
    HU_RS_SLEEP = 3,
};

/* VSEC (our own): 0Dh build code, 0Eh scratch, 0Fh design version */
#define HU_VSEC_BUILD 0x0d
#define HU_VSEC_SCRATCH 0x0e
#define HU_VSEC_VERSION 0x0f /* 7:0 minor, 15:8 major */
#define HU_VERSION_MINOR(dw) HU_FIELD(dw, 7, 0)
#define HU_VERSION_MAJOR(dw) HU_FIELD(dw, 15, 8)
#define HU_VERSION_VALUE 0x00000200u /* 2.0 */
#define HU_BUILD_HOST 0x48550001u
#define HU_BUILD_DEVICE 0x48550002u

/* Capability header and IDs; TMU 03h is the standard's */
#define HU_CAP_NEXT(dw) HU_FIELD(dw, 7, 0)
#define HU_CAP_ID(dw)   HU_FIELD(dw, 15, 8)
#define HU_CAP_ID_LANE 0x01
#define HU_CAP_ID_TMU  0x03
#define HU_CAP_ID_USB3 0x04
#define HU_CAP_ID_VSEC 0x05
#define HU_CAP_ID_PORT 0x06

/* TMU capability HiFi values (section 11) */
#define HU_TMU_CS_1 0x09 /* 15:0 Replenish Timeout, 23:16 Replenish Threshold, 31:24 ReplenishN */
#define HU_TMU_CS_2 0x0a /* 7:0 DirSwitchN, 15:8 AdapterTimeSyncInterval */
#define HU_TMU_HIFI_REPLENISH_TIMEOUT 3125u
#define HU_TMU_HIFI_REPLENISH_THRESHOLD 0u
#define HU_TMU_HIFI_REPLENISH_N 30u
#define HU_TMU_HIFI_DIR_SWITCH_N 255u
#define HU_TMU_HIFI_ADP_TS_INTERVAL 16u

/* Adapter space (section 4); ADP_CS_3, ADP_CS_4 and the capabilities are our own */
#define HU_ADP_CS_2 0x02 /* 7:0 Sub-type, 15:8 Version, 23:16 Protocol, 31:24 01h */
#define HU_ADP_CS_3 0x03 /* 6:0 Max Input HopID, 16:10 Max Output HopID, 25:20 Adapter Number */
#define HU_ADP_CS_4 0x04 /* 9:0 NFC Buffers, 19:10 Total Buffers, 29:20 Link Credits Allocated */
#define HU_LANE_CAP 0x08
#define HU_LANE_CS_1 0x09 /* 14 Lane Disable, 30:27 state */
#define HU_PORT_CAP 0x0a
#define HU_PORT_CS_1 0x0b /* 0 Lock, 1 Disable Hot Plug Events, 31 Link Up */
#define HU_USB3_CAP 0x08
#define HU_USB3_CS_1 0x09 /* 0 Remote Termination, 30 Valid, 31 Path Enable */
#define HU_USB3_PATH_ENABLE (1u << 31)
#define HU_USB3_VALID (1u << 30)

/* Path space (section 5, table 8-22): entry n at DW 2n */
#define HU_PATH_DW0(out_hopid, out_adp, credits, pmps)                       \
    ((uint32_t)((out_hopid) & 0x7fu) | ((uint32_t)((out_adp) & 0x3fu) << 11) | \
     ((uint32_t)((credits) & 0x7fu) << 17) | ((uint32_t)((pmps) & 1u) << 24))
#define HU_PATH_DW1(weight, counter_id, ce, ise, ese, valid)                       \
    ((uint32_t)((weight) & 0xfu) | ((uint32_t)((counter_id) & 0x7ffu) << 12) |    \
     ((uint32_t)((ce) & 1u) << 23) | ((uint32_t)((ise) & 1u) << 26) |             \
     ((uint32_t)((ese) & 1u) << 27) | ((uint32_t)((valid) & 1u) << 31))
#define HU_PATH_PRIORITY(dw1) HU_FIELD(dw1, 10, 8)

/* Counters space (our own): error counters then eight sets of four DWs */
enum hu_err_counter {
    HU_ERR_HEC_CORRECTED = 0,
    HU_ERR_HEC_DROPPED = 1,
    HU_ERR_NO_PATH = 2,
    HU_ERR_FRAMING = 3,
    HU_ERR_OVERFLOW = 4,
    HU_ERR_POISONED = 5,
    HU_ERR_LINK_DISCARD = 6,
    HU_ERR_CONTROL = 7,
};
#define HU_CNT_SET(n) (0x08 + 4 * (n)) /* +0 packets, +1 drops, +2 poisoned */

#endif
