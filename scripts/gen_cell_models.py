#!/usr/bin/env python3
"""Write Verilog models of the standard cells that netlists use, from the
function and ff groups of their Liberty files, or a bench that compares two
sets of models cell by cell."""
import argparse
import gzip
import itertools
import os
import re
import sys

ZERO, ONE, UNKNOWN = 0, 1, 2
SYMBOL = "01x"
LEVELS = (ZERO, ONE, UNKNOWN)
TRANSITIONS = ((0, 1), (1, 0), (0, 2), (2, 0), (1, 2), (2, 1))

# Symbols of a table field and the values each one stands for
LEVEL_SETS = (("?", {0, 1, 2}), ("b", {0, 1}), ("0", {0}), ("1", {1}), ("x", {2}))
EDGE_SETS = [("*", set(TRANSITIONS))] + [
    ("(%s%s)" % (SYMBOL[old], SYMBOL[new]), {(old, new)}) for old, new in TRANSITIONS
]


class LibertyError(Exception):
    pass


# LIBERTY
def read_liberty(path):
    """Return {cell: {"pins": {pin: {attribute: value}}, "ff": {...}, "other": [...]}}."""
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = text.replace("\\\n", " ")
    cells = {}
    stack = []
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        group = re.match(r"(\w+)\s*\(([^)]*)\)\s*\{(.*\})?$", line)
        if group and group.group(3) is not None:
            if group.group(3).count("{") or len(stack) != 2 or stack[1][0] != "cell":
                raise LibertyError("%s:%d: unparsed line %s" % (path, number, line))
            cells[stack[1][1]]["other"].append(group.group(1))
            continue
        if group:
            kind, name = group.group(1), group.group(2).strip().strip('"')
            stack.append((kind, name))
            if kind == "cell" and len(stack) == 2:
                cells[name] = {"pins": {}, "ff": None, "other": []}
            elif len(stack) == 3 and stack[1][0] == "cell":
                cell = cells[stack[1][1]]
                if kind == "pin":
                    cell["pins"][name] = {}
                elif kind == "ff":
                    cell["ff"] = {"state": [part.strip() for part in name.split(",")]}
                elif kind in ("latch", "statetable", "ff_bank", "latch_bank", "bus", "bundle"):
                    cell["other"].append(kind)
            continue
        if line == "}":
            if not stack:
                raise LibertyError("%s:%d: unbalanced brace" % (path, number))
            stack.pop()
            continue
        if "{" in line or "}" in line:
            raise LibertyError("%s:%d: unparsed line %s" % (path, number, line))
        attribute = re.match(r'(\w+)\s*:\s*"?([^";]*)"?\s*;$', line)
        if attribute and len(stack) == 3 and stack[1][0] == "cell":
            cell = cells[stack[1][1]]
            kind, name = stack[2]
            if kind == "pin":
                cell["pins"][name][attribute.group(1)] = attribute.group(2).strip()
            elif kind == "ff":
                cell["ff"][attribute.group(1)] = attribute.group(2).strip()
    if stack:
        raise LibertyError("%s: %d groups left open" % (path, len(stack)))
    return cells


# BOOLEAN EXPRESSIONS
# Precedence from the Liberty reference: complement, then xor, then and
# (written *, & or a space), then or (+ or |).
def parse_function(text):
    tokens = re.findall(r"[A-Za-z_][\w\[\]]*|[01]|[!'()*&|+^]", text)
    if "".join(tokens) != re.sub(r"\s+", "", text):
        raise LibertyError("unparsed function %r" % text)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def parse_or():
        node = parse_and()
        while peek() in ("+", "|"):
            take()
            node = ("or", node, parse_and())
        return node

    def parse_and():
        node = parse_xor()
        while peek() is not None and peek() not in ("+", "|", ")"):
            if peek() in ("*", "&"):
                take()
            node = ("and", node, parse_xor())
        return node

    def parse_xor():
        node = parse_unary()
        while peek() == "^":
            take()
            node = ("xor", node, parse_unary())
        return node

    def parse_unary():
        if peek() == "!":
            take()
            return ("not", parse_unary())
        token = take()
        if token == "(":
            node = parse_or()
            if take() != ")":
                raise LibertyError("unbalanced function %r" % text)
        elif token in ("0", "1"):
            node = ("const", int(token))
        elif re.match(r"[A-Za-z_]", token):
            node = ("pin", token)
        else:
            raise LibertyError("unparsed function %r" % text)
        while peek() == "'":
            take()
            node = ("not", node)
        return node

    node = parse_or()
    if position != len(tokens):
        raise LibertyError("unparsed function %r" % text)
    return node


