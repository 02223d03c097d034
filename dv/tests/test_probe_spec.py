import measure_loop as ml
from measure_loop import LoopRun, Step
from test_ctrl_regs import (COMMIT_CANCEL, COMMIT_CTRL, COMMIT_FLIP, COMMIT_REQUEST, COMMIT_STATUS,
                            DEFAULT_COEF_MAP, EPOCH, ID_VALUE, MODE_SAMPLE, REG_ID, REG_IRQ_ENABLE,
                            REG_IRQ_PENDING, REG_IRQ_STATUS, REG_SOFT_RESET, REG_TIME_HI, REG_TIME_LO,
                            ST_OWNER, ST_PENDING, TAG_LO, Script, ant_reg, build_of)

ADAPT_CTRL = 0x114
STALL_COUNT = 0x120
ACTIVE_TRIM = 0x080 + 4 * 9
SHADOW_TRIM = 4 * 9
TRIM_DEFAULT = 0x0000_4000
METER_STATUS = 0x144
METER_LEN = 0x148
METER_WINDOW = 0x14C
COEF_MAP = 0x180
COEF_MAP_WORDS = 16
ADAPT_STATUS = [0x1C0 + 4 * index for index in range(9)]
CCDF_COUNT0 = 0x220

# engine settings: address, reset value, bits that hold a field
ENGINE_SETTINGS = [
    (0x0800, 0x0000_0000, 0x0000_0001),
    (0x0804, 0x0000_4000, 0x0000_FFFF),
    (0x0808, 0x3586_37BD, 0xFFFF_FFFF),
    (0x080C, 0x3649_539C, 0xFFFF_FFFF),
    (0x0810, 0x4080_0000, 0xFFFF_FFFF),
    (0x0814, 0x3DCC_CCCD, 0xFFFF_FFFF),
    (0x0818, 0x0040_0043, 0xFFFF_00FF),
    (0x081C, 0x3F80_0000, 0xFFFF_FFFF),
    (0x0820, 0x0000_2000, 0x0000_FFFF),
]
REG_ADAPT_MU = 0x0804
ENGINE_STATUS = [0x0840 + 4 * index for index in range(12)]
REG_ENG_STATUS = 0x0840
ENGINE_HOLES = [0x0824, 0x083C, 0x0870, 0x0A00, 0x0FFC]

REG_OBS_CTRL = 0x0400
OBS_SETTINGS = [0x0400, 0x0404, 0x0424, 0x0428, 0x042C, 0x0500, 0x0500 + 4 * 39]
OBS_STATUS = [0x0408, 0x040C, 0x0410, 0x0414, 0x0418, 0x041C, 0x0420]
OBS_SINGLE = 0x2
OBS_CLEAR_LABEL = 0x8

IRQ_REFUSED_LSB = 4
IRQ_FLIP_REFUSED_LSB = 8
SOFT_ENGINE = 1 << 8

LUT_BASE = 0x200000
PULSE_BASE = 0x100000
CAPTURE_BASE = 0x000000
MATRIX_BASE = 0x300000

REFUSAL_STEPS = 17
COUNT_TOP = 15
HALT_REFUSALS = 2


def lut_addr(ant, bank, table, entry=0):
    return LUT_BASE + 0x2000 * ant + 0x1000 * bank + 0x100 * table + 4 * entry


def pulse_addr(ant, stage, bank, tap=0):
    return PULSE_BASE + 0x1000 * ant + 0x800 * stage + 0x400 * bank + 4 * tap


def irq_enable_bits(params):
    bits = 0x7F00_0000
    for ant in range(params["NUM_ANT"]):
        bits |= 0x11_1111 << ant
    return bits


def soft_reset_bits(params):
    return SOFT_ENGINE | ((1 << params["NUM_ANT"]) - 1)


def run_script(sim, script, **options):
    result = sim.run(script=script.lines, plusargs=["+RUN=0"], dac=False, **options)
    assert result.passed, result.summary()
    return result


