"""Equivalence of two copies by induction over one clock, with a written invariant."""
import json
import os
import re
import signal
import subprocess

# gold[name] or gate[name], where a name can hold one index in brackets
NAME = r"\b(gold|gate)\[((?:[^\[\]]|\[[^\]]*\])+)\]"


def escape(name):
    return name if name.replace("_", "a").isalnum() else "\\" + name + " "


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


def elaborate_step(tree, unit, params, name, out_dir):
    """Flatten the unit and turn every register into a current-state input and a next-state output."""
    ports = run_yosys(tree, flatten_commands(tree, unit, params) + [
        "dffunmap",
        "select -assert-none t:* t:$* %d",
        "select -assert-none t:$ff t:$*dff* %u t:$*dlatch* %u t:$*sr* %u t:$mem* %u t:$_* %u t:$dff %d",
        "select -assert-none t:$dff r:CLK_POLARITY=0 %i",
        "expose -evert-dff t:$dff",
        "opt_clean",
        "select -assert-none t:$dff",
        f"rename {unit} {name}",
        f"write_json {out_dir / (name + '.json')}",
        f"write_rtlil {out_dir / (name + '.il')}",
    ], name, out_dir)
    clock = ports["clk"]["bits"]
    inputs, outputs, nexts = {}, {}, {}
    for port, info in ports.items():
        base, _, part = port.rpartition(".")
        if part == "c" and base:
            if info["bits"] != clock:
                raise RuntimeError(f"{name}: register {base} is not clocked by clk")
        elif part == "d" and base:
            nexts[base] = tuple(info["bits"])
        elif part != "q" or not base:
            (inputs if info["direction"] == "input" else outputs)[port] = len(info["bits"])
    return inputs, outputs, nexts


def layout(nexts):
    """Owners hold state; a name whose next-state bits all belong to owners is an alias of them.

    After the first clock, two register bits with one next-state net hold one
    value, so an alias reads its owners' bits.
    """
    owners, aliases, where = [], {}, {}
    for name in sorted(nexts, key=lambda item: (-len(set(nexts[item])), item.count("."), len(item), item)):
        bits = nexts[name]
        if all(isinstance(bit, int) and bit in where for bit in bits):
            aliases[name] = [where[bit] for bit in bits]
            continue
        owners.append(name)
        for position, bit in enumerate(bits):
            if isinstance(bit, int):
                where.setdefault(bit, (name, position))
    return owners, aliases


def read_invariant(path):
    """Registers allowed to differ between the copies, and the invariant that bounds them."""
    free, terms = set(), []
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        keyword, _, rest = line.partition(" ")
        if keyword == "free":
            free.update(rest.split())
        elif keyword == "invariant":
            terms.append(rest.strip())
        else:
            raise RuntimeError(f"{path.name}: unknown line {line!r}")
    return free, terms


