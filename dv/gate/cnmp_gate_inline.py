import argparse
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("output")
parser.add_argument("cells", nargs="+", help="cell model files of the platform")
args = parser.parse_args()

GATES = {"and": " & ", "or": " | ", "nand": " & ", "nor": " | ", "xor": " ^ ", "xnor": " ^ "}
INVERTED = {"nand", "nor", "xnor", "not"}
DECLARATION = re.compile(r"(input|output|wire)\b")
GATE = re.compile(r"(and|or|nand|nor|xor|xnor|not|buf)\s*\((.*)\);$")


# CELL FUNCTIONS
# A cell is inlined only if its function is made of gate primitives alone. Any other statement
# (a UDP, a reg, a continuous assign) keeps the cell as an instance of the platform model.
def read_cells(paths):
    functions = {}
    for path in paths:
        name = None
        with open(path) as models:
            for line in models:
                text = line.split("//", 1)[0].strip()
                if name is None:
                    match = re.match(r"module (\w+)", text)
                    if match:
                        name, inputs, outputs, gates, plain = match.group(1), [], [], {}, True
                        in_specify = False
                    continue
                if text.startswith("endmodule"):
                    if plain and outputs:
                        functions[name] = (inputs, outputs, gates)
                    name = None
                elif text.startswith("specify"):
                    in_specify = True
                elif text.startswith("endspecify"):
                    in_specify = False
                elif in_specify or not text:
                    continue
                elif DECLARATION.match(text):
                    kind, names = text.split(None, 1)
                    names = [n.strip() for n in names.rstrip(";").split(",")]
                    if kind == "input":
                        inputs += names
                    elif kind == "output":
                        outputs += names
                elif GATE.match(text):
                    kind, terms = GATE.match(text).groups()
                    terms = [t.strip() for t in terms.split(",")]
                    gates[terms[0]] = (kind, terms[1:])
                else:
                    plain = False
    return functions


def expression(gates, net, pins):
    if net in pins:
        return pins[net]
    if net not in gates:
        if re.fullmatch(r"1'b[01]", net):
            return net
        raise SystemExit(f"net {net} has no driver in its cell")
    kind, terms = gates[net]
    operands = [expression(gates, t, pins) for t in terms]
    if kind in ("not", "buf"):
        # buf of a floating input gives X, not Z, as the primitive does.
        body = operands[0]
        return f"~{body}" if kind == "not" else f"({body} & {body})"
    body = "(" + GATES[kind].join(operands) + ")"
    return f"~{body}" if kind in INVERTED else body


# CONNECTIONS
# A pin's connection is read up to its closing parenthesis. Escaped names run to the next
# white space and can hold parentheses of their own.
def connections(text):
    pins = {}
    position = 0
    while True:
        start = text.find(".", position)
        if start < 0:
            return pins
        open_paren = text.index("(", start)
        pin = text[start + 1:open_paren].strip()
        depth = 1
        index = open_paren + 1
        while depth:
            char = text[index]
            if char == "\\":
                while not text[index].isspace():
                    index += 1
                continue
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            index += 1
        pins[pin] = text[open_paren + 1:index - 1].strip()
        position = index


def pin_list(text):
    """Text after the opening parenthesis of an instance, past its cell and instance names."""
    cell, rest = text.split(None, 1)
    rest = rest.lstrip()
    if rest.startswith("\\"):
        instance, rest = rest.split(None, 1)
    return rest[rest.index("(") + 1:]


functions = read_cells(args.cells)
if not functions:
    raise SystemExit("no combinational cell read")

# REWRITE
# Attributes are dropped, because they would stand in front of an assign.
inlined = 0
kept = 0
with open(args.netlist) as netlist, open(args.output, "w") as output:
    pending = None
    for line in netlist:
        if pending is not None:
            pending.append(line)
            if not line.rstrip().endswith(");"):
                continue
            text = "".join(pending)
            pending = None
            inputs, outputs, gates = functions[text.split(None, 1)[0]]
            pins = connections(pin_list(text))
            operands = {p: f"({pins[p]} )" if pins.get(p) else "1'bz" for p in inputs}
            for pin in outputs:
                if pins.get(pin):
                    output.write(f"  assign {pins[pin]} = {expression(gates, pin, operands)};\n")
            inlined += 1
            continue
        stripped = line.strip()
        if stripped.startswith("(*") and stripped.endswith("*)"):
            continue
        words = line.split(None, 1)
        if words and words[0] in functions:
            if stripped.endswith(");"):
                raise SystemExit(f"instance on one line is not read: {stripped}")
            pending = [line]
            continue
        if words and words[0].endswith("_ASAP7_75t_R"):
            kept += 1
        output.write(line)

print(f"{inlined} cells inlined, {kept} kept as instances", file=sys.stderr)
