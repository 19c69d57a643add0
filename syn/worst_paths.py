#!/usr/bin/env python3
# ============================================================================
# worst_paths.py : Distinct worst paths with the units they cross
# ============================================================================
# Usage: syn/worst_paths.py PATHS_JSON [COUNT [DEPTH]]
import json
import re
import sys

path_file = sys.argv[1]
count = int(sys.argv[2]) if len(sys.argv) > 2 else 10
depth = int(sys.argv[3]) if len(sys.argv) > 3 else 3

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
    if "." in leaf and not leaf.startswith("_"):
        parts.append(leaf.split(".")[0])
    return "/".join(parts[:depth]) if parts else "top"


def crossed(path):
    units = []
    for step in path:
        instance = step.get("instance", "")
        name = unit(instance) if instance else "port"
        if not units or units[-1] != name:
            units.append(name)
    return units


seen = set()
rows = []
for check in checks:
    start = register(check["startpoint"])
    end = register(check["endpoint"])
    if (start, end) in seen:
        continue
    seen.add((start, end))
    bits = sum(1 for other in checks
               if register(other["startpoint"]) == start and register(other["endpoint"]) == end)
    rows.append((check["slack"] * 1e12, check["startpoint"], check["endpoint"], bits,
                 crossed(check["source_path"])))
    if len(rows) == count:
        break

print(f"{len(checks)} endpoints read, worst slack {checks[0]['slack'] * 1e12:.0f} ps")
for number, (slack, start, end, bits, units) in enumerate(rows, 1):
    print(f"{number:2d}. slack {slack:7.0f} ps, {bits} endpoints of this pair")
    print(f"    start  {start}")
    print(f"    end    {end}")
    print(f"    units  {' > '.join(units)}")