def test_stored_bits(sim):
    """Engine, observation, interrupt, soft reset and coefficient map registers: reset, stored bits, read-only."""
    params = sim.params
    num_ant = params["NUM_ANT"]
    ant = num_ant - 1
    script = Script()
    script.op("wait 100")

    for addr, default, _ in ENGINE_SETTINGS:
        script.r(addr, default)
    for addr, default, stored in ENGINE_SETTINGS:
        script.w(addr, 0xFFFF_FFFF)
        script.r(addr, stored)
        script.w(addr, default)
        script.r(addr, default)
    for addr in ENGINE_STATUS:
        script.r(addr, 0)
        script.w(addr, 0xFFFF_FFFF, err=1)
        script.r(addr, 0)
    for addr in ENGINE_HOLES:
        script.w(addr, 0xFFFF_FFFF, err=1)
        script.r(addr, 0, 0, err=1)

    for a in range(num_ant):
        for offset in ADAPT_STATUS:
            script.r(ant_reg(a, offset), 0)
            script.w(ant_reg(a, offset), 0xFFFF_FFFF, err=1)
            script.r(ant_reg(a, offset), 0)

    for addr in OBS_SETTINGS + OBS_STATUS:
        script.r(addr, 0)
    for addr in OBS_STATUS:
        script.w(addr, 0xFFFF_FFFF, err=1)
        script.r(addr, 0)
    script.w(REG_OBS_CTRL, OBS_SINGLE | OBS_CLEAR_LABEL)
    script.r(REG_OBS_CTRL, 0, OBS_SINGLE | OBS_CLEAR_LABEL)
    script.w(REG_OBS_CTRL, 0)

    script.w(REG_IRQ_ENABLE, 0xFFFF_FFFF)
    script.r(REG_IRQ_ENABLE, irq_enable_bits(params))
    script.w(REG_IRQ_ENABLE, 0)
    script.w(REG_SOFT_RESET, 0xFFFF_FFFF)
    script.r(REG_SOFT_RESET, soft_reset_bits(params))
    script.w(REG_SOFT_RESET, 0)
    script.r(REG_SOFT_RESET, 0)

    # words beyond NUM_COEF / 4 read zero and ignore writes, bit 7 of a byte is not stored
    defaults = DEFAULT_COEF_MAP[build_of(params)]
    used = params["NUM_COEF"] // 4
    script.w(ant_reg(ant, COEF_MAP), 0xFFFF_FFFF)
    script.r(ant_reg(ant, COEF_MAP), 0x7F7F_7F7F)
    script.w(ant_reg(ant, COEF_MAP), defaults[0])
    for word in range(used, COEF_MAP_WORDS):
        script.r(ant_reg(ant, COEF_MAP + 4 * word), 0)
        script.w(ant_reg(ant, COEF_MAP + 4 * word), 0xFFFF_FFFF)
        script.r(ant_reg(ant, COEF_MAP + 4 * word), 0)
    for word in range(used):
        script.r(ant_reg(ant, COEF_MAP + 4 * word), defaults[word])
    run_script(sim, script)


