/* Azurite-GNSS registers, commands and records */

#ifndef AZURITE_REGS_H
#define AZURITE_REGS_H

#include <stdint.h>

#define AZ_FIELD(value, shift, mask) (((uint32_t)(value) & (mask)) << (shift))
#define AZ_GET(word, shift, mask) (((uint32_t)(word) >> (shift)) & (mask))

/* Global registers */
#define AZ_ID                   0x000u
#define AZ_CONFIG               0x004u
#define AZ_FE_CTRL              0x008u
#define AZ_STATUS               0x00Cu
#define AZ_IRQ_STATUS           0x010u
#define AZ_IRQ_ENABLE           0x014u
#define AZ_ERR_STATUS           0x018u
#define AZ_CMD_ARG(n)           (0x020u + 4u * (n))
#define AZ_CMD_OPCODE           0x040u
#define AZ_CMD_STATUS           0x044u
#define AZ_CMD_OVERFLOW_COUNT   0x048u
#define AZ_CMD_REJECT_COUNT     0x04Cu
#define AZ_SAMPLE_COUNT_LO      0x050u
#define AZ_SAMPLE_COUNT_HI      0x054u
#define AZ_EPOCH_COUNT_LO       0x058u
#define AZ_EPOCH_COUNT_HI       0x05Cu
#define AZ_SAMPLE_GAP_COUNT     0x060u
#define AZ_DISCONTINUITY_COUNT  0x064u
#define AZ_EVENTS_LOST_COUNT    0x068u
#define AZ_MEAS_LOST_COUNT      0x06Cu
#define AZ_TIME_MARK_LO         0x070u
#define AZ_TIME_MARK_HI         0x074u
#define AZ_TIME_MARK_PHASE      0x078u
#define AZ_CODE_REFILL_MAX      0x07Cu
/* Bands 0 and 1 only, because 0x0A0 holds the ring drop counts, which a read clears */
#define AZ_FE_AGC_MAG(band)     (0x080u + 16u * (band))
#define AZ_FE_AGC_SAT(band)     (0x084u + 16u * (band))
#define AZ_FE_DC(band)          (0x088u + 16u * (band))
#define AZ_RING_DROP_COUNT(ring) (0x0A0u + 4u * (ring))
#define AZ_FE_AGC_MAG_B2        0x180u
#define AZ_FE_AGC_SAT_B2        0x184u
#define AZ_FE_DC_B2             0x188u

#define AZ_BLOCK_ID             0x415A4731u
#define AZ_CMD_ARGS             8u
#define AZ_CMD_FIFO_DEPTH       32u
#define AZ_NUM_CHANNELS         104u
#define AZ_NUM_BANDS_MAX        3u
#define AZ_ACQ_CHANNEL          104u

/* CONFIG */
#define AZ_CONFIG_NUM_BANDS_SHIFT   0u
#define AZ_CONFIG_NUM_BANDS_MASK    0x3u
#define AZ_CONFIG_HAS_WEIL          (1u << 2)
#define AZ_CONFIG_HAS_LOOP          (1u << 3)
#define AZ_CONFIG_CHANNELS_SHIFT    8u
#define AZ_CONFIG_CHANNELS_MASK     0xFFu
#define AZ_CONFIG_SLICES_M1_SHIFT   16u
#define AZ_CONFIG_SLICES_M1_MASK    0xFu
#define AZ_CONFIG_CONTEXTS_SHIFT    20u
#define AZ_CONFIG_CONTEXTS_MASK     0xFFu

/* FE_CTRL; the bit of a band that the build lacks reads 0 */
#define AZ_FE_CTRL_DC_REMOVAL(band) (1u << (band))
#define AZ_FE_CTRL_AGC_LOG2_SHIFT   8u
#define AZ_FE_CTRL_AGC_LOG2_MASK    0xFu

/* STATUS */
#define AZ_STATUS_SAMPLES_FLOWING   (1u << 0)
#define AZ_STATUS_DISPATCHER_BUSY   (1u << 1)
#define AZ_STATUS_FIFO_LEVEL_SHIFT  2u
#define AZ_STATUS_FIFO_LEVEL_MASK   0x3Fu
#define AZ_STATUS_RING_FULL(ring)   (1u << (8u + (ring)))
#define AZ_STATUS_ACQ_BUSY          (1u << 12)

