/* Oujda-VLSU APB register map */
#ifndef OJV_REGS_H
#define OJV_REGS_H

/* Offsets from the block's APB base, 32-bit registers */
#define OJV_ID            0x000u /* RO */
#define OJV_CONFIG        0x004u /* RO */
#define OJV_RD_WDOG       0x008u /* RW */
#define OJV_WR_WDOG       0x00Cu /* RW */
#define OJV_IRQ_STATUS    0x010u /* RW1C */
#define OJV_IRQ_ENABLE    0x014u /* RW */
#define OJV_CE_RB         0x020u /* RO, write clears */
#define OJV_CE_SD         0x024u /* RO, write clears */
#define OJV_CE_OI         0x028u /* RO, write clears */
#define OJV_ELOG_STATUS   0x030u /* RO */
#define OJV_ELOG_CAUSE    0x034u /* RO */
#define OJV_ELOG_ADDR_LO  0x038u /* RO */
#define OJV_ELOG_ADDR_HI  0x03Cu /* RO */
#define OJV_ELOG_POP      0x040u /* WO */

/* Reset values */
#define OJV_ID_VALUE          0x4F4A5601u
#define OJV_RD_WDOG_RESET     0x00001000u
#define OJV_WR_WDOG_RESET     0x00001000u
#define OJV_IRQ_STATUS_RESET  0x00000000u
#define OJV_IRQ_ENABLE_RESET  0x00000000u
#define OJV_CE_RESET          0x00000000u
#define OJV_ELOG_RESET        0x00000000u

/* CONFIG */
#define OJV_CONFIG_VLEN_SHIFT   0
#define OJV_CONFIG_VLEN_MASK    0x0000FFFFu
#define OJV_CONFIG_RIDS_SHIFT   16
#define OJV_CONFIG_RIDS_MASK    0x00FF0000u
#define OJV_CONFIG_WIDS_SHIFT   24
#define OJV_CONFIG_WIDS_MASK    0xFF000000u

/* RD_WDOG and WR_WDOG: limit in cycles, 0 disables the watchdog */
#define OJV_WDOG_LIMIT_MASK     0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define OJV_IRQ_LOGGED          (1u << 0)
#define OJV_IRQ_OVERFLOW        (1u << 1)

/* CE_RB, CE_SD and CE_OI: saturating counts of corrected errors */
#define OJV_CE_COUNT_MASK       0x0000FFFFu

/* ELOG_STATUS */
#define OJV_ELOG_COUNT_MASK     0x00000007u
#define OJV_ELOG_OVERFLOW       (1u << 8)
#define OJV_ELOG_DEPTH          4u

/* ELOG_CAUSE */
#define OJV_ELOG_CAUSE_MASK     0x0000000Fu
#define OJV_ELOG_BRESP_SLVERR   1u
#define OJV_ELOG_BRESP_DECERR   2u
#define OJV_ELOG_WR_TIMEOUT     3u
#define OJV_ELOG_SD_UNCORR      4u
#define OJV_ELOG_OI_UNCORR      5u
#define OJV_ELOG_PERFORM_FAULT  6u

/* ELOG_ADDR_LO holds PA[31:0] of the line, ELOG_ADDR_HI PA[47:32] in [15:0] */
#define OJV_ELOG_ADDR_HI_MASK   0x0000FFFFu

#endif /* OJV_REGS_H */
