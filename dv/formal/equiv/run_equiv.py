#!/usr/bin/env python3
"""Prove that the surviving mutants of the mutant table are equivalent to the RTL."""
import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = ROOT / "dv" / "formal" / "equiv"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROVEN = ROOT / "dv" / "mutants" / "proven.tsv"
WORK = pathlib.Path(os.environ.get("HDFE_EQUIV_WORK", ROOT / "build" / "equiv"))

LARGE = {"NUM_ANT": 4, "NUM_LUT": 12, "NUM_COEF": 40, "NUM_LANES": 64}
SMALL = {"NUM_ANT": 2, "NUM_LUT": 8, "NUM_COEF": 24, "NUM_LANES": 32}

# A proof that runs past this limit is undecided, which fails the run.
TIME_LIMIT = int(os.environ.get("HDFE_EQUIV_LIMIT", 1800))

# An eqy run and a k-induction proof each keep two solvers busy, so a proof
# takes two of the cores this process may use.
CORES = len(os.sched_getaffinity(0))

# Each row is proved on the unit named here, with the build parameters the
# unit takes. The setup file of a row is <id>.eqy or <id>.sby in this folder.
# A row with an invariant has it as assertions in <id>.vh, over registers
# written as \\gold_<name> and \\gate_<name>, and names the registers that may
# differ between the copies in "// free:" lines.
ROWS = {
    "M02": dict(unit="hdfe_tx_output", params=(), resets=("rst_n", "hw_rst_n")),
    "M11": dict(unit="hdfe_cfr_excess", params=(), resets=("rst_n",)),
    "M22": dict(unit="hdfe_obs_sched", params=("NUM_ANT",), resets=("rst_n", "hw_rst_n")),
    "M43": dict(unit="hdfe_align_fit", params=(), resets=("rst_n",)),
    "M46": dict(unit="hdfe_align_fit", params=(), resets=("rst_n",)),
    "M33": dict(unit="hdfe_align", params=(), resets=("rst_n",)),
}


def flatten_commands(tree, unit, params):
    """Yosys commands that read one copy of the RTL and flatten the unit."""
    files = [line for line in (tree / "rtl" / "hdfe.f").read_text().split() if not line.startswith("+")]
    overrides = " ".join(f"-chparam {key} {value}" for key, value in params.items())
    return [
        "read_verilog -defer -D SYNTHESIS -I rtl/include " + " ".join(files),
        f"hierarchy -check -top {unit} {overrides}",
        "proc",
        "flatten",
        "memory_map",
        "opt_clean",
        "check -assert",
    ]


def run_yosys(tree, commands, name, out_dir):
    """Runs the commands on the copy and returns the ports of the written module."""
    log = out_dir / f"{name}.log"
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "\n".join(commands)], cwd=tree,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"elaboration of {name} failed, see {log}")
    return json.loads((out_dir / f"{name}.json").read_text())["modules"][name]["ports"]


def proven_rows():
    """Rows listed as proved in the mutant folder; every one is proved again."""
    rows = []
    for line in PROVEN.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            rows.append(line.split("\t")[0])
    return rows


def recorded_seconds(ident):
    """Longest proof time that proven.tsv gives for the row, 0 if none."""
    for line in PROVEN.read_text().splitlines():
        if line.split("\t")[0] == ident:
            return max((int(value) for value in re.findall(r"(\d+) s\b", line)), default=0)
    return 0


def read_row(ident):
    for line in TABLE.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == ident:
            return dict(id=ident, unit=fields[1], path=fields[2], line=int(fields[3]),
                        old=fields[5], new=fields[6])
    raise SystemExit(f"{ident}: not in {TABLE.relative_to(ROOT)}")


