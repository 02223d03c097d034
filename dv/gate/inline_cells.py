"""Write a simulation copy of a netlist with the combinational cells as assignments.

Every instance of a cell whose vendor model is built from gate primitives
becomes one continuous assignment per output. Cells built on a UDP
(flip-flops and latches), the macros and the netlist's own modules stay
instances. Icarus spends several kilobytes on each cell instance with its
scope, port nets and gates, which the whole top does not fit in.
"""

import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\S+)")
STATEMENT = re.compile(r"^(\w+)\s*(?:\w+\s*)?\((.*)\)$", re.S)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
GATES = {
    "buf": ("", " | "),
    "not": ("~", " | "),
    "and": ("", " & "),
    "nand": ("~", " & "),
    "or": ("", " | "),
    "nor": ("~", " | "),
    "xor": ("", " ^ "),
    "xnor": ("~", " ^ "),
}


def read_models(paths):
    """Return the gate trees of each combinational cell and the names of the cells built on a UDP."""
    text = ""
    for path in paths:
        with open(path) as handle:
            text += handle.read() + "\n"
    udps = set(re.findall(r"\bprimitive\s+(\w+)", text))
    text = re.sub(r"primitive\b.*?endprimitive", "", text, flags=re.S)
    text = re.sub(r"specify\b.*?endspecify", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)

    combinational = {}
    sequential = set()
    for body in re.findall(r"\bmodule\b(.*?)\bendmodule\b", text, flags=re.S):
        header, _, rest = body.partition(";")
        name = header.split("(")[0].strip()
        outputs, inputs, nets = [], [], {}
        known = True
        udp = False
        for statement in rest.split(";"):
            statement = " ".join(statement.split())
            if not statement:
                continue
            word = statement.split()[0]
            if word in ("input", "output"):
                names = [n.strip() for n in statement[len(word):].split(",")]
                (inputs if word == "input" else outputs).extend(names)
                continue
            if word in ("wire", "reg"):
                continue
            if word in udps:
                udp = True
                continue
            match = STATEMENT.match(statement)
            gate = match.group(1) if match else None
            terminals = [t.strip() for t in match.group(2).split(",")] if match else []
            if gate not in GATES or len(terminals) < 2 or gate in ("buf", "not") and len(terminals) > 2:
                known = False
                break
            nets[terminals[0]] = (gate, terminals[1:])
        if udp:
            sequential.add(name)
        elif known and outputs and all(o in nets for o in outputs):
            trees = {o: expand(o, nets, inputs) for o in outputs}
            combinational[name] = (inputs, trees)
    return combinational, sequential


def expand(net, nets, inputs):
    """Return the expression tree of one net: an input name, a constant or (gate, operands)."""
    if net in inputs or "'" in net:
        return net
    if net not in nets:
        sys.exit(f"net {net} of a cell model has no driver")
    gate, operands = nets[net]
    return (gate, [expand(o, nets, inputs) for o in operands])


COMBINE = {
    "&": lambda a, b: (a[0] & b[0], a[1] | b[1]),
    "|": lambda a, b: (a[0] | b[0], a[1] & b[1]),
    "^": lambda a, b: ((a[0] & b[1]) | (a[1] & b[0]), (a[0] & b[0]) | (a[1] & b[1])),
    "~^": lambda a, b: ((a[0] & b[0]) | (a[1] & b[1]), (a[0] & b[1]) | (a[1] & b[0])),
}


def render(tree, inputs):
    """Expression of a model output with {0}, {1}, ... standing for the inputs."""
    if isinstance(tree, str):
        return f"{{{inputs.index(tree)}}}" if tree in inputs else tree
    gate, operands = tree
    invert, operator = GATES[gate]
    return f"{invert}({operator.join(render(o, inputs) for o in operands)})"


