#ifndef APZ_REGS_H
#define APZ_REGS_H

#include <stddef.h>
#include <stdint.h>

/* register offsets from the block's APB base */
#define APZ_ID                 0x000u
#define APZ_PARAMS             0x004u
#define APZ_CTRL               0x008u
#define APZ_STATUS             0x00Cu
#define APZ_IRQ_STATUS         0x010u
#define APZ_IRQ_ENABLE         0x014u
#define APZ_JOB_CFG            0x020u
#define APZ_JOB_LLR            0x024u
#define APZ_JOB_COUNT          0x028u
#define APZ_JOB_CMD            0x02Cu
#define APZ_JOB_STATUS         0x030u
#define APZ_JOB_ACCEPTED       0x034u
#define APZ_NEXT_SEQ           0x038u
#define APZ_OLDEST_SEQ         0x03Cu
#define APZ_SYNC_CFG           0x040u
#define APZ_WDOG_CYCLES        0x044u
#define APZ_BRESP_TIMEOUT      0x048u
#define APZ_INJ_CMD            0x04Cu
#define APZ_RING_BASE_LO       0x050u
#define APZ_RING_BASE_HI       0x054u
#define APZ_RING_ENTRIES       0x058u
#define APZ_RING_RD_IDX        0x05Cu
#define APZ_RING_WR_IDX        0x060u
#define APZ_SYNC_ACQ           0x064u
#define APZ_SYNC_LOCK          0x068u
#define APZ_ENC_CTRL           0x070u
#define APZ_AP_CTRL            0x080u
#define APZ_AP_STATUS          0x084u
#define APZ_MARKER_BEAT        0x088u
#define APZ_AP_DELAY0          0x090u
#define APZ_AP_DELAY1          0x094u
#define APZ_AP_DELAY2          0x098u
#define APZ_AP_DELAY3          0x09Cu
#define APZ_AP_DELAY(a)        (APZ_AP_DELAY0 + 4u * (uint32_t)(a))
#define APZ_JOB_LLR_AP1        0x0A4u
#define APZ_JOB_LLR_AP2        0x0A8u
#define APZ_JOB_LLR_AP3        0x0ACu
#define APZ_JOB_LLR_AP(a)      (APZ_JOB_LLR_AP1 + 4u * ((uint32_t)(a) - 1u))

/* error counters, any write clears */
#define APZ_CNT_DROP_CW        0x100u
#define APZ_CNT_DROP_BEAT      0x104u
#define APZ_CNT_LOCK           0x108u
#define APZ_CNT_LOCK_LOSS      0x10Cu
#define APZ_CNT_CH_SEC         0x110u
#define APZ_CNT_CH_DED         0x114u
#define APZ_CNT_EXT_SEC        0x118u
#define APZ_CNT_EXT_DED        0x11Cu
#define APZ_CNT_OVF_CW         0x120u
#define APZ_CNT_GOOD           0x124u
#define APZ_CNT_FAILED         0x128u
#define APZ_CNT_WDOG           0x12Cu
#define APZ_CNT_RECORDS        0x130u
#define APZ_CNT_ENC_FRAMES     0x134u
#define APZ_CNT_ENC_LEN_ERR    0x138u
#define APZ_CNT_AXI_ERR        0x13Cu
#define APZ_CNT_BRESP_TIMEOUT  0x140u
#define APZ_CNT_FIRST          APZ_CNT_DROP_CW
#define APZ_CNT_LAST           APZ_CNT_BRESP_TIMEOUT

/* aperture counters, any write clears */
#define APZ_AP_ABSENT_CNT0     0x150u
#define APZ_AP_ABSENT_CNT1     0x154u
#define APZ_AP_ABSENT_CNT2     0x158u
#define APZ_AP_ABSENT_CNT3     0x15Cu
#define APZ_AP_LATE_CNT0       0x160u
#define APZ_AP_LATE_CNT1       0x164u
#define APZ_AP_LATE_CNT2       0x168u
#define APZ_AP_LATE_CNT3       0x16Cu
#define APZ_AP_ABSENT_CNT(a)   (APZ_AP_ABSENT_CNT0 + 4u * (uint32_t)(a))
#define APZ_AP_LATE_CNT(a)     (APZ_AP_LATE_CNT0 + 4u * (uint32_t)(a))
#define APZ_N_APERTURE_MAX     4u

