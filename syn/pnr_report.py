#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : One sign-off row per laid-out block
# ============================================================================
# Usage: syn/pnr_report.py BLOCK_DIR ...
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
PORT_GAP_KEYS = [f"{side}_no_{kind}_{corner}" for corner in CORNERS
                 for side in ("inputs", "outputs") for kind in ("min", "max")]
SIGNOFF_KEYS = ["nets_connected", "nets_unrouted", "cells_logic", "cells_macro",
                "inputs_checked", "outputs_checked", "outputs_constant"] + [
    f"{check}_ws_{corner}" for corner in CORNERS for check in ("setup", "hold")] + PORT_GAP_KEYS
LISTED_NAMES = ("unrouted_net", "unchecked_port", "constant_port")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.")


class ReportError(Exception):
    pass


def read_signoff(path):
    values = {}
    for line in open(path):
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{path}: cannot parse '{line.rstrip()}'")
        if fields[0] in LISTED_NAMES:
            continue
        try:
            values[fields[0]] = float(fields[1])
        except ValueError:
            raise ReportError(f"{path}: cannot parse '{line.rstrip()}'")
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    if values["inputs_checked"] == 0 or values["outputs_checked"] == 0:
        raise ReportError(f"{path}: no input or no output was checked")
    return values


def read_metric(path, key):
    metrics = json.load(open(path))
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return float(metrics[key])


def read_run_cost(log_dir):
    seconds = 0.0
    peak_kb = 0
    logs = sorted(glob.glob(os.path.join(log_dir, "[1-6]_*.log")))
    for log in logs:
        if ".tmp." in log:
            raise ReportError(f"{log}: step did not finish")
        times = [ELAPSED.search(line) for line in open(log, errors="replace")]
        times = [match for match in times if match]
        if not times:
            raise ReportError(f"{log}: no elapsed time line")
        for match in times:
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    if not logs:
        raise ReportError(f"{log_dir}: no step logs")
    return seconds, peak_kb


def block_row(block_dir):
    top = os.path.basename(os.path.normpath(block_dir))
    reports = os.path.join(block_dir, "reports", "asap7", top, "jv")
    logs = os.path.join(block_dir, "logs", "asap7", top, "jv")

    signoff = read_signoff(os.path.join(reports, "6_jv_signoff.rpt"))
    drc = read_metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors")
    final = os.path.join(logs, "6_report.json")
    area = read_metric(final, "finish__design__instance__area")
    utilization = read_metric(final, "finish__design__instance__utilization")
    seconds, peak_kb = read_run_cost(logs)

    commit_file = os.path.join(block_dir, "commit.txt")
    if not os.path.exists(commit_file):
        raise ReportError(f"{commit_file}: missing")
    commit, state = open(commit_file).read().split()
    commit = commit[:7] + ("+" if state == "modified" else "")

    port_gaps = sum(signoff[key] for key in PORT_GAP_KEYS)
    passed = (signoff["nets_unrouted"] == 0 and drc == 0 and port_gaps == 0 and
              all(signoff[key] >= 0 for key in SIGNOFF_KEYS if "_ws_" in key))
    return [top, commit, f"{signoff['cells_logic']:.0f}", f"{signoff['cells_macro']:.0f}",
            f"{signoff['nets_connected']:.0f}", f"{signoff['nets_unrouted']:.0f}",
            f"{drc:.0f}",
            f"{signoff['setup_ws_WC']:.1f}", f"{signoff['hold_ws_WC']:.1f}",
            f"{signoff['setup_ws_BC']:.1f}", f"{signoff['hold_ws_BC']:.1f}",
            f"{port_gaps:.0f}",
            f"{area:.0f}", f"{100 * utilization:.1f}",
            f"{seconds / 60:.0f}", f"{peak_kb / 1e6:.1f}",
            "pass" if passed else "FAIL"]


HEADER = ["block", "commit", "cells", "macros", "nets", "unrouted", "drc",
          "setup_WC", "hold_WC", "setup_BC", "hold_BC", "port_gaps", "area_um2", "util_%",
          "minutes", "peak_GB", "result"]


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py BLOCK_DIR ...", file=sys.stderr)
        return 2
    rows = [HEADER]
    errors = []
    for block_dir in sys.argv[1:]:
        try:
            rows.append(block_row(block_dir))
        except (OSError, ReportError, ValueError) as error:
            errors.append(str(error))
            rows.append([os.path.basename(os.path.normpath(block_dir))] +
                        ["-"] * (len(HEADER) - 2) + ["ERROR"])

    widths = [max(len(row[i]) for row in rows) for i in range(len(HEADER))]
    for row in rows:
        print("  ".join(cell.rjust(width) if index else cell.ljust(width)
                        for index, (cell, width) in enumerate(zip(row, widths))))
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors or any(row[-1] != "pass" for row in rows[1:]) else 0


if __name__ == "__main__":
    sys.exit(main())
