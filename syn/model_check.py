#!/usr/bin/env python3
# ============================================================================
# model_check.py : Wrapper netlist and slack compare for a timing model
# ============================================================================
# Usage: model_check.py wrapper NETLIST MODULE CELL OUT_V
#        model_check.py compare NETLIST_SLACKS MODEL_SLACKS
#        model_check.py plant MODEL NETLIST_SLACKS DELTA OUT_LIB
#        model_check.py expect NETLIST_SLACKS PLANTED_SLACKS PORT DELTA
#        model_check.py arcs MODEL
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


def group_end(text, start):
    # Index just past the brace that closes the group opened at start
    depth = 0
    for index in range(text.index("{", start), len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index + 1
    sys.exit("model_check.py: unbalanced braces in the model")


def plant(model_path, netlist_path, delta, out):
    # Adds DELTA to the setup constraint of the worst input bit whose
    # worst path ends at a register, and names that bit
    text = open(model_path).read()
    clocks = set(re.findall(r'pin\("([^"]+)"\)\s*\{\s*direction : input;\s*clock : true;',
                            text))
    sources = set(re.findall(r'related_pin : "([^"]+)";', text)) - clocks
    netlist = read_slacks(netlist_path)
    inputs = sorted((slack, port) for (kind, port), slack in netlist.items()
                    if kind == "from" and slack is not None and port not in sources)
    for _, port in inputs:
        match = re.search(r'pin\("' + re.escape(port) + r'"\)\s*\{', text)
        if match is None:
            continue
        end = group_end(text, match.start())
        body = text[match.start():end]
        changed = []
        for timing in re.finditer(r"timing\(\)\s*\{", body):
            group = body[timing.start():group_end(body, timing.start())]
            if "timing_type : setup_rising;" not in group:
                continue
            raised = re.sub(r'values\("([^"]+)"\)',
                            lambda m: 'values("' + ", ".join(
                                f"{float(v) + delta:.5f}" for v in m.group(1).split(",")) + '")',
                            group)
            changed.append((group, raised))
        if not changed:
            continue
        for group, raised in changed:
            body = body.replace(group, raised)
        open(out, "w").write(text[:match.start()] + body + text[end:])
        print(port)
        return
    sys.exit(f"model_check.py: no input of {model_path} has a setup constraint")


def expect(netlist_path, planted_path, port, delta):
    # The compare must fail on the planted bit alone, by DELTA
    netlist = read_slacks(netlist_path)
    planted = read_slacks(planted_path)
    if set(netlist) != set(planted):
        sys.exit("model_check.py: the two slack lists name different ports")
    differ = [key for key, slack in netlist.items()
              if (slack is None) != (planted[key] is None)
              or (slack is not None and abs(slack - planted[key]) > 1.0)]
    key = ("from", port)
    if key not in netlist or netlist[key] is None or planted[key] is None:
        sys.exit(f"model_check.py: planted bit {port} is not timed")
    shift = netlist[key] - planted[key]
    caught = differ == [key] and abs(shift - delta) <= 1.0
    print(f"planted {delta:.0f} ps at {port}: {len(differ)} bits beyond 1 ps, "
          f"slack {netlist[key]:.2f} ps netlist, {planted[key]:.2f} ps planted model, "
          f"{'caught' if caught else 'NOT caught'}")
    sys.exit(0 if caught else 1)


def arcs(model_path):
    # Combinational arcs, one line per input and output bus with its bits
    text = open(model_path).read()
    clocks = set(re.findall(r'pin\("([^"]+)"\)\s*\{\s*direction : input;\s*clock : true;',
                            text))
    pairs = {}
    for pin in re.finditer(r'pin\("([^"]+)"\)\s*\{', text):
        body = text[pin.start():group_end(text, pin.start())]
        if "direction : output;" not in body:
            continue
        for source in re.findall(r'related_pin : "([^"]+)";', body):
            if source in clocks:
                continue
            key = (re.sub(r"\[\d+\]$", "", source), re.sub(r"\[\d+\]$", "", pin.group(1)))
            pairs.setdefault(key, set()).add((source, pin.group(1)))
    for (source, target), bits in sorted(pairs.items()):
        print(f"{source} -> {target}: {len(bits)} bit pairs")
    print(f"{len(pairs)} combinational arcs between buses")


if sys.argv[1] == "wrapper":
    wrapper(*sys.argv[2:6])
elif sys.argv[1] == "compare":
    compare(*sys.argv[2:4])
elif sys.argv[1] == "plant":
    plant(sys.argv[2], sys.argv[3], float(sys.argv[4]), sys.argv[5])
elif sys.argv[1] == "arcs":
    arcs(sys.argv[2])
elif sys.argv[1] == "expect":
    expect(sys.argv[2], sys.argv[3], sys.argv[4], float(sys.argv[5]))
else:
    sys.exit(f"model_check.py: unknown command {sys.argv[1]}")
