#ifndef SFX_SCB_REGS_H
#define SFX_SCB_REGS_H

/*
 * Register map of the Sfax-SCB bridge. APB, 12-bit byte offsets, 32-bit
 * registers, word accesses only. An offset not listed here (including a
 * misaligned one) answers with PSLVERR. Writes to read-only registers are
 * ignored and answer without an error.
 */

/* IDENTIFICATION */
#define SFX_ID                       0x000u
#define SFX_ID_VALUE                 0x53465842u

#define SFX_VERSION                  0x004u
#define SFX_VERSION_VALUE            0x00010000u
#define SFX_VERSION_MAJOR_SHIFT      16u
#define SFX_VERSION_MAJOR_MASK       0xFFFF0000u
#define SFX_VERSION_MINOR_SHIFT      0u
#define SFX_VERSION_MINOR_MASK       0x0000FFFFu

#define SFX_BUILD                    0x008u
#define SFX_BUILD_SOCKETS_SHIFT      0u
#define SFX_BUILD_SOCKETS_MASK       0x0000000Fu
#define SFX_BUILD_LINKS_SHIFT        4u
#define SFX_BUILD_LINKS_MASK         0x000000F0u
#define SFX_BUILD_OUT_ENTRIES_SHIFT  8u
#define SFX_BUILD_OUT_ENTRIES_MASK   0x0000FF00u
#define SFX_BUILD_IN_ENTRIES_SHIFT   16u
#define SFX_BUILD_IN_ENTRIES_MASK    0x00FF0000u
#define SFX_BUILD_FILTER_WAYS_SHIFT  24u
#define SFX_BUILD_FILTER_WAYS_MASK   0xFF000000u
#define SFX_BUILD_DUO_VALUE          0x10404012u
#define SFX_BUILD_QUAD_VALUE         0x10404034u

#define SFX_SOCKET                   0x00Cu
#define SFX_SOCKET_ID_SHIFT          0u
#define SFX_SOCKET_ID_MASK           0x00000003u

/* STATUS AND CONTROL */
/* Link bits are per link, link 0 in the lowest bit. */
#define SFX_STATUS                   0x010u
#define SFX_STATUS_FILTER_READY      0x00000001u
#define SFX_STATUS_ISOLATED          0x00000002u
#define SFX_STATUS_LINK_UP_SHIFT     4u
#define SFX_STATUS_LINK_UP_MASK      0x00000070u
#define SFX_STATUS_LINK_FATAL_SHIFT  8u
#define SFX_STATUS_LINK_FATAL_MASK   0x00000700u
/* pm_state_e of link l in bits 17+2l:16+2l: 0 active, 1 standby, 2 sleep. */
#define SFX_STATUS_LINK_PM_SHIFT(l)  (16u + 2u * (l))
#define SFX_STATUS_LINK_PM_MASK(l)   (0x3u << SFX_STATUS_LINK_PM_SHIFT(l))
#define SFX_PM_ACTIVE                0u
#define SFX_PM_STANDBY               1u
#define SFX_PM_SLEEP                 2u

#define SFX_CTRL                     0x014u
#define SFX_CTRL_PM_ENABLE           0x00000001u
#define SFX_CTRL_GROUP_FORCE_ON_SHIFT 8u
#define SFX_CTRL_GROUP_FORCE_ON_MASK 0x0000FF00u
#define SFX_CTRL_RESET               0x00000001u

/* TUNING */
#define SFX_ROTATE_QUANTUM           0x020u
#define SFX_ROTATE_QUANTUM_MASK      0x0000FFFFu
#define SFX_ROTATE_QUANTUM_RESET     1u

#define SFX_REPLAY_LIMIT             0x024u
#define SFX_REPLAY_LIMIT_MASK        0x000000FFu
#define SFX_REPLAY_LIMIT_RESET       8u

#define SFX_BI_PACK_TIMEOUT          0x028u
#define SFX_BI_PACK_TIMEOUT_MASK     0x000000FFu
#define SFX_BI_PACK_TIMEOUT_RESET    16u

#define SFX_FILTER_WAKE_DELAY        0x02Cu
#define SFX_FILTER_WAKE_DELAY_MASK   0x000000FFu
#define SFX_FILTER_WAKE_DELAY_RESET  8u

#define SFX_STANDBY_IDLE             0x030u
#define SFX_STANDBY_IDLE_MASK        0x0000FFFFu
#define SFX_STANDBY_IDLE_RESET       64u

#define SFX_SLEEP_IDLE               0x034u
#define SFX_SLEEP_IDLE_MASK          0x0000FFFFu
#define SFX_SLEEP_IDLE_RESET         1024u

