#!/usr/bin/env python3
# ============================================================================
# synth_stat.py : Cells, flip-flops and macros per module of a run
# ============================================================================
# Usage: syn/synth_stat.py SYNTH_STAT_TXT [MODULE_PATTERN ...]
import re
import sys

FLOP = re.compile(r"(DFF|SDF|ASYNC_DFF|DHL|DLL)")

text = open(sys.argv[1]).read()
patterns = sys.argv[2:]

# Local cells and submodules of every module section
modules = {}
for section in re.split(r"\n=== ", text)[1:]:
    name, body = section.split(" ===", 1)
    if name == "design hierarchy":
        continue
    local = {"std": 0, "flops": 0, "macros": 0, "subs": []}
    in_subs = False
    for line in body.splitlines():
        match = re.match(r"\s*(\d+)\s+\S+\s+(\S+)\s*$", line)
        if not match:
            continue
        count, cell = int(match.group(1)), match.group(2)
        if cell == "submodules":
            in_subs = True
        elif in_subs:
            local["subs"].append((cell, count))
        elif cell.endswith("_ASAP7_75t_R"):
            local["std"] += count
            if FLOP.match(cell):
                local["flops"] += count
        elif cell.startswith(("fakeram", "fakeregfile")):
            local["macros"] += count
    modules[name] = local


def total(name):
    module = modules.get(name)
    if module is None:
        return (0, 0, 0)
    std, flops, macros = module["std"], module["flops"], module["macros"]
    for sub, count in module["subs"]:
        sub_std, sub_flops, sub_macros = total(sub)
        std += count * sub_std
        flops += count * sub_flops
        macros += count * sub_macros
    return (std, flops, macros)


boxes = sorted({sub for module in modules.values() for sub, _ in module["subs"]
                if sub not in modules})

print(f"{'module':70s} {'cells':>9s} {'flops':>8s} {'macros':>6s}")
for name in modules:
    if patterns and not any(re.search(pattern, name) for pattern in patterns):
        continue
    std, flops, macros = total(name)
    print(f"{name:70s} {std:9d} {flops:8d} {macros:6d}")
for box in boxes:
    print(f"empty box: {box}")
