import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import hdfe_sim  # noqa: E402


def pytest_addoption(parser):
    parser.addoption(
        "--hdfe-build",
        default="both",
        choices=["both", "large", "small"],
        help="testbench builds to run",
    )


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
