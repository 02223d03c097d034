#!/usr/bin/env python3
"""Run the SymbiYosys proofs of the commit engine, the bank ownership logic and the LUT builder."""
import concurrent.futures
import os
import pathlib
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "formal"
WORK = pathlib.Path(os.environ.get("HDFE_FORMAL_WORK", ROOT / "build" / "formal"))
TIME_LIMIT = int(os.environ.get("HDFE_FORMAL_LIMIT", 600))

# A prove task runs its base case and induction step side by side, so a task
# takes two of the cores this process may use.
CORES = len(os.sched_getaffinity(0))
JOBS = max(1, int(os.environ.get("HDFE_FORMAL_JOBS", min(3, CORES // 2))))

# setup file, task and the outcome it must have, the longest first
PROOFS = [
    ("builder/builder.sby", "cover", "PASS"),
    ("builder/builder.sby", "ready", "PASS"),
    ("builder/builder.sby", "release", "PASS"),
    ("commit/commit.sby", "prove", "PASS"),
    ("commit/commit.sby", "cover", "PASS"),
    ("own/own.sby", "pulse", "PASS"),
    ("own/own.sby", "lut", "PASS"),
    ("own/own.sby", "lut_write", "PASS"),
    ("own/own.sby", "cover", "PASS"),
]


def run(setup, task):
    source = HERE / setup
    out_dir = WORK / f"{source.stem}_{task}"
    command = ["sby", "-f", str(source), task, "-d", str(out_dir)]
    start = time.monotonic()
    with subprocess.Popen(command, cwd=source.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return "TIMEOUT", time.monotonic() - start, []
    seconds = time.monotonic() - start
    done = [line.split("DONE", 1)[1].strip() for line in output.splitlines() if " DONE " in line]
    status = done[-1].split(",")[0].strip("( ") if done else "ERROR"
    failed = [line.split("failed assertion", 1)[1].split()[0] for line in output.splitlines()
              if "summary:   failed assertion" in line]
    return status, seconds, failed


def main():
    WORK.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        results = list(pool.map(lambda proof: run(proof[0], proof[1]), PROOFS))
    failures = 0
    for (setup, task, expected), (status, seconds, failed) in zip(PROOFS, results):
        if status == expected:
            verdict = "expected failure" if expected == "FAIL" else "ok"
        else:
            verdict = "FAILED"
            failures += 1
        detail = f"\t{', '.join(sorted(set(failed)))}" if failed else ""
        print(f"{setup}\t{task}\t{status}\t{seconds:.0f} s\t{verdict}{detail}", flush=True)
    print(f"formal: {len(PROOFS)} tasks, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
