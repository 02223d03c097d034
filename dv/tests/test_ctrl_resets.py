import pytest


@pytest.mark.parametrize("which", ["first", "last"])
def test_hardware_reset(sim, which):
    ant = 0 if which == "first" else sim.params["NUM_ANT"] - 1
    result = sim.run(test="ctrl_reset_hw", plusargs=[f"+ANT={ant}"], dac=False)
    assert result.passed, result.summary()


def test_engine_reset(sim):
    result = sim.run(test="ctrl_reset_engine", dac=False)
    assert result.passed, result.summary()


def test_path_reset(sim):
    """Each path reset leaves every other antenna's DAC stream as it would be without it."""
    num_ant = sim.params["NUM_ANT"]
    for ant in range(num_ant):
        others = [a for a in range(num_ant) if a != ant]
        reset = sim.run(test="ctrl_reset_path", plusargs=[f"+ANT={ant}"], dac=others)
        assert reset.passed, f"antenna {ant}: " + reset.summary()
        baseline = sim.run(test="ctrl_reset_path", plusargs=[f"+ANT={ant}", "+NO_RESET"],
                           dac=others)
        assert baseline.passed, f"antenna {ant}, no reset: " + baseline.summary()
        mark = [e for e in reset.events("mark") if e.fields[:2] == ["path", "released"]]
        assert mark, "no release mark in the event log"
        for other in others:
            seen = reset.dac_beats(other)
            expected = baseline.dac_beats(other)
            length = min(len(seen), len(expected))
            assert length > mark[0].dac[other], f"antenna {other}: too few beats to compare"
            assert any(expected[:length]), f"antenna {other}: output never unmuted"
            first = next((i for i in range(length) if seen[i] != expected[i]), None)
            assert first is None, (
                f"reset of antenna {ant}: DAC beat {first} of antenna {other} differs")


def test_script_hardware_reset(sim):
    """Registers answer in the first cycle after rst_n rises, from a script."""
    script = [
        "wait 300",
        "apb_w 0x0024 0x0000ffff",
        "apb_w 0x1024 0x00001234",
        "reset_pulse 12",
        "apb_r 0x0024 0x00000000 0xffffffff",
        "apb_r 0x1024 0x00004000 0xffffffff",
        "apb_r 0x0000 0x48444645 0xffffffff",
        "mark done",
    ]
    result = sim.run(script=script, dac=False)
    assert result.passed, result.summary()
    reset = result.events("reset")[0]
    first_read = result.events("mark")[0]
    assert first_read.cycle > reset.cycle + 12
