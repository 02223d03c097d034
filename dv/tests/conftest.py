import os
import signal
import subprocess
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import hdfe_sim  # noqa: E402

hdfe_sim.use_compiler_cache()


def pytest_addoption(parser):
    parser.addoption(
        "--hdfe-build",
        default="both",
        choices=["both", "large", "small"],
        help="testbench builds to run",
    )


PREBUILDS = []


def _build_of(item):
    callspec = getattr(item, "callspec", None)
    return callspec.params.get("hdfe_build") if callspec else None


# tests of test_loop_idle_ant.py that read one shared run
IDLE_RUNS = {
    "test_idle_input": "src",
    "test_idle_claim_access": "src",
    "test_idle_disable": "src",
    "test_idle_dac": "sink",
    "test_idle_path_reset": "sink",
    "test_idle_engine_reset": "sink",
}


def _scope(nodeid):
    """Tests that xdist keeps together under --dist loadgroup.

    A unit test file shares its benches, so it stays on one worker as under
    --dist loadfile, and the two tests of a target run share its run. Every
    other top-level test can go to any worker. The tests that read one
    idle-antenna run stay together too, so no worker waits on another's run. xdist's own loadgroup does not
    group under pytest 9, which drops the group suffix from the test id, so
    the groups are set here.
    """
    path, _, test = nodeid.partition("::")
    name = Path(path).name
    if name.startswith("test_unit_"):
        return path
    if name == "test_loop_targets.py":
        return f"{path}::{test.partition('[')[2].rstrip(']')}"
    if name == "test_loop_idle_ant.py":
        function, _, build = test.partition("[")
        return f"{path}::{IDLE_RUNS.get(function, function)}[{build}"
    return nodeid


def pytest_xdist_make_scheduler(config, log):
    if config.getvalue("dist") != "loadgroup":
        return None
    from xdist.scheduler import LoadScopeScheduling

    config.option.loadscopereorder = False

    class GroupScheduling(LoadScopeScheduling):
        def _split_scope(self, nodeid):
            return _scope(nodeid)

        # A worker holds back its last test until more work or the end comes, so
        # a new group is sent when one test is left, not when three are as in
        # xdist, and fewer groups wait behind a long run.
        def _reschedule(self, node):
            if self.workqueue and not node.shutting_down and self._pending_of(self.assigned_work[node]) > 1:
                return
            super()._reschedule(node)

    return GroupScheduling(config, log)


# longest first: each of these is one closed-loop run of several minutes
LONG = ("test_loop_idle_ant.py", "test_loop_targets.py")


def _rank(item):
    name = item.path.name
    if name in LONG:
        return 0 if _build_of(item) == "large" else 1
    if name == "test_eng_coef_status.py":
        return 2
    if name.startswith("test_unit_"):
        return 3
    return 4 if name.startswith("test_loop_") else 5


# The closed-loop target runs are the longest, so they start first and wait
# for their builds. The coefficient-status runs follow, the unit tests fill
# the other workers meanwhile, and the other closed-loop runs come next.
def pytest_collection_modifyitems(config, items):
    items.sort(key=_rank)


def pytest_collection_finish(session):
    """Starts the top-level builds that the selected tests need, all at once, in the background.

    Tests wait for them in hdfe_sim.prepare, and unit benches build meanwhile.
    """
    if session.config.option.collectonly or hdfe_sim.top_missing() is not None:
        return
    if os.environ.get("PYTEST_XDIST_WORKER", "gw0") != "gw0":
        return
    builds = sorted({_build_of(item) for item in session.items if "sim" in item.fixturenames} - {None})
    folder = str(Path(__file__).resolve().parent)
    for build in builds:
        code = f"import sys; sys.path.insert(0, {folder!r}); import hdfe_sim; hdfe_sim.prepare({build!r})"
        PREBUILDS.append(subprocess.Popen([sys.executable, "-c", code], stdout=subprocess.DEVNULL,
                                          stderr=subprocess.DEVNULL, start_new_session=True))


def pytest_unconfigure(config):
    for process in PREBUILDS:
        if process.poll() is None:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()


def pytest_generate_tests(metafunc):
    if "hdfe_build" in metafunc.fixturenames:
        wanted = metafunc.config.getoption("--hdfe-build")
        builds = ["large", "small"] if wanted == "both" else [wanted]
        metafunc.parametrize("hdfe_build", builds, scope="session")


class Sim:
    """Runs the testbench in a test's own folder."""

    def __init__(self, build, folder):
        self.build = build
        self.folder = folder
        self.params = hdfe_sim.BUILDS[build]
        self.runs = 0

    def run(self, **kwargs):
        self.runs += 1
        outdir = kwargs.pop("outdir", self.folder / f"run{self.runs}")
        return hdfe_sim.run(outdir, build=self.build, **kwargs)


@pytest.fixture
def sim(hdfe_build, tmp_path):
    missing = hdfe_sim.top_missing()
    if missing is not None:
        pytest.fail(f"{missing} is missing, so the top-level test cannot run")
    try:
        hdfe_sim.prepare(hdfe_build)
    except hdfe_sim.BuildError as error:
        pytest.fail(str(error))
    return Sim(hdfe_build, tmp_path)
