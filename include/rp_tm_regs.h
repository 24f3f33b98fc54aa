/* ============================================================================
 * rp_tm_regs.h : Rockport-TM register offsets, fields and resets
 * ============================================================================ */
#ifndef RP_TM_REGS_H
#define RP_TM_REGS_H

/* ----------------------------------------------------------------------------
 * Block registers
 * ---------------------------------------------------------------------------- */
#define RP_TM_ID                    0x0000u
#define RP_TM_SIZES                 0x0004u
#define RP_TM_LOSSLESS              0x0010u
#define RP_TM_SHARED_SIZE           0x0014u
#define RP_TM_WD_CTRL               0x0018u
#define RP_TM_WD_DETECT             0x001Cu
#define RP_TM_WD_RESTORE            0x0020u
#define RP_TM_WD_TIMEBASE           0x0024u
#define RP_TM_COPY_RESERVE          0x0028u
#define RP_TM_COPY_XOFF             0x002Cu
#define RP_TM_COPY_XON              0x0030u
#define RP_TM_CAL_LEN               0x0034u
#define RP_TM_APPLY                 0x0038u
#define RP_TM_MALFORMED_DROPS       0x0040u
#define RP_TM_LOSSLESS_DROPS        0x0044u
#define RP_TM_COPY_DROPS            0x0048u
#define RP_TM_CREDIT_OVERFLOW       0x004Cu
#define RP_TM_SHARED_USED           0x0050u
#define RP_TM_FREE_CELLS            0x0054u

/* ----------------------------------------------------------------------------
 * Arrays
 * ---------------------------------------------------------------------------- */
#define RP_TM_PROFILE_MIN           0u
#define RP_TM_PROFILE_HDRM          1u
#define RP_TM_PROFILE_XOFF          2u
#define RP_TM_PROFILE_XON           3u
#define RP_TM_NUM_PROFILES          4u
#define RP_TM_CAL_SLOTS             64u

#define RP_TM_PROFILE(i, f)         (0x0080u + 16u * (i) + 4u * (f))
#define RP_TM_PRIO_MAP(q)           (0x0100u + 4u * (q))
#define RP_TM_CAL_SLOT(s)           (0x0200u + 4u * (s))
#define RP_TM_PG_PROFILE(p)         (0x0400u + 4u * (p))
#define RP_TM_G_QUANTUM(g)          (0x0800u + 4u * (g))
#define RP_TM_Q_QUANTUM(q)          (0x1000u + 4u * (q))
#define RP_TM_Q_ALPHA(q)            (0x1400u + 4u * (q))
#define RP_TM_Q_MARK(q)             (0x1800u + 4u * (q))
#define RP_TM_Q_DROPS(q)            (0x2000u + 4u * (q))
#define RP_TM_Q_MARKS(q)            (0x2400u + 4u * (q))
#define RP_TM_Q_STORMS(q)           (0x2800u + 4u * (q))
#define RP_TM_Q_RESTORES(q)         (0x2C00u + 4u * (q))

/* ----------------------------------------------------------------------------
 * Fields
 * ---------------------------------------------------------------------------- */
#define RP_TM_SIZES_PORTS_SHIFT     0u
#define RP_TM_SIZES_PORTS_MASK      0x000000FFu
#define RP_TM_SIZES_QUEUES_SHIFT    8u
#define RP_TM_SIZES_QUEUES_MASK     0x0000FF00u
#define RP_TM_SIZES_GROUPS_SHIFT    16u
#define RP_TM_SIZES_GROUPS_MASK     0x00FF0000u

#define RP_TM_LOSSLESS_MASK         0x000000FFu
#define RP_TM_WD_CTRL_ENABLE        0x00000001u
#define RP_TM_WD_TIME_MASK          0x0000FFFFu
#define RP_TM_CAL_LEN_MASK          0x0000007Fu
#define RP_TM_PRIO_MASK             0x00000007u
#define RP_TM_ALPHA_MASK            0x00000007u
#define RP_TM_QUANTUM_MASK          0x0001FFFFu
#define RP_TM_PG_PROFILE_SHIFT(i)   (2u * (i))
#define RP_TM_PG_PROFILE_MASK(i)    (0x3u << (2u * (i)))

