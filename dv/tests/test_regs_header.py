import re
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "sw" / "gen_regs.py"
HEADER = ROOT / "sw" / "hdfe_regs.h"
DEFS = ROOT / "rtl" / "include" / "hdfe_defs.vh"
INTERFACE = ROOT / "doc" / "interface.rst"

# tables of the interface specification that this test compares, by header
KNOWN_TABLES = {
    ("address", "name", "access", "reset", "fields"),
    ("bits", "event", "C header"),
    ("offset", "name", "access", "function"),
    ("offset", "name", "default", "fields"),
    ("register", "large build", "small build"),
    ("address", "name", "access", "fields"),
    ("offset", "name", "fields"),
    ("register", "C header"),
    ("prefix", "contents"),
    ("byte address", "contents"),
    ("bits", "field"),
}

# tables of the interface specification that hold no register, field or address
OTHER_TABLES = {
    ("Builds", ("parameter", "large build", "small build")),
    ("Ports", ("port", "direction", "width", "function")),
    ("Transmit path", ("stage", "latency")),
    ("Memory window", ("memory", "read beats", "write beats")),
    ("Memory window", ("memory", "read", "write")),
    ("Resets", ("reset", "clears", "keeps")),
    ("Where requests meet", ("case", "outcome")),
}

# defines with a register prefix that are widths and constants of the design
# and that this document does not give
DESIGN_CONSTANTS = {
    "HDFE_OBS_W", "HDFE_CFR_GENS", "HDFE_OVP_SHUT_DELAY", "HDFE_OVP_SHUT_STEP", "HDFE_METER_SNAP_W",
    "HDFE_GRP_MAPPED",
}

# path counters of the antenna block, in address order
PATH_COUNTERS = ("STALL_COUNT", "GAP_COUNT", "CFR1_MISS", "CFR2_MISS", "CLIP_COUNT", "DPD_SAT")

# codes listed in the adaptation and solver chapters
OTHER_CHAPTERS = ("HDFE_PHASE_", "HDFE_ITER_", "HDFE_HALT_", "HDFE_SOLVE_")

# defines that belong to the register map by their prefix
MAP_PREFIX = re.compile(
    r"HDFE_(REG|ANT|GRP|DEF|KEEP|IRQ|CC|CS|MODE|OBS|REASON|METER|ES|AS|LIM|COEF|WIN|CFR|DPD|OUT|OVP"
    r"|PHASE|ITER|HALT|SOLVE|DL|SYMBOLS|CCDF|ENG|SOFT|ID|MU|MIN_N|ADAPT)_")