#define APZ_ID_VALUE           0x41505A01u

/* field helpers */
#define APZ_FIELD_MASK(name)   (((1u << name##_WIDTH) - 1u) << name##_SHIFT)
#define APZ_FIELD_GET(name, v) (((uint32_t)(v) >> name##_SHIFT) & ((1u << name##_WIDTH) - 1u))
#define APZ_FIELD_SET(name, v) (((uint32_t)(v) << name##_SHIFT) & APZ_FIELD_MASK(name))

/* PARAMS */
#define APZ_PARAMS_NZ_MAX_SHIFT      0
#define APZ_PARAMS_NZ_MAX_WIDTH      4
#define APZ_PARAMS_LLR_W_SHIFT       4
#define APZ_PARAMS_LLR_W_WIDTH       4
#define APZ_PARAMS_SM_W_SHIFT        8
#define APZ_PARAMS_SM_W_WIDTH        4
#define APZ_PARAMS_N_APERTURE_SHIFT  12
#define APZ_PARAMS_N_APERTURE_WIDTH  4
#define APZ_PARAMS_N_OUTER_SHIFT     16
#define APZ_PARAMS_N_OUTER_WIDTH     5
#define APZ_PARAMS_WIN_LEN_SHIFT     24
#define APZ_PARAMS_WIN_LEN_WIDTH     6

/* CTRL */
#define APZ_CTRL_ENABLE              (1u << 0)
#define APZ_CTRL_LOOPBACK            (1u << 1)
#define APZ_CTRL_SOFT_RESET          (1u << 2)

/* STATUS */
#define APZ_STATUS_SYNC_SHIFT        0
#define APZ_STATUS_SYNC_WIDTH        2
#define APZ_STATUS_BUSY              (1u << 4)
#define APZ_STATUS_HALTED            (1u << 5)
#define APZ_STATUS_SOFT_BUSY         (1u << 6)
#define APZ_STATUS_JOB_ACTIVE        (1u << 7)

/* sync states in STATUS, apart from the SYNC_ACQ and SYNC_LOCK registers */
#define APZ_STATUS_SYNC_SEARCH       0u
#define APZ_STATUS_SYNC_VERIFY       1u
#define APZ_STATUS_SYNC_LOCK         2u
#define APZ_STATUS_SYNC_FLYWHEEL     3u

/* IRQ_STATUS and IRQ_ENABLE */
#define APZ_IRQ_RECORD               (1u << 0)
#define APZ_IRQ_JOB_END              (1u << 1)
#define APZ_IRQ_JOB_REJECT           (1u << 2)
#define APZ_IRQ_LOCK                 (1u << 3)
#define APZ_IRQ_LOSS                 (1u << 4)
#define APZ_IRQ_DROP                 (1u << 5)
#define APZ_IRQ_ECC_SEC              (1u << 6)
#define APZ_IRQ_ECC_DED              (1u << 7)
#define APZ_IRQ_AXI_ERR              (1u << 8)
#define APZ_IRQ_TIMEOUT              (1u << 9)
#define APZ_IRQ_WDOG_STUCK           (1u << 10)
#define APZ_IRQ_SOFT_DONE            (1u << 11)
#define APZ_IRQ_ENC_LEN_ERR          (1u << 12)
#define APZ_IRQ_AP_ABSENT            (1u << 13)
#define APZ_IRQ_ALL                  0x00003FFFu

/* PPM order and rate codes */
#define APZ_MODE_M16                 0u
#define APZ_MODE_M32                 1u
#define APZ_MODE_M64                 2u
#define APZ_MODE_M128                3u
#define APZ_RATE_1_2                 0u
#define APZ_RATE_2_3                 1u

/* JOB_CFG */
#define APZ_JOB_CFG_MODE_SHIFT       0
#define APZ_JOB_CFG_MODE_WIDTH       2
#define APZ_JOB_CFG_RATE_SHIFT       4
#define APZ_JOB_CFG_RATE_WIDTH       1
#define APZ_JOB_CFG_EARLY_STOP_SHIFT 5
#define APZ_JOB_CFG_EARLY_STOP_WIDTH 1
#define APZ_JOB_CFG_ITER_LIMIT_SHIFT 8
#define APZ_JOB_CFG_ITER_LIMIT_WIDTH 5
#define APZ_JOB_CFG_JOB_ID_SHIFT     24
#define APZ_JOB_CFG_JOB_ID_WIDTH     8
#define APZ_ITER_LIMIT_MAX           16u

