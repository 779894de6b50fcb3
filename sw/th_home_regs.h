// =============================================================================
// th_home_regs.h : register offsets and fields of one slice
// =============================================================================

#ifndef TH_HOME_REGS_H
#define TH_HOME_REGS_H

// -----------------------------------------------------------------------------
// Offsets
// -----------------------------------------------------------------------------

#define TH_HOME_ID                   0x000u
#define TH_HOME_BUILD                0x004u
#define TH_HOME_CTRL                 0x010u
#define TH_HOME_ALLOC                0x014u
#define TH_HOME_PART_MASK(g)         (0x020u + 4u * (unsigned)(g))
#define TH_HOME_QOS_RESERVE          0x030u
#define TH_HOME_RETRY_AGE            0x034u
#define TH_HOME_DDR_INTERLEAVE       0x038u
#define TH_HOME_PMEM_BASE_LO(r)      (0x040u + 16u * (unsigned)(r))
#define TH_HOME_PMEM_BASE_HI(r)      (0x044u + 16u * (unsigned)(r))
#define TH_HOME_PMEM_LIMIT_LO(r)     (0x048u + 16u * (unsigned)(r))
#define TH_HOME_PMEM_LIMIT_HI(r)     (0x04Cu + 16u * (unsigned)(r))
#define TH_HOME_MAINT                0x060u
#define TH_HOME_ERR_STATUS           0x080u
#define TH_HOME_ERR_ADDR_LO          0x084u
#define TH_HOME_ERR_ADDR_HI          0x088u
#define TH_HOME_ERR_SRC_NODE         0x08Cu
#define TH_HOME_CE_COUNT             0x090u
#define TH_HOME_UE_COUNT             0x094u
#define TH_HOME_IRQ_ENABLE           0x0A0u
#define TH_HOME_IRQ_STATUS           0x0A4u
#define TH_HOME_PERF(n)              (0x100u + 4u * (unsigned)(n))

#define TH_HOME_NUM_PART_GROUPS      4u
#define TH_HOME_NUM_PMEM             2u
#define TH_HOME_NUM_PERF             8u

// -----------------------------------------------------------------------------
// Fields: shift, and mask in place
// -----------------------------------------------------------------------------

// ID
#define TH_HOME_ID_SLICE_SHIFT       0u
#define TH_HOME_ID_SLICE_MASK        0x0000000Fu
#define TH_HOME_ID_DEVICE_SHIFT      16u
#define TH_HOME_ID_DEVICE_MASK       0xFFFF0000u
#define TH_HOME_ID_DEVICE_VALUE      0x5448u

// BUILD
#define TH_HOME_BUILD_TRACKERS_SHIFT 0u
#define TH_HOME_BUILD_TRACKERS_MASK  0x000000FFu
#define TH_HOME_BUILD_SLC_SETS_SHIFT 8u
#define TH_HOME_BUILD_SLC_SETS_MASK  0x000FFF00u

// CTRL
#define TH_HOME_CTRL_DCT_EN          0x00000001u
#define TH_HOME_CTRL_DMT_EN          0x00000002u
#define TH_HOME_CTRL_DWT_EN          0x00000004u

// ALLOC, one bit per allocation class
#define TH_HOME_ALLOC_READ           0x00000001u
#define TH_HOME_ALLOC_READ_ONCE      0x00000002u
#define TH_HOME_ALLOC_WRITE          0x00000004u
#define TH_HOME_ALLOC_COPY_BACK      0x00000008u
#define TH_HOME_ALLOC_WRITE_EVICT    0x00000010u
#define TH_HOME_ALLOC_ATOMIC         0x00000020u
#define TH_HOME_ALLOC_STASH          0x00000040u
#define TH_HOME_ALLOC_CMO            0x00000080u

// PART_MASKg
#define TH_HOME_PART_MASK_WAYS_SHIFT 0u
#define TH_HOME_PART_MASK_WAYS_MASK  0x0000FFFFu

// QOS_RESERVE, one byte per class
#define TH_HOME_QOS_RESERVE_SHIFT(c) (8u * (unsigned)(c))
#define TH_HOME_QOS_RESERVE_MASK(c)  (0xFFu << TH_HOME_QOS_RESERVE_SHIFT(c))

// RETRY_AGE
#define TH_HOME_RETRY_AGE_LIMIT_SHIFT 0u
#define TH_HOME_RETRY_AGE_LIMIT_MASK  0x00000FFFu

// DDR_INTERLEAVE
#define TH_HOME_DDR_INTERLEAVE_SHIFT_SHIFT 0u
#define TH_HOME_DDR_INTERLEAVE_SHIFT_MASK  0x00000003u

