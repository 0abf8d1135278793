/* Bamburgh-ATTN registers, descriptor and completion record */
#ifndef BMB_REGS_H
#define BMB_REGS_H

/* Register offsets */
#define BMB_VERSION          0x000u
#define BMB_CTRL             0x004u
#define BMB_STATUS           0x008u
#define BMB_RING_BASE_LO     0x010u
#define BMB_RING_BASE_HI     0x014u
#define BMB_RING_SIZE        0x018u
#define BMB_RING_TAIL        0x01Cu
#define BMB_RING_HEAD        0x020u
#define BMB_CPL_BASE_LO      0x024u
#define BMB_CPL_BASE_HI      0x028u
#define BMB_CPL_SIZE         0x02Cu
#define BMB_CPL_HEAD         0x030u
#define BMB_CPL_TAIL         0x034u
#define BMB_INT_STATUS       0x038u
#define BMB_INT_ENABLE       0x03Cu
#define BMB_ERR_STATUS       0x040u
#define BMB_ABORT_SEQ        0x044u
#define BMB_ABORT_CTRL       0x048u
#define BMB_ERR_INDEX        0x04Cu

#define BMB_VERSION_VALUE    0x00010000u

/* Register fields */
#define BMB_CTRL_ENABLE             0x1u
#define BMB_STATUS_IDLE             0x1u
#define BMB_STATUS_FETCH_STOPPED    0x2u
#define BMB_RING_BASE_LO_MASK       0xFFFFFFC0u
#define BMB_CPL_BASE_LO_MASK        0xFFFFFFE0u
#define BMB_BASE_HI_MASK            0x000000FFu
#define BMB_INDEX_MASK              0x0000FFFFu
#define BMB_INT_CPL                 0x1u
#define BMB_INT_RING_ERR            0x2u
#define BMB_INT_SEQ_ABORT           0x4u

#define BMB_ERR_STATUS_VALID        0x80000000u
#define BMB_ERR_STATUS_CODE_SHIFT   24u
#define BMB_ERR_STATUS_CODE_MASK    0x0F000000u
#define BMB_ERR_STATUS_SEQ_MASK     0x0000FFFFu
#define BMB_ERR_INDEX_MASK          0x0000FFFFu

#define BMB_ABORT_SEQ_MASK          0x0000FFFFu
#define BMB_ABORT_CTRL_ABORT        0x1u
#define BMB_ABORT_CTRL_CLEAR        0x2u
#define BMB_ABORT_CTRL_PRESENT      0x100u
#define BMB_ABORT_CTRL_FULL         0x200u
#define BMB_ABORT_CTRL_COUNT_SHIFT  16u
#define BMB_ABORT_CTRL_COUNT_MASK   0x001F0000u
#define BMB_ABORT_SET_SIZE          16u

/* ERR_STATUS codes beyond the completion status codes */
#define BMB_ERR_FETCH               8u
#define BMB_ERR_CPL                 9u

/* Descriptor, 64 bytes little-endian */
#define BMB_DESC_BYTES              64u
#define BMB_DESC_OFF_SEQ            0u
#define BMB_DESC_OFF_FLAGS          2u
#define BMB_DESC_OFF_GROUP          3u
#define BMB_DESC_OFF_QCOUNT         4u
#define BMB_DESC_OFF_APPCOUNT       6u
#define BMB_DESC_OFF_QPOS           8u
#define BMB_DESC_OFF_CTXLEN         12u
#define BMB_DESC_OFF_WINDOW         16u     /* bytes 16-17 */
#define BMB_DESC_OFF_TOPK           18u
#define BMB_DESC_OFF_LOCAL          19u
#define BMB_DESC_OFF_POOLPAGES      20u
#define BMB_DESC_OFF_QPTR           24u
#define BMB_DESC_OFF_OUTPTR         29u
#define BMB_DESC_OFF_LSEPTR         34u
#define BMB_DESC_OFF_BTPTR          39u
#define BMB_DESC_OFF_KVBASE         44u
#define BMB_DESC_OFF_SCALEBASE      49u
#define BMB_DESC_OFF_APPPTR         54u
#define BMB_DESC_OFF_SUMBTPTR       59u
#define BMB_DESC_PTR_BYTES          5u

#define BMB_DESC_FLAG_D128          0x01u
#define BMB_DESC_FLAG_CAUSAL        0x02u
#define BMB_DESC_FLAG_SUMMARY       0x10u
#define BMB_DESC_FLAG_KV_FORMAT_SHIFT 2u
#define BMB_DESC_FLAG_KV_FORMAT_MASK 0x0Cu

/* KV_FORMAT values */
#define BMB_KV_FORMAT_INT8          0u
#define BMB_KV_FORMAT_FP8           1u
#define BMB_KV_FORMAT_INT4          2u

/* Sparse selection */
#define BMB_TOPK_MAX                32u

/* Completion record, 32 bytes */
#define BMB_CPL_BYTES               32u
#define BMB_CPL_OFF_SEQ             0u
#define BMB_CPL_OFF_STATUS          2u
#define BMB_CPL_OFF_FLAGS           3u
#define BMB_CPL_OFF_RING_INDEX      4u

/* Completion status codes */
#define BMB_ST_OK                   0u
#define BMB_ST_MALFORMED            1u
#define BMB_ST_PAGE_RANGE           2u
#define BMB_ST_READ_ERROR           3u
#define BMB_ST_WRITE_ERROR          4u
#define BMB_ST_ABORTED              5u
#define BMB_ST_PAGE_ALIAS           6u

#endif /* BMB_REGS_H */