def copy_rtl(target, row=None):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT / "rtl", target / "rtl")
    if row is None:
        return
    path = target / row["path"]
    lines = path.read_text().splitlines(keepends=True)
    if row["line"] > len(lines) or lines[row["line"] - 1].strip() != row["old"]:
        raise SystemExit(f"{row['id']}: line {row['line']} of {row['path']} no longer matches")
    original = lines[row["line"] - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[row["line"] - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def elaborate(tree, unit, params, name, out_dir, split=False):
    """Read one copy of the RTL, flatten the unit and write it as one module.

    With split, every register becomes a current-state input (<reg>.q) and a
    next-state output (<reg>.d), so the miter holds the registers itself.
    """
    commands = flatten_commands(tree, unit, params) + [f"rename {unit} {name}"]
    if split:
        commands += [
            "dffunmap",
            "select -assert-none t:$ff t:$*dff* %u t:$*dlatch* %u t:$*sr* %u t:$mem* %u t:$_* %u t:$dff %d",
            "select -assert-none t:$dff r:CLK_POLARITY=0 %i",
            "expose -evert-dff t:$dff",
            "opt_clean",
            "select -assert-none t:$dff",
        ]
    ports = run_yosys(tree, commands + [
        f"write_rtlil {out_dir / (name + '.il')}",
        f"write_json {out_dir / (name + '.json')}",
    ], name, out_dir)
    return {port: (info["direction"], len(info["bits"])) for port, info in ports.items()}, \
        {port[:-2]: tuple(info["bits"]) for port, info in ports.items() if port.endswith(".d")}


def port_name(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else "\\" + name + " "


def owners(nexts):
    """Registers that hold state, and for every other name the owner bits it reads.

    Wires of one register (a port and the register behind it, for example)
    come out as separate names whose next-state bits belong to the register.
    """
    where, aliases = {}, {}
    for name in sorted(nexts, key=lambda item: (-len(set(nexts[item])), item.count("."), len(item), item)):
        bits = nexts[name]
        if all(bit in where for bit in bits):
            aliases[name] = [where[bit] for bit in bits]
        elif any(bit in where for bit in bits):
            raise RuntimeError(f"register {name} shares only part of its state with others")
        else:
            where.update({bit: (name, index) for index, bit in enumerate(bits)})
    return sorted(set(nexts) - set(aliases)), aliases


def write_miter(ports, resets, out_dir, invariant=None, nexts=None):
    """Same inputs to both copies, reset in the first cycle, every output equal after it.

    With an invariant, the registers live in the miter. A register that the
    invariant does not name free is one register for both copies, whose two
    next states must be equal in every cycle. A free register is two, which
    start from one power-up value, and the invariant relates them after the
    reset cycle.
    """
    names = sorted(name[:-2] for name, (direction, _) in ports.items()
                   if direction == "input" and name.endswith(".q"))
    inner = {f"{name}.{part}" for name in names for part in ("q", "d", "c")}
    registers, aliases = owners(nexts or {})
    inputs = [(name, width) for name, (direction, width) in ports.items()
              if direction == "input" and name not in inner]
    outputs = [(name, width) for name, (direction, width) in ports.items()
               if direction == "output" and name not in inner]
    free = set()
    if invariant is not None:
        text = invariant.read_text()
        free = set(" ".join(re.findall(r"^// free: (.*)$", text, re.M)).split())
        unknown = free - set(names)
        if unknown:
            raise RuntimeError(f"free registers not found: {', '.join(sorted(unknown))}")
        free = {owner for name in free for owner, _ in aliases.get(name, [(name, 0)])}
    lines = ["module equiv_miter ("]
    lines += [f"    input wire [{width - 1}:0] {name}," for name, width in inputs[:-1]]
    lines += [f"    input wire [{inputs[-1][1] - 1}:0] {inputs[-1][0]}", ");", ""]
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] gold_{name};")
        lines.append(f"  wire [{width - 1}:0] gate_{name};")
    for index, name in enumerate(registers):
        width = ports[name + ".q"][1]
        for side in ("gold", "gate"):
            lines.append(f"  wire [{width - 1}:0] {port_name(side + '_' + name + '.d')};")
        if name in free:
            lines.append(f"  reg [{width - 1}:0] gold_state_{index};")
            lines.append(f"  reg [{width - 1}:0] gate_state_{index};")
            lines.append(f"  wire [{width - 1}:0] {port_name('gold_' + name)} = gold_state_{index};")
            lines.append(f"  wire [{width - 1}:0] {port_name('gate_' + name)} = gate_state_{index};")
        else:
            lines.append(f"  reg [{width - 1}:0] state_{index};")
            lines.append(f"  wire [{width - 1}:0] {port_name('gold_' + name)} = state_{index};")
            lines.append(f"  wire [{width - 1}:0] {port_name('gate_' + name)} = state_{index};")
    for alias, bits in sorted(aliases.items()):
        for side in ("gold", "gate"):
            parts = ", ".join(f"{port_name(side + '_' + owner)}[{index}]" for owner, index in reversed(bits))
            lines.append(f"  wire [{len(bits) - 1}:0] {port_name(side + '_' + alias)} = {{{parts}}};")
    for side in ("gold", "gate"):
        lines += ["", f"  {side}_unit u_{side} ("]
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({side}_{name})" for name, _ in outputs]
        connections += [f"      .{port_name(name + '.q')}({port_name(side + '_' + name)})" for name in names]
        connections += [f"      .{port_name(name + '.d')}({port_name(side + '_' + name + '.d')})"
                        for name in registers]
        connections += [f"      .{port_name(name + '.d')}()" for name in names if name not in registers]
        connections += [f"      .{port_name(name + '.c')}()" for name in names if name + ".c" in ports]
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines += ["", "  reg started = 1'b0;", "", "  always @(posedge clk) begin", "    started <= 1'b1;"]
    for index, name in enumerate(registers):
        if name in free:
            lines.append(f"    gold_state_{index} <= {port_name('gold_' + name + '.d')};")
            lines.append(f"    gate_state_{index} <= {port_name('gate_' + name + '.d')};")
        else:
            lines.append(f"    state_{index} <= {port_name('gold_' + name + '.d')};")
    lines += ["  end", "", "  always @(*) begin"]
    lines += [f"    assert ({port_name('gold_' + name + '.d')} == {port_name('gate_' + name + '.d')});"
              for name in registers if name not in free]
    lines += ["    if (!started) begin"]
    lines += [f"      assume (!{name});" for name in resets]
    lines += [f"      assume (gold_state_{index} == gate_state_{index});"
              for index, name in enumerate(registers) if name in free]
    lines += ["    end else begin"]
    lines += [f"      assert (gold_{name} == gate_{name});" for name, _ in outputs]
    if invariant is not None:
        lines += ["      " + line.strip() for line in invariant.read_text().splitlines()
                  if line.strip() and not line.lstrip().startswith("//")]
    lines += ["    end", "  end", "", "endmodule", ""]
    (out_dir / "miter.sv").write_text("\n".join(lines))


def builds(config):
    if not config["params"]:
        return [("any", {})]
    return [(name, {key: values[key] for key in config["params"]})
            for name, values in (("large", LARGE), ("small", SMALL))]


def prove(ident, config, build, params):
    row = read_row(ident)
    setup = next((path for path in (HERE / f"{ident}.eqy", HERE / f"{ident}.sby") if path.exists()), None)
    if setup is None:
        return "undecided", f"no setup file for {ident}"
    out_dir = WORK / ident / build
    out_dir.mkdir(parents=True, exist_ok=True)
    # each build has its own copies, because the builds of a row run at once
    copy_rtl(out_dir / "gold", None)
    copy_rtl(out_dir / "gate", row)
    invariant = HERE / f"{ident}.vh"
    split = invariant.exists()
    try:
        ports, nexts = elaborate(out_dir / "gold", config["unit"], params, "gold_unit", out_dir, split)
        gate_ports, _ = elaborate(out_dir / "gate", config["unit"], params, "gate_unit", out_dir, split)
        if ports != gate_ports:
            return "counterexample", "the ports differ"
        write_miter(ports, config["resets"], out_dir, invariant if split else None, nexts)
    except RuntimeError as error:
        return "undecided", str(error)
    shutil.copy2(setup, out_dir / setup.name)
    tool = "eqy" if setup.suffix == ".eqy" else "sby"
    command = [tool, "-f", setup.name]
    if tool == "eqy":
        command[1:1] = ["-j", str(min(2, CORES))]
    # the solvers run in their own process group, so a time-out stops them all
    with open(out_dir / f"{tool}.out", "w") as log:
        process = subprocess.Popen(command, cwd=out_dir, stdout=log, stderr=subprocess.STDOUT,
                                   text=True, start_new_session=True)
        try:
            returncode = process.wait(timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "undecided", f"time-out after {TIME_LIMIT} s"
    output = (out_dir / f"{tool}.out").read_text()
    tail = [line for line in output.splitlines() if "DONE" in line]
    status = tail[-1].split("DONE", 1)[1].strip() if tail else f"rc {returncode}"
    if returncode == 0 and "PASS" in status:
        return "proved", status
    if "FAIL" in status:
        return "counterexample", f"{status}, see {out_dir.relative_to(ROOT)}"
    return "undecided", f"{status}, see {out_dir.relative_to(ROOT)}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", help="row ids (the rows of proven.tsv)")
    parser.add_argument("--unit", help="prove on this unit instead of the configured one")
    args = parser.parse_args()
    if args.unit:
        for ident in args.rows:
            ROWS[ident] = dict(ROWS[ident], unit=args.unit)
    chosen = args.rows or proven_rows()

    # every build of every row is a job of its own, so the two builds of a row run side by side
    def run_build(job):
        ident, build, params = job
        config = ROWS[ident]
        start = time.monotonic()
        try:
            result, detail = prove(ident, config, build, params)
        except Exception as error:  # a runner fault must not pass as a proof
            result, detail = "error", str(error)
        seconds = time.monotonic() - start
        return result == "proved", f"{ident}\t{config['unit']}\t{build}\t{result}\t{seconds:.0f} s\t{detail}"

    jobs = []
    for ident in chosen:
        if ident in ROWS:
            jobs += [(ident, build, params) for build, params in builds(ROWS[ident])]
    # the longest proofs start first
    jobs.sort(key=lambda job: -recorded_seconds(job[0]))
    workers = max(1, int(os.environ.get("HDFE_EQUIV_JOBS", min(4, CORES // 2))))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        done = list(pool.map(run_build, jobs))
    outcomes = []
    for ident in chosen:
        if ident not in ROWS:
            outcomes.append([(False, f"{ident}\tundecided\tno proof configured")])
        else:
            outcomes.append([line for job, line in zip(jobs, done) if job[0] == ident])
    failures = 0
    for lines in outcomes:
        for proved, line in lines:
            failures += 0 if proved else 1
            print(line, flush=True)
    print(f"equivalence: {len(chosen)} rows, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