// PMEMr_BASE_HI, PMEMr_LIMIT_HI (line address bits [41:32]). A limit names
// the last line of its region, so a region can end at the top line.
#define TH_HOME_PMEM_HI_SHIFT        0u
#define TH_HOME_PMEM_HI_MASK         0x000003FFu

// MAINT
#define TH_HOME_MAINT_OP_SHIFT       0u
#define TH_HOME_MAINT_OP_MASK        0x00000003u
#define TH_HOME_MAINT_GO             0x00000010u
#define TH_HOME_MAINT_BUSY           0x00000020u
#define TH_HOME_MAINT_ERROR          0x00000040u
#define TH_HOME_MAINT_SET_SHIFT      8u
#define TH_HOME_MAINT_SET_MASK       0x0007FF00u
#define TH_HOME_MAINT_WAY_SHIFT      20u
#define TH_HOME_MAINT_WAY_MASK       0x00F00000u

#define TH_HOME_MAINT_OP_CLEAN       0u
#define TH_HOME_MAINT_OP_INVALIDATE  1u
#define TH_HOME_MAINT_OP_CLEAN_INV   2u

// ERR_STATUS
#define TH_HOME_ERR_STATUS_VALID     0x00000001u
#define TH_HOME_ERR_STATUS_OVERFLOW  0x00000002u
#define TH_HOME_ERR_STATUS_CODE_SHIFT   4u
#define TH_HOME_ERR_STATUS_CODE_MASK    0x000000F0u
#define TH_HOME_ERR_STATUS_SOURCE_SHIFT 8u
#define TH_HOME_ERR_STATUS_SOURCE_MASK  0x00000700u

// ERR_ADDR_HI, ERR_SRC_NODE
#define TH_HOME_ERR_ADDR_HI_MASK     0x000003FFu
#define TH_HOME_ERR_SRC_NODE_MASK    0x0000007Fu

// CE_COUNT, UE_COUNT
#define TH_HOME_ERR_COUNT_MASK       0x0000FFFFu

// IRQ_ENABLE, IRQ_STATUS
#define TH_HOME_IRQ_CE               0x00000001u
#define TH_HOME_IRQ_UE               0x00000002u
#define TH_HOME_IRQ_OTHER            0x00000004u
#define TH_HOME_IRQ_MAINT            0x00000008u

// -----------------------------------------------------------------------------
// Values
// -----------------------------------------------------------------------------

// ERR_STATUS.CODE
#define TH_HOME_ERR_SF_TAG_CE        0x1u
#define TH_HOME_ERR_SF_TAG_UE        0x2u
#define TH_HOME_ERR_SLC_TAG_CE       0x3u
#define TH_HOME_ERR_SLC_TAG_UE       0x4u
#define TH_HOME_ERR_TAG_HARD         0x5u
#define TH_HOME_ERR_SLC_DATA_CE      0x6u
#define TH_HOME_ERR_SLC_DATA_UE      0x7u
#define TH_HOME_ERR_WB_DATA_UE       0x8u
#define TH_HOME_ERR_SUB_RESP         0x9u
#define TH_HOME_ERR_WRITE_CANCEL     0xAu
#define TH_HOME_ERR_DWT_CANCEL       0xBu
#define TH_HOME_ERR_MALFORMED        0xCu
#define TH_HOME_ERR_BAD_SOURCE       0xDu
#define TH_HOME_ERR_UNEXPECTED       0xEu
#define TH_HOME_ERR_DATA_TIMEOUT     0xFu

// ERR_STATUS.SOURCE
#define TH_HOME_ERR_SRC_INGRESS      0u
#define TH_HOME_ERR_SRC_SF           1u
#define TH_HOME_ERR_SRC_SLC          2u
#define TH_HOME_ERR_SRC_MEM          3u
#define TH_HOME_ERR_SRC_TRACKER      4u
#define TH_HOME_ERR_SRC_ROUTE        5u
#define TH_HOME_ERR_SRC_DBUF         6u

// PERFn events
#define TH_HOME_PERF_REQ_ACCEPTED    0u
#define TH_HOME_PERF_RETRY           1u
#define TH_HOME_PERF_SLC_HIT         2u
#define TH_HOME_PERF_SLC_MISS        3u
#define TH_HOME_PERF_SNOOP           4u
#define TH_HOME_PERF_SF_VICTIM       5u
#define TH_HOME_PERF_MEM_READ        6u
#define TH_HOME_PERF_MEM_WRITE       7u

#endif  // TH_HOME_REGS_H