/* IRQ_STATUS and IRQ_ENABLE */
#define AZ_IRQ_RING(ring)           (1u << (ring))
#define AZ_IRQ_ERROR                (1u << 4)
#define AZ_IRQ_PPS                  (1u << 5)
#define AZ_IRQ_TIME_MARK            (1u << 6)

/* ERR_STATUS */
#define AZ_ERR_CMD_OVERFLOW         (1u << 0)
#define AZ_ERR_CMD_REJECTED         (1u << 1)
#define AZ_ERR_DISCONTINUITY        (1u << 2)
#define AZ_ERR_SAMPLE_GAP           (1u << 3)
#define AZ_ERR_DUMP_LOST            (1u << 4)
#define AZ_ERR_DUMP_COPY_LOST       (1u << 5)
#define AZ_ERR_EVENTS_LOST          (1u << 6)
#define AZ_ERR_MEAS_LOST            (1u << 7)
#define AZ_ERR_RING_WRITE(ring)     (1u << (8u + (ring)))
#define AZ_ERR_LATE_START           (1u << 12)
#define AZ_ERR_LOOP_INPUT_LOST      (1u << 13)
#define AZ_ERR_BSYNC_INPUT_LOST     (1u << 14)

/* CMD_STATUS */
#define AZ_CMD_STATUS_LEVEL_SHIFT   0u
#define AZ_CMD_STATUS_LEVEL_MASK    0x3Fu
#define AZ_CMD_STATUS_OPCODE_SHIFT  8u
#define AZ_CMD_STATUS_OPCODE_MASK   0xFFu
#define AZ_CMD_STATUS_NUMBER_SHIFT  16u
#define AZ_CMD_STATUS_NUMBER_MASK   0xFFFFu
#define AZ_CMD_OPCODE_MASK          0xFFu
#define AZ_CODE_REFILL_MAX_MASK     0xFFFFu

/* TIME_MARK_PHASE and FE_DC */
#define AZ_TIME_MARK_PHASE_MASK     0xFu
#define AZ_FE_DC_I_SHIFT            0u
#define AZ_FE_DC_Q_SHIFT            8u
#define AZ_FE_DC_MASK               0xFFu

/* Rings */
#define AZ_RING_DUMP                0u
#define AZ_RING_MEAS                1u
#define AZ_RING_ACQ                 2u
#define AZ_RING_EVENT               3u
#define AZ_NUM_RINGS                4u

#define AZ_RING_BASE_LO(ring)       (0x100u + 0x20u * (ring))
#define AZ_RING_BASE_HI(ring)       (0x104u + 0x20u * (ring))
#define AZ_RING_CTRL(ring)          (0x108u + 0x20u * (ring))
#define AZ_RING_WRITE_INDEX(ring)   (0x10Cu + 0x20u * (ring))
#define AZ_RING_READ_INDEX(ring)    (0x110u + 0x20u * (ring))
#define AZ_RING_COALESCE(ring)      (0x114u + 0x20u * (ring))
#define AZ_RING_FAIL_COUNT(ring)    (0x118u + 0x20u * (ring))
#define AZ_RING_LAST_FAIL(ring)     (0x11Cu + 0x20u * (ring))

#define AZ_RING_CTRL_ENABLE             (1u << 0)
#define AZ_RING_CTRL_SIZE_LOG2_SHIFT    1u
#define AZ_RING_CTRL_SIZE_LOG2_MASK     0xFu
#define AZ_RING_CTRL_COPY_OFFSET_SHIFT  16u
#define AZ_RING_CTRL_COPY_OFFSET_MASK   0xFFFFu
#define AZ_RING_COALESCE_COUNT_SHIFT    0u
#define AZ_RING_COALESCE_COUNT_MASK     0xFFFFu
#define AZ_RING_COALESCE_TIMEOUT_SHIFT  16u
#define AZ_RING_COALESCE_TIMEOUT_MASK   0xFFFFu

