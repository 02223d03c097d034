import pytest

import hdfe_sim

LUT_BASE = 0x200000


def lut_addr(ant, bank, table, entry=0):
    return LUT_BASE + 0x2000 * ant + 0x1000 * bank + 0x100 * table + 4 * entry


@pytest.mark.parametrize("test", ["ctrl_axi_decode", "ctrl_axi_errors", "ctrl_lut_owner"])
@pytest.mark.parametrize("which", ["first", "last"])
def test_window(sim, test, which):
    ant = 0 if which == "first" else sim.params["NUM_ANT"] - 1
    result = sim.run(test=test, plusargs=[f"+ANT={ant}"], dac=False)
    assert result.passed, result.summary()


def test_script_bursts(sim, tmp_path):
    """Script bursts: idle LUT bank round trip, refused active bank, worst response."""
    params = sim.params
    ant = params["NUM_ANT"] - 1
    beats = [(0x0123_4567_89AB_CDEF_0011_2233_4455_6677 * (i + 3)) & ((1 << 128) - 1)
             for i in range(16)]
    hdfe_sim.write_beats(tmp_path / "beats.txt", beats)
    last = lut_addr(ant, 1, params["NUM_LUT"] - 1)
    script = [
        "wait 2500",
        f"axi_w 0x{lut_addr(ant, 1, 0):06x} 16 {tmp_path / 'beats.txt'} OKAY",
        f"axi_r 0x{lut_addr(ant, 1, 0):06x} 16 {tmp_path / 'back.txt'} OKAY",
        f"axi_w 0x{lut_addr(ant, 0, 0):06x} 2 {tmp_path / 'beats.txt'} SLVERR",
        f"axi_w 0x{last + 0xE0:06x} 4 {tmp_path / 'beats.txt'} DECERR",
        f"axi_r 0x{last + 0xE0:06x} 4 {tmp_path / 'edge.txt'} DECERR",
        f"axi_r1 0x{last + 0xF0:06x} 0x{beats[1]:032x} OKAY",
        f"axi_w1 0x{lut_addr(ant, 1, 0):06x} 0x{beats[5]:032x} 0x007f SLVERR",
        f"axi_w1 0x{lut_addr(ant, 1, 0):06x} 0x{beats[5]:032x} 0x0101 SLVERR",
        f"axi_r1 0x{lut_addr(ant, 1, 0):06x} 0x{beats[0]:032x} OKAY",
        f"axi_r1 0x{0x302200:06x} 0 DECERR",
    ]
    result = sim.run(script=script, dac=False)
    assert result.passed, result.summary()
    assert hdfe_sim.read_beats(tmp_path / "back.txt") == beats
    assert hdfe_sim.read_beats(tmp_path / "edge.txt")[:2] == beats[:2]
