#ifndef HSB_REGS_H
#define HSB_REGS_H

/* register offsets */
#define HSB_REG_ID          0x000u
#define HSB_REG_BUILD       0x004u
#define HSB_REG_MODE        0x008u
#define HSB_REG_DRAIN_TIMER 0x00Cu
#define HSB_REG_WATERMARK   0x010u
#define HSB_REG_WAY_ENABLE  0x014u
#define HSB_REG_RANK_CAP    0x018u
#define HSB_REG_CONTROL     0x01Cu
#define HSB_REG_STATUS      0x020u
#define HSB_REG_EPOCH       0x024u
#define HSB_REG_CNT_COMMIT  0x040u
#define HSB_REG_CNT_MERGE   0x044u
#define HSB_REG_CNT_WRITE   0x048u
#define HSB_REG_CNT_GROUP   0x04Cu
#define HSB_REG_CNT_LOCK    0x050u
#define HSB_REG_CNT_PARK    0x054u
#define HSB_REG_CNT_NACK    0x058u

/* id */
#define HSB_ID_VALUE 0x48530100u

/* build */
#define HSB_BUILD_SQ_LOG_SHIFT       0
#define HSB_BUILD_SQ_LOG_MASK        0x0000003Fu
#define HSB_BUILD_SB_LOG_SHIFT       6
#define HSB_BUILD_SB_LOG_MASK        0x00000FC0u
#define HSB_BUILD_LOAD_PORTS_SHIFT   12
#define HSB_BUILD_LOAD_PORTS_MASK    0x00003000u
#define HSB_BUILD_COMMIT_WIDTH_SHIFT 14
#define HSB_BUILD_COMMIT_WIDTH_MASK  0x0000C000u
#define HSB_BUILD_SETS_LOG_SHIFT     16
#define HSB_BUILD_SETS_LOG_MASK      0x000F0000u
#define HSB_BUILD_WAYS_SHIFT         20
#define HSB_BUILD_WAYS_MASK          0x00F00000u
#define HSB_BUILD_MSHRS_LOG_SHIFT    24
#define HSB_BUILD_MSHRS_LOG_MASK     0x0F000000u
#define HSB_BUILD_GROUP_LOG_SHIFT    28
#define HSB_BUILD_GROUP_LOG_MASK     0xF0000000u
#define HSB_BUILD_LARGE              0x4487A146u
#define HSB_BUILD_SMALL              0x33865105u

/* mode */
#define HSB_MODE_SHIFT    0
#define HSB_MODE_MASK     0x00000003u
#define HSB_MODE_NONE     0u
#define HSB_MODE_YOUNGEST 1u
#define HSB_MODE_GROUPS   2u
#define HSB_MODE_RESET    HSB_MODE_GROUPS

/* drain timer */
#define HSB_DRAIN_TIMER_SHIFT 0
#define HSB_DRAIN_TIMER_MASK  0x0000FFFFu
#define HSB_DRAIN_TIMER_RESET 64u

/* watermark, the whole register, 1 to the number of sb entries */
#define HSB_WATERMARK_RESET(sb_entries) ((sb_entries) * 3u / 4u)

/* way enable, a write starts a change */
#define HSB_WAY_ENABLE_SHIFT 0
#define HSB_WAY_ENABLE_MASK  0x000000FFu
#define HSB_WAY_ENABLE_RESET 0x000000FFu

/* rank cap, a write starts a change */
#define HSB_RANK_CAP_SHIFT       0
#define HSB_RANK_CAP_MASK        0x0000000Fu
#define HSB_RANK_CAP_MIN         4u
#define HSB_RANK_CAP_RESET_LARGE 10u
#define HSB_RANK_CAP_RESET_SMALL 9u

/* control, commit is refused until rank cap has been written since reset */
#define HSB_CONTROL_COMMIT 0x00000001u
#define HSB_CONTROL_RESET  0x00000000u

/* status, write 1 to the error bit to clear it, other bits are read-only */
#define HSB_STATUS_BUSY        0x00000001u
#define HSB_STATUS_DONE        0x00000002u
#define HSB_STATUS_NARROW      0x00000004u
#define HSB_STATUS_ERROR       0x00000008u
#define HSB_STATUS_DRAINED     0x00000010u
#define HSB_STATUS_WALKED      0x00000020u
#define HSB_STATUS_RANK_SHIFT  8
#define HSB_STATUS_RANK_MASK   0x00000F00u
#define HSB_STATUS_RESET_LARGE 0x00000A04u
#define HSB_STATUS_RESET_SMALL 0x00000904u

/* epoch */
#define HSB_EPOCH_SHIFT 0
#define HSB_EPOCH_MASK  0x00000003u
#define HSB_EPOCH_RESET 0u

/* event counters, 32 bits, wrapping */
#define HSB_CNT_RESET 0u

/* amo operations */
#define HSB_AMO_SWAP 0u
#define HSB_AMO_ADD  1u
#define HSB_AMO_AND  2u
#define HSB_AMO_OR   3u
#define HSB_AMO_XOR  4u
#define HSB_AMO_MIN  5u
#define HSB_AMO_MAX  6u
#define HSB_AMO_MINU 7u
#define HSB_AMO_MAXU 8u

#define HSB_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)

#endif