# fields named in the fields column: register, words that follow the bit
# position in the specification, and the defines of its lowest bit and width
FIELDS = {
    "SOFT_RESET": [("holds the observation", "HDFE_SOFT_ENGINE_BIT", None)],
    "ENG_CTRL": [("matrix only", "HDFE_ENG_MATRIX_ONLY_BIT", None)],
    "ADAPT_MU": [("damping mu", None, "HDFE_MU_W")],
    "ADAPT_LIMITS": [
        ("consecutive rollbacks", "HDFE_LIM_ROLLBK_LSB", "HDFE_LIM_COUNT_W"),
        ("consecutive refusals", "HDFE_LIM_REFUSE_LSB", "HDFE_LIM_COUNT_W"),
        ("saturated entries", "HDFE_LIM_SAT_LSB", "HDFE_LIM_SAT_W"),
    ],
    "ADAPT_MIN_N": [("fewest valid samples", None, "HDFE_MIN_N_W")],
    "ENG_STATUS": [
        ("processing", "HDFE_ES_PROC_BIT", None),
        ("the memory holds a finished matrix", "HDFE_ES_MATRIX_BIT", None),
        ("the last run's alignment failed", "HDFE_ES_ALIGN_FAIL_BIT", None),
        ("antenna of the current", "HDFE_ES_ANT_LSB", None),
        ("phase", "HDFE_ES_PHASE_LSB", "HDFE_PHASE_W"),
        ("reason of the last solver refusal", "HDFE_ES_REASON_LSB", "HDFE_SOLVE_REASON_W"),
    ],
    "OBS_CTRL": [
        ("continuous captures", "HDFE_OBS_CONT_BIT", None),
        ("single-shot request", "HDFE_OBS_SINGLE_BIT", None),
        ("hold", "HDFE_OBS_HOLD_BIT", None),
        ("clear ``OBS_STATUS`` bit 6", "HDFE_OBS_LOST_CLEAR_BIT", None),
    ],
    "OBS_STATUS": [("a slot label has been lost", "HDFE_OBS_ST_LOST_BIT", None)],
    "CAP_REASON": [("reason code", None, "HDFE_REASON_W")],
    "DL_PATTERN": [("bit s set when symbol", None, "HDFE_SYMBOLS_PER_SLOT")],
    "COMMIT_CTRL": [
        ("``MODE``", "HDFE_CC_MODE_LSB", "HDFE_MODE_W"),
        ("``FLIP``", "HDFE_CC_FLIP_BIT", None),
        ("``REQUEST``", "HDFE_CC_REQUEST_BIT", None),
        ("``CANCEL``", "HDFE_CC_CANCEL_BIT", None),
        ("tag", "HDFE_MODE_TAG", None),
        ("next start of symbol", "HDFE_MODE_SYMBOL", None),
        ("next sample", "HDFE_MODE_SAMPLE", None),
    ],
    "COMMIT_STATUS": [
        ("software commit pending", "HDFE_CS_PENDING_BIT", None),
        ("software commit in flight", "HDFE_CS_FLIGHT_BIT", None),
        ("engine flip pending", "HDFE_CS_EPEND_BIT", None),
        ("engine flip in flight", "HDFE_CS_EFLIGHT_BIT", None),
        ("active LUT bank", "HDFE_CS_BANK_BIT", None),
        ("the engine owns the LUT banks", "HDFE_CS_OWNER_BIT", None),
        ("a pending or in-flight software commit", "HDFE_CS_FLIPPEND_BIT", None),
        ("mode of the pending software commit", "HDFE_CS_MODE_LSB", "HDFE_MODE_W"),
    ],
    "OBS_ANT_CTRL": [
        ("observation enable", "HDFE_OBS_EN_BIT", None),
        ("coarse observation delay", "HDFE_OBS_DELAY_LSB", "HDFE_OBS_DELAY_W"),
    ],
    "OVP_STATUS": [("overpower fault", "HDFE_OVP_FAULT_BIT", None)],
    "METER_STATUS": [
        ("snapshot ready", "HDFE_METER_READY_BIT", None),
        ("snapshot overrun", "HDFE_METER_OVERRUN_BIT", None),
    ],
    "COEF_MAP": [
        ("LUT k", None, "HDFE_COEF_LUT_W"),
        ("power p", "HDFE_COEF_POW_LSB", "HDFE_COEF_POW_W"),
    ],
    "CFR1_CTRL": [
        ("enable", "HDFE_CFR_EN_BIT", None),
        ("pulse bank", "HDFE_CFR_BANK_BIT", None),
        ("pulse half length", "HDFE_CFR_HALF_LSB", "HDFE_CFR_HALF_W"),
    ],
    "DPD_CTRL": [
        ("actuator bypass", "HDFE_DPD_BYPASS_BIT", None),
        ("LUT index scale", "HDFE_DPD_SCALE_LSB", "HDFE_DPD_SCALE_W"),
    ],
    "DPD_DELAY0": [
        ("signal delay m", None, "HDFE_DPD_DELAY_W"),
        ("envelope delay e", None, "HDFE_DPD_DELAY_W"),
    ],
    "OUT_CTRL": [("mute", "HDFE_OUT_MUTE_BIT", None)],
    "OUT_RAMP": [("mute and unmute ramp length", None, "HDFE_OUT_RAMP_W")],
    "OVP_CTRL": [("averaging exponent", "HDFE_OVP_AVG_LSB", "HDFE_OVP_AVG_W")],
    "ADAPT_STAT": [
        ("iteration state", "HDFE_AS_STATE_LSB", "HDFE_ITER_W"),
        ("halted", "HDFE_AS_HALT_BIT", None),
        ("idle bank claimed", "HDFE_AS_CLAIM_BIT", None),
        ("halt reason", "HDFE_AS_REASON_LSB", "HDFE_HALT_W"),
        ("consecutive rollbacks", "HDFE_AS_ROLLBK_LSB", None),
        ("consecutive solver refusals", "HDFE_AS_REFUSE_LSB", None),
    ],
}

