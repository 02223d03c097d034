import pytest


@pytest.mark.parametrize("which", ["first", "last"])
def test_dir_flip_write_reset(sim, which):
    """LUT writes to the idle bank around a flip landing and a path reset just after it.

    Every beat is answered OKAY and written before the bank becomes active,
    or refused and not written, and the actuator's checker sees no write to
    the bank it reads.
    """
    ant = 0 if which == "first" else sim.params["NUM_ANT"] - 1
    result = sim.run(test="path_flip_write", plusargs=[f"+ANT={ant}"], dac=False)
    assert result.passed, result.summary()
    rounds = result.events("path_flip_write")
    assert len(rounds) == 32, f"{len(rounds)} rounds ran"
    assert any(event.fields[2] == "1" for event in rounds), "no write was ever accepted"
    assert any(event.fields[2] == "0" for event in rounds), "no write was ever refused"