/* Cell counts (SHARED_SIZE, PROFILE, Q_MARK, SHARED_USED, FREE_CELLS) */
#define RP_TM_CELLS_MASK            0x00007FFFu
/* Copy pool levels */
#define RP_TM_COPY_MASK             0x00001FFFu
/* Calendar slot port, per build */
#define RP_TM_A_CAL_PORT_MASK       0x0000001Fu
#define RP_TM_B_CAL_PORT_MASK       0x00000003u

/* ----------------------------------------------------------------------------
 * Build A reset values
 * ---------------------------------------------------------------------------- */
#define RP_TM_A_ID                  0x52505400u
#define RP_TM_A_SIZES               0x00040812u
#define RP_TM_A_NUM_PORTS           18u
#define RP_TM_A_QUEUES_PER_PORT     8u
#define RP_TM_A_CLASS_GROUPS        4u
#define RP_TM_A_LOSSLESS            0x18u
#define RP_TM_A_SHARED_SIZE         12352u
#define RP_TM_A_WD_CTRL             1u
#define RP_TM_A_WD_DETECT           100u
#define RP_TM_A_WD_RESTORE          200u
#define RP_TM_A_WD_TIMEBASE         384u
#define RP_TM_A_COPY_RESERVE        64u
#define RP_TM_A_COPY_XOFF           256u
#define RP_TM_A_COPY_XON            512u
#define RP_TM_A_CAL_LEN             42u
#define RP_TM_A_PROFILE0_MIN        8u
#define RP_TM_A_PROFILE1_MIN        8u
#define RP_TM_A_PROFILE1_HDRM       80u
#define RP_TM_A_PROFILE1_XOFF       256u
#define RP_TM_A_PROFILE1_XON        192u
#define RP_TM_A_PG_PROFILE          0x0140u
#define RP_TM_A_PRIO_MAP(q)         (q)
#define RP_TM_A_QUANTUM             9216u
#define RP_TM_A_Q_ALPHA             5u
#define RP_TM_A_Q_MARK              16384u

/* Slot s names port RP_TM_A_CAL_RESET[s]; slots 42 to 63 name port 0 */
#define RP_TM_A_CAL_RESET                                                     \
    {0, 1, 2,  3,  16, 4,  5,  6, 17, 7,  8,  9,  16, 10, 11, 12, 17, 13, 14, \
     15, 16, 0, 1, 2,  3,  17, 4,  5,  6,  16, 7,  8,  9,  17, 10, 11, 12, 16, \
     13, 14, 15, 17}

/* ----------------------------------------------------------------------------
 * Build B reset values
 * ---------------------------------------------------------------------------- */
#define RP_TM_B_ID                  0x52505401u
#define RP_TM_B_SIZES               0x00041004u
#define RP_TM_B_NUM_PORTS           4u
#define RP_TM_B_QUEUES_PER_PORT     16u
#define RP_TM_B_CLASS_GROUPS        4u
#define RP_TM_B_LOSSLESS            0x18u
#define RP_TM_B_SHARED_SIZE         15488u
#define RP_TM_B_WD_CTRL             1u
#define RP_TM_B_WD_DETECT           100u
#define RP_TM_B_WD_RESTORE          200u
#define RP_TM_B_WD_TIMEBASE         384u
#define RP_TM_B_COPY_RESERVE        64u
#define RP_TM_B_COPY_XOFF           256u
#define RP_TM_B_COPY_XON            512u
#define RP_TM_B_CAL_LEN             4u
#define RP_TM_B_PROFILE0_MIN        8u
#define RP_TM_B_PROFILE1_MIN        8u
#define RP_TM_B_PROFILE1_HDRM       80u
#define RP_TM_B_PROFILE1_XOFF       256u
#define RP_TM_B_PROFILE1_XON        192u
#define RP_TM_B_PG_PROFILE          0x0140u
#define RP_TM_B_PRIO_MAP(q)         ((q) / 2u)
#define RP_TM_B_QUANTUM             9216u
#define RP_TM_B_Q_ALPHA             5u
#define RP_TM_B_Q_MARK              16384u

/* Slot s names port s for s < 4; slots 4 to 63 name port 0 */
#define RP_TM_B_CAL_RESET           {0, 1, 2, 3}

#endif /* RP_TM_REGS_H */