/* JOB_LLR and JOB_LLR_APa */
#define APZ_JOB_LLR_SCALE_SHIFT      0
#define APZ_JOB_LLR_SCALE_WIDTH      8
#define APZ_JOB_LLR_ERASE_SHIFT      16
#define APZ_JOB_LLR_ERASE_WIDTH      12

/* JOB_CMD */
#define APZ_JOB_CMD_PUSH             (1u << 0)
#define APZ_JOB_CMD_FLUSH            (1u << 1)
#define APZ_JOB_CMD_ABORT            (1u << 2)
#define APZ_JOB_CMD_ABORT_JOB_SHIFT  8
#define APZ_JOB_CMD_ABORT_JOB_WIDTH  8

/* JOB_STATUS */
#define APZ_JOB_STATUS_COUNT_SHIFT     0
#define APZ_JOB_STATUS_COUNT_WIDTH     2
#define APZ_JOB_STATUS_HEAD_JOB_SHIFT  8
#define APZ_JOB_STATUS_HEAD_JOB_WIDTH  8
#define APZ_JOB_STATUS_LAST_JOB_SHIFT  16
#define APZ_JOB_STATUS_LAST_JOB_WIDTH  8
#define APZ_JOB_STATUS_LAST_END_SHIFT  24
#define APZ_JOB_STATUS_LAST_END_WIDTH  2
#define APZ_JOB_STATUS_ENDED           (1u << 26)

#define APZ_JOB_END_COUNT            0u
#define APZ_JOB_END_FLUSH            1u
#define APZ_JOB_END_ABORT            2u
#define APZ_JOB_END_SOFT_RESET       3u

/* SYNC_CFG */
#define APZ_SYNC_CFG_LOSS_COUNT_SHIFT  16
#define APZ_SYNC_CFG_LOSS_COUNT_WIDTH  4

/* SYNC_ACQ and SYNC_LOCK, one 6-bit threshold a PPM order */
#define APZ_SYNC_ACQ_M16_SHIFT         0
#define APZ_SYNC_ACQ_M16_WIDTH         6
#define APZ_SYNC_ACQ_M32_SHIFT         8
#define APZ_SYNC_ACQ_M32_WIDTH         6
#define APZ_SYNC_ACQ_M64_SHIFT         16
#define APZ_SYNC_ACQ_M64_WIDTH         6
#define APZ_SYNC_ACQ_M128_SHIFT        24
#define APZ_SYNC_ACQ_M128_WIDTH        6
#define APZ_SYNC_LOCK_M16_SHIFT        0
#define APZ_SYNC_LOCK_M16_WIDTH        6
#define APZ_SYNC_LOCK_M32_SHIFT        8
#define APZ_SYNC_LOCK_M32_WIDTH        6
#define APZ_SYNC_LOCK_M64_SHIFT        16
#define APZ_SYNC_LOCK_M64_WIDTH        6
#define APZ_SYNC_LOCK_M128_SHIFT       24
#define APZ_SYNC_LOCK_M128_WIDTH       6
#define APZ_SYNC_THR_SHIFT(mode)       (8u * (uint32_t)(mode))
#define APZ_SYNC_THR_MASK(mode)        (0x3Fu << APZ_SYNC_THR_SHIFT(mode))

/* INJ_CMD */
#define APZ_INJ_CHSTORE              (1u << 0)
#define APZ_INJ_EXTR                 (1u << 1)
#define APZ_INJ_DOUBLE               (1u << 4)

/* ring */
#define APZ_RING_BASE_LO_MASK        0xFFFFF800u
#define APZ_RING_BASE_HI_MASK        0x000000FFu
#define APZ_RING_IDX_MASK            0x0000FFFFu
#define APZ_RING_ENTRY_BYTES         2048u
#define APZ_RING_ENTRIES_MIN         2u
#define APZ_RING_ENTRIES_MAX         65535u

/* ENC_CTRL */
#define APZ_ENC_CTRL_ENABLE          (1u << 0)
#define APZ_ENC_CTRL_MODE_SHIFT      4
#define APZ_ENC_CTRL_MODE_WIDTH      2
#define APZ_ENC_CTRL_RATE_SHIFT      8
#define APZ_ENC_CTRL_RATE_WIDTH      1
#define APZ_ENC_CTRL_PULSE_SHIFT     12
#define APZ_ENC_CTRL_PULSE_WIDTH     4