# settings group rows whose fields the specification gives with another row
GROUP_LAYOUT = {"DPD_DELAY1": "DPD_DELAY0", "DPD_DELAY2": "DPD_DELAY0"}

# words of the discard reason sentence and their codes
REASONS = {
    "epoch change": "HDFE_REASON_EPOCH",
    "antenna muted or ramping": "HDFE_REASON_MUTE",
    "path stall": "HDFE_REASON_STALL",
    "observation gap": "HDFE_REASON_OBS_GAP",
    "symbol that is not downlink": "HDFE_REASON_UPLINK",
    "soft reset": "HDFE_REASON_RESET",
    "slot labels lost": "HDFE_REASON_LABEL",
}


def verilog_number(text):
    sized = re.fullmatch(r"\d+'([hdb])([0-9a-fA-F_]+)", text)
    if sized:
        return int(sized.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def defs_values():
    values = {}
    for match in re.finditer(r"^\s*`define\s+(HDFE_\w+)(?:[ \t]+(\S+))?[ \t]*$", DEFS.read_text(), re.M):
        if match.group(2) is None:
            continue
        value = verilog_number(match.group(2))
        assert value is not None, f"{match.group(1)} {match.group(2)} is not a number"
        values[match.group(1)] = value
    return values


def header_values(text):
    values = {}
    for match in re.finditer(r"^#define\s+(HDFE_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", text, re.M):
        values[match.group(1)] = int(match.group(2), 0)
    return values


def number(text):
    """First hex or decimal number of a cell, underscores allowed."""
    match = re.search(r"0x([0-9A-Fa-f_]+)|\b(\d+)\b", text)
    assert match, f"no number in '{text}'"
    if match.group(1):
        return int(match.group(1).replace("_", ""), 16)
    return int(match.group(2))


def list_tables(text):
    """Every list-table as (section, caption, header, rows of cell strings)."""
    tables = []
    lines = text.splitlines()
    section = None
    rows = None
    for index, line in enumerate(lines):
        following = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"[=\-~^]{3,}", following):
            section = line.strip()
        if line.startswith(".. list-table::"):
            rows = []
            tables.append((section, line[len(".. list-table::"):].strip(), rows))
            continue
        if rows is None:
            continue
        if re.match(r"^\S", line):
            rows = None
            continue
        row_start = re.match(r"^\s*\* - ?(.*)$", line)
        cell_start = re.match(r"^\s+- ?(.*)$", line)
        if row_start:
            rows.append([row_start.group(1).strip()])
        elif cell_start and rows:
            rows[-1].append(cell_start.group(1).strip())
        elif line.strip() and rows and not line.strip().startswith(":"):
            rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
    return [(section, caption, tuple(rows[0]), rows[1:]) for section, caption, rows in tables]


def tables_with(tables, header):
    found = [(section, rows) for section, _, head, rows in tables if head == header]
    if not found:
        pytest.fail(f"no table with header {header} in the interface specification")
    return found


def names(cell):
    return re.findall(r"``(\w+)``", cell)


def field_position(cell, words):
    """Lowest bit and width of the field named by words in a fields cell."""
    match = re.search(r"(?<![\w:.])(\d+)(?::(\d+))?,? " + re.escape(words), cell)
    assert match, f"field '{words}' not found in '{cell}'"
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def field_mask(cell):
    """Bits of every field a fields cell lists."""
    mask = 0
    for item in re.split(r",|;|:\s", cell):
        match = re.match(r"^\s*(\d+)(?::(\d+))?\s+(?!fraction bits)\S", item)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            mask |= ((1 << (high - low + 1)) - 1) << low
    if "one byte each" in cell:
        mask = sum((mask & 0xFF) << (8 * i) for i in range(4))
    return mask


class Checker:
    """Compares defines with the specification and keeps the names compared."""

    def __init__(self, header, tables):
        self.header = header
        self.checked = set()
        self.aliases = alias_table(tables)

    def expect(self, name, value, what):
        assert name in self.header, f"{name} ({what}) is missing from the C header"
        assert self.header[name] == value, (
            f"{name} is 0x{self.header[name]:X}, the specification gives 0x{value:X} for {what}")
        self.checked.add(name)

    def register(self, name, prefix):
        return self.aliases.get(name, prefix + name)

    def fields(self, register, cell):
        for words, low_name, width_name in FIELDS.get(register, []):
            low, width = field_position(cell, words)
            if low_name:
                self.expect(low_name, low, f"{register} {words}")
            if width_name:
                self.expect(width_name, width, f"{register} {words} width")


