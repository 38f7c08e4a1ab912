/* Menorca-UWB registers */

#ifndef MNR_REGS_H
#define MNR_REGS_H

#include <stdint.h>

/* Register offsets */
#define MNR_ID                  0x000u
#define MNR_CMD                 0x004u
#define MNR_STATUS              0x008u
#define MNR_IRQ_STATUS          0x00Cu
#define MNR_IRQ_ENABLE          0x010u
#define MNR_TIME_LO             0x014u
#define MNR_TIME_HI             0x018u
#define MNR_OP_CTRL             0x01Cu
#define MNR_CODE_LEN            0x020u
#define MNR_PRE_SYMBOLS         0x024u
#define MNR_STS_PULSES          0x028u
#define MNR_TX_HEADER           0x02Cu
#define MNR_TX_TIME_LO          0x030u
#define MNR_TX_TIME_HI          0x034u
#define MNR_RX_TIME_LO          0x038u
#define MNR_RX_TIME_HI          0x03Cu
#define MNR_TX_ANT_DELAY        0x040u
#define MNR_RX_ANT_DELAY        0x044u
#define MNR_RX_WINDOW           0x048u
#define MNR_RX_DELIM_LIMIT      0x04Cu
#define MNR_RX_BUF_LEN          0x050u
#define MNR_RF_GAIN             0x060u
#define MNR_RF_SETTLE           0x064u
#define MNR_DC_SHIFT            0x068u
#define MNR_BLANK               0x06Cu
#define MNR_ACQ_CONFIG          0x070u
#define MNR_ACQ_THRESHOLD       0x074u
#define MNR_ACQ_ALPHA           0x078u
#define MNR_CARRIER_RATE        0x07Cu
#define MNR_CLOCK_RATIO         0x080u
#define MNR_CLOCK_RATE          0x084u
#define MNR_P_REF               0x088u
#define MNR_STS_OFFSET          0x08Cu
#define MNR_DELIM_CONFIG        0x090u
#define MNR_RAKE_SHIFT          0x094u
#define MNR_FP_CONFIG           0x098u
#define MNR_FP_NOISE_OFFSET     0x09Cu
#define MNR_FP_THRESHOLD        0x0A0u
#define MNR_ANGLE_OFFSET        0x0A4u
#define MNR_TAMPER_CONFIG       0x0A8u
#define MNR_AGC_CONFIG          0x0ACu
#define MNR_AGC_LEVELS          0x0B0u
#define MNR_TRACK_CONFIG        0x0B4u
#define MNR_NOTCH_CONFIG        0x0B8u
#define MNR_NOTCH_LEVEL         0x0BCu
#define MNR_DUMP_ADDR_LO        0x0C0u
#define MNR_DUMP_ADDR_HI        0x0C4u
#define MNR_RX_BUF_ADDR_LO      0x0C8u
#define MNR_RX_BUF_ADDR_HI      0x0CCu
#define MNR_TX_BUF_ADDR_LO      0x0D0u
#define MNR_TX_BUF_ADDR_HI      0x0D4u
#define MNR_BUS_TIMEOUT         0x0D8u
#define MNR_TRACK_SEQUENCE      0x0DCu
#define MNR_ROUND_CTRL          0x0E0u
#define MNR_ROUND_REPLY_DELAY   0x0E4u
#define MNR_ROUND_RX_DELAY      0x0E8u
#define MNR_ROUND_RX_WINDOW     0x0ECu
#define MNR_ROUND_BUF_STRIDE    0x0F0u
#define MNR_KEY(n)              (0x100u + 4u * (n))
#define MNR_NONCE(n)            (0x110u + 4u * (n))
#define MNR_COUNTER_BASE        0x11Cu
#define MNR_COUNTER             0x120u
#define MNR_CODE(n)             (0x140u + 4u * (n))
#define MNR_RX_STATUS           0x180u
#define MNR_RX_TS_LO            0x184u
#define MNR_RX_TS_HI            0x188u
#define MNR_RX_HEADER           0x18Cu
#define MNR_RX_FIRST_PATH       0x190u
#define MNR_RX_PEAK_POWER       0x194u
#define MNR_RX_NOISE_POWER      0x198u
#define MNR_RX_FRAMES           0x19Cu
#define MNR_RX_ANGLE            0x1A0u
#define MNR_RX_CARRIER_RATE     0x1A4u
#define MNR_RX_STS_FIRST_PATH   0x1A8u
#define MNR_RX_STS_POWER        0x1ACu
#define MNR_RX_FP_POWER         0x1B0u
#define MNR_RX_FIT_RESIDUAL     0x1B4u
#define MNR_RX_TIMING_CORRECTION 0x1B8u
#define MNR_RX_CLOCK_RATE       0x1BCu
#define MNR_TX_TS_LO            0x1C0u
#define MNR_TX_TS_HI            0x1C4u
#define MNR_NOTCH_STATUS(a, n)  (0x1D0u + 8u * (a) + 4u * (n))
#define MNR_ROUND_STATUS        0x1E0u
#define MNR_RECORD(m, w)        (0x200u + 16u * (m) + 4u * (w))
#define MNR_COUNTER_REG(n)      (0x300u + 4u * (n))