/* AP_CTRL, AP_STATUS, MARKER_BEAT and AP_DELAYa, bit a of a mask for aperture a */
#define APZ_AP_CTRL_ENABLE_SHIFT     0
#define APZ_AP_CTRL_ENABLE_WIDTH     4
#define APZ_AP_STATUS_ABSENT_SHIFT   0
#define APZ_AP_STATUS_ABSENT_WIDTH   4
#define APZ_MARKER_BEAT_BEAT_SHIFT   0
#define APZ_MARKER_BEAT_BEAT_WIDTH   16
#define APZ_MARKER_BEAT_VALID        (1u << 16)
#define APZ_AP_DELAY_DELAY_SHIFT     0
#define APZ_AP_DELAY_DELAY_WIDTH     9
#define APZ_AP_BIT(a)                (1u << (uint32_t)(a))

/* reset values */
#define APZ_CTRL_RESET               0x00000000u
#define APZ_JOB_CFG_RESET            0x00000820u
#define APZ_JOB_LLR_RESET            0x00280010u
#define APZ_JOB_LLR_AP_RESET         0x00280010u
#define APZ_AP_CTRL_RESET            0x00000001u
#define APZ_AP_DELAY_RESET           0x00000000u
#define APZ_SYNC_CFG_RESET           0x00030000u
#define APZ_SYNC_ACQ_RESET           0x0B0C0E10u
#define APZ_SYNC_LOCK_RESET          0x08090A0Du
#define APZ_WDOG_CYCLES_RESET        0x00040000u
#define APZ_BRESP_TIMEOUT_RESET      0x00100000u
#define APZ_RING_ENTRIES_RESET       0x00000010u
#define APZ_ENC_CTRL_RESET           0x00001000u

/* ring entry layout */
#define APZ_FRAME_OFFSET             0x000u
#define APZ_RECORD_OFFSET            0x7E0u
#define APZ_FRAME_BYTES_RATE_1_2     940u
#define APZ_FRAME_BYTES_RATE_2_3     1255u

/* status record FLAGS */
#define APZ_REC_GOOD                 (1u << 0)
#define APZ_REC_CRC_OK               (1u << 1)
#define APZ_REC_OVERFLOW             (1u << 2)
#define APZ_REC_ECC_SEC              (1u << 3)
#define APZ_REC_ECC_DED              (1u << 4)
#define APZ_REC_WATCHDOG             (1u << 5)
#define APZ_REC_ABORTED              (1u << 6)
#define APZ_REC_SYNC_LOST            (1u << 7)
#define APZ_REC_LOST_RESET           (1u << 8)
#define APZ_REC_HAS_DATA             (1u << 9)

/* status record MODE byte */
#define APZ_REC_MODE_M_MASK          0x03u
#define APZ_REC_MODE_RATE            (1u << 4)
#define APZ_REC_MODE_EARLY_STOP      (1u << 5)

#if defined(__cplusplus)
#define APZ_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define APZ_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

/* status record as stored in memory, little-endian */
struct apz_record {
  uint16_t seq;
  uint8_t job;
  uint8_t mode;
  uint8_t iters;
  uint8_t iter_limit;
  uint16_t ovf_count;
  uint32_t flags;
  uint16_t length;
  uint16_t erase;
  uint8_t scale;
  uint8_t absent;
  uint8_t reserved[14];
};

APZ_STATIC_ASSERT(sizeof(struct apz_record) == 32, "status record is 32 bytes");
APZ_STATIC_ASSERT(offsetof(struct apz_record, seq) == 0x00, "seq offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, job) == 0x02, "job offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, mode) == 0x03, "mode offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, iters) == 0x04, "iters offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, iter_limit) == 0x05, "iter_limit offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, ovf_count) == 0x06, "ovf_count offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, flags) == 0x08, "flags offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, length) == 0x0C, "length offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, erase) == 0x0E, "erase offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, scale) == 0x10, "scale offset");
APZ_STATIC_ASSERT(offsetof(struct apz_record, absent) == 0x11, "absent offset");
APZ_STATIC_ASSERT(APZ_RECORD_OFFSET + sizeof(struct apz_record) == APZ_RING_ENTRY_BYTES,
               "record ends the entry");

#endif
