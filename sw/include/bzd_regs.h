/* Brazos-DIR register map */

#ifndef BZD_REGS_H
#define BZD_REGS_H

/* Register offsets from the slice's APB base, in bytes */
#define BZD_ID_OFFSET          0x000u
#define BZD_PARAMS_OFFSET      0x004u
#define BZD_STATUS_OFFSET      0x008u
#define BZD_MODE_OFFSET        0x00Cu
#define BZD_CONTROL_OFFSET     0x010u
#define BZD_PACE_OFFSET        0x014u
#define BZD_IRQ_EN_OFFSET      0x018u
#define BZD_IRQ_STATUS_OFFSET  0x01Cu
#define BZD_ERR_INFO_OFFSET    0x020u
#define BZD_ERR_ADDR_LO_OFFSET 0x024u
#define BZD_ERR_ADDR_HI_OFFSET 0x028u
#define BZD_ERR_COUNT_OFFSET   0x02Cu
#define BZD_CNT_LOOKUP_OFFSET  0x040u
#define BZD_CNT_REGION_OFFSET  0x044u
#define BZD_CNT_DEMOTE_OFFSET  0x048u
#define BZD_CNT_MERGE_OFFSET   0x04Cu
#define BZD_CNT_DIRINV_OFFSET  0x050u
#define BZD_CNT_REJECT_OFFSET  0x054u
#define BZD_CNT_STALE_OFFSET   0x058u
#define BZD_CNT_CORR_OFFSET    0x05Cu
#define BZD_CNT_UNCORR_OFFSET  0x060u
#define BZD_CNT_REFUSED_OFFSET 0x064u

/* Counters */
#define BZD_CNT_BASE_OFFSET BZD_CNT_LOOKUP_OFFSET
#define BZD_NUM_COUNTERS    10u
#define BZD_CNT_OFFSET(n)   (BZD_CNT_BASE_OFFSET + 4u * (n))

/* ID */
#define BZD_ID_VALUE 0x425A4401u
#define BZD_ID_RESET BZD_ID_VALUE

/* PARAMS */
#define BZD_PARAMS_CORES_SHIFT    0u
#define BZD_PARAMS_CORES_MASK     0x000000FFu
#define BZD_PARAMS_WAYS_SHIFT     8u
#define BZD_PARAMS_WAYS_MASK      0x00000F00u
#define BZD_PARAMS_SETS_LOG_SHIFT 12u
#define BZD_PARAMS_SETS_LOG_MASK  0x0000F000u
#define BZD_PARAMS_TRACKERS_SHIFT 16u
#define BZD_PARAMS_TRACKERS_MASK  0x00FF0000u
#define BZD_PARAMS_RETRY_SHIFT    24u
#define BZD_PARAMS_RETRY_MASK     0xFF000000u
#define BZD_PARAMS_RESET          0x1F3FAF7Fu

/* STATUS, where DRAIN covers the whole mode change and FLUSHED waits for the commit */
#define BZD_STATUS_INIT_SHIFT    0u
#define BZD_STATUS_INIT_MASK     0x00000001u
#define BZD_STATUS_DRAIN_SHIFT   1u
#define BZD_STATUS_DRAIN_MASK    0x00000002u
#define BZD_STATUS_FLUSHED_SHIFT 2u
#define BZD_STATUS_FLUSHED_MASK  0x00000004u
#define BZD_STATUS_IDLE_SHIFT    3u
#define BZD_STATUS_IDLE_MASK     0x00000008u

/* MODE, which reads the pending mode until the commit applies it */
#define BZD_MODE_RLOG_SHIFT 0u
#define BZD_MODE_RLOG_MASK  0x00000007u
#define BZD_MODE_RLOG_MAX   4u
#define BZD_MODE_HASH_SHIFT 4u
#define BZD_MODE_HASH_MASK  0x00000010u
#define BZD_MODE_LAZY_SHIFT 5u
#define BZD_MODE_LAZY_MASK  0x00000020u
#define BZD_MODE_RESET      0x00000023u

