# Register map and command encoding of the interface specification

ID_VALUE = 0x415A_4731
CORE_PERIOD_PS = 1880
FE_RATIO = 13
FE_PERIOD_PS = CORE_PERIOD_PS * FE_RATIO
NUM_CHANNELS = 104
ACQ_CHANNEL = 104
CMD_FIFO_DEPTH = 32

# Global registers
ID = 0x000
CONFIG = 0x004
FE_CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
ERR_STATUS = 0x018
CMD_ARG0 = 0x020
CMD_OPCODE = 0x040
CMD_STATUS = 0x044
CMD_OVERFLOW_COUNT = 0x048
CMD_REJECT_COUNT = 0x04C
SAMPLE_COUNT_LO = 0x050
SAMPLE_COUNT_HI = 0x054
EPOCH_COUNT_LO = 0x058
EPOCH_COUNT_HI = 0x05C
SAMPLE_GAP_COUNT = 0x060
DISCONTINUITY_COUNT = 0x064
EVENTS_LOST_COUNT = 0x068
MEAS_LOST_COUNT = 0x06C
TIME_MARK_LO = 0x070
TIME_MARK_HI = 0x074
TIME_MARK_PHASE = 0x078
CODE_REFILL_MAX = 0x07C


# Band 2's registers have addresses of their own, because 0x080 + 16 x 2 holds the drop counts
FE_BAND2 = 0x180


def fe_band_base(band):
    return FE_BAND2 if band == 2 else 0x080 + 16 * band


def fe_agc_mag(band):
    return fe_band_base(band)


def fe_agc_sat(band):
    return fe_band_base(band) + 4


def fe_dc(band):
    return fe_band_base(band) + 8


def ring_drop_count(ring):
    return 0x0A0 + 4 * ring


# Ring registers
RING_DUMP, RING_MEAS, RING_ACQ, RING_EVENT = range(4)
RING_NAMES = ("dump", "meas", "acq", "event")
RECORD_BYTES = (64, 32, 64, 16)
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_CTRL = 0x08
RING_WRITE_INDEX = 0x0C
RING_READ_INDEX = 0x10
RING_COALESCE = 0x14
RING_FAIL_COUNT = 0x18
RING_LAST_FAIL = 0x1C


def ring_reg(ring, offset):
    return 0x100 + 0x20 * ring + offset


def chan_status(channel):
    return 0x400 + 4 * channel


def chan_loss(channel):
    return 0x600 + 4 * channel


# Reset values of the readable registers (address, value); CONFIG depends on the build
RESET_VALUES = [
    (ID, ID_VALUE), (FE_CTRL, 0x0000_0C00), (STATUS, 0), (IRQ_STATUS, 0), (IRQ_ENABLE, 0),
    (ERR_STATUS, 0), (CMD_STATUS, 0), (CMD_OVERFLOW_COUNT, 0), (CMD_REJECT_COUNT, 0),
    (SAMPLE_COUNT_LO, 0), (SAMPLE_COUNT_HI, 0), (EPOCH_COUNT_LO, 0), (EPOCH_COUNT_HI, 0),
    (SAMPLE_GAP_COUNT, 0), (DISCONTINUITY_COUNT, 0), (EVENTS_LOST_COUNT, 0), (MEAS_LOST_COUNT, 0),
    (TIME_MARK_LO, 0), (TIME_MARK_HI, 0), (TIME_MARK_PHASE, 0), (CODE_REFILL_MAX, 0),
] + [(address(band), 0) for band in range(3) for address in (fe_agc_mag, fe_agc_sat, fe_dc)] + [
    (CMD_ARG0 + 4 * k, 0) for k in range(8)] + [
    (ring_reg(r, o), 1 if o == RING_COALESCE else 0)
    for r in range(4) for o in range(0, 0x20, 4)
] + [(chan_status(c), 0) for c in (0, 1, 12, 13, 51, 103)] + [
    (chan_loss(c), 0) for c in (0, 103)]


def config_value(num_bands, has_weil, has_loop):
    return (num_bands | has_weil << 2 | has_loop << 3 | NUM_CHANNELS << 8 | 7 << 16 | 13 << 20)


# ERR_STATUS bits
ERR_CMD_OVERFLOW = 0
ERR_CMD_REJECTED = 1
ERR_DISCONTINUITY = 2
ERR_SAMPLE_GAP = 3
ERR_DUMP_LOST = 4
ERR_DUMP_COPY_LOST = 5
ERR_EVENTS_LOST = 6
ERR_MEAS_LOST = 7
ERR_RING_WRITE = 8
ERR_LATE_START = 12

# IRQ_STATUS bits
IRQ_ERROR = 4
IRQ_PPS = 5
IRQ_TIME_MARK = 6

# Opcodes
OP_CHAN_CODE = 0x01
OP_CHAN_START = 0x02
OP_CHAN_STOP = 0x03
OP_CHAN_UPDATE = 0x04
OP_CHAN_LOOP = 0x05
OP_CODE_LOAD = 0x06
OP_SECONDARY_LOAD = 0x07
OP_LEGENDRE_BUILD = 0x08
OP_ACQ = 0x09
OP_BITSYNC = 0x0A
OP_SECONDARY_SEARCH = 0x0B
OP_EPOCH = 0x0C
OP_PPS = 0x0D

# Reject causes
BAD_OPCODE = 1
BAD_CHANNEL = 2
BAD_ARGUMENT = 3
UNIT_ABSENT = 4
CHANNEL_BUSY = 5
CHANNEL_IDLE = 6
SLOT_IN_USE = 7
QUEUE_FULL = 8
LOAD_ERROR = 9
NO_CODE = 10

# Record and event types
REC_DUMP = 0x01
REC_MEAS = 0x02
REC_ACQ = 0x03
EV_CMD_REJECTED = 0x10
EV_LATE_START = 0x11
EV_CMD_DONE = 0x12
EV_ACQ_DONE = 0x13
EV_SAMPLE_DISCONTINUITY = 0x20
EV_DUMP_LOST = 0x21
EV_DUMP_COPY_LOST = 0x22
EV_RING_FULL = 0x23
EV_RING_ERROR = 0x24
EV_LOCK = 0x30
EV_BITSYNC = 0x31
EV_SECONDARY = 0x32
EV_EPOCH = 0x40
EV_TIME_MARK = 0x41
