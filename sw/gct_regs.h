#ifndef GCT_REGS_H
#define GCT_REGS_H

/* control and status registers */
#define GCT_ID                      0x0000u
#define GCT_BUILD                   0x0004u
#define GCT_CTRL                    0x0008u
#define GCT_SWAP                    0x000Cu
#define GCT_STATUS                  0x0010u
#define GCT_LINK_EN                 0x0014u
#define GCT_ALIGN_CFG               0x0018u
#define GCT_IRQ_STATUS              0x001Cu
#define GCT_IRQ_ENABLE              0x0020u
#define GCT_EVENT_COUNT             0x0024u
#define GCT_SPY_CTRL                0x0030u
#define GCT_SPY_TAG                 0x0034u
#define GCT_SPY_EVERY               0x0038u
#define GCT_SPY_STATUS              0x003Cu

#define GCT_ID_VALUE                0x47435446u
#define GCT_LINK_EN_RESET           0x00FFFFFFu
#define GCT_ALIGN_CFG_RESET         0x0000040Du

/* BUILD */
#define GCT_BUILD_DISPLACED         (1u << 0)
#define GCT_BUILD_SEED_TYPES_SHIFT  8
#define GCT_BUILD_SEED_TYPES_MASK   (0xFFu << GCT_BUILD_SEED_TYPES_SHIFT)
#define GCT_BUILD_VERSION_SHIFT     16
#define GCT_BUILD_VERSION_MASK      (0xFFu << GCT_BUILD_VERSION_SHIFT)
#define GCT_BUILD_MAJOR_SHIFT       20
#define GCT_BUILD_MAJOR_MASK        (0xFu << GCT_BUILD_MAJOR_SHIFT)
#define GCT_BUILD_MINOR_SHIFT       16
#define GCT_BUILD_MINOR_MASK        (0xFu << GCT_BUILD_MINOR_SHIFT)

/* CTRL and SWAP */
#define GCT_CTRL_RUN                (1u << 0)
#define GCT_SWAP_REQUEST            (1u << 0)
#define GCT_SWAP_PENDING            (1u << 0)

/* STATUS */
#define GCT_STATUS_ALIGNED          (1u << 0)
#define GCT_STATUS_ACTIVE_BANK      (1u << 1)
#define GCT_STATUS_SWAP_PENDING     (1u << 2)
#define GCT_STATUS_SHADOW_WRITABLE  (1u << 3)
#define GCT_STATUS_CHECK_SHIFT      4
#define GCT_STATUS_CHECK_MASK       (0xFu << GCT_STATUS_CHECK_SHIFT)

/* constants check results */
#define GCT_CHECK_OK                0u
#define GCT_CHECK_FIT_QUOTA         1u
#define GCT_CHECK_WEIGHT            2u
#define GCT_CHECK_REGION_CAP        3u
#define GCT_CHECK_WEIGHT_SHARE      4u

/* ALIGN_CFG */
#define GCT_ALIGN_THRESHOLD_SHIFT   0
#define GCT_ALIGN_THRESHOLD_MASK    (0x1Fu << GCT_ALIGN_THRESHOLD_SHIFT)
#define GCT_ALIGN_LOSS_SHIFT        8
#define GCT_ALIGN_LOSS_MASK         (0xFu << GCT_ALIGN_LOSS_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define GCT_IRQ_ALIGN_LOST          (1u << 0)
#define GCT_IRQ_SWAP_DONE           (1u << 1)
#define GCT_IRQ_SWAP_REFUSED        (1u << 2)
#define GCT_IRQ_READOUT_DROP        (1u << 3)
#define GCT_IRQ_SPY_DROP            (1u << 4)

/* SPY_CTRL, SPY_TAG, SPY_EVERY and SPY_STATUS */
#define GCT_SPY_SELECT_TAG          (1u << 0)
#define GCT_SPY_SELECT_EVERY        (1u << 1)
#define GCT_SPY_SELECT_LINK_ERROR   (1u << 2)
#define GCT_SPY_SELECT_TRUNCATION   (1u << 3)
#define GCT_SPY_TAG_MASK            0xFFFu
#define GCT_SPY_EVERY_MASK          0xFFFFu
#define GCT_SPY_STATUS_BUSY         (1u << 0)
#define GCT_SPY_STATUS_EVENT_SHIFT  8
#define GCT_SPY_STATUS_EVENT_MASK   (0xFFu << GCT_SPY_STATUS_EVENT_SHIFT)

/* counters, 16 bits saturating */
#define GCT_CAUSE_HEADER            0u
#define GCT_CAUSE_CRC               1u
#define GCT_CAUSE_FRAME             2u