#define AZ_DUMP_RECORD_BYTES        64u
#define AZ_MEAS_RECORD_BYTES        32u
#define AZ_ACQ_RECORD_BYTES         64u
#define AZ_EVENT_RECORD_BYTES       16u

/* Channel registers */
#define AZ_CHAN_STATUS(channel)     (0x400u + 4u * (channel))
#define AZ_CHAN_LOSS(channel)       (0x600u + 4u * (channel))

#define AZ_CHAN_STATUS_ACTIVE       (1u << 0)
#define AZ_CHAN_STATUS_GEN_SHIFT    1u
#define AZ_CHAN_STATUS_GEN_MASK     0xFu
#define AZ_CHAN_STATUS_PHASE_LOCK   (1u << 5)
#define AZ_CHAN_STATUS_CODE_LOCK    (1u << 6)
#define AZ_CHAN_STATUS_BSYNC        (1u << 7)
#define AZ_CHAN_STATUS_TAG_SHIFT    8u
#define AZ_CHAN_STATUS_TAG_MASK     0xFFu
#define AZ_CHAN_STATUS_CN0_SHIFT    16u
#define AZ_CHAN_STATUS_CN0_MASK     0xFFFFu
#define AZ_CHAN_LOSS_DUMP_SHIFT     0u
#define AZ_CHAN_LOSS_COPY_SHIFT     16u
#define AZ_CHAN_LOSS_MASK           0xFFFFu

/* Opcodes */
#define AZ_OP_CHAN_CODE             0x01u
#define AZ_OP_CHAN_START            0x02u
#define AZ_OP_CHAN_STOP             0x03u
#define AZ_OP_CHAN_UPDATE           0x04u
#define AZ_OP_CHAN_LOOP             0x05u
#define AZ_OP_CODE_LOAD             0x06u
#define AZ_OP_SECONDARY_LOAD        0x07u
#define AZ_OP_LEGENDRE_BUILD        0x08u
#define AZ_OP_ACQ                   0x09u
#define AZ_OP_BITSYNC               0x0Au
#define AZ_OP_SECONDARY_SEARCH      0x0Bu
#define AZ_OP_EPOCH                 0x0Cu
#define AZ_OP_PPS                   0x0Du

/* Reject causes */
#define AZ_REJ_BAD_OPCODE           1u
#define AZ_REJ_BAD_CHANNEL          2u
#define AZ_REJ_BAD_ARGUMENT         3u
#define AZ_REJ_UNIT_ABSENT          4u
#define AZ_REJ_CHANNEL_BUSY         5u
#define AZ_REJ_CHANNEL_IDLE         6u
#define AZ_REJ_SLOT_IN_USE          7u
#define AZ_REJ_QUEUE_FULL           8u
#define AZ_REJ_LOAD_ERROR           9u
#define AZ_REJ_NO_CODE              10u

/* Argument fields shared by channel commands (ARG0) */
#define AZ_ARG_CHANNEL_SHIFT        0u
#define AZ_ARG_CHANNEL_MASK         0x7Fu

/* CHAN_CODE */
#define AZ_CODE_TYPE_SHIFT          8u
#define AZ_CODE_TYPE_MASK           0x3u
#define AZ_CODE_TYPE_LFSR           0u
#define AZ_CODE_TYPE_WEIL           1u
#define AZ_CODE_TYPE_MEMORY         2u
#define AZ_CODE_BOC_SHIFT           12u
#define AZ_CODE_BOC_MASK            0x3u
#define AZ_CODE_SEC_ENABLE          (1u << 16)
#define AZ_CODE_SEC_SLOT_SHIFT      18u
#define AZ_CODE_SEC_SLOT_MASK       0x3u
#define AZ_CODE_A_STAGES_SHIFT      20u
#define AZ_CODE_B_STAGES_SHIFT      25u
#define AZ_CODE_STAGES_MASK         0x1Fu
#define AZ_CODE_B_ENABLE            (1u << 30)
#define AZ_CODE_CHIP_MASK           0x1FFFFu
#define AZ_CODE_ARG_LENGTH          1u
#define AZ_CODE_ARG_A_TAPS          2u
#define AZ_CODE_ARG_A_INIT          3u
#define AZ_CODE_ARG_B_TAPS          4u
#define AZ_CODE_ARG_B_INIT          5u
#define AZ_CODE_ARG_A_SHORT         6u
#define AZ_CODE_ARG_B_SHORT         7u
#define AZ_WEIL_ARG_PRIME           2u
#define AZ_WEIL_ARG_SHIFT           3u
#define AZ_WEIL_ARG_INSERT          4u
#define AZ_WEIL_ARG_SLOT            5u
#define AZ_WEIL_PRIME_MASK          0x3FFFu
#define AZ_WEIL_INSERT_CHIPS_SHIFT  16u
#define AZ_WEIL_INSERT_CHIPS_MASK   0x7Fu
#define AZ_MEMORY_ARG_SLOT          2u
#define AZ_CODE_SLOT_MASK           0x7Fu