def alias_table(tables):
    """Header names of the registers named differently, from the specification."""
    aliases = {}
    for _, rows in tables_with(tables, ("register", "C header")):
        for row in rows:
            registers = names(row[0])
            macros = [name for name in names(row[1]) if name.startswith("HDFE_")]
            if " to " in row[0]:
                registers = [re.sub(r"\d+$", "", registers[0])]
                macros = macros[:1]
            assert len(registers) == len(macros), f"alias row {row} not understood"
            aliases.update(zip(registers, macros))
    return aliases


@pytest.fixture(scope="module")
def header():
    return header_values(HEADER.read_text())


@pytest.fixture(scope="module")
def tables():
    return list_tables(INTERFACE.read_text())


@pytest.fixture(scope="module")
def text():
    return " ".join(INTERFACE.read_text().split())


def test_header_is_current(tmp_path):
    out = tmp_path / "hdfe_regs.h"
    subprocess.run([sys.executable, str(GENERATOR), "--defs", str(DEFS), "--out", str(out)], check=True)
    assert out.read_text() == HEADER.read_text(), "sw/hdfe_regs.h is stale, rerun sw/gen_regs.py"


def test_header_first_line():
    first = HEADER.read_text().splitlines()[0]
    assert "sw/gen_regs.py" in first and "not edit" in first


def test_header_equals_defs(header):
    defs = defs_values()
    extra = sorted(set(header) - {"HDFE_REGS_H"} - set(defs))
    missing = sorted(set(defs) - set(header))
    assert not extra and not missing, f"only in the C header {extra}, only in hdfe_defs.vh {missing}"
    for name, value in defs.items():
        assert header[name] == value, f"{name} is {header[name]} in the header and {value} in hdfe_defs.vh"


def test_every_table_is_known(tables):
    for section, caption, head, rows in tables:
        if (section, head) in OTHER_TABLES:
            continue
        assert head in KNOWN_TABLES, f"table {head} of section {section} is not checked"


def check_global(check, tables):
    for section, rows in tables_with(tables, ("address", "name", "access", "reset", "fields")):
        assert section in ("Global registers", "Adaptation engine registers"), section
        for row in rows:
            register = names(row[1])[0]
            check.expect(check.register(register, "HDFE_REG_"), number(row[0]), register)
            reset = row[3]
            default = "HDFE_ID_VALUE" if register == "ID" else "HDFE_DEF_" + register
            if re.match(r"0x|\d", reset) and number(reset) != 0:
                check.expect(default, number(reset), f"{register} reset")
            elif default in check.header:
                check.expect(default, 0, f"{register} reset")
            check.fields(register, row[4])


def check_irq_bits(check, tables):
    for _, rows in tables_with(tables, ("bits", "event", "C header")):
        assert len(rows) >= 13
        for row in rows:
            low = int(row[0].split(":")[-1])
            check.expect(names(row[2])[0], low, f"IRQ_STATUS bits {row[0]}")