def test_zero_strobe_writes(sim):
    """A write with pstrb zero completes without error at listed addresses, refused or read-only, and starts nothing."""
    params = sim.params
    num_ant = params["NUM_ANT"]
    ant = num_ant - 1
    ctrl = ant_reg(ant, COMMIT_CTRL)
    status = ant_reg(ant, COMMIT_STATUS)
    refused = 1 << (IRQ_REFUSED_LSB + ant)
    flip_refused = 1 << (IRQ_FLIP_REFUSED_LSB + ant)
    script = Script()
    script.op("wait 100")

    read_only = [(REG_ID, ID_VALUE), (REG_TIME_HI, 0), (REG_IRQ_PENDING, 0),
                 (REG_ENG_STATUS, 0), (ENGINE_STATUS[-1], 0), (OBS_STATUS[0], 0), (OBS_STATUS[5], 0)]
    for a in range(num_ant):
        read_only += [(ant_reg(a, ACTIVE_TRIM), TRIM_DEFAULT), (ant_reg(a, COMMIT_STATUS), 0),
                      (ant_reg(a, EPOCH), 0), (ant_reg(a, STALL_COUNT), 0), (ant_reg(a, METER_WINDOW), 0),
                      (ant_reg(a, CCDF_COUNT0), 0), (ant_reg(a, ADAPT_STATUS[0]), 0),
                      (ant_reg(a, ADAPT_STATUS[-1]), 0)]
    script.w(REG_TIME_LO, 0xFFFF_FFFF, strb=0)
    for addr, value in read_only:
        script.w(addr, ~value, strb=0)
        script.r(addr, value)

    holes = [0x0014, 0x03FC, 0x05A0, 0x2000] + ENGINE_HOLES
    holes += [ant_reg(ant, offset) for offset in (0x038, 0x0B8, 0x15C, 0x1E4, 0x240)]
    for a in range(num_ant, 4):
        holes += [ant_reg(a, offset) for offset in (0x000, COMMIT_CTRL, ADAPT_CTRL, COEF_MAP)]
    for addr in holes:
        script.w(addr, 0xFFFF_FFFF, err=1, strb=0)

    # no reset is asserted, so no epoch steps
    script.w(REG_SOFT_RESET, 0xFFFF_FFFF, strb=0)
    script.op("wait 20")
    script.r(REG_SOFT_RESET, 0)
    for a in range(num_ant):
        script.r(ant_reg(a, EPOCH), 0)

    # requests, malformed or not, with nothing pending
    script.w(REG_IRQ_STATUS, 0xFFFF_FFFF)
    for word in (COMMIT_REQUEST | MODE_SAMPLE, COMMIT_REQUEST | 3, COMMIT_REQUEST | COMMIT_CANCEL | MODE_SAMPLE):
        script.w(ctrl, word, strb=0)
        script.r(status, 0, ST_PENDING)
    script.r(REG_IRQ_STATUS, 0)

    # with a commit pending, where bytes selected would be refused
    script.w(ctrl, COMMIT_REQUEST | MODE_SAMPLE)
    script.r(status, ST_PENDING, ST_PENDING)
    script.w(ctrl, COMMIT_REQUEST | MODE_SAMPLE, strb=0)
    script.w(ctrl, COMMIT_CANCEL, strb=0)
    script.r(status, ST_PENDING, ST_PENDING)
    script.w(ant_reg(ant, SHADOW_TRIM), 0x1234_5678, strb=0)
    script.w(ant_reg(ant, TAG_LO), 0x1234_5678, strb=0)
    script.r(ant_reg(ant, SHADOW_TRIM), TRIM_DEFAULT)
    script.r(ant_reg(ant, TAG_LO), 0)
    script.r(REG_IRQ_STATUS, 0)
    script.w(ant_reg(ant, SHADOW_TRIM), 0x1234_5678, err=1)
    script.r(REG_IRQ_STATUS, 0)

    # the engine owns the banks
    coef = ant_reg(ant, COEF_MAP)
    script.w(ant_reg(ant, ADAPT_CTRL), 1)
    script.op(f"apb_poll 0x{status:04x} 0x{ST_OWNER:x} 0x{ST_OWNER:x} 2000")
    script.w(coef, 0x0102_0304, strb=0)
    script.w(ctrl, COMMIT_REQUEST | COMMIT_FLIP | MODE_SAMPLE, strb=0)
    script.r(REG_IRQ_STATUS, 0)
    script.r(coef, DEFAULT_COEF_MAP[build_of(params)][0])
    script.w(coef, 0x0102_0304, err=1)
    script.w(ctrl, COMMIT_REQUEST | COMMIT_FLIP | MODE_SAMPLE, err=1)
    script.r(REG_IRQ_STATUS, refused | flip_refused)
    script.w(ant_reg(ant, ADAPT_CTRL), 0)
    script.op(f"apb_poll 0x{status:04x} 0 0x{ST_OWNER:x} 2000")
    script.w(ctrl, COMMIT_CANCEL, strb=0x2)
    script.r(status, 0, ST_PENDING)
    run_script(sim, script)


