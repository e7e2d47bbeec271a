#ifndef IOCB_REGS_H
#define IOCB_REGS_H

/* REGISTER OFFSETS */
#define IOCB_REG_ID               0x000u
#define IOCB_REG_BUILD            0x004u
#define IOCB_REG_CTRL             0x008u
#define IOCB_REG_STATUS           0x00Cu
#define IOCB_REG_HOME_TABLE_LO    0x010u
#define IOCB_REG_HOME_TABLE_HI    0x014u
#define IOCB_REG_TIMEOUT          0x018u
#define IOCB_REG_INT_STATUS       0x020u
#define IOCB_REG_INT_MASK         0x024u
#define IOCB_REG_ERR_ADDR_LO      0x030u
#define IOCB_REG_ERR_ADDR_HI      0x034u
#define IOCB_REG_ERR_INFO         0x038u
#define IOCB_REG_ERR_TAG          0x03Cu
#define IOCB_REG_ERR_COUNT(type)  (0x040u + 4u * (unsigned)(type))
#define IOCB_REG_REGION(n)        (0x100u + 16u * (unsigned)(n))

/* REGION WORDS */
#define IOCB_REGION_STRIDE        16u
#define IOCB_REGION_BASE_LO       0x0u
#define IOCB_REGION_BASE_HI       0x4u
#define IOCB_REGION_LIMIT_LO      0x8u
#define IOCB_REGION_LIMIT_HI      0xCu

#define IOCB_REG_REGION_BASE_LO(n)   (IOCB_REG_REGION(n) + IOCB_REGION_BASE_LO)
#define IOCB_REG_REGION_BASE_HI(n)   (IOCB_REG_REGION(n) + IOCB_REGION_BASE_HI)
#define IOCB_REG_REGION_LIMIT_LO(n)  (IOCB_REG_REGION(n) + IOCB_REGION_LIMIT_LO)
#define IOCB_REG_REGION_LIMIT_HI(n)  (IOCB_REG_REGION(n) + IOCB_REGION_LIMIT_HI)

/* ID */
#define IOCB_BLOCK_ID             0x10CB0100u

/* BUILD */
#define IOCB_BUILD_WRITE_TRACKERS_SHIFT  0
#define IOCB_BUILD_WRITE_TRACKERS_MASK   0x000000FFu   /* trackers minus one */
#define IOCB_BUILD_READ_TRACKERS_SHIFT   8
#define IOCB_BUILD_READ_TRACKERS_MASK    0x0000FF00u   /* trackers minus one */
#define IOCB_BUILD_ID_WIDTH_SHIFT        16
#define IOCB_BUILD_ID_WIDTH_MASK         0x000F0000u   /* width minus one */
#define IOCB_BUILD_DATA_WIDTH_SHIFT      20
#define IOCB_BUILD_DATA_WIDTH_MASK       0x00F00000u   /* log2 of width / 64 */
#define IOCB_BUILD_REGIONS_SHIFT         24
#define IOCB_BUILD_REGIONS_MASK          0xFF000000u

#define IOCB_BUILD_SMALL          0x08030707u
#define IOCB_BUILD_MID            0x08151F0Fu
#define IOCB_BUILD_FULL           0x0837FF7Fu

/* CTRL */
#define IOCB_CTRL_DEFAULT_TYPE_SHIFT   0
#define IOCB_CTRL_DEFAULT_TYPE_MASK    0x00000003u
#define IOCB_CTRL_POISON_SLVERR_SHIFT  2
#define IOCB_CTRL_POISON_SLVERR_MASK   0x00000004u
#define IOCB_CTRL_RESET                0x00000000u

/* STATUS */
#define IOCB_STATUS_LINK_UP_SHIFT  0
#define IOCB_STATUS_LINK_UP_MASK   0x00000001u
#define IOCB_STATUS_RESET          0x00000000u

/* REGION TYPES */
#define IOCB_RTYPE_COHERENT       0u
#define IOCB_RTYPE_NONCOHERENT    1u
#define IOCB_RTYPE_DEVICE         2u
#define IOCB_RTYPE_UNMAPPED       3u

/* HOME TABLE */
#define IOCB_HOME_TABLE_ENTRIES       16u
#define IOCB_HOME_TABLE_ENTRY_WIDTH   4u
#define IOCB_HOME_TABLE_PER_WORD      8u
#define IOCB_HOME_TABLE_ENTRY_MASK    0xFu
#define IOCB_HOME_TABLE_REG(entry)    ((entry) < 8u ? IOCB_REG_HOME_TABLE_LO : IOCB_REG_HOME_TABLE_HI)
#define IOCB_HOME_TABLE_SHIFT(entry)  (4u * ((unsigned)(entry) % 8u))

