"""Engine settings written while a run is in progress."""

import measure_loop as ml
from measure_loop import LoopRun, Step
from test_loop_halts import halt_problems


HALT_CEILING = 4


class WriteDuringRun(LoopRun):
    """Loop run whose bench writes engine registers once run number run_at is seen in progress."""

    def __init__(self, *args, writes=None, run_at=2, **kwargs):
        super().__init__(*args, **kwargs)
        self.writes = writes or {}
        self.run_at = run_at

    def plusargs(self):
        path = self.folder / "during.txt"
        path.write_text("".join(f"{ml.ENG[name]:04x} {value:08x}\n" for name, value in self.writes.items()))
        return super().plusargs() + [f"+MEET_RUN_WRITE={path}", f"+MEET_RUN_AT={self.run_at}"]


def test_settings_kept_through_run(sim, hdfe_build):
    """A ceiling and a margin written during the evaluating run act from the next run.

    ADAPT_CEIL is 1e-4 when the run of step 1 starts, so it rolls back and
    halts on the ceiling once the rollback lands, although software writes
    the default ceiling and a margin of 1e-3 while it runs. After re-enabling,
    the evaluation of step 3 uses both new values: it rolls back on the
    margin and does not halt.
    """
    ant = sim.params["NUM_ANT"] - 1
    writes = {"ADAPT_CEIL": ml.DEFAULTS["ADAPT_CEIL"], "ADAPT_MARGIN": ml.fp32_bits(1.0e-3)}
    steps = [Step(), Step(), Step(rearm=True), Step()]
    run = WriteDuringRun(sim.folder / "files", hdfe_build, [ant], steps, engine={"ADAPT_CEIL": ml.fp32_bits(1.0e-4)},
                         writes=writes, run_at=2)
    result = run.run(sim)
    assert result.passed, result.summary()

    written = result.sim.events("meet_run_write")
    captured = result.step_events("loop_cap")
    finished = result.step_events("loop_done")
    assert len(written) == 1, "the registers were not written during a run"
    assert captured[1].cycle < written[0].cycle < finished[1].cycle, \
        "the write did not fall into the run of step 1"
    status = [e for e in result.sim.events("meet_reg") if e.fields[0] == "meet_run_status"]
    assert status and int(status[0].fields[-1], 16) & 1, "the run had ended before the write completed"

    halted = result.regs("flip1")
    problems = halt_problems(result, "flip1", HALT_CEILING, ant)
    if halted["ADAPT_ROLLBK"] != 1:
        problems.append(f"step 1: ADAPT_ROLLBK {halted['ADAPT_ROLLBK']}, the ceiling rollback expected")
    later = result.regs("flip3")
    stat = ml.stat_fields(later["ADAPT_STAT"])
    if later["ADAPT_ROLLBK"] != 2 or stat["halted"]:
        problems.append(f"step 3: ADAPT_ROLLBK {later['ADAPT_ROLLBK']}, ADAPT_STAT 0x{later['ADAPT_STAT']:08x}, "
                        f"a rollback on the new margin without a halt expected")
    assert not problems, "\n".join(problems)
