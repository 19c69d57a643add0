#!/usr/bin/env python3
# ============================================================================
# worst_paths.py : Distinct worst paths with the units they cross
# ============================================================================
# Usage: syn/worst_paths.py PATHS_JSON [COUNT [registers|units|crossing [DEPTH]]]
# crossing groups by register pair and keeps only paths that leave the
# top-level unit they start in.
import json
import re
import sys

path_file = sys.argv[1]
count = int(sys.argv[2]) if len(sys.argv) > 2 else 10
key_kind = sys.argv[3] if len(sys.argv) > 3 else "registers"
depth = int(sys.argv[4]) if len(sys.argv) > 4 else 3
if key_kind not in ("registers", "units", "crossing"):
    sys.exit(f"worst_paths.py: unknown grouping {key_kind}")

text = open(path_file).read()
if '{"checks"' not in text:
    sys.exit(f"worst_paths.py: no path report in {path_file}")
checks = json.loads(text[text.index('{"checks"'):])["checks"]
if not checks:
    sys.exit(f"worst_paths.py: no path in {path_file}")


def register(point):
    # Flip-flop instance or port, without pin, bit index and cell suffix
    if "/" in point:
        point = point.rsplit("/", 1)[0]
    point = re.sub(r"\$_[A-Z0-9_]+_$", "", point)
    return re.sub(r"\[\d+\]", "", point)


def unit(instance):
    # Small submodules are flattened, and their cells keep a dotted prefix
    parts = instance.split("/")
    leaf = parts.pop()
    if re.match(r"[ug]_\w+\.", leaf):
        parts.append(leaf.split(".")[0])
    return "/".join(parts[:depth]) if parts else "top"


def crossed(path):
    # Each unit with the net on which the path enters it
    units = []
    for step in path:
        instance = step.get("instance", "")
        name = unit(instance) if instance else "port"
        if not units or units[-1][0] != name:
            net = step.get("net", step.get("pin", ""))
            if name not in ("port", "top") and net.startswith(name + "/"):
                net = net[len(name) + 1:]
            units.append((name, net))
    return units


def point_unit(point):
    return unit(point.rsplit("/", 1)[0]) if "/" in point else "port"


def key(check):
    if key_kind == "units":
        return (point_unit(check["startpoint"]), point_unit(check["endpoint"]))
    return (register(check["startpoint"]), register(check["endpoint"]))


def leaves_unit(check):
    top_units = {name.split("/")[0] for name, _ in crossed(check["source_path"])}
    return len(top_units - {"port"}) > 1


groups = {}
for check in checks:
    if key_kind != "crossing" or leaves_unit(check):
        groups.setdefault(key(check), []).append(check)

worst = sorted(groups.values(), key=lambda group: group[0]["slack"])[:count]
failing = sum(1 for check in checks if check["slack"] < 0)
print(f"{len(checks)} endpoints read, {failing} failing, worst slack "
      f"{min(check['slack'] for check in checks) * 1e12:.0f} ps, {len(groups)} distinct {key_kind} pairs")
for number, group in enumerate(worst, 1):
    check = group[0]
    print(f"{number:2d}. slack {check['slack'] * 1e12:7.0f} ps, arrival "
          f"{check['data_arrival_time'] * 1e12:.0f} ps against "
          f"{check['required_time'] * 1e12:.0f} ps, {len(group)} endpoints of this pair")
    print(f"    start  {check['startpoint']}")
    print(f"    end    {check['endpoint']}")
    route = " > ".join(f"{name} ({net})" if name not in ("port", "top") else name
                       for name, net in crossed(check["source_path"]))
    print(f"    units  {route}")