def test_unaligned_addresses(sim):
    """Address bits 1:0 are ignored by every block behind the APB port."""
    params = sim.params
    ant = params["NUM_ANT"] - 1
    ctrl = ant_reg(ant, COMMIT_CTRL)
    status = ant_reg(ant, COMMIT_STATUS)
    refused = 1 << (IRQ_REFUSED_LSB + ant)
    script = Script()
    script.op("wait 100")
    for low in (1, 2, 3):
        script.r(REG_ID + low, ID_VALUE)

    script.w(ctrl + 3, COMMIT_REQUEST | MODE_SAMPLE)
    script.r(status + 1, ST_PENDING, ST_PENDING)
    script.r(ctrl + 2, MODE_SAMPLE)
    script.w(ctrl + 1, COMMIT_CANCEL)
    script.r(status, 0, ST_PENDING)
    script.w(REG_IRQ_STATUS, 0xFFFF_FFFF)
    script.w(ctrl + 2, COMMIT_REQUEST | 3, err=1)
    script.r(REG_IRQ_STATUS + 1, refused)
    script.w(REG_IRQ_STATUS + 3, refused)
    script.r(REG_IRQ_STATUS, 0)

    script.w(ant_reg(ant, TAG_LO) + 2, 0x1234_5678)
    script.r(ant_reg(ant, TAG_LO), 0x1234_5678)
    script.w(REG_ADAPT_MU + 3, 0x0000_1234)
    script.r(REG_ADAPT_MU, 0x0000_1234)
    script.r(REG_ADAPT_MU + 2, 0x0000_1234)
    script.w(REG_ADAPT_MU + 1, 0x0000_4000)
    script.w(REG_ENG_STATUS + 1, 0xFFFF_FFFF, err=1)
    script.r(REG_ENG_STATUS + 3, 0)
    script.w(0x0871, 0xFFFF_FFFF, err=1)
    script.r(0x0873, 0, 0, err=1)
    script.w(ant_reg(ant, 0x1C0) + 2, 0xFFFF_FFFF, err=1)
    script.r(REG_OBS_CTRL + 1, 0)

    # a TIME_LO read at an unaligned address latches TIME_HI
    script.op("time_jump 0x100000000")
    script.r(REG_TIME_HI, 0)
    script.r(REG_TIME_LO + 3, 0, 0)
    script.r(REG_TIME_HI + 2, 1)

    # a path soft reset steps the epoch
    script.w(REG_SOFT_RESET + 1, 1 << ant)
    script.r(REG_SOFT_RESET + 2, 1 << ant)
    script.w(REG_SOFT_RESET + 3, 0)
    script.op("wait 20")
    script.r(ant_reg(ant, EPOCH) + 1, 1)
    run_script(sim, script)


def test_axi_decode_order(sim):
    """Decode order of a write beat: unmapped before a partial strobe, and an empty strobe takes the memory's answer."""
    params = sim.params
    num_ant = params["NUM_ANT"]
    ant = num_ant - 1
    data = 0x0123_4567_89AB_CDEF_FEDC_BA98_7654_3210
    other = 0x1111_2222_3333_4444_5555_6666_7777_8888
    idle = lut_addr(ant, 1, 0, 8)
    lines = ["wait 100"]

    def write(addr, value, strb, resp):
        lines.append(f"axi_w1 0x{addr:06x} 0x{value:032x} 0x{strb:04x} {resp}")

    def read(addr, value, resp):
        lines.append(f"axi_r1 0x{addr:06x} 0x{value:032x} {resp}")

    for addr in (0x030000, lut_addr(num_ant, 1, 0), lut_addr(ant, 1, params["NUM_LUT"]),
                 pulse_addr(num_ant, 0, 1), 0x302200, 0x400000):
        write(addr, data, 0x0001, "DECERR")
        write(addr, data, 0x0000, "DECERR")
    write(MATRIX_BASE, data, 0x0000, "SLVERR")
    write(MATRIX_BASE + 0x2000, data, 0x0000, "SLVERR")
    write(lut_addr(ant, 0, 0), data, 0x0000, "SLVERR")

    # the low four address bits are ignored, and an empty strobe writes nothing
    write(idle + 0x7, data, 0xFFFF, "OKAY")
    read(idle + 0xC, data, "OKAY")
    write(idle, other, 0x0000, "OKAY")
    read(idle, data, "OKAY")

    # memories held in soft reset refuse an empty strobe too
    lines.append(f"apb_w 0x{REG_SOFT_RESET:04x} 0x{(1 << ant) | SOFT_ENGINE:08x}")
    lines.append("wait 8")
    write(CAPTURE_BASE + 0x100, data, 0x0000, "SLVERR")
    write(idle, data, 0x0000, "SLVERR")
    write(pulse_addr(ant, 0, 1), data, 0x0000, "SLVERR")
    lines.append(f"apb_w 0x{REG_SOFT_RESET:04x} 0")
    lines.append("wait 8")
    read(idle, data, "OKAY")
    result = sim.run(script=lines, plusargs=["+RUN=0"], dac=False)
    assert result.passed, result.summary()