#define MNR_ID_VALUE            0x4D4E5255u

/* CMD bits */
#define MNR_CMD_TX_START        (1u << 0)
#define MNR_CMD_RX_START        (1u << 1)
#define MNR_CMD_ABORT           (1u << 3)
#define MNR_CMD_COUNTER_CLEAR   (1u << 4)
#define MNR_CMD_KEY_COMMIT      (1u << 5)
#define MNR_CMD_ROUND_START     (1u << 6)

/* STATUS fields */
#define MNR_STATUS_STATE_MASK   0x0000000Fu
#define MNR_STATUS_BUSY         (1u << 4)
#define MNR_STATUS_DMA_TIMEOUT_PENDING (1u << 5)
#define MNR_STATUS_TX_ACTIVE    (1u << 6)
#define MNR_STATUS_RX_ACTIVE    (1u << 7)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define MNR_IRQ_TX_DONE         (1u << 0)
#define MNR_IRQ_RX_DONE         (1u << 1)
#define MNR_IRQ_RX_TIMESTAMP    (1u << 2)
#define MNR_IRQ_ERROR           (1u << 3)
#define MNR_IRQ_DUMP_DONE       (1u << 4)
#define MNR_IRQ_ABORT_DONE      (1u << 5)
#define MNR_IRQ_ROUND_DONE      (1u << 6)

/* OP_CTRL bits */
#define MNR_OP_TX_DELAYED       (1u << 0)
#define MNR_OP_RX_DELAYED       (1u << 1)
#define MNR_OP_DUMP_ENABLE      (1u << 2)
#define MNR_OP_TAMPER_POLICY    (1u << 3)
#define MNR_OP_DC_ENABLE        (1u << 4)
#define MNR_OP_CFAR_ENABLE      (1u << 5)
#define MNR_OP_AGC_ENABLE       (1u << 6)

/* RX_STATUS bits */
#define MNR_RX_VALID            (1u << 0)
#define MNR_RX_HEADER_OK        (1u << 1)
#define MNR_RX_PAYLOAD_OK       (1u << 2)
#define MNR_RX_STS_CHECKED      (1u << 3)
#define MNR_RX_TAMPER           (1u << 4)
#define MNR_RX_UNVERIFIED       (1u << 5)
#define MNR_RX_TS_VALID         (1u << 6)
#define MNR_RX_LOCK_LOST        (1u << 7)

/* TRACK_CONFIG fields */
#define MNR_TRACK_CARRIER_KP_SHIFT 0u
#define MNR_TRACK_CARRIER_KP_MASK  0x0000001Fu
#define MNR_TRACK_CARRIER_KI_SHIFT 8u
#define MNR_TRACK_CARRIER_KI_MASK  0x00001F00u
#define MNR_TRACK_CLOCK_KP_SHIFT   16u
#define MNR_TRACK_CLOCK_KP_MASK    0x001F0000u
#define MNR_TRACK_CLOCK_KI_SHIFT   24u
#define MNR_TRACK_CLOCK_KI_MASK    0x1F000000u
#define MNR_TRACK_ENABLE           (1u << 31)

/* TRACK_SEQUENCE fields */
#define MNR_SEQ_CARRIER_KP_SHIFT   0u
#define MNR_SEQ_CARRIER_KP_MASK    0x0000001Fu
#define MNR_SEQ_CARRIER_KI_SHIFT   8u
#define MNR_SEQ_CARRIER_KI_MASK    0x00001F00u
#define MNR_SEQ_CLOCK_KP_SHIFT     16u
#define MNR_SEQ_CLOCK_KP_MASK      0x001F0000u
#define MNR_SEQ_CLOCK_KI_SHIFT     24u
#define MNR_SEQ_CLOCK_KI_MASK      0x1F000000u

