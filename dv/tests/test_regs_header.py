import re
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "sw" / "gen_regs.py"
HEADER = ROOT / "sw" / "hdfe_regs.h"
INTERFACE = ROOT / "doc" / "interface.rst"

# register names in the specification whose header name differs
HEADER_NAMES = {
    "CAP_DISCARDS": "HDFE_REG_CAP_DISCARD",
    "COMMIT_STATUS": "HDFE_ANT_COMMIT_STAT",
    "OBS_ANT_CTRL": "HDFE_ANT_OBS_CTRL",
    "STALL_COUNT": "HDFE_ANT_STALL_CNT",
    "GAP_COUNT": "HDFE_ANT_GAP_CNT",
    "CLIP_COUNT": "HDFE_ANT_CLIP_CNT",
}


def header_values(text):
    values = {}
    for match in re.finditer(r"^#define\s+(HDFE_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", text, re.M):
        values[match.group(1)] = int(match.group(2), 0)
    return values


def list_tables(text):
    """Return every list-table of the document as a list of rows of cell strings."""
    tables = []
    rows = None
    for line in text.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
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
    return tables


def table_with_header(tables, header):
    for rows in tables:
        if rows and rows[0] == header:
            return rows[1:]
    pytest.fail("no table with header %s in the interface specification" % header)


def register_rows(rows):
    """Yield (first address, register name) for rows naming one register."""
    for row in rows:
        name = re.fullmatch(r"``(\w+)``", row[1])
        address = re.match(r"0x([0-9A-Fa-f]+)", row[0])
        if name and address:
            yield int(address.group(1), 16), name.group(1)


@pytest.fixture(scope="module")
def header():
    return header_values(HEADER.read_text())


@pytest.fixture(scope="module")
def tables():
    return list_tables(INTERFACE.read_text())


def test_header_is_current(tmp_path):
    out = tmp_path / "hdfe_regs.h"
    subprocess.run([sys.executable, str(GENERATOR), "--out", str(out)], check=True)
    assert out.read_text() == HEADER.read_text(), "sw/hdfe_regs.h is stale, rerun sw/gen_regs.py"


def test_header_first_line():
    first = HEADER.read_text().splitlines()[0]
    assert "sw/gen_regs.py" in first and "not edit" in first


def test_global_addresses(header, tables):
    rows = table_with_header(tables, ["address", "name", "access", "reset", "fields"])
    checked = 0
    for address, name in register_rows(rows):
        key = HEADER_NAMES.get(name, "HDFE_REG_" + name)
        assert header[key] == address, name
        checked += 1
    assert checked >= 8


def test_observation_addresses(header, tables):
    rows = table_with_header(tables, ["address", "name", "access", "fields"])
    checked = 0
    for address, name in register_rows(rows):
        key = HEADER_NAMES.get(name, "HDFE_REG_" + name)
        assert header[key] == address, name
        checked += 1
    assert checked >= 12


def test_antenna_offsets(header, tables):
    rows = table_with_header(tables, ["offset", "name", "access", "function"])
    checked = 0
    for offset, name in register_rows(rows):
        key = HEADER_NAMES.get(name, "HDFE_ANT_" + name)
        assert header[key] == offset, name
        checked += 1
    assert checked >= 12
    assert header["HDFE_ANT_SHADOW"] == 0x000
    assert header["HDFE_ANT_ACTIVE"] == 0x080


def test_antenna_block_base(header):
    text = INTERFACE.read_text()
    match = re.search(r"block starts at 0x([0-9A-Fa-f]+) \+ 0x([0-9A-Fa-f]+) a", text)
    assert match, "antenna block base not found in the interface specification"
    assert header["HDFE_REG_ANT_BASE"] == int(match.group(1), 16)
    assert header["HDFE_REG_ANT_STRIDE"] == int(match.group(2), 16)