/* CHAN_START; the band's low bit is at 8 and its high bit at 14 */
#define AZ_START_BAND_SHIFT         8u
#define AZ_START_BAND_MASK          0x1u
#define AZ_START_BAND_HIGH          (1u << 14)
#define AZ_START_BAND_BITS(band)    ((((band) & 1u) << 8) | ((((band) >> 1) & 1u) << 14))
#define AZ_START_SPACING_M1_SHIFT   9u
#define AZ_START_SPACING_M1_MASK    0xFu
#define AZ_START_LOOP_ENABLE        (1u << 13)
#define AZ_START_SEC_INDEX_SHIFT    16u
#define AZ_START_SEC_INDEX_MASK     0x7FFu
#define AZ_START_ARG_CARRIER_RATE   1u
#define AZ_START_ARG_CODE_RATE      2u
#define AZ_START_ARG_CODE_FRACTION  3u
#define AZ_START_ARG_CHIP_PERIODS   4u
#define AZ_START_ARG_SAMPLE_LO      5u
#define AZ_START_ARG_SAMPLE_HI      6u
#define AZ_START_ARG_CARRIER_PHASE  7u
#define AZ_START_CHIP_SHIFT         0u
#define AZ_START_CHIP_MASK          0x1FFFFu
#define AZ_START_DUMP_PERIODS_SHIFT 24u
#define AZ_START_DUMP_PERIODS_MASK  0xFFu

/* CHAN_UPDATE */
#define AZ_UPDATE_CARRIER_RATE      (1u << 8)
#define AZ_UPDATE_CODE_RATE         (1u << 9)
#define AZ_UPDATE_SPACING           (1u << 10)
#define AZ_UPDATE_DUMP_PERIODS      (1u << 11)
#define AZ_UPDATE_SEC_INDEX         (1u << 12)
#define AZ_UPDATE_LOOP              (1u << 13)
#define AZ_UPDATE_ARG_CARRIER_RATE  1u
#define AZ_UPDATE_ARG_CODE_RATE     2u
#define AZ_UPDATE_ARG_FIELDS        3u
#define AZ_UPDATE_DUMP_PERIODS_SHIFT 0u
#define AZ_UPDATE_DUMP_PERIODS_MASK 0xFFu
#define AZ_UPDATE_SPACING_M1_SHIFT  8u
#define AZ_UPDATE_SPACING_M1_MASK   0xFu
#define AZ_UPDATE_SEC_INDEX_SHIFT   16u
#define AZ_UPDATE_SEC_INDEX_MASK    0x7FFu