/* Reset entry i is i mod HOMES, so the reset words depend on the build. */
#define IOCB_HOME_TABLE_RESET_ONE_HOME  0x00000000u

/* TIMEOUT */
#define IOCB_TIMEOUT_SHIFT        0
#define IOCB_TIMEOUT_MASK         0x0000FFFFu
#define IOCB_TIMEOUT_UNIT_CYCLES  256u
#define IOCB_TIMEOUT_RESET        64u

/* ERROR TYPES */
#define IOCB_ERR_UNMAPPED         0u
#define IOCB_ERR_UNSUPPORTED      1u
#define IOCB_ERR_GRANT            2u
#define IOCB_ERR_READ             3u
#define IOCB_ERR_COMPLETION       4u
#define IOCB_ERR_POISON_IN        5u
#define IOCB_ERR_POISON_OUT       6u
#define IOCB_ERR_WRITE_TIMEOUT    7u
#define IOCB_ERR_READ_TIMEOUT     8u
#define IOCB_ERR_PROTOCOL         9u
#define IOCB_ERR_TYPES            10u

/* INT_STATUS AND INT_MASK */
#define IOCB_INT_BIT(type)        (1u << (type))
#define IOCB_INT_ALL_MASK         0x000003FFu
#define IOCB_INT_STATUS_RESET     0x00000000u
#define IOCB_INT_MASK_RESET       0x00000000u

/* ERROR LOG */
#define IOCB_ERR_ADDR_HI_SHIFT    0
#define IOCB_ERR_ADDR_HI_MASK     0x0000FFFFu   /* address bits 47:32 */
#define IOCB_ERR_INFO_TYPE_SHIFT  0
#define IOCB_ERR_INFO_TYPE_MASK   0x0000000Fu
#define IOCB_ERR_INFO_ID_SHIFT    8
#define IOCB_ERR_INFO_ID_MASK     0x00FFFF00u
#define IOCB_ERR_INFO_VALID_SHIFT 31
#define IOCB_ERR_INFO_VALID_MASK  0x80000000u   /* write 1 to clear the log */
#define IOCB_ERR_TAG_SHIFT        0
#define IOCB_ERR_TAG_MASK         0x0000FFFFu
#define IOCB_ERR_COUNT_MASK       0x0000FFFFu   /* saturating */
#define IOCB_ERR_LOG_RESET        0x00000000u

/* REGION FIELDS */
#define IOCB_REGION_TYPE_SHIFT      0
#define IOCB_REGION_TYPE_MASK       0x00000003u
#define IOCB_REGION_ENABLE_SHIFT    2
#define IOCB_REGION_ENABLE_MASK     0x00000004u
#define IOCB_REGION_PAGE_LO_SHIFT   12
#define IOCB_REGION_PAGE_LO_MASK    0xFFFFF000u   /* address bits 31:12 */
#define IOCB_REGION_ADDR_HI_SHIFT   0
#define IOCB_REGION_ADDR_HI_MASK    0x0000FFFFu   /* address bits 47:32 */
#define IOCB_REGION_RESET           0x00000000u
#define IOCB_REGION_PAGE_BYTES      4096u

/* AXUSER FIELDS */
#define IOCB_AXUSER_TAG_SHIFT       0
#define IOCB_AXUSER_TAG_MASK        0x00FFFFu
#define IOCB_AXUSER_RO_SHIFT        16
#define IOCB_AXUSER_RO_MASK         0x010000u
#define IOCB_AXUSER_IDO_SHIFT       17
#define IOCB_AXUSER_IDO_MASK        0x020000u
#define IOCB_AXUSER_POISON_SHIFT    18
#define IOCB_AXUSER_POISON_MASK     0x040000u
#define IOCB_AXUSER_NOSNOOP_SHIFT   19
#define IOCB_AXUSER_NOSNOOP_MASK    0x080000u
#define IOCB_AXUSER_OPCODE_SHIFT    20
#define IOCB_AXUSER_OPCODE_MASK     0xF00000u
#define IOCB_RUSER_POISON_MASK      0x1u

/* AXUSER OPCODES */
#define IOCB_AXOP_NORMAL          0x0u
#define IOCB_AXOP_CLEAN           0x1u
#define IOCB_AXOP_INVALIDATE      0x2u
#define IOCB_AXOP_BARRIER         0x3u
#define IOCB_AXOP_ATOMIC_ADD      0x4u
#define IOCB_AXOP_ATOMIC_SWAP     0x5u
#define IOCB_AXOP_ATOMIC_CAS      0x6u

#endif
