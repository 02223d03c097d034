import pytest

COMMIT_TESTS = [
    "ctrl_commit_sample",
    "ctrl_commit_symbol",
    "ctrl_commit_tag",
    "ctrl_tag_lead",
    "ctrl_tag_jumps",
    "ctrl_busy",
    "ctrl_cancel",
    "ctrl_epoch",
    "ctrl_flip",
    "ctrl_adapt_owner",
]


@pytest.mark.parametrize("which", ["first", "last"])
@pytest.mark.parametrize("test", COMMIT_TESTS)
def test_commit(sim, test, which):
    ant = 0 if which == "first" else sim.params["NUM_ANT"] - 1
    result = sim.run(test=test, plusargs=[f"+ANT={ant}"], dac=False)
    assert result.passed, result.summary()


def test_commit_with_gaps(sim):
    """Commit rules hold with random input gaps and DAC stalls on every antenna."""
    result = sim.run(test="ctrl_busy", seed=5, plusargs=["+GAP=20", "+BP=20"], dac=False)
    assert result.passed, result.summary()