/* CHAN_LOOP */
#define AZ_LOOP_ENABLE              (1u << 8)
#define AZ_LOOP_THIRD_ORDER         (1u << 9)
#define AZ_LOOP_PILOT               (1u << 10)
#define AZ_LOOP_FLL_ASSIST          (1u << 11)
#define AZ_LOOP_CN0_WINDOW_SHIFT    16u
#define AZ_LOOP_CN0_WINDOW_MASK     0xFFu
#define AZ_LOOP_ARG_K1              1u
#define AZ_LOOP_ARG_K2              2u
#define AZ_LOOP_ARG_K3              3u
#define AZ_LOOP_ARG_F1              4u
#define AZ_LOOP_ARG_F2              5u
#define AZ_LOOP_ARG_D1              6u
#define AZ_LOOP_ARG_THRESHOLDS      7u
#define AZ_LOOP_COEF_MANTISSA_MASK  0xFFFFFFu
#define AZ_LOOP_COEF_SHIFT_SHIFT    24u
#define AZ_LOOP_COEF_SHIFT_MASK     0x1Fu
#define AZ_LOOP_PHASE_LOCK_SHIFT    0u
#define AZ_LOOP_CODE_LOCK_SHIFT     8u
#define AZ_LOOP_THRESHOLD_MASK      0xFFu
#define AZ_LOOP_AIDING_SHIFT        16u
#define AZ_LOOP_AIDING_MASK         0xFFFFu

/* CODE_LOAD: ARG0 slot, ARG1 and ARG2 source, ARG3 chips */
#define AZ_LOAD_SLOT_MASK           0x7Fu
#define AZ_LOAD_CHIPS_MASK          0xFFFFFu
#define AZ_LOAD_MAX_CHIPS           524288u
#define AZ_CODE_SLOT_CHIPS          4096u
#define AZ_CODE_RAM_SLOTS           128u

/* SECONDARY_LOAD: ARG0 slot, ARG1 and ARG2 source, ARG3 chips minus one */
#define AZ_SEC_SLOT_MASK            0x3u
#define AZ_SEC_CHIPS_M1_MASK        0xFFFu
#define AZ_SEC_MAX_CHIPS            2048u

/* LEGENDRE_BUILD: ARG0 slot, ARG1 prime */
#define AZ_LEGENDRE_PRIME_MASK      0x3FFFu
#define AZ_LEGENDRE_MIN_PRIME       7u

/* ACQ; the band's low bit is at 0 and its high bit at 2 */
#define AZ_ACQ_BAND                 (1u << 0)
#define AZ_ACQ_CAPTURE              (1u << 1)
#define AZ_ACQ_BAND_HIGH            (1u << 2)
#define AZ_ACQ_BAND_BITS(band)      (((band) & 1u) | ((((band) >> 1) & 1u) << 2))
#define AZ_ACQ_COH_SHIFT            4u
#define AZ_ACQ_COH_MASK             0xFu
#define AZ_ACQ_NONCOH_SHIFT         8u
#define AZ_ACQ_NONCOH_MASK          0xFFu
#define AZ_ACQ_JOB_SHIFT            16u
#define AZ_ACQ_JOB_MASK             0xFFu
#define AZ_ACQ_ARG_FIRST_BIN_HZ     1u
#define AZ_ACQ_ARG_BINS             2u
#define AZ_ACQ_BIN_STEP_SHIFT       0u
#define AZ_ACQ_BIN_STEP_MASK        0xFFFFu
#define AZ_ACQ_BINS_SHIFT           16u
#define AZ_ACQ_BINS_MASK            0x7Fu
#define AZ_ACQ_ARG_CHIPS_PER_MS     3u
#define AZ_ACQ_CHIPS_PER_MS_MASK    0x3FFFu
#define AZ_ACQ_MIN_CHIPS_PER_MS     256u
#define AZ_ACQ_ARG_LO_RATE          4u
#define AZ_ACQ_ARG_START_LO         5u
#define AZ_ACQ_ARG_START_HI         6u
#define AZ_ACQ_MAX_MS               16u
#define AZ_ACQ_MAX_BINS             64u

/* BITSYNC */
#define AZ_BSYNC_TINT_3MS           (1u << 8)
#define AZ_BSYNC_PPB_M1_SHIFT       10u
#define AZ_BSYNC_PPB_M1_MASK        0x3Fu
#define AZ_BSYNC_ARG_MARGIN         1u
#define AZ_BSYNC_ARG_SUMS           2u
#define AZ_BSYNC_MIN_SUMS_SHIFT     0u
#define AZ_BSYNC_MAX_SUMS_SHIFT     16u
#define AZ_BSYNC_SUMS_MASK          0xFFFFu
#define AZ_BSYNC_MAX_PERIODS        20u