def check_antenna(check, tables, text):
    for _, rows in tables_with(tables, ("offset", "name", "access", "function")):
        for row in rows:
            offsets = [int(value, 16) for value in re.findall(r"0x([0-9A-Fa-f]+)", row[0])]
            registers = names(row[1])
            if row[1] == "shadow group":
                check.expect("HDFE_ANT_SHADOW", offsets[0], "shadow group")
                check.expect("HDFE_GRP_PROT_MAPPED", (offsets[1] - offsets[0]) // 4 + 1, "group words")
            elif row[1] == "active group":
                check.expect("HDFE_ANT_ACTIVE", offsets[0], "active group")
            elif row[1] == "adaptation status":
                check.expect("HDFE_ANT_ADAPT_STAT", offsets[0], "adaptation status")
                check.expect("HDFE_ANT_ADAPT_LAST", offsets[1], "end of the adaptation status")
            elif len(registers) == 2 and " to " in row[1]:
                base = re.sub(r"\d+$", "", registers[0])
                macro = check.register(base, "HDFE_ANT_")
                check.expect(macro, offsets[0], base)
                words = int(re.search(r"\d+$", registers[1]).group()) + 1
                assert (offsets[1] - offsets[0]) // 4 + 1 == words, row
                if base == "COEF_MAP":
                    check.expect("HDFE_ANT_COEF_LAST", offsets[1], "last COEF_MAP word")
                    check.fields("COEF_MAP", row[3])
                    low, width = field_position(row[3], "power p")
                    check.expect("HDFE_COEF_MAP_W", low + width, "stored bits of a COEF_MAP byte")
                elif base == "CCDF_THRESH":
                    check.expect("HDFE_ANT_CCDF_BASE", offsets[0], "first CCDF register")
                    check.expect("HDFE_CCDF_BINS", words, "CCDF counters")
                elif base == "CCDF_COUNT":
                    check.expect("HDFE_ANT_CCDF_LAST", offsets[1], "last CCDF register")
            else:
                assert len(registers) == 1 and len(offsets) == 1, f"row {row} not understood"
                register = registers[0]
                check.expect(check.register(register, "HDFE_ANT_"), offsets[0], register)
                check.fields(register, row[3])
                if register == "METER_LEN":
                    reset = number(row[3].split("reset")[1])
                    check.expect("HDFE_DEF_METER_LEN", reset, "METER_LEN reset")
                if register == "OVP_STATUS":
                    check.expect("HDFE_ANT_METER_BASE", offsets[0], "first protection register")
                if register in PATH_COUNTERS:
                    first = check.header[check.register(PATH_COUNTERS[0], "HDFE_ANT_")]
                    assert offsets[0] == first + 4 * PATH_COUNTERS.index(register), register
    check.expect("HDFE_ANT_COUNTERS", len(PATH_COUNTERS), "path counters")
    hole = re.search(r"Offsets 0x([0-9A-Fa-f]+) to 0x([0-9A-Fa-f]+), between the power meter", text)
    assert hole, "the gap after the power meter is not found"
    check.expect("HDFE_ANT_METER_LAST", int(hole.group(2), 16), "end of the power meter gap")
    block = re.search(r"block starts at 0x([0-9A-Fa-f]+) \+ 0x([0-9A-Fa-f]+) a", text)
    assert block, "antenna block base not found in the interface specification"
    check.expect("HDFE_REG_ANT_BASE", int(block.group(1), 16), "antenna block base")
    check.expect("HDFE_REG_ANT_STRIDE", int(block.group(2), 16), "antenna block stride")


def check_group(check, tables, text):
    layouts = {}
    for _, rows in tables_with(tables, ("offset", "name", "default", "fields")):
        for row in rows:
            register = names(row[1])[0]
            layouts[register] = row[3]
            # both CFR stages and the three delay words share their defines
            stem = register
            if register.startswith("CFR"):
                stem = "CFR_" + register.split("_", 1)[1]
            elif register.startswith("DPD_DELAY"):
                stem = "DPD_DELAY"
            check.expect("HDFE_GRP_" + register, number(row[0]) // 4, f"{register} word")
            if "see below" not in row[2]:
                check.expect("HDFE_DEF_" + stem, number(row[2]), f"{register} default")
            cell = row[3]
            reference = re.match(r"as ``(\w+)``", cell)
            if reference:
                cell = layouts[reference.group(1)]
            cell = layouts.get(GROUP_LAYOUT.get(register), cell)
            check.expect("HDFE_KEEP_" + stem, field_mask(cell), f"{register} stored bits")
            check.fields(register, cell)
            if register == "OVP_CTRL":
                largest = number(cell.split("values above")[1])
                check.expect("HDFE_OVP_AVG_MAX", largest, "largest averaging exponent")
    reserved = re.search(r"Group offsets 0x([0-9A-Fa-f]+) and 0x([0-9A-Fa-f]+) are reserved", text)
    assert reserved, "the reserved group offsets are not found"
    words = int(reserved.group(2), 16) // 4 + 1
    check.expect("HDFE_GRP_WORDS", words, "group words with the reserved ones")
    check.expect("HDFE_GRP_W", 32 * words, "group width")
    window = re.search(r"within an (\d+)-sample window whose centre tap is (\d+)", text)
    assert window, "the delay window is not found"
    check.expect("HDFE_DPD_WINDOW", int(window.group(1)), "delay window")
    check.expect("HDFE_DPD_CENTRE", int(window.group(2)), "delay window centre")


def check_defaults(check, tables):
    for _, rows in tables_with(tables, ("register", "large build", "small build")):
        for row in rows:
            register = names(row[0])[0]
            for build, cell in (("LARGE", row[1]), ("SMALL", row[2])):
                name = f"HDFE_DEF_{register}_{build}"
                if number(cell) == 0 and name not in check.header:
                    continue
                check.expect(name, number(cell), f"{register} default of the {build.lower()} build")
    listed = {name for name in check.header if re.fullmatch(r"HDFE_DEF_\w+_(LARGE|SMALL)", name)}
    assert listed <= check.checked, f"defaults not in the table: {sorted(listed - check.checked)}"


def check_observation(check, tables, text):
    for _, rows in tables_with(tables, ("address", "name", "access", "fields")):
        for row in rows:
            registers = names(row[1])
            addresses = [int(value, 16) for value in re.findall(r"0x([0-9A-Fa-f]+)", row[0])]
            register = registers[0]
            check.expect(check.register(register, "HDFE_REG_"), addresses[0], register)
            if len(addresses) == 2:
                slots = re.search(r"k = 0 to (\d+)", row[3])
                assert slots and (addresses[1] - addresses[0]) // 4 == int(slots.group(1)), row
                check.expect("HDFE_DL_SLOTS", int(slots.group(1)) + 1, "downlink pattern slots")
            check.fields(register, row[3])
    sentence = re.search(r"The discard reason codes are (.*?)\.", text)
    assert sentence, "the discard reason codes are not found"
    found = dict((words, int(code)) for code, words in
                 re.findall(r"(\d+) ([a-z ]+?)(?:,| and|$)", sentence.group(1)))
    assert set(found) == set(REASONS), f"discard reasons {sorted(found)} not understood"
    for words, name in REASONS.items():
        check.expect(name, found[words], f"discard reason {words}")
    check.expect("HDFE_REASON_NONE", 0, "reason before the first discard")
    idle = re.search(r"has advanced in one of the last ([\d,]+) cycles", text)
    assert idle, "the idle limit of the observation schedule is not found"
    check.expect("HDFE_OBS_TAP_IDLE", int(idle.group(1).replace(",", "")), "observation idle limit")


def check_bus(check, text):
    width = re.search(r"register file is (\d+) bits wide on a (\d+)-bit byte address", text)
    assert width, "the register file width is not found"
    check.expect("HDFE_APB_DATA_W", int(width.group(1)), "register width")
    check.expect("HDFE_APB_ADDR_W", int(width.group(2)), "register address width")
    lead = re.search(r"at least ``HDFE_TAG_LEAD`` \((\d+)\) cycles ahead", text)
    assert lead, "the tag lead is not found"
    check.expect("HDFE_TAG_LEAD", int(lead.group(1)), "tag lead")


def check_engine_range(check, text):
    span = re.search(r"engine's global registers are at 0x([0-9A-Fa-f]+) to 0x([0-9A-Fa-f]+)", text)
    assert span, "the engine register range is not found"
    check.expect("HDFE_REG_ENG_BASE", int(span.group(1), 16), "first engine register")
    check.expect("HDFE_REG_ENG_LAST", int(span.group(2), 16), "last engine register")


def check_adaptation_status(check, tables):
    for _, rows in tables_with(tables, ("offset", "name", "fields")):
        for row in rows:
            register = names(row[1])[0]
            check.expect(check.register(register, "HDFE_ANT_"), number(row[0]), register)
            check.fields(register, row[2])
        check.expect("HDFE_ADAPT_STAT_REGS", len(rows), "adaptation status registers")


def check_aliases(check, tables):
    for register, macro in check.aliases.items():
        assert macro in check.header, f"{macro} of {register} is missing from the C header"
        assert macro in check.checked, f"{macro} of {register} names no register of the tables"


def check_prefixes(check, tables):
    for _, rows in tables_with(tables, ("prefix", "contents")):
        for row in rows:
            for prefix in names(row[0]):
                found = any(name.startswith(prefix) for name in check.header)
                assert found, f"no define with prefix {prefix}"


def check_window(check, tables):
    (_, rows), = tables_with(tables, ("byte address", "contents"))
    spans = {}
    for row in rows:
        numbers = [int(value, 16) for value in re.findall(r"0x([0-9A-Fa-f]+)", row[0])]
        spans[row[1].split(",")[0]] = numbers
        status = re.search(r"status word at 0x([0-9A-Fa-f]+)", row[1])
        if status:
            spans["status"] = [int(status.group(1), 16)]
    check.expect("HDFE_WIN_CAP_BASE", spans["capture buffer x"][0], "capture buffer")
    check.expect("HDFE_WIN_CAP_X", spans["capture buffer x"][0], "capture buffer x")
    check.expect("HDFE_WIN_CAP_U", spans["capture buffer u"][0], "capture buffer u")
    check.expect("HDFE_WIN_CAP_Y", spans["capture buffer y"][0], "capture buffer y")
    check.expect("HDFE_WIN_CAP_SIZE", spans["capture buffer y"][1] + 1, "capture buffer size")
    pulse = next(value for key, value in spans.items() if key.startswith("pulse bank"))
    for name, value in zip(("BASE", "ANT", "STAGE", "BANK"), pulse):
        check.expect("HDFE_WIN_PULSE_" + name, value, "pulse bank address")
    lut = next(value for key, value in spans.items() if key.startswith("LUT k"))
    for name, value in zip(("BASE", "ANT", "BANK", "TABLE"), lut):
        check.expect("HDFE_WIN_LUT_" + name, value, "LUT address")
    matrix = spans["matrix memory"]
    coefficients = spans["coefficients of the last accepted solve"]
    check.expect("HDFE_WIN_MAT_BASE", matrix[0], "matrix memory")
    check.expect("HDFE_MAT_WORDS", (matrix[1] + 1 - matrix[0]) // 8, "matrix entries")
    check.expect("HDFE_WIN_COEF_BASE", coefficients[0], "coefficients")
    check.expect("HDFE_COEF_WORDS", (coefficients[1] + 1 - coefficients[0]) // 8, "coefficient entries")
    check.expect("HDFE_WIN_ENG_SIZE", coefficients[1] + 1 - matrix[0], "engine window")
    check.expect("HDFE_WIN_COEF_STATUS", spans["status"][0], "coefficient status word")
    entry = (spans["status"][0] - coefficients[0]) // 8
    check.expect("HDFE_COEF_STATUS", entry, "coefficient status entry")
    (_, rows), = tables_with(tables, ("bits", "field"))
    for row in rows:
        if row[1].startswith("sequence"):
            check.expect("HDFE_COEF_SEQ_W", int(row[0].split(":")[0]) + 1, "sequence width")
        elif row[1].startswith("valid"):
            check.expect("HDFE_COEF_VALID_BIT", int(row[0]), "valid bit")


def run_checks(header, tables, text):
    check = Checker(header, tables)
    check_global(check, tables)
    check_engine_range(check, text)
    check_bus(check, text)
    check_irq_bits(check, tables)
    check_antenna(check, tables, text)
    check_group(check, tables, text)
    check_defaults(check, tables)
    check_observation(check, tables, text)
    check_adaptation_status(check, tables)
    check_window(check, tables)
    check_aliases(check, tables)
    check_prefixes(check, tables)
    return check


def test_global_and_engine_registers(header, tables):
    check = Checker(header, tables)
    check_global(check, tables)
    assert len(check.checked) >= 40


def test_interrupt_bits(header, tables):
    check_irq_bits(Checker(header, tables), tables)


def test_antenna_registers(header, tables, text):
    check = Checker(header, tables)
    check_antenna(check, tables, text)
    assert len(check.checked) >= 40


def test_settings_group(header, tables, text):
    check = Checker(header, tables)
    check_group(check, tables, text)
    assert {f"HDFE_GRP_{name}" for name in ("CFR1_THRESH", "OVP_CTRL")} <= check.checked


def test_default_coefficients(header, tables):
    check_defaults(Checker(header, tables), tables)


def test_observation_registers(header, tables, text):
    check = Checker(header, tables)
    check_observation(check, tables, text)
    assert len(check.checked) >= 25


def test_adaptation_status(header, tables):
    check_adaptation_status(Checker(header, tables), tables)


def test_memory_window(header, tables):
    check_window(Checker(header, tables), tables)


def test_every_map_define_checked(header, tables, text):
    check = run_checks(header, tables, text)
    left = sorted(name for name in defs_values()
                  if MAP_PREFIX.match(name) and name not in check.checked
                  and name not in DESIGN_CONSTANTS and not name.startswith(OTHER_CHAPTERS))
    assert not left, f"defines of the register map that the specification does not give: {left}"