/* CONTROL, where COMMIT applies the pending mode only while STATUS shows FLUSHED */
#define BZD_CONTROL_COMMIT_SHIFT 0u
#define BZD_CONTROL_COMMIT_MASK  0x00000001u
#define BZD_CONTROL_RESET        0x00000000u

/* PACE, where 0 acts as 1 */
#define BZD_PACE_INTERVAL_SHIFT 0u
#define BZD_PACE_INTERVAL_MASK  0x000000FFu
#define BZD_PACE_RESET          0x00000008u

/* IRQ_EN and IRQ_STATUS class bits */
#define BZD_IRQ_REJECTED_SHIFT      0u
#define BZD_IRQ_REJECTED_MASK       0x00000001u
#define BZD_IRQ_STALE_SHIFT         1u
#define BZD_IRQ_STALE_MASK          0x00000002u
#define BZD_IRQ_CORRECTED_SHIFT     2u
#define BZD_IRQ_CORRECTED_MASK      0x00000004u
#define BZD_IRQ_UNCORRECTABLE_SHIFT 3u
#define BZD_IRQ_UNCORRECTABLE_MASK  0x00000008u
#define BZD_IRQ_REFUSED_SHIFT       4u
#define BZD_IRQ_REFUSED_MASK        0x00000010u
#define BZD_IRQ_ALL_MASK            0x0000001Fu
#define BZD_IRQ_EN_RESET            0x0000001Du
#define BZD_IRQ_STATUS_RESET        0x00000000u

/* ERR_INFO, where WAY and REGION name the entry of an ECC record and read 0 for every other type */
#define BZD_ERR_INFO_VALID_SHIFT    0u
#define BZD_ERR_INFO_VALID_MASK     0x00000001u
#define BZD_ERR_INFO_OVERFLOW_SHIFT 1u
#define BZD_ERR_INFO_OVERFLOW_MASK  0x00000002u
#define BZD_ERR_INFO_TYPE_SHIFT     4u
#define BZD_ERR_INFO_TYPE_MASK      0x000000F0u
#define BZD_ERR_INFO_SOURCE_SHIFT   8u
#define BZD_ERR_INFO_SOURCE_MASK    0x0000FF00u
#define BZD_ERR_INFO_WAY_SHIFT      16u
#define BZD_ERR_INFO_WAY_MASK       0x000F0000u
#define BZD_ERR_INFO_REGION_SHIFT   20u
#define BZD_ERR_INFO_REGION_MASK    0x00100000u
#define BZD_ERR_INFO_CLEAR          BZD_ERR_INFO_VALID_MASK
#define BZD_ERR_INFO_RESET          0x00000000u

/* ERR_ADDR_LO, ERR_ADDR_HI and ERR_COUNT. A lost-key record (type 12) holds only its set, in ERR_ADDR_LO_SET. */
#define BZD_ERR_ADDR_LO_MASK  0xFFFFFFFFu
#define BZD_ERR_ADDR_LO_SET_MASK 0x000003FFu
#define BZD_ERR_ADDR_LO_RESET 0x00000000u
#define BZD_ERR_ADDR_HI_SHIFT 0u
#define BZD_ERR_ADDR_HI_MASK  0x000003FFu
#define BZD_ERR_ADDR_HI_RESET 0x00000000u
#define BZD_ERR_COUNT_RESET   0x00000000u

/* Counters reset to 0, and any write clears one */
#define BZD_CNT_RESET 0x00000000u

/* Error log types (ERR_INFO type field) */
#define BZD_ELOG_RESERVED    1u
#define BZD_ELOG_CLASS       2u
#define BZD_ELOG_HOME        3u
#define BZD_ELOG_MALFORMED   4u
#define BZD_ELOG_RANGE       5u
#define BZD_ELOG_ACK         6u
#define BZD_ELOG_STALE_PUT   7u
#define BZD_ELOG_STALE_UPG   8u
#define BZD_ELOG_STALE_OWNER 9u
#define BZD_ELOG_CORRECTED   10u
#define BZD_ELOG_UE_BODY     11u
#define BZD_ELOG_UE_KEY      12u
#define BZD_ELOG_REFUSED     13u

#endif