def pins_of(node):
    if node[0] == "pin":
        return {node[1]}
    if node[0] == "const":
        return set()
    return set().union(*(pins_of(child) for child in node[1:]))


def evaluate(node, values):
    """Kleene three-valued value of an expression, as the cell's gates give it."""
    kind = node[0]
    if kind == "pin":
        return values[node[1]]
    if kind == "const":
        return node[1]
    if kind == "not":
        value = evaluate(node[1], values)
        return UNKNOWN if value == UNKNOWN else 1 - value
    left = evaluate(node[1], values)
    right = evaluate(node[2], values)
    if kind == "and":
        if ZERO in (left, right):
            return ZERO
        return ONE if left == right == ONE else UNKNOWN
    if kind == "or":
        if ONE in (left, right):
            return ONE
        return ZERO if left == right == ZERO else UNKNOWN
    if UNKNOWN in (left, right):
        return UNKNOWN
    return left ^ right


def merge(values):
    values = set(values)
    return values.pop() if len(values) == 1 else UNKNOWN


def possible(value):
    return (ZERO, ONE) if value == UNKNOWN else (value,)


# TABLES
def cover(points, target, field_sets):
    """Rows of symbols covering every point whose value is target and no other.

    points maps a tuple of field values to a value, over every combination.
    field_sets gives the (symbol, values) choices of each field.
    """
    remaining = {point for point, value in points.items() if value == target}
    rows = []
    while remaining:
        point = min(remaining)
        choice = [None] * len(point)
        for field, value in enumerate(point):
            choice[field] = next(item for item in field_sets[field] if item[1] == {value})
        for field in range(len(point)):
            for item in field_sets[field]:
                if point[field] not in item[1] or len(item[1]) <= len(choice[field][1]):
                    continue
                trial = choice[:field] + [item] + choice[field + 1:]
                if all(points[cube] == target
                       for cube in itertools.product(*(entry[1] for entry in trial))):
                    choice = trial
                    break
        covered = set(itertools.product(*(entry[1] for entry in choice)))
        remaining -= covered
        rows.append(" ".join(entry[0] for entry in choice))
    return rows


def gate_value(gate, values):
    """Value of a Verilog gate primitive, which is Kleene three-valued too."""
    base = gate.lstrip("n") if gate not in ("not",) else "buf"
    if base == "buf":
        value = values[0]
    elif base == "and":
        value = ZERO if ZERO in values else ONE if set(values) == {ONE} else UNKNOWN
    elif base == "or":
        value = ONE if ONE in values else ZERO if set(values) == {ZERO} else UNKNOWN
    else:
        value = UNKNOWN if UNKNOWN in values else sum(values) & 1
    inverted = gate in ("not", "nand", "nor", "xnor")
    return value if value == UNKNOWN or not inverted else 1 - value


def matching_gate(node, inputs):
    """A gate primitive with the same three-valued table as the function, if any."""
    gates = ("buf", "not") if len(inputs) == 1 else ("and", "nand", "or", "nor", "xor", "xnor")
    for gate in gates:
        if all(gate_value(gate, values) == evaluate(node, dict(zip(inputs, values)))
               for values in itertools.product(LEVELS, repeat=len(inputs))):
            return gate
    return None


def combinational_table(node, inputs):
    points = {}
    for values in itertools.product(LEVELS, repeat=len(inputs)):
        points[values] = evaluate(node, dict(zip(inputs, values)))
    rows = []
    for target in (ZERO, ONE):
        rows += ["%s : %s;" % (row, SYMBOL[target])
                 for row in cover(points, target, [LEVEL_SETS] * len(inputs))]
    return rows


def flop_next(ff, state, before, after):
    """Next value of the ff state variable when the inputs go from before to after."""
    clock_before = evaluate(ff["clocked_on"], before)
    clock_after = evaluate(ff["clocked_on"], after)
    data = evaluate(ff["next_state"], after)
    # An unknown clock is taken as a possible edge when it leaves or reaches
    # a known level other than through x to 0, and any other change while
    # it is unknown loses the state. The Liberty view leaves this open, and
    # it is at least as pessimistic as the platform models.
    if clock_before == ZERO and clock_after == ONE:
        clocked = data
    elif clock_before != clock_after and UNKNOWN in (clock_before, clock_after) and \
            (clock_before, clock_after) != (UNKNOWN, ZERO):
        clocked = merge((state, data))
    elif clock_before == clock_after == UNKNOWN:
        clocked = UNKNOWN
    else:
        clocked = state
    clear = evaluate(ff["clear"], after) if "clear" in ff else ZERO
    preset = evaluate(ff["preset"], after) if "preset" in ff else ZERO
    both = {"L": ZERO, "H": ONE, "X": UNKNOWN, "N": state,
            "T": UNKNOWN if state == UNKNOWN else 1 - state}[ff.get("clear_preset_var1", "X")]
    outcomes = []
    for clear_value in possible(clear):
        for preset_value in possible(preset):
            outcomes.append({(0, 0): clocked, (1, 0): ZERO, (0, 1): ONE,
                             (1, 1): both}[(clear_value, preset_value)])
    return merge(outcomes)