def test_meter_short_lengths(sim):
    """METER_LEN 0 and 1 act as 2: METER_WINDOW of the snapshot reads 2, and an odd length 3 reads 3."""
    ant = sim.params["NUM_ANT"] - 1
    meter_status = ant_reg(ant, METER_STATUS)
    lines = ["wait 2000"]
    for length, window in ((0, 2), (1, 2), (3, 3)):
        lines += [
            f"apb_w 0x{ant_reg(ant, METER_LEN):04x} 0x{length:08x}",
            f"apb_w 0x{REG_SOFT_RESET:04x} 0x{1 << ant:08x}",
            "wait 8",
            f"apb_w 0x{REG_SOFT_RESET:04x} 0",
            "wait 1000",
            f"apb_w 0x{meter_status:04x} 0x00000003",
            "wait 40",
            f"apb_r 0x{meter_status:04x} 0x00000001 0x00000001",
            f"apb_r 0x{ant_reg(ant, METER_WINDOW):04x} 0x{window:08x} 0xffffffff",
        ]
    lines.append(f"apb_w 0x{ant_reg(ant, METER_LEN):04x} 0x00010000")
    result = sim.run(script=lines, dac=False)
    assert result.passed, result.summary()


def test_irq_timing(sim):
    """irq against the event, W1C and IRQ_ENABLE writes, also an enable written in the cycle of the event."""
    ant = sim.params["NUM_ANT"] - 1
    result = sim.run(test="probe_irq_timing", plusargs=[f"+ANT={ant}", "+PROBE_MON"], dac=False)
    assert result.passed, result.summary()


def test_soft_reset_timing(sim):
    """tready of a path and of the observation input falls two cycles after the setting write and rises three after the clear."""
    ant = sim.params["NUM_ANT"] - 1
    result = sim.run(test="probe_soft_reset_timing", plusargs=[f"+ANT={ant}", "+PROBE_MON"], dac=False)
    assert result.passed, result.summary()


def test_refusal_count_saturates(sim, hdfe_build):
    """Every capture refused with the refusal limit off: ADAPT_REFUSE counts on, the consecutive count stops at 15."""
    ant = sim.params["NUM_ANT"] - 1
    engine = {"ADAPT_MIN_N": 0xFFFF, "ADAPT_LIMITS": 0x0040_0003}
    steps = [Step() for _ in range(REFUSAL_STEPS)]
    run = LoopRun(sim.folder / "files", hdfe_build, [ant], steps, engine=engine, retry=0, dump=False)
    result = run.run(sim)
    assert result.passed, result.summary()
    problems = []
    for step in range(REFUSAL_STEPS):
        regs = result.regs(f"flip{step}")
        done = result.regs(f"done{step}")
        if not regs:
            problems.append(f"step {step}: no registers logged")
            continue
        stat = ml.stat_fields(regs["ADAPT_STAT"])
        wanted = min(step + 1, COUNT_TOP)
        if regs["ADAPT_REFUSE"] != step + 1:
            problems.append(f"step {step}: ADAPT_REFUSE {regs['ADAPT_REFUSE']}, {step + 1} expected")
        if stat["refusals"] != wanted:
            problems.append(f"step {step}: ADAPT_STAT 0x{regs['ADAPT_STAT']:08x}, {wanted} consecutive refusals "
                            f"expected")
        if stat["halted"] or stat["reason"] == HALT_REFUSALS:
            problems.append(f"step {step}: ADAPT_STAT 0x{regs['ADAPT_STAT']:08x}, halted with the limit off")
        if (done["ENG_STATUS"] >> 12) & 0xF != 1:
            problems.append(f"step {step}: ENG_STATUS 0x{done['ENG_STATUS']:08x}, refusal reason 1 expected")
    assert not problems, "\n".join(problems)
