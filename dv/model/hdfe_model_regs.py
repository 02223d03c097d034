GROUP_WORDS = 16
GROUP_MAPPED = 14

CFR1_THRESH = 0
CFR1_CTRL = 1
CFR2_THRESH = 2
CFR2_CTRL = 3
CLIP_CEIL = 4
DPD_CTRL = 5
DPD_DELAY0 = 6
DPD_DELAY1 = 7
DPD_DELAY2 = 8
TRIM = 9
OUT_CTRL = 10
OUT_RAMP = 11
OVP_THRESH = 12
OVP_CTRL = 13

DEFAULT_GROUP = [
    0x0000_7FFF,
    0x0000_0000,
    0x0000_7FFF,
    0x0000_0000,
    0x0000_7FFF,
    0x4000_0001,
    0x7766_5544,
    0x7665_5433,
    0x3467_5645,
    0x0000_4000,
    0x0000_0001,
    0x0000_0040,
    0x0000_0000,
    0x0000_0000,
] + [0] * (GROUP_WORDS - GROUP_MAPPED)

# the default coefficient set sets the delays per build
DEFAULT_DELAYS = {
    "large": [0x7766_5544, 0x7665_5433, 0x3467_5645],
    "small": [0x3366_5544, 0x5665_4554, 0],
}

# bits of each group word that are stored, the others read zero
GROUP_KEEP = [
    0x0000_FFFF,
    0x0000_FF03,
    0x0000_FFFF,
    0x0000_FF03,
    0x0000_FFFF,
    0xFFFF_0001,
    0x7777_7777,
    0x7777_7777,
    0x7777_7777,
    0xFFFF_FFFF,
    0x0000_0001,
    0x0000_FFFF,
    0xFFFF_FFFF,
    0x0000_0007,
] + [0] * (GROUP_WORDS - GROUP_MAPPED)


def default_group(build="large"):
    group = list(DEFAULT_GROUP)
    group[DPD_DELAY0:DPD_DELAY2 + 1] = DEFAULT_DELAYS[build]
    return group


def stored(build, word, value):
    """The value a group word holds after a write of value."""
    if build == "small" and word == DPD_DELAY2:
        return 0
    return value & GROUP_KEEP[word]

BUILDS = {
    "large": {"NUM_ANT": 4, "NUM_LUT": 12, "NUM_COEF": 40, "NUM_LANES": 64},
    "small": {"NUM_ANT": 2, "NUM_LUT": 8, "NUM_COEF": 24, "NUM_LANES": 32},
}

# global registers
REG_SOFT_RESET = 0x0008
REG_IRQ_STATUS = 0x0020
REG_IRQ_ENABLE = 0x0024
REG_IRQ_PENDING = 0x0028
IRQ_REJECT_LSB = 0
IRQ_LANDED_LSB = 12
IRQ_OVP_LSB = 16
IRQ_METER_LSB = 20
IRQ_CAP_DONE = 24
IRQ_CAP_DISCARD = 25

# per-antenna registers
ANT_BASE = 0x1000
ANT_STRIDE = 0x400
ANT_SHADOW = 0x000
ANT_ACTIVE = 0x080
ANT_COMMIT_CTRL = 0x100
ANT_TAG_LO = 0x104
ANT_TAG_HI = 0x108
ANT_COMMIT_STATUS = 0x10C
ANT_EPOCH = 0x110
ANT_CFR1_MISS = 0x128
ANT_CFR2_MISS = 0x12C
ANT_CLIP_COUNT = 0x130
ANT_DPD_SAT = 0x134
ANT_OVP_STATUS = 0x140
ANT_METER_STATUS = 0x144
ANT_METER_LEN = 0x148
ANT_METER_WINDOW = 0x14C
ANT_POWER_SUM_LO = 0x150
ANT_POWER_SUM_HI = 0x154
ANT_POWER_PEAK = 0x158
ANT_CCDF_THRESH = 0x200
ANT_CCDF_COUNT = 0x220
CCDF_BINS = 8
METER_LEN_DEFAULT = 0x0001_0000

OVP_FAULT_BIT = 0
METER_READY_BIT = 0
METER_OVERRUN_BIT = 1
OVP_AVG_MAX = 6
OVP_SHUT_DELAY = 10
OVP_SHUT_STEP = 1 << 27

MODE_TAG = 0
MODE_SYMBOL = 1
MODE_SAMPLE = 2
TAG_LEAD = 4