/* SECONDARY_SEARCH */
#define AZ_SEC_SEARCH_APPLY         (1u << 8)
#define AZ_SEC_SEARCH_PERIODS_MASK  0xFFFu

/* EPOCH: ARG0 and ARG1 period, ARG2 and ARG3 first sample */
/* PPS: ARG0 and ARG1 first sample, ARG2 phase and stop, ARG3 period, ARG4 width */
#define AZ_PPS_PHASE_MASK           0xFu
#define AZ_PPS_STOP                 (1u << 8)
#define AZ_PPS_WIDTH_MASK           0xFFFFu
#define AZ_PPS_DEFAULT_PERIOD       40920000u

/* Record header, word 0 of every record */
#define AZ_REC_SEQUENCE_SHIFT       0u
#define AZ_REC_SEQUENCE_MASK        0xFFFFu
#define AZ_REC_TYPE_SHIFT           16u
#define AZ_REC_TYPE_MASK            0xFFu
#define AZ_REC_CHANNEL_SHIFT        24u
#define AZ_REC_CHANNEL_MASK         0x7Fu
#define AZ_REC_TYPE_DUMP            0x01u
#define AZ_REC_TYPE_MEAS            0x02u
#define AZ_REC_TYPE_ACQ             0x03u

/* Dump record */
struct az_dump_record {
    uint32_t header;
    uint32_t flags;          /* [3:0] gen, [4] short, [5] long, [6] lost before, [15:8] tag, [23:16] periods */
    uint32_t sequence;       /* [15:0] channel dump sequence number */
    uint32_t reserved;
    uint32_t boundary_lo;
    uint32_t boundary_hi;
    int32_t sums[10];        /* VE I, Q, E I, Q, P I, Q, L I, Q, VL I, Q */
};

#define AZ_DUMP_GEN_MASK            0xFu
#define AZ_DUMP_SHORT               (1u << 4)
#define AZ_DUMP_LONG                (1u << 5)
#define AZ_DUMP_LOST_BEFORE         (1u << 6)
#define AZ_DUMP_TAG_SHIFT           8u
#define AZ_DUMP_TAG_MASK            0xFFu
#define AZ_DUMP_PERIODS_SHIFT       16u
#define AZ_DUMP_PERIODS_MASK        0xFFu

/* Measurement record */
struct az_meas_record {
    uint32_t header;
    uint32_t epoch;          /* [3:0] gen, [31:16] epoch number */
    uint32_t code_chip;      /* [16:0] prompt chip, [31:17] period count bits [14:0] */
    uint32_t code_fraction;
    uint32_t carrier_phase;
    uint32_t carrier_cycles;
    uint32_t carrier_rate;
    uint32_t code_rate;
};

#define AZ_MEAS_GEN_MASK            0xFu
#define AZ_MEAS_EPOCH_SHIFT         16u
#define AZ_MEAS_EPOCH_MASK          0xFFFFu
#define AZ_MEAS_CHIP_MASK           0x1FFFFu
#define AZ_MEAS_PERIODS_SHIFT       17u
#define AZ_MEAS_PERIODS_MASK        0x7FFFu

/* Acquisition record; word 0 bits [31:24] hold the job identifier */
struct az_acq_peak {
    uint32_t value;
    uint32_t cell;           /* [12:0] code phase point, [22:16] bin index */
};

struct az_acq_record {
    uint32_t header;
    uint32_t job;            /* [7:0] status, [15:8] bins, [19:16] coh - 1, [27:20] noncoh */
    uint32_t snapshot_lo;
    uint32_t snapshot_hi;
    uint32_t noise_floor;
    struct az_acq_peak peaks[3];
    int32_t first_bin_hz;
    uint32_t invalid_samples;  /* invalid input samples in the snapshot's capture */
    uint32_t saturated;        /* [15:0] frames in which a value saturated */
    uint32_t reserved[2];
};