def truth(tree, inputs):
    """Ternary truth table as masks of the 0, 1 and X input codes where the output can be 1 and 0."""
    count = 3 ** len(inputs)
    full = (1 << count) - 1
    columns = []
    for bit in range(len(inputs)):
        digits = [code // 3**bit % 3 for code in range(count)]
        columns.append((sum(1 << c for c, d in enumerate(digits) if d != 0),
                        sum(1 << c for c, d in enumerate(digits) if d != 1)))
    constants = {"1'b1": (full, 0), "1'b0": (0, full)}

    def value(node):
        if isinstance(node, str):
            if node in inputs:
                return columns[inputs.index(node)]
            if node not in constants:
                sys.exit(f"constant {node} in a cell model")
            return constants[node]
        gate, operands = node
        invert, operator = GATES[gate]
        values = [value(o) for o in operands]
        result = values[0]
        for other in values[1:]:
            result = COMBINE[operator.strip()](result, other)
        return (result[1], result[0]) if invert else result

    return value(tree), columns


def shortest(tree, inputs, limit=4):
    """Expression with the fewest operators that has the same ternary truth table as the model.

    The models are written as sums of products, which Icarus elaborates into
    one gate per operator, so an XOR cell costs five gates instead of one.
    """
    if len(inputs) > 4:
        return render(tree, inputs)
    target, columns = truth(tree, inputs)
    levels = [{}]
    for index, column in enumerate(columns):
        levels[0].setdefault(column, f"{{{index}}}")
    seen = dict(levels[0])
    for size in range(limit + 1):
        if size:
            level = {}
            for key, text in levels[size - 1].items():
                level.setdefault((key[1], key[0]), f"~{text}")
            for left in range(size):
                for left_key, left_text in levels[left].items():
                    for right_key, right_text in levels[size - 1 - left].items():
                        for operator, combine in COMBINE.items():
                            level.setdefault(combine(left_key, right_key),
                                             f"({left_text} {operator} {right_text})")
            level = {key: text for key, text in level.items() if key not in seen}
            seen.update(level)
            levels.append(level)
        if target in seen:
            return seen[target]
    return render(tree, inputs)


def operand(connection):
    """Parenthesize a connection, keeping the space that ends an escaped name."""
    connection = connection.strip()
    if connection.startswith("\\"):
        connection += " "
    return f"({connection})"


def rewrite(netlist, output, combinational, sequential, macros):
    modules = set()
    with open(netlist) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                modules.add(match.group(1))

    used = {}
    templates = {}
    kept = {}
    unknown = set()
    with open(netlist) as source, open(output, "w") as out:
        lines = iter(source)
        for line in lines:
            match = INSTANCE.match(line)
            if not match or match.group(1) in ("module", "assign"):
                out.write(line)
                continue
            cell = match.group(1)
            if cell not in combinational:
                if cell in modules:
                    out.write(line)
                    continue
                if cell in sequential or cell in macros:
                    kept[cell] = kept.get(cell, 0) + 1
                else:
                    unknown.add(cell)
                out.write(line)
                continue

            terminals = {}
            for line in lines:
                if line.strip() == ");":
                    break
                connection = CONNECTION.match(line)
                if not connection:
                    sys.exit(f"{cell} {match.group(2)}: connection not parsed: {line.strip()}")
                terminals[connection.group(1)] = connection.group(2)
            inputs, trees = combinational[cell]
            if cell not in used:
                templates[cell] = {o: shortest(tree, inputs) for o, tree in trees.items()}
            for name in inputs:
                if not terminals.get(name, "").strip():
                    sys.exit(f"{cell} {match.group(2)}: input {name} is not connected")
            operands = [operand(terminals[name]) for name in inputs]
            for name, template in templates[cell].items():
                target = terminals.get(name, "").strip()
                if target:
                    out.write(f"  assign {target} = {template.format(*operands)};\n")
            used[cell] = used.get(cell, 0) + 1
    if unknown:
        sys.exit(f"cells without a usable model: {' '.join(sorted(unknown))}")
    return used, kept, templates


def write_check(path, combinational, templates):
    """Testbench that compares each vendor model with its expression on every 0, 1 and X input."""
    cells = sorted(templates)
    width = max(1, max(len(combinational[cell][0]) for cell in cells))
    lines = [
        "`timescale 1ns / 10ps",
        "module hdfe_cell_check;",
        f"  reg [{width - 1}:0] stimulus;",
        "  integer code;",
        "  integer digit;",
        "  integer value;",
        "  integer errors;",
    ]
    for index, cell in enumerate(cells):
        inputs = combinational[cell][0]
        pins = [f"stimulus[{bit}]" for bit in range(len(inputs))]
        ports = [f".{name}({pin})" for name, pin in zip(inputs, pins)]
        for name, template in templates[cell].items():
            lines.append(f"  wire vendor_{index}_{name};")
            lines.append(f"  wire inline_{index}_{name} = {template.format(*pins)};")
            ports.append(f".{name}(vendor_{index}_{name})")
        lines.append(f"  {cell} u_cell_{index} ({', '.join(ports)});")
    lines += [
        "  initial begin",
        "    errors = 0;",
        f"    for (code = 0; code < {3 ** width}; code = code + 1) begin",
        "      value = code;",
        f"      for (digit = 0; digit < {width}; digit = digit + 1) begin",
        "        stimulus[digit] = value % 3 == 2 ? 1'bx : value % 3;",
        "        value = value / 3;",
        "      end",
        "      #1;",
    ]
    for index, cell in enumerate(cells):
        for name in templates[cell]:
            lines += [
                f"      if (vendor_{index}_{name} !== inline_{index}_{name}) begin",
                f'        $display("FAIL {cell} {name} inputs %b: model %b, assignment %b", '
                f"stimulus, vendor_{index}_{name}, inline_{index}_{name});",
                "        errors = errors + 1;",
                "      end",
            ]
    lines += [
        "    end",
        "    if (errors == 0)",
        f'      $display("PASS {len(cells)} cell types on all {3 ** width} input combinations of 0, 1 and X");',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--cells", nargs="+", required=True, help="vendor cell model files")
    parser.add_argument("--macros", nargs="*", default=[])
    parser.add_argument("--check", required=True, help="testbench to write for the cell types inlined")
    args = parser.parse_args()

    combinational, sequential = read_models(args.cells)
    if not combinational:
        sys.exit("no combinational cell models found")
    used, kept, templates = rewrite(args.netlist, args.output, combinational, sequential, set(args.macros))
    if not used:
        sys.exit(f"no cell of {args.netlist} was inlined")
    write_check(args.check, combinational, templates)
    for cell, count in sorted(used.items()):
        print(f"{cell} {count} inlined")
    for cell, count in sorted(kept.items()):
        print(f"{cell} {count} kept")


if __name__ == "__main__":
    main()