#define GCT_CNT_LINK(l, c)          (0x0100u + 16u * (l) + 4u * (c))
#define GCT_CNT_ROUTER_PORT(m)      (0x0400u + 4u * (m))
#define GCT_CNT_ROUTER_BUDGET(m)    (0x0500u + 4u * (m))
#define GCT_CNT_PAIR(r, s)          (0x0600u + 64u * (r) + 4u * (s))
#define GCT_CNT_SEED_BUFFER(r, s)   (0x0800u + 64u * (r) + 4u * (s))
#define GCT_CNT_MATCH(r, s)         (0x0A00u + 64u * (r) + 4u * (s))
#define GCT_CNT_FIT(r, s)           (0x0C00u + 64u * (r) + 4u * (s))
#define GCT_CNT_GUEST(r)            (0x0E00u + 4u * (r))
#define GCT_CNT_MERGE(r)            (0x0E20u + 4u * (r))
#define GCT_CNT_DUPLICATE(r)        (0x0E40u + 4u * (r))
#define GCT_CNT_REGION_CAP(r)       (0x0E60u + 4u * (r))
#define GCT_CNT_OVERFLOW            0x0E80u
#define GCT_CNT_PAGE_DROP           0x0E84u
#define GCT_CNT_READOUT_DROP        0x0E88u
#define GCT_CNT_UNROUTED            0x0E8Cu
#define GCT_CNT_READOUT_WRITTEN     0x0E90u
#define GCT_CNT_SPY_SENT            0x0E94u
#define GCT_CNT_SPY_BUSY_DROP       0x0E98u
#define GCT_CNT_SPY_SIZE_DROP       0x0E9Cu
#define GCT_COUNTER_CLEAR           0x0F00u
#define GCT_COUNTER_CLEAR_ALL       (1u << 0)

/* match grants per seed type, 32 bits saturating */
#define GCT_CNT_GRANTS(s)           (0x0F40u + 4u * (s))

#define GCT_MEM(r, i)               (8u * (r) + (i))

/* constant tables, offsets within a bank */
#define GCT_BANK_BASE(b)            (0x4000u + 0x2000u * (b))
#define GCT_TABLE(b, offset)        (GCT_BANK_BASE(b) + (offset))

#define GCT_TBL_RADIUS(l)           (0x0000u + 4u * (l))
#define GCT_TBL_EDGE_BAND           0x0018u
#define GCT_TBL_Z_BAND              0x001Cu
#define GCT_TBL_MIN_LAYERS          0x0020u
#define GCT_TBL_Q_CHI2_TIGHT        0x0024u
#define GCT_TBL_Q_CHI2_LOOSE        0x0028u
#define GCT_TBL_Q_HITS              0x002Cu
#define GCT_TBL_WEIGHT(s)           (0x0040u + 4u * (s))
#define GCT_TBL_PAIR_DPHI(s)        (0x0080u + 32u * (s))
#define GCT_TBL_PAIR_DZ(s)          (0x0084u + 32u * (s))
#define GCT_TBL_GAP_BASE(s)         (0x0088u + 32u * (s))
#define GCT_TBL_RINV_MAX(s)         (0x008Cu + 32u * (s))
#define GCT_TBL_Z0_MAX(s)           (0x0090u + 32u * (s))
#define GCT_TBL_GAP_RECIP(s, i)     (0x0200u + 128u * (s) + 4u * (i))
#define GCT_TBL_WIN_PHI(s, l)       (0x0800u + 32u * (s) + 4u * (l))
#define GCT_TBL_WIN_Z(s, l)         (0x0A00u + 32u * (s) + 4u * (l))
#define GCT_TBL_MATCH_QUOTA(r, s)   (0x0C00u + 64u * (r) + 4u * (s))
#define GCT_TBL_FIT_QUOTA(r, s)     (0x0E00u + 64u * (r) + 4u * (s))
#define GCT_TBL_VAR_PHI(l)          (0x1000u + 4u * (l))
#define GCT_TBL_VAR_Z(l)            (0x1020u + 4u * (l))
#define GCT_TBL_COV_INIT(s, k)      (0x1040u + 32u * (s) + 4u * (k))
#define GCT_TBL_REGION_CAP(r)       (0x1200u + 4u * (r))
#define GCT_TBL_FIT_RECIP(i)        (0x1400u + 4u * (i))

/* entry widths in bits, entries are right aligned */
#define GCT_TBL_RADIUS_BITS         12
#define GCT_TBL_EDGE_BAND_BITS      13
#define GCT_TBL_Z_BAND_BITS         14
#define GCT_TBL_MIN_LAYERS_BITS     3
#define GCT_TBL_Q_CHI2_BITS         16
#define GCT_TBL_Q_HITS_BITS         3
#define GCT_TBL_WEIGHT_BITS         4
#define GCT_TBL_PAIR_BITS           16
#define GCT_TBL_GAP_BASE_BITS       13
#define GCT_TBL_CUT_BITS            17
#define GCT_TBL_GAP_RECIP_BITS      18
#define GCT_TBL_WINDOW_BITS         16
#define GCT_TBL_MATCH_QUOTA_BITS    5
#define GCT_TBL_FIT_QUOTA_BITS      4
#define GCT_TBL_VARIANCE_BITS       24
#define GCT_TBL_COV_INIT_BITS       24
#define GCT_TBL_REGION_CAP_BITS     7
#define GCT_TBL_FIT_RECIP_BITS      18

/* table sizes */
#define GCT_NUM_LAYERS              6u
#define GCT_NUM_REGIONS             8u
#define GCT_NUM_SEED_TYPES_MAX      11u
#define GCT_NUM_LINKS               24u
#define GCT_NUM_MEMS                64u
#define GCT_GAP_ENTRIES             32u
#define GCT_FIT_RECIP_ENTRIES       256u
#define GCT_COV_RINV                0u
#define GCT_COV_PHI0                1u
#define GCT_COV_TANL                2u
#define GCT_COV_Z0                  3u

#endif