def sequential_table(ff, inputs, inverted):
    """Edge rows for every single input change, from unknown or known state."""

    def shown(value):
        return value if value == UNKNOWN or not inverted else 1 - value

    rows = []
    for index, name in enumerate(inputs):
        others = inputs[:index] + inputs[index + 1:]
        points = {}
        for transition in TRANSITIONS:
            for levels in itertools.product(LEVELS, repeat=len(others)):
                for state in LEVELS:
                    before = dict(zip(others, levels))
                    after = dict(before)
                    before[name], after[name] = transition
                    key = levels[:index] + (transition,) + levels[index:] + (shown(state),)
                    points[key] = shown(flop_next(ff, state, before, after))
        field_sets = [LEVEL_SETS] * len(inputs) + [LEVEL_SETS]
        field_sets[index] = EDGE_SETS
        for target in (ZERO, ONE):
            for row in cover(points, target, field_sets):
                fields = row.split(" ")
                rows.append("%s : %s : %s;" % (" ".join(fields[:-1]), fields[-1],
                                              SYMBOL[target]))
    return rows


# MODELS
def cell_model(name, cell):
    if cell["other"]:
        raise LibertyError("%s: %s groups are not modelled" % (name, ", ".join(cell["other"])))
    inputs = [pin for pin, attributes in cell["pins"].items()
              if attributes.get("direction") == "input"]
    outputs = [pin for pin, attributes in cell["pins"].items()
               if attributes.get("direction") == "output"]
    for pin, attributes in cell["pins"].items():
        if attributes.get("direction") not in ("input", "output"):
            raise LibertyError("%s: pin %s has direction %s" % (name, pin,
                                                               attributes.get("direction")))
    ff = cell["ff"]
    if ff is not None:
        ff = dict(ff)
        for key in ("clocked_on", "next_state", "clear", "preset"):
            if key in ff:
                ff[key] = parse_function(ff[key])
    udps = []
    lines = ["module %s (%s);" % (name, ", ".join(outputs + inputs))]
    if outputs:
        lines.append("  output %s;" % ", ".join(outputs))
    if inputs:
        lines.append("  input %s;" % ", ".join(inputs))
    for pin in outputs:
        if "function" not in cell["pins"][pin]:
            raise LibertyError("%s: output %s has no function" % (name, pin))
        node = parse_function(cell["pins"][pin]["function"])
        udp = "%s_%s" % (name, pin)
        if ff is not None and pins_of(node) & set(ff["state"]):
            state, complement = ff["state"]
            if node == ("pin", state):
                inverted = False
            elif node == ("not", ("pin", state)):
                inverted = True
            elif node == ("pin", complement) and ff.get("clear_preset_var2") in (
                    None, {"L": "H", "H": "L", "X": "X"}.get(ff.get("clear_preset_var1"))):
                inverted = True
            else:
                raise LibertyError("%s: output %s function is not modelled" % (name, pin))
            used = sorted(set().union(*(pins_of(ff[key]) for key in
                                        ("clocked_on", "next_state", "clear", "preset")
                                        if key in ff)))
            table = sequential_table(ff, used, inverted)
            udps.append("primitive %s (%s, %s);\n  output %s;\n  reg %s;\n  input %s;\n"
                        "  table\n%s\n  endtable\nendprimitive\n" %
                        (udp, pin, ", ".join(used), pin, pin, ", ".join(used),
                         "\n".join("    " + row for row in table)))
            lines.append("  %s (%s, %s);" % (udp, pin, ", ".join(used)))
        elif not pins_of(node):
            lines.append("  assign %s = 1'b%d;" % (pin, evaluate(node, {})))
        else:
            used = sorted(pins_of(node))
            if not set(used) <= set(inputs):
                raise LibertyError("%s: output %s depends on %s" % (name, pin, used))
            gate = matching_gate(node, used)
            if gate is not None:
                lines.append("  %s (%s, %s);" % (gate, pin, ", ".join(used)))
                continue
            table = combinational_table(node, used)
            udps.append("primitive %s (%s, %s);\n  output %s;\n  input %s;\n"
                        "  table\n%s\n  endtable\nendprimitive\n" %
                        (udp, pin, ", ".join(used), pin, ", ".join(used),
                         "\n".join("    " + row for row in table)))
            lines.append("  %s (%s, %s);" % (udp, pin, ", ".join(used)))
    lines.append("endmodule\n")
    return "".join(udp + "\n" for udp in udps) + "\n".join(lines)


