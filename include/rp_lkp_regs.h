/* ============================================================================
 * rp_lkp_regs.h : Rockport-TM lookup register offsets, fields and commands
 * ============================================================================ */
#ifndef RP_LKP_REGS_H
#define RP_LKP_REGS_H

/* ----------------------------------------------------------------------------
 * Block registers
 * ---------------------------------------------------------------------------- */
#define RP_LKP_ID                   0x000u
#define RP_LKP_BUILD                0x004u
#define RP_LKP_STATUS               0x008u
#define RP_LKP_CMD                  0x00Cu
#define RP_LKP_CMD_DONE             0x010u
#define RP_LKP_LOOKUPS              0x300u
#define RP_LKP_ROUTE_MISSES         0x304u
#define RP_LKP_ACL_HITS             0x308u
#define RP_LKP_ERRORS               0x30Cu
#define RP_LKP_COMMANDS             0x310u
#define RP_LKP_COMMITS              0x314u
#define RP_LKP_ERR_INFO             0x320u
#define RP_LKP_ERR_TAG              0x324u

#define RP_LKP_ID_VALUE             0x4C4B0100u

/* ----------------------------------------------------------------------------
 * Arrays
 * ---------------------------------------------------------------------------- */
#define RP_LKP_STAGE_WORDS          14u
#define RP_LKP_FAMILIES             2u

#define RP_LKP_STAGE(i)             (0x040u + 4u * (i))
#define RP_LKP_RDATA(i)             (0x080u + 4u * (i))
#define RP_LKP_RT_NODE(r)           (0x100u + 4u * (r))
#define RP_LKP_RT_DEF(r)            (0x180u + 4u * (r))
#define RP_LKP_ACL_NODE(f)          (0x200u + 4u * (f))
#define RP_LKP_ACL_DEF(f)           (0x208u + 4u * (f))

/* Route root of a VRF and family, with family 0 for IPv4 and 1 for IPv6 */
#define RP_LKP_ROUTE_ROOT(vrfs, family, vrf) ((family) * (vrfs) + (vrf))

/* ----------------------------------------------------------------------------
 * Fields
 * ---------------------------------------------------------------------------- */
#define RP_LKP_BUILD_TRIE_SHIFT     0u
#define RP_LKP_BUILD_TRIE_MASK      0x0000000Fu
#define RP_LKP_BUILD_ACL_SHIFT      4u
#define RP_LKP_BUILD_ACL_MASK       0x000000F0u
#define RP_LKP_BUILD_LATENCY_SHIFT  8u
#define RP_LKP_BUILD_LATENCY_MASK   0x0000FF00u
#define RP_LKP_BUILD_FIFO_SHIFT     16u
#define RP_LKP_BUILD_FIFO_MASK      0x00FF0000u
#define RP_LKP_BUILD_QUEUE_SHIFT    24u
#define RP_LKP_BUILD_QUEUE_MASK     0x0F000000u

#define RP_LKP_STATUS_BANK          0x00000001u
#define RP_LKP_STATUS_COMMIT        0x00000002u
#define RP_LKP_STATUS_QUEUE_SHIFT   4u
#define RP_LKP_STATUS_QUEUE_MASK    0x000000F0u
#define RP_LKP_STATUS_SEQ_SHIFT     8u
#define RP_LKP_STATUS_SEQ_MASK      0x0000FF00u

#define RP_LKP_CMD_ADDR_SHIFT       0u
#define RP_LKP_CMD_ADDR_MASK        0x0000FFFFu
#define RP_LKP_CMD_RAM_SHIFT        16u
#define RP_LKP_CMD_RAM_MASK         0x001F0000u
#define RP_LKP_CMD_OP_SHIFT         24u
#define RP_LKP_CMD_OP_MASK          0x03000000u
#define RP_LKP_CMD_WORD(op, ram, addr)                                          \
    ((((op) << RP_LKP_CMD_OP_SHIFT) & RP_LKP_CMD_OP_MASK) |                     \
     (((ram) << RP_LKP_CMD_RAM_SHIFT) & RP_LKP_CMD_RAM_MASK) |                  \
     ((addr) & RP_LKP_CMD_ADDR_MASK))

/* RT_NODE, RT_DEF, ACL_NODE and ACL_DEF */
#define RP_LKP_ROOT_VALUE_MASK      0x0000FFFFu
#define RP_LKP_ROOT_VALID           0x00010000u

#define RP_LKP_ERR_INFO_VALID       0x00000001u
#define RP_LKP_ERR_INFO_ACL         0x00000002u
#define RP_LKP_ERR_INFO_KIND_SHIFT  2u
#define RP_LKP_ERR_INFO_KIND_MASK   0x0000000Cu
#define RP_LKP_ERR_INFO_LEVEL_SHIFT 4u
#define RP_LKP_ERR_INFO_LEVEL_MASK  0x000000F0u
#define RP_LKP_ERR_INFO_ADDR_SHIFT  16u
#define RP_LKP_ERR_INFO_ADDR_MASK   0xFFFF0000u
#define RP_LKP_ERR_TAG_MASK         0x0000FFFFu

/* Error kinds, and the level of the route result RAM or the slot RAMs */
#define RP_LKP_ERR_RANGE            0u
#define RP_LKP_ERR_DEPTH            1u
#define RP_LKP_ERR_NODE             2u
#define RP_LKP_ERR_LEVEL_END        15u

/* ----------------------------------------------------------------------------
 * Commands
 * ---------------------------------------------------------------------------- */
#define RP_LKP_OP_WRITE             0u
#define RP_LKP_OP_READ              1u
#define RP_LKP_OP_COMMIT            2u

#define RP_LKP_RAM_TRIE(k)          (k)
#define RP_LKP_RAM_RESULT           16u
#define RP_LKP_RAM_SLOT(s)          (20u + (s))
#define RP_LKP_RAM_ACL(k)           (24u + (k))

#endif /* RP_LKP_REGS_H */