/* ERRORS */
/* Error codes. ERR_STATUS, IRQ_ENABLE and IRQ_STATUS hold bit (1 << code). */
#define SFX_ERR_UNMAPPED             1u
#define SFX_ERR_NOT_HOME             2u
#define SFX_ERR_CRC                  3u
#define SFX_ERR_REPLAY_LIMIT         4u
#define SFX_ERR_LINK_DOWN            5u
#define SFX_ERR_NO_ENTRY             6u
#define SFX_ERR_ISOLATED             7u
#define SFX_ERR_REMOTE_ERROR         8u
#define SFX_ERR_BIT(code)            (1u << (code))
#define SFX_ERR_BITS_MASK            0x000001FEu

/* Error sources in ERR_FIRST. Isolation is reported under SFX_SRC_POWER. */
#define SFX_SRC_FABRIC_PORT          0u
#define SFX_SRC_OUT_TRACKER          1u
#define SFX_SRC_IN_TRACKER           2u
#define SFX_SRC_EXPORT               3u
#define SFX_SRC_FILTER               4u
#define SFX_SRC_LINK0                5u
#define SFX_SRC_LINK1                6u
#define SFX_SRC_LINK2                7u
#define SFX_SRC_POWER                8u

/*
 * Sticky, write 1 to clear. A write that clears the last set bit also empties
 * ERR_FIRST and ERR_ADDR, and the next error is logged as the first. After a
 * bridge-only reset the log already holds SFX_ERR_ISOLATED.
 */
#define SFX_ERR_STATUS               0x040u

#define SFX_ERR_FIRST                0x044u
#define SFX_ERR_FIRST_CODE_SHIFT     0u
#define SFX_ERR_FIRST_CODE_MASK      0x0000000Fu
#define SFX_ERR_FIRST_SOURCE_SHIFT   8u
#define SFX_ERR_FIRST_SOURCE_MASK    0x00000F00u
#define SFX_ERR_FIRST_VALID          0x80000000u

/* Line address (physical address bits 47:6) of the first error. */
#define SFX_ERR_ADDR_LO              0x048u
#define SFX_ERR_ADDR_HI              0x04Cu
#define SFX_ERR_ADDR_HI_MASK         0x000003FFu

/* Saturating event counts, cleared by reset only. */
#define SFX_ERR_COUNT                0x050u
#define SFX_CRC_COUNT                0x054u

/* INTERRUPT */
/* IRQ_STATUS = ERR_STATUS & IRQ_ENABLE, and irq follows its OR one cycle later. */
#define SFX_IRQ_ENABLE               0x060u
#define SFX_IRQ_ENABLE_RESET         0x000000F0u
#define SFX_IRQ_STATUS               0x064u

/* ADDRESS MAP */
/* Range r covers 1 MiB blocks BASE..LIMIT (physical address bits 47:20). */
#define SFX_ADDR_RANGES              8u
#define SFX_ADDR_MAP(r)              (0x100u + 16u * (r))
#define SFX_ADDR_MAP_BASE(r)         (SFX_ADDR_MAP(r) + 0x0u)
#define SFX_ADDR_MAP_LIMIT(r)        (SFX_ADDR_MAP(r) + 0x4u)
#define SFX_ADDR_MAP_ATTR(r)         (SFX_ADDR_MAP(r) + 0x8u)
#define SFX_ADDR_MAP_BLOCK_MASK      0x0FFFFFFFu
#define SFX_ADDR_MAP_ATTR_VALID      0x00000001u
#define SFX_ADDR_MAP_ATTR_HOME_SHIFT 4u
#define SFX_ADDR_MAP_ATTR_HOME_MASK  0x00000030u

/* LINK AND POWER COUNTERS */
/*
 * Count from reset and wrap at 2^32. Link l has a 32-byte block at
 * 0x200 + 32l, and only the links of the build are mapped (link 0 in duo).
 */
#define SFX_LINK_BLOCK(l)            (0x200u + 32u * (l))
#define SFX_LINK_DATA_FIRST(l)       (SFX_LINK_BLOCK(l) + 0x00u)
#define SFX_LINK_SLOTS(l)            (SFX_LINK_BLOCK(l) + 0x04u)
#define SFX_LINK_REPLAYED(l)         (SFX_LINK_BLOCK(l) + 0x08u)
#define SFX_LINK_SLEEP(l)            (SFX_LINK_BLOCK(l) + 0x0Cu)
#define SFX_LINK_STANDBY(l)          (SFX_LINK_BLOCK(l) + 0x10u)
/* Enabled group-cycles, summed over the 16 tracker groups of both trackers. */
#define SFX_GROUP_ON                 0x280u
#define SFX_CYCLES                   0x284u

#endif