def used_cells(netlists, library):
    used = set()
    for path in netlists:
        with open(path) as handle:
            for line in handle:
                instance = re.match(r"\s*([A-Za-z_]\w*)\s+\\?\S+\s*\($", line)
                if instance and instance.group(1) in library:
                    used.add(instance.group(1))
    return sorted(used)


def check_bench(names, library, steps, seed):
    """A bench that drives every cell with one random input change per step,
    known or unknown, and prints every output after each step."""
    lines = ["`timescale 1ns / 1ps", "module cell_check;"]
    instances = []
    for number, name in enumerate(names):
        pins = library[name]["pins"]
        inputs = [pin for pin in pins if pins[pin]["direction"] == "input"]
        outputs = [pin for pin in pins if pins[pin]["direction"] == "output"]
        ff = library[name]["ff"]
        clocks = pins_of(parse_function(ff["clocked_on"])) if ff else set()
        for pin in inputs:
            lines.append("  reg in_%d_%s;" % (number, pin))
        for pin in outputs:
            lines.append("  wire out_%d_%s;" % (number, pin))
        lines.append("  %s cell_%d (%s);" % (
            name, number, ", ".join([".%s(in_%d_%s)" % (pin, number, pin) for pin in inputs] +
                                    [".%s(out_%d_%s)" % (pin, number, pin) for pin in outputs])))
        instances.append((number, inputs, outputs, clocks))
    lines.append("  integer step;")
    lines.append("  integer seed;")
    lines.append("  reg [31:0] pick;")
    lines.append("  initial begin")
    lines.append("    seed = %d;" % seed)
    lines.append("    for (step = 0; step < %d; step = step + 1) begin" % steps)
    for number, inputs, outputs, clocks in instances:
        if inputs:
            lines.append("      pick = $random(seed);")
            lines.append("      case (pick[30:4] %% %d)" % len(inputs))
            for index, pin in enumerate(inputs):
                if pin in clocks:
                    lines.append("        %d: in_%d_%s = pick[3];" % (index, number, pin))
                else:
                    lines.append("        %d: in_%d_%s = (pick[3:0] < 3) ? 1'bx : pick[3];" %
                                 (index, number, pin))
            lines.append("        default: ;")
            lines.append("      endcase")
    lines.append("      #1;")
    for number, inputs, outputs, clocks in instances:
        stimulus = ", ".join("in_%d_%s" % (number, pin) for pin in inputs) or "1'b0"
        values = ", ".join("out_%d_%s" % (number, pin) for pin in outputs)
        lines.append('      $display("%%0d %s %s %%b %%b", step, {%s}, {%s});' %
                     (number, names[number], stimulus, values))
    lines.append("    end")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--netlist", nargs="+", required=True)
    parser.add_argument("--models", help="model file to write")
    parser.add_argument("--bench", help="cell comparison bench to write")
    parser.add_argument("--steps", type=int, default=20000)
    arguments = parser.parse_args()

    library = {}
    try:
        for path in arguments.liberty:
            library.update(read_liberty(path))
        names = used_cells(arguments.netlist, library)
        if not names:
            raise LibertyError("no cell of the Liberty files in the netlists")
        if arguments.models:
            sources = " ".join(os.path.basename(path) for path in arguments.liberty)
            text = "// Generated by scripts/gen_cell_models.py from %s\n" % sources
            text += "`timescale 1ns / 1ps\n\n"
            text += "\n".join(cell_model(name, library[name]) for name in names)
            with open(arguments.models, "w") as handle:
                handle.write(text)
        if arguments.bench:
            with open(arguments.bench, "w") as handle:
                handle.write(check_bench(names, library, arguments.steps, 1))
    except (LibertyError, OSError) as error:
        print("gen_cell_models: %s" % error, file=sys.stderr)
        return 1
    print("gen_cell_models: %d cells" % len(names))
    return 0


if __name__ == "__main__":
    sys.exit(main())
