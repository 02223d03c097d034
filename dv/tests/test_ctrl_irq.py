import pytest


@pytest.mark.parametrize("which", ["first", "last"])
def test_irq(sim, which):
    ant = 0 if which == "first" else sim.params["NUM_ANT"] - 1
    result = sim.run(test="ctrl_irq", plusargs=[f"+ANT={ant}"], dac=False)
    assert result.passed, result.summary()


def test_time_latch(sim):
    result = sim.run(test="ctrl_time", dac=False)
    assert result.passed, result.summary()
