#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : sign-off figures of the layout flow's reports
# =============================================================================
"""Prints the worst setup and hold slack per corner, the launch delays of the
transmitter lines and their difference per corner, the router's DRC count,
unrouted nets, cells and area of a layout run.

Exit status: 0 when every goal is met, 1 when a goal is missed, 2 when a
report or one of its sections is missing or a line does not parse.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
TX_PORTS = ("up_tx_o", "dn_tx_o")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    return path.read_text().splitlines()


# -----------------------------------------------------------------------------
# Sign-off report of the final step
# -----------------------------------------------------------------------------

def parse_signoff(path):
    slack_line = re.compile(rf"^(setup_slack|hold_slack)\s+(\w+)\s+({NUMBER})$")
    count_line = re.compile(r"^(unrouted_nets|cells|physical_cells)\s+(\d+)$")
    area_line = re.compile(rf"^(cell_area_um2|core_area_um2)\s+({NUMBER})$")
    launch_line = re.compile(
        rf"^(tx_launch)\s+(\w+)\s+(\w+)\s+({NUMBER})\s+({NUMBER})$")
    skew_line = re.compile(rf"^(tx_skew_slack)\s+(\w+)\s+(\w+)\s+({NUMBER})$")
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        line = line.strip()
        if not line:
            continue
        match = slack_line.match(line)
        if match:
            figures[(match[1], match[2])] = float(match[3])
            continue
        match = count_line.match(line)
        if match:
            figures[match[1]] = int(match[2])
            continue
        match = area_line.match(line)
        if match:
            figures[match[1]] = float(match[2])
            continue
        match = launch_line.match(line)
        if match:
            figures[match.group(1, 2, 3)] = (float(match[4]), float(match[5]))
            continue
        match = skew_line.match(line)
        if match:
            figures[match.group(1, 2, 3)] = float(match[4])
            continue
        raise ReportError(f"{path}:{number}: line does not parse: {line!r}")

    needed = [(kind, corner) for corner in CORNERS
              for kind in ("setup_slack", "hold_slack")]
    needed += [(kind, corner, port) for corner in CORNERS for port in TX_PORTS
               for kind in ("tx_launch", "tx_skew_slack")]
    needed += ["unrouted_nets", "cells", "physical_cells", "cell_area_um2",
               "core_area_um2"]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path}: sections missing: {', '.join(missing)}")
    return figures


# -----------------------------------------------------------------------------
# Router's DRC report
# -----------------------------------------------------------------------------

def parse_drc(path):
    """Counts the violations of the router's report, by type."""
    header = re.compile(r"^violation type:\s*(.+)$")
    types = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text:
            continue
        match = header.match(line)
        if match:
            current = match[1].strip()
            types[current] = types.get(current, 0) + 1
            continue
        # Sources, box and layer of a violation are indented below its type
        if current is not None and line[:1] in (" ", "\t"):
            continue
        raise ReportError(f"{path}:{number}: line does not parse: {text!r}")
    return types


def parse_route_log(path):
    """Violations the router counted at its last iteration."""
    counts = re.findall(r"Number of violations = (\d+)", path.read_text()
                        if path.is_file() else "")
    if not counts:
        raise ReportError(f"{path}: no violation count of the router")
    return int(counts[-1])


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("reports", type=Path,
                        help="reports folder of the run")
    parser.add_argument("--logs", type=Path,
                        help="logs folder of the run (default: beside reports)")
    args = parser.parse_args()
    logs = args.logs or Path(str(args.reports).replace("/reports/", "/logs/"))

    try:
        figures = parse_signoff(args.reports / "6_signoff.rpt")
        drc_types = parse_drc(args.reports / "5_route_drc.rpt")
        drc_log = parse_route_log(logs / "5_2_route.log")
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 2

    drc = sum(drc_types.values())
    if drc != drc_log:
        print(f"pnr_report: DRC report holds {drc} violations, the router's "
              f"log {drc_log}", file=sys.stderr)
        return 2

    rows = []
    for corner in CORNERS:
        rows.append((f"setup slack {corner} (ps)",
                     f"{figures[('setup_slack', corner)]:.1f}",
                     figures[("setup_slack", corner)] >= 0))
        rows.append((f"hold slack {corner} (ps)",
                     f"{figures[('hold_slack', corner)]:.1f}",
                     figures[("hold_slack", corner)] >= 0))
    # The skew check of the constraints bounds each line's latest rising edge
    # against the other's earliest
    for corner in CORNERS:
        for port in TX_PORTS:
            late, early = figures[("tx_launch", corner, port)]
            rows.append((f"{port} late/early {corner} (ps)",
                         f"{late:.1f}/{early:.1f}", None))
        difference = (figures[("tx_launch", corner, "dn_tx_o")][0]
                      - figures[("tx_launch", corner, "up_tx_o")][0])
        margin = min(figures[("tx_skew_slack", corner, port)]
                     for port in TX_PORTS)
        rows.append((f"launch dn - up {corner} (ps)", f"{difference:+.1f}",
                     margin >= 0))
        rows.append((f"  margin to limit {corner} (ps)", f"{margin:.1f}", None))
    rows.append(("router DRC violations", str(drc), drc == 0))
    rows.append(("unrouted nets", str(figures["unrouted_nets"]),
                 figures["unrouted_nets"] == 0))
    rows.append(("cells (no fillers or taps)", str(figures["cells"]), None))
    rows.append(("fillers and taps", str(figures["physical_cells"]), None))
    rows.append(("cell area (um2)", f"{figures['cell_area_um2']:.1f}", None))
    rows.append(("core area (um2)", f"{figures['core_area_um2']:.1f}", None))

    for name, value, met in rows:
        verdict = "" if met is None else ("met" if met else "MISSED")
        print(f"{name:<28} {value:>12}  {verdict}")
    for kind, count in sorted(drc_types.items()):
        print(f"  DRC {kind:<22} {count:>12}")

    missed = [name for name, _, met in rows if met is False]
    print("pnr: " + ("every goal met" if not missed
                     else "missed: " + ", ".join(missed)))
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