def write_step_miter(inputs, outputs, nexts, free, terms, resets, out_dir, base):
    """One clock of both copies: the invariant holds after reset (base) or is kept (step).

    Owners not named free take one shared value in both copies, so the logic
    that does not differ merges before the SAT check. The base check starts
    both copies from one arbitrary power-up state with the resets asserted.
    """
    owners, aliases = layout(nexts)
    index = {name: number for number, name in enumerate(owners)}

    def value(side, name, kind):
        if name in aliases:
            parts = [f"{value(side, owner, kind)}[{position}]" for owner, position in reversed(aliases[name])]
            return "{" + ", ".join(parts) + "}"
        if kind == "d":
            return f"{side}_d_{index[name]}"
        return f"{side}_s_{index[name]}" if name in free else f"s_{index[name]}"

    def expand(term, kind):
        def replace(match):
            if match.group(2) not in nexts:
                raise RuntimeError(f"invariant names an unknown register {match.group(2)}")
            return value(match.group(1), match.group(2), kind)
        return re.sub(NAME, replace, term)

    every = sorted(nexts)
    ports = [f"[{width - 1}:0] {name}" for name, width in inputs.items()]
    if base:
        ports += [f"[{len(nexts[name]) - 1}:0] p_{number}" for number, name in enumerate(every)]
    else:
        for name in owners:
            width = len(nexts[name])
            if name in free:
                ports += [f"[{width - 1}:0] gold_s_{index[name]}", f"[{width - 1}:0] gate_s_{index[name]}"]
            else:
                ports.append(f"[{width - 1}:0] s_{index[name]}")
    lines = ["module equiv_step ("]
    lines.append(",\n".join(f"    input wire {port}" for port in ports))
    lines += [");", ""]
    for side in ("gold", "gate"):
        for name, width in outputs.items():
            lines.append(f"  wire [{width - 1}:0] {side}_{name};")
        for name in owners:
            lines.append(f"  wire [{len(nexts[name]) - 1}:0] {side}_d_{index[name]};")
    for side in ("gold", "gate"):
        lines += ["", f"  {side}_unit u_{side} ("]
        connections = [f"      .{name}({name})" for name in inputs]
        connections += [f"      .{name}({side}_{name})" for name in outputs]
        # at power-up every name is its own register
        for number, name in enumerate(every):
            state = f"p_{number}" if base else value(side, name, "q")
            connections.append(f"      .{escape(name + '.q')}({state})")
            connections.append(f"      .{escape(name + '.d')}({side}_d_{index[name]})" if name in index
                               else f"      .{escape(name + '.d')}()")
            connections.append(f"      .{escape(name + '.c')}()")
        lines.append(",\n".join(connections))
        lines.append("  );")
    lines += ["", "  always @(*) begin"]
    if base:
        lines += [f"    assume (!{name});" for name in resets]
    else:
        lines += [f"    assume ({expand(term, 'q')});" for term in terms]
        lines += [f"    assert (gold_{name} == gate_{name});" for name in outputs]
    lines += [f"    assert (gold_d_{index[name]} == gate_d_{index[name]});" for name in owners
              if name not in free]
    lines += [f"    assert ({expand(term, 'd')});" for term in terms]
    lines += ["  end", "", "endmodule", ""]
    (out_dir / ("base.sv" if base else "step.sv")).write_text("\n".join(lines))


def prove_invariant(trees, config, params, setup, out_dir, time_limit):
    """Induction over one step with a written invariant; matching registers share one value."""
    inputs, outputs, nexts = elaborate_step(trees / "gold", config["unit"], params, "gold_unit", out_dir)
    gate = elaborate_step(trees / "gate", config["unit"], params, "gate_unit", out_dir)
    if (inputs, outputs) != gate[:2]:
        return "counterexample", "the ports differ"
    if set(nexts) != set(gate[2]) or any(len(nexts[name]) != len(gate[2][name]) for name in nexts):
        return "undecided", "the registers of the two copies differ"
    free, terms = read_invariant(setup)
    unknown = free - set(nexts)
    if unknown:
        return "undecided", f"unknown registers {sorted(unknown)}"
    owners, aliases = layout(nexts)
    if (owners, aliases) != layout(gate[2]):
        return "undecided", "the registers of the two copies are laid out differently"
    # a free alias frees its owners
    free = {owner for name in free for owner, _ in aliases.get(name, [(name, 0)])}
    for base in (True, False):
        write_step_miter(inputs, outputs, nexts, free, terms, config["resets"], out_dir, base)
    for check in ("base", "step"):
        script = "\n".join([
            "read_rtlil gold_unit.il",
            "read_rtlil gate_unit.il",
            f"read_verilog -formal {check}.sv",
            "hierarchy -check -top equiv_step",
            "proc",
            "chformal -lower",
            "flatten",
            "opt -full",
            "check -assert",
            "sat -prove-asserts -set-assumes -verify -show-ports",
        ])
        with open(out_dir / f"{check}.log", "w") as log:
            process = subprocess.Popen(["yosys", "-p", script], cwd=out_dir, stdout=log,
                                       stderr=subprocess.STDOUT, text=True, start_new_session=True)
            try:
                returncode = process.wait(timeout=time_limit)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return "undecided", f"{check}: time-out after {time_limit} s"
        text = (out_dir / f"{check}.log").read_text()
        if returncode == 0 and "SAT proof finished - no model found: SUCCESS!" in text:
            continue
        elif "SAT proof finished - model found: FAIL!" in text:
            # a failed step is an invariant that does not hold, not yet a difference at the ports
            return "undecided", f"{check} fails, see {out_dir / (check + '.log')}"
        else:
            return "undecided", f"{check}: rc {returncode}, see {out_dir / (check + '.log')}"
    return "proved", f"base and step of the invariant ({len(owners)} registers, {len(free)} free)"
