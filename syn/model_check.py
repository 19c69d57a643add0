#!/usr/bin/env python3
# ============================================================================
# model_check.py : Wrapper netlist and slack compare for a timing model
# ============================================================================
# Usage: model_check.py wrapper NETLIST MODULE CELL OUT_V
#        model_check.py compare NETLIST_SLACKS MODEL_SLACKS
import re
import sys


def wrapper(netlist, module, cell, out):
    text = open(netlist).read()
    start = re.search(r"^module " + re.escape(module) + r"\s*\(", text, re.M)
    if start is None:
        sys.exit(f"model_check.py: module {module} not in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = re.findall(r"^\s*(input|output)\s+(\[[^\]]*\]\s+)?(\\\S+ |\w+)\s*;",
                       body, re.M)
    if not ports:
        sys.exit(f"model_check.py: no ports found for {module}")
    names = [name.strip() for _, _, name in ports]
    with open(out, "w") as file:
        file.write(f"module {cell}_check (\n")
        file.write(",\n".join(f"  {name} " for name in names))
        file.write("\n);\n")
        for direction, width, name in ports:
            file.write(f"  {direction} {width or ''}{name.strip()} ;\n")
        file.write(f"  {cell} u_model (\n")
        file.write(",\n".join(f"    .{name} ({name} )" for name in names))
        file.write("\n  );\nendmodule\n")
    print(f"{out}: {len(names)} ports")


def read_slacks(path):
    slacks = {}
    for line in open(path):
        kind, port, slack = line.split()
        slacks[(kind, port)] = None if slack == "none" else float(slack)
    return slacks


def compare(netlist_path, model_path):
    netlist = read_slacks(netlist_path)
    model = read_slacks(model_path)
    if set(netlist) != set(model) or not netlist:
        sys.exit("model_check.py: the two slack lists name different ports")
    worst = 0.0
    differ = []
    for key, slack in sorted(netlist.items()):
        other = model[key]
        if (slack is None) != (other is None):
            differ.append((key, slack, other))
            continue
        if slack is None:
            continue
        delta = abs(slack - other)
        worst = max(worst, delta)
        if delta > 1.0:
            differ.append((key, slack, other))
    timed = sum(1 for slack in netlist.values() if slack is not None)
    print(f"ports compared: {len(netlist)}, timed: {timed}, "
          f"largest difference: {worst:.2f} ps, beyond 1 ps: {len(differ)}")
    for (kind, port), slack, other in differ[:20]:
        print(f"  {kind} {port}: netlist {slack}, model {other}")
    for kind in ("from", "to"):
        pairs = [(slack, port) for (k, port), slack in netlist.items()
                 if k == kind and slack is not None]
        if pairs:
            slack, port = min(pairs)
            print(f"worst {kind} a port: {port} {slack:.0f} ps netlist, "
                  f"{model[(kind, port)]:.0f} ps model")
    sys.exit(1 if differ else 0)


if sys.argv[1] == "wrapper":
    wrapper(*sys.argv[2:6])
elif sys.argv[1] == "compare":
    compare(*sys.argv[2:4])
else:
    sys.exit(f"model_check.py: unknown command {sys.argv[1]}")