COMMIT_FLIP_BIT = 4
COMMIT_REQUEST_BIT = 8
COMMIT_CANCEL_BIT = 9

STATUS_PENDING_BIT = 0
STATUS_FLIGHT_BIT = 1
STATUS_BANK_BIT = 4

# memory window
WIN_PULSE_BASE = 0x100000
WIN_PULSE_ANT = 0x1000
WIN_PULSE_STAGE = 0x800
WIN_PULSE_BANK = 0x400
WIN_LUT_BASE = 0x200000
WIN_LUT_ANT = 0x2000
WIN_LUT_BANK = 0x1000
WIN_LUT_TABLE = 0x100

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


def ant_reg(antenna, offset):
    return ANT_BASE + ANT_STRIDE * antenna + offset


def shadow_reg(antenna, word):
    return ant_reg(antenna, ANT_SHADOW + 4 * word)


def active_reg(antenna, word):
    return ant_reg(antenna, ANT_ACTIVE + 4 * word)


def pulse_addr(antenna, stage, bank, tap=0):
    return WIN_PULSE_BASE + WIN_PULSE_ANT * antenna + WIN_PULSE_STAGE * stage + WIN_PULSE_BANK * bank + 4 * tap


def lut_addr(antenna, bank, table, entry=0):
    return WIN_LUT_BASE + WIN_LUT_ANT * antenna + WIN_LUT_BANK * bank + WIN_LUT_TABLE * table + 4 * entry


def commit_word(mode, flip=False, request=True, cancel=False):
    word = mode & 3
    if flip:
        word |= 1 << COMMIT_FLIP_BIT
    if request:
        word |= 1 << COMMIT_REQUEST_BIT
    if cancel:
        word |= 1 << COMMIT_CANCEL_BIT
    return word


def cfr_ctrl(enable, bank=0, half=128):
    return (int(enable) & 1) | ((bank & 1) << 1) | ((half & 0xFF) << 8)


def dpd_ctrl(bypass, scale=0x4000):
    return (int(bypass) & 1) | ((scale & 0xFFFF) << 16)


def dpd_delays(pairs):
    """Pack (m, e) per LUT into DPD_DELAY0..2, missing LUTs at the centre."""
    pairs = list(pairs) + [(4, 4)] * (12 - len(pairs))
    words = []
    for first in range(0, 12, 4):
        word = 0
        for index, (signal, envelope) in enumerate(pairs[first:first + 4]):
            word |= ((signal & 7) | ((envelope & 7) << 4)) << (8 * index)
        words.append(word)
    return words


def trim_word(gain_i, gain_q):
    return (gain_i & 0xFFFF) | ((gain_q & 0xFFFF) << 16)


FIELD_WORDS = {
    "cfr1_thresh": CFR1_THRESH,
    "cfr1_ctrl": CFR1_CTRL,
    "cfr2_thresh": CFR2_THRESH,
    "cfr2_ctrl": CFR2_CTRL,
    "clip_ceil": CLIP_CEIL,
    "dpd_ctrl": DPD_CTRL,
    "dpd_delay0": DPD_DELAY0,
    "dpd_delay1": DPD_DELAY1,
    "dpd_delay2": DPD_DELAY2,
    "trim": TRIM,
    "out_ctrl": OUT_CTRL,
    "out_ramp": OUT_RAMP,
    "ovp_thresh": OVP_THRESH,
    "ovp_ctrl": OVP_CTRL,
}


def make_group(build="large", **fields):
    group = default_group(build)
    for name, value in fields.items():
        group[FIELD_WORDS[name]] = stored(build, FIELD_WORDS[name], value)
    return group


def ccdf_thresh_reg(antenna, index):
    return ant_reg(antenna, ANT_CCDF_THRESH + 4 * index)


def ccdf_count_reg(antenna, index):
    return ant_reg(antenna, ANT_CCDF_COUNT + 4 * index)


def snapshot_regs(antenna):
    """Snapshot registers of one antenna in the order a snapshot is read."""
    offsets = [ANT_METER_WINDOW, ANT_POWER_SUM_LO, ANT_POWER_SUM_HI, ANT_POWER_PEAK]
    return [ant_reg(antenna, offset) for offset in offsets] + [ccdf_count_reg(antenna, index)
                                                               for index in range(CCDF_BINS)]
