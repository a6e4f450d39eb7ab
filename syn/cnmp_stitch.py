import argparse
import gzip
import re

parser = argparse.ArgumentParser(description="Stitch the netlists of a bottom-up synthesis into one.")
parser.add_argument("output")
parser.add_argument("netlists", nargs="+", help="netlist of the top with its parts as black boxes, then one per part")
parser.add_argument("--top", required=True)
parser.add_argument("--liberty", nargs="+", required=True, help="liberty files of the cells and macros")
parser.add_argument("--report", help="list of the modules of each netlist and their new names")
args = parser.parse_args()

MODULE = re.compile(r"module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE = re.compile(r"\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*|#)\s*\($")
PARAMETERS_END = re.compile(r"\s*\)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "always", "initial",
            "if", "else", "case", "end", "endcase", "endmodule"}


def read_liberty(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as liberty:
        return set(re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", liberty.read(), re.M))


def prefixed(name, prefix):
    return f"\\{prefix}{name[1:]}" if name.startswith("\\") else prefix + name


# READ
# A netlist is read twice, first for its modules and its root (the module no other module
# instantiates), which keeps its own name.
class Netlist:
    def __init__(self, path):
        self.path = path
        self.modules = {}
        with open(path) as netlist:
            for line in netlist:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    if name in self.modules:
                        raise SystemExit(f"module {name} is defined twice in {path}")
                    self.modules[name] = set()
                elif not line[:1].isspace():
                    continue
                else:
                    instance = INSTANCE.match(line)
                    if instance and instance.group(1) not in KEYWORDS and self.modules:
                        self.modules[next(reversed(self.modules))].add(instance.group(1))
        children = set().union(*self.modules.values()) & set(self.modules)
        roots = [m for m in self.modules if m not in children]
        if len(roots) != 1:
            raise SystemExit(f"{path} has roots {' '.join(roots) or 'none'}, not one")
        self.root = roots[0]


netlists = [Netlist(path) for path in args.netlists]
if netlists[0].root != args.top:
    raise SystemExit(f"the first netlist has root {netlists[0].root}, not {args.top}")

cells = set()
for path in args.liberty:
    cells |= read_liberty(path)
if not cells:
    raise SystemExit("no cell read from the liberty files")

# RENAME AND WRITE
# Modules of different runs can share a name and differ, and the flow keeps only the first of
# two modules of one name, so every module but a root takes the name of its root as a prefix.
ports = {}
defined = {}
instantiated = {}
report = []
with open(args.output, "w") as output:
    for netlist in netlists:
        prefix = netlist.root + "__"
        names = {m: (m if m == netlist.root else prefixed(m, prefix)) for m in netlist.modules}
        report.append(f"{netlist.root} {len(names)} modules from {netlist.path}")
        report += [f"  {old} -> {new}" for old, new in names.items() if old != new]
        module = None
        header = None
        current = None
        dropped = None
        for line in open(netlist.path):
            if line.startswith("(* top ") and netlist is not netlists[0]:
                continue
            match = MODULE.match(line)
            if match:
                module = names[match.group(1)]
                defined.setdefault(module, []).append(netlist.path)
                line = line.replace(match.group(1), module, 1)
                header = ""
            if header is not None:
                header += line
                if ";" in line:
                    ports[module] = set(re.findall(r"[(,]\s*(\\\S+|[A-Za-z_][\w$]*)", header))
                    header = None
            elif dropped is not None:
                end = PARAMETERS_END.match(line)
                if end is None:
                    continue
                line = f"  {dropped} {end.group(1)} (\n"
                current = instantiated.setdefault(dropped, {}).setdefault((module, end.group(1)), set())
                dropped = None
            elif line[:1].isspace():
                instance = INSTANCE.match(line)
                if instance and instance.group(1) not in KEYWORDS:
                    kind = names.get(instance.group(1), instance.group(1))
                    # The front end writes the local parameters and genvars of a black box on
                    # its instance, and the list is dropped. A part is synthesized at its
                    # defaults, so it must be instantiated without parameter overrides.
                    if instance.group(2) == "#":
                        dropped = kind
                        continue
                    line = line.replace(instance.group(1), kind, 1)
                    current = instantiated.setdefault(kind, {}).setdefault((module, instance.group(2)), set())
                else:
                    pin = PIN.match(line)
                    if pin and current is not None:
                        current.add(pin.group(1))
                if line.strip() == ");":
                    current = None
            output.write(line)

# CHECKS
# Every module is defined exactly once, every instantiated module is defined or is a library
# cell, every pin of a module instance is a port of the module, and every netlist is used.
errors = []
for name, paths in defined.items():
    if len(paths) > 1:
        errors.append(f"module {name} is defined {len(paths)} times, in {' '.join(paths)}")
    if name in cells:
        errors.append(f"module {name} has the name of a library cell")
for kind, uses in instantiated.items():
    if kind not in defined and kind not in cells:
        parent, instance = next(iter(uses))
        errors.append(f"module {kind} of instance {instance} in {parent} is not defined")
    elif kind in ports:
        for (parent, instance), pins in uses.items():
            for pin in sorted(pins - ports[kind]):
                errors.append(f"instance {instance} in {parent} connects {pin}, not a port of {kind}")
unused = [name for name in defined if name != args.top and name not in instantiated]
if unused:
    errors.append(f"modules never instantiated: {' '.join(unused)}")
if errors:
    raise SystemExit("\n".join(errors))

if args.report:
    with open(args.report, "w") as stitch_report:
        stitch_report.write("\n".join(report) + "\n")
print(f"{len(defined)} modules from {len(netlists)} netlists stitched into {args.output}")
