/* Huahine-USB4 PCIe adapters as the connection manager sees them */
#ifndef HU_PCIE_REGS_H
#define HU_PCIE_REGS_H

#include <stdint.h>

#ifndef HU_FIELD
#define HU_FIELD(value, msb, lsb) (((value) >> (lsb)) & ((1u << ((msb) - (lsb) + 1)) - 1u))
#endif

/* Adapter numbers */
#define HU_HOST_PCIE_DOWN 8u
#define HU_DEV_PCIE_UP 8u
#define HU_DEV_PCIE_DOWN 9u
#define HU_HOST_MAX_ADAPTER 8u
#define HU_DEV_MAX_ADAPTER 9u

/* ADP_CS_2 type triplets, as the reference's adapter table gives them
 * (section 4). Its value rows are not settled, see the known issues. */
#define HU_ADP_TYPE(protocol, version, subtype)                              \
    ((uint32_t)0x01000000u | ((uint32_t)(protocol) << 16) |                 \
     ((uint32_t)(version) << 8) | (uint32_t)(subtype))
#define HU_ADP_TYPE_PCIE_DOWN HU_ADP_TYPE(0x10u, 0x01u, 0x02u)
#define HU_ADP_TYPE_PCIE_UP HU_ADP_TYPE(0x0eu, 0x01u, 0x01u)

/* PCIe Adapter Configuration Capability (our own field positions) */
#define HU_CAP_ID_PCIE 0x04
#define HU_PCIE_CAP 0x08
#define HU_PCIE_CS_1 0x09 /* 4:0 LTSSM, 16 Link Up, 17 TX EI, 18 RX EI, 30 RST, 31 PE */
#define HU_PCIE_SPACE_DWS 0x0a
#define HU_PCIE_LTSSM(dw) HU_FIELD(dw, 4, 0)
#define HU_PCIE_LINK_UP (1u << 16)
#define HU_PCIE_TX_EI (1u << 17)
#define HU_PCIE_RX_EI (1u << 18)
#define HU_PCIE_RST (1u << 30) /* Downstream: RW, sends PERST Active. Upstream: RO, PERST# asserted */
#define HU_PCIE_PE (1u << 31)

/* Tunneled path: HopID 8 into the adapter, entry 8 out of it */
#define HU_PCIE_HOPID 8u

#endif
