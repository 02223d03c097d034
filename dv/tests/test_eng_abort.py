import pa_model
from test_eng_align import EngRun, check_step, probes, registers, WIN_CAP, WIN_COEF, WIN_MAT

ALIGN_AT = 6_000
ACCUM_AT = 80_000
ENG_BUSY = 1
PHASE_ALIGN = 1
PHASE_ACCUMULATE = 2

# disturbance and cycles after the end of capture, then a clean run
STEPS = [
    {"delay": 3, "abort": "engine", "at": ALIGN_AT},
    {"delay": 3, "abort": "path", "at": ALIGN_AT},
    {"delay": 3, "abort": "disable", "at": ALIGN_AT},
    {"delay": 3, "abort": "engine", "at": ACCUM_AT},
    {"delay": 3, "abort": "path", "at": ACCUM_AT},
    {"delay": 3},
]

RELEASED = [(WIN_CAP["x"] + 0x40, "r"), (WIN_CAP["u"] + 0x1230, "r"), (WIN_CAP["y"] + 0xFFF0, "r"),
            (WIN_MAT + 0x10, "r"), (WIN_MAT + 0x10, "w"), (WIN_COEF, "r")]


def phase(status):
    return (status >> 8) & 0xF


def test_abort_phases(sim, hdfe_build):
    """Engine reset, path reset and loss of ownership in alignment and accumulation, then a clean run."""
    ant = sim.params["NUM_ANT"] - 1
    params = pa_model.default_loop(7)
    run = EngRun(sim.folder / "files", hdfe_build, ant, params.rx, pa=params.pa, predistort=True, steps=STEPS)
    result = run.run(sim)
    assert result.passed, result.summary()

    problems = []
    phases = {}
    before = [int(event.fields[2], 16) for event in result.events("eng_reg") if event.fields[0] == "before_abort"]
    assert len(before) == len(STEPS) - 1
    for step, item in enumerate(STEPS[:-1]):
        status = before[step]
        where = "align" if item["at"] == ALIGN_AT else "accumulate"
        if not status & ENG_BUSY:
            problems.append(f"step {step}: not processing when the {item['abort']} abort came")
        phases.setdefault(where, set()).add(phase(status))
        seen = registers(result, f"abort{step}")
        if seen["ENG_STATUS"] & ENG_BUSY:
            problems.append(f"step {step}: still processing after the {item['abort']} abort")
        if seen["ENG_ABORTS"] != step + 1:
            problems.append(f"step {step}: ENG_ABORTS {seen['ENG_ABORTS']} after {step + 1} aborts")
        responses = probes(result, f"aborted{step}")
        for address, kind in RELEASED:
            wanted = "SLVERR" if kind == "w" else "OKAY"
            if responses.get((kind, address)) != wanted:
                problems.append(f"step {step}: {kind} 0x{address:06x} after the abort answered "
                                f"{responses.get((kind, address))}, expected {wanted}")
    if phases != {"align": {PHASE_ALIGN}, "accumulate": {PHASE_ACCUMULATE}}:
        problems.append(f"phases seen before the aborts: {phases}")
    print(f"phases before the aborts: {phases}")

    check_step(run, result, len(STEPS) - 1)
    assert not problems, "\n".join(problems)