#define AZ_ACQ_REC_JOB_SHIFT        24u
#define AZ_ACQ_STATUS_MASK          0xFFu
#define AZ_ACQ_STATUS_DONE          0u
#define AZ_ACQ_STATUS_REJECTED      1u
#define AZ_ACQ_STATUS_FE_RESET      2u
#define AZ_ACQ_STATUS_DISCONTINUITY 3u
#define AZ_ACQ_SATURATED_MASK       0xFFFFu
#define AZ_ACQ_PEAK_POINT_MASK      0x1FFFu
#define AZ_ACQ_PEAK_BIN_SHIFT       16u
#define AZ_ACQ_PEAK_BIN_MASK        0x7Fu

/* Event record; words 2 and 3 hold the sample count unless the type says otherwise */
struct az_event_record {
    uint32_t header;
    uint32_t word1;
    uint32_t count_lo;
    uint32_t count_hi;
};

#define AZ_EV_CMD_REJECTED          0x10u
#define AZ_EV_LATE_START            0x11u
#define AZ_EV_CMD_DONE              0x12u
#define AZ_EV_ACQ_DONE              0x13u
#define AZ_EV_SAMPLE_DISCONTINUITY  0x20u
#define AZ_EV_DUMP_LOST             0x21u
#define AZ_EV_DUMP_COPY_LOST        0x22u
#define AZ_EV_RING_FULL             0x23u
#define AZ_EV_RING_ERROR            0x24u
#define AZ_EV_RING_DISABLED         0x25u
#define AZ_EV_LOCK                  0x30u
#define AZ_EV_BITSYNC               0x31u
#define AZ_EV_SECONDARY             0x32u
#define AZ_EV_EPOCH                 0x40u
#define AZ_EV_TIME_MARK             0x41u

/* Event word 1 fields */
#define AZ_EV_OPCODE_MASK           0xFFu
#define AZ_EV_CAUSE_SHIFT           8u
#define AZ_EV_CAUSE_MASK            0xFFu
#define AZ_EV_COMMAND_SHIFT         16u
#define AZ_EV_COMMAND_MASK          0xFFFFu
#define AZ_EV_GEN_MASK              0xFu
#define AZ_EV_DISC_FE_RESET         (1u << 0)
#define AZ_EV_DISC_FIFO_EMPTY       (1u << 1)
#define AZ_EV_DISC_FIFO_FULL        (1u << 2)
#define AZ_EV_RING_MASK             0x3u
#define AZ_EV_RING_DECERR           (1u << 2)
#define AZ_EV_RING_DROPPED_SHIFT    16u
#define AZ_EV_RING_DROPPED_MASK     0xFFFFu
#define AZ_EV_LOCK_PHASE            (1u << 0)
#define AZ_EV_LOCK_CODE             (1u << 1)
#define AZ_EV_LOCK_GEN_SHIFT        4u
#define AZ_EV_LOCK_GEN_MASK         0xFu
#define AZ_EV_BSYNC_STATUS_MASK     0x3u
#define AZ_EV_BSYNC_DECIDED         1u
#define AZ_EV_BSYNC_UNDECIDED       2u
#define AZ_EV_BSYNC_ABORTED         3u
#define AZ_EV_BSYNC_EDGE_SHIFT      2u
#define AZ_EV_BSYNC_EDGE_MASK       0x1Fu
#define AZ_EV_BSYNC_FIRST_SHIFT     16u
#define AZ_EV_SEC_PHASE_MASK        0x7FFu
#define AZ_EV_SEC_APPLIED           (1u << 11)
#define AZ_EV_SEC_STATUS_SHIFT      12u
#define AZ_EV_SEC_STATUS_MASK       0x3u
#define AZ_EV_SEC_FOUND             1u
#define AZ_EV_SEC_ABORTED           3u
#define AZ_EV_SEC_MAGNITUDE_SHIFT   16u
#define AZ_EV_TIME_MARK_PHASE_MASK  0xFu
#define AZ_EV_EPOCH_NUMBER_MASK     0xFFFFu
#define AZ_EV_ACQ_JOB_MASK          0xFFu
#define AZ_EV_ACQ_STATUS_SHIFT      8u
#define AZ_EV_ACQ_STATUS_MASK       0xFFu
#define AZ_EV_ACQ_SEQ_SHIFT         16u

#endif