/* NOTCH_CONFIG, NOTCH_LEVEL and NOTCH_STATUS fields */
#define MNR_NOTCH_ENABLE(n)     (1u << (n))
#define MNR_NOTCH_MU_SHIFT      8u
#define MNR_NOTCH_MU_MASK       0x00000F00u
#define MNR_NOTCH_FREQ_SHIFT    12u
#define MNR_NOTCH_FREQ_MASK     0x0000F000u
#define MNR_NOTCH_FIND_SHIFT    0u
#define MNR_NOTCH_FIND_MASK     0x000000FFu
#define MNR_NOTCH_LOSE_SHIFT    16u
#define MNR_NOTCH_LOSE_MASK     0x00FF0000u
#define MNR_NOTCH_FREQUENCY_MASK 0x0000FFFFu
#define MNR_NOTCH_FOUND         (1u << 31)

/* ROUND_CTRL bits */
#define MNR_ROUND_RESPONDER     (1u << 0)
#define MNR_ROUND_DOUBLE_SIDED  (1u << 1)

/* ROUND_STATUS fields, CAUSE is an event counter index */
#define MNR_ROUND_ACTIVE        (1u << 0)
#define MNR_ROUND_COMPLETE      (1u << 1)
#define MNR_ROUND_FAILED        (1u << 2)
#define MNR_ROUND_MESSAGE_SHIFT 4u
#define MNR_ROUND_MESSAGE_MASK  0x00000030u
#define MNR_ROUND_CAUSE_SHIFT   8u
#define MNR_ROUND_CAUSE_MASK    0x00000F00u

/* Record words of one round message */
#define MNR_RECORD_TS_LO        0u
#define MNR_RECORD_TS_HI_FLAGS  1u
#define MNR_RECORD_QUALITY      2u
#define MNR_RECORD_ANGLE_TAP    3u
#define MNR_RECORD_TS_HI_MASK   0x000000FFu
#define MNR_RECORD_VALID        (1u << 8)
#define MNR_RECORD_TRANSMIT     (1u << 9)
#define MNR_RECORD_HEADER_OK    (1u << 10)
#define MNR_RECORD_PAYLOAD_OK   (1u << 11)
#define MNR_RECORD_STS_CHECKED  (1u << 12)
#define MNR_RECORD_TAMPER       (1u << 13)
#define MNR_RECORD_UNVERIFIED   (1u << 14)
#define MNR_RECORD_LOCK_LOST    (1u << 15)
#define MNR_RECORD_TAP_SHIFT    16u
#define MNR_RECORD_TAP_MASK     0x03FF0000u

/* Event counter indices */
enum mnr_counter {
  MNR_CNT_RX_TIMEOUT = 0,
  MNR_CNT_DELIM_TIMEOUT,
  MNR_CNT_HEADER_ERROR,
  MNR_CNT_PAYLOAD_ERROR,
  MNR_CNT_TAMPER,
  MNR_CNT_UNVERIFIED,
  MNR_CNT_LATE_TX,
  MNR_CNT_TX_UNDERRUN,
  MNR_CNT_RX_OVERRUN,
  MNR_CNT_DMA_ERROR,
  MNR_CNT_DMA_TIMEOUT,
  MNR_CNT_AGC_RESTART,
  MNR_CNT_ABORT,
  MNR_CNT_CONFIG_ERROR,
  MNR_CNT_LOCK_LOST,
  MNR_NUM_COUNTERS
};

/* Time base */
#define MNR_UNITS_PER_SAMPLE    64u
#define MNR_UNITS_PER_CLOCK     192u
#define MNR_TIME_MASK           0xFFFFFFFFFFull
#define MNR_TIME_HI_MASK        0x000000FFu

/* Load the time base with bits 31:0 in TIME_LO, then bits 39:32 in TIME_HI.
   The TIME_HI write is dropped while STATUS.BUSY is set. */
static inline void mnr_time_load(volatile uint32_t *base, uint64_t time)
{
  base[MNR_TIME_LO / 4u] = (uint32_t)time;
  base[MNR_TIME_HI / 4u] = (uint32_t)(time >> 32) & MNR_TIME_HI_MASK;
}

#endif
