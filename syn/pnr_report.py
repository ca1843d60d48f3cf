#!/usr/bin/env python3
# ============================================================================
# pnr_report.py
# Layout summary of every unit from the flow reports
# ============================================================================

import argparse
import hashlib
import json
import os
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path, key):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    data = json.loads(path.read_text())
    if key not in data:
        raise ReportError(f"{path} has no {key}")
    return data[key]


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slacks = {}
    counts = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "slack" and len(fields) == 4:
            if fields[3] == "none":
                raise ReportError(f"{path}: no {fields[2]} path at {fields[1]}")
            slacks[(fields[1], fields[2])] = float(fields[3])
        elif fields[0] in ("nets", "unrouted") and len(fields) == 2:
            counts[fields[0]] = int(fields[1])
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if "unrouted" not in counts or "nets" not in counts:
        raise ReportError(f"{path}: no net counts")
    return slacks, counts


def run_time(log_dir):
    # Every stage log closes with its elapsed time
    total = 0.0
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    for log in logs:
        match = None
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text(errors="replace")):
            pass
        if match is None:
            raise ReportError(f"{log}: no elapsed time")
        hours, minutes, seconds = match.groups()
        total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def flow_config(unit):
    # Every variable syn/config.mk exports for the unit, with the repository
    # as ".", so that a change for one unit leaves the others' layouts valid
    command = ["make", "--no-print-directory", "-s", "-f", "syn/config.mk", f"UNIT={unit}",
               "REPO_ROOT=.", "SYN_ROOT=syn/", "--eval", "flow-config: ; @env", "flow-config"]
    result = subprocess.run(command, env={"PATH": os.environ.get("PATH", "")},
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"syn/config.mk gave no configuration of {unit}: {result.stderr.strip()}")
    shell = {"PATH", "PWD", "OLDPWD", "SHLVL", "_", "MFLAGS"}
    lines = sorted(line for line in result.stdout.splitlines()
                   if line.split("=", 1)[0] not in shell and not line.startswith("MAKE"))
    if not any(line.startswith("DESIGN_NAME=") for line in lines):
        raise ReportError(f"syn/config.mk gave no design name for {unit}")
    return "".join(line + "\n" for line in lines)


def config_digest(unit):
    return hashlib.sha256(flow_config(unit).encode()).hexdigest()


def read_source(unit_dir, unit):
    # Commit line, the configuration digest, then one checksum line per file
    # the layout read
    path = unit_dir / "source.txt"
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("commit "):
        raise ReportError(f"{path}: no commit line")
    commit = lines[0].split()[1]
    if len(lines) < 3 or not lines[1].startswith("config "):
        raise ReportError(f"{path}: no configuration digest or source checksums")
    if lines[1].split()[1] != config_digest(unit):
        raise ReportError(f"the configuration of {unit} in syn/config.mk changed since the layout")
    for line in lines[2:]:
        fields = line.split(None, 1)
        if len(fields) != 2:
            raise ReportError(f"{path}: unparsed line '{line}'")
        digest, name = fields
        source = Path(name)
        if not source.is_file():
            raise ReportError(f"{name} is gone since the layout")
        if hashlib.sha256(source.read_bytes()).hexdigest() != digest:
            raise ReportError(f"{name} changed since the layout")
    local = " with local changes" if lines[0].endswith("with local changes") else ""
    return commit[:12] + local


def read_status(unit_dir):
    path = unit_dir / "flow.status"
    if not path.is_file():
        raise ReportError(f"missing {path}, the flow did not finish")
    status = path.read_text().strip()
    if status != "0":
        raise ReportError(f"flow exit status {status or 'unknown'}")


def unit_row(work, unit):
    design = f"tnx_{unit}"
    logs = work / unit / "logs" / "asap7" / design / "base"
    reports = work / unit / "reports" / "asap7" / design / "base"

    size_file = work / unit / "size.txt"
    if not size_file.is_file():
        raise ReportError(f"missing {size_file}")
    size = size_file.read_text().strip() or "unknown"
    read_status(work / unit)
    commit = read_source(work / unit, unit)

    cells = read_json(logs / "6_report.json", "finish__design__instance__count")
    area = read_json(logs / "6_report.json", "finish__design__instance__area")
    drc = read_json(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if not (reports / "5_route_drc.rpt").is_file():
        raise ReportError(f"missing {reports / '5_route_drc.rpt'}")
    slacks, counts = read_corners(reports / "6_corners.rpt")

    return {
        "unit": unit,
        "size": size,
        "commit": commit,
        "cells": int(cells),
        "area": float(area),
        "slacks": slacks,
        "drc": int(drc),
        "unrouted": counts["unrouted"],
        "minutes": run_time(logs) / 60.0,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=Path)
    parser.add_argument("--config-digest", metavar="UNIT")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    if args.config_digest:
        try:
            print(config_digest(args.config_digest))
        except ReportError as error:
            print(error, file=sys.stderr)
            return 1
        return 0
    if args.work is None or not args.units:
        parser.error("--work and at least one unit are needed")

    width = max(8, *(len(unit) for unit in args.units))
    header = (f"{'unit':<{width}} {'size':<12} {'cells':>8} {'area um2':>10} "
              + " ".join(f"{c + ' ' + k:>9}" for c in CORNERS for k in CHECKS)
              + f" {'drc':>5} {'unrouted':>8} {'minutes':>8}  result  commit")
    print(header)

    failed = 0
    for unit in args.units:
        try:
            row = unit_row(args.work, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"{unit:<{width}} FAIL {error}")
            failed += 1
            continue

        slacks = row["slacks"]
        clean = (row["drc"] == 0 and row["unrouted"] == 0
                 and all(value >= 0.0 for value in slacks.values()))
        failed += 0 if clean else 1
        print(f"{unit:<{width}} {row['size']:<12} {row['cells']:>8} {row['area']:>10.1f} "
              + " ".join(f"{slacks[(c, k)]:>9.1f}" for c in CORNERS for k in CHECKS)
              + f" {row['drc']:>5} {row['unrouted']:>8} {row['minutes']:>8.1f}  "
              + ("pass" if clean else "FAIL") + f"  {row['commit']}")

    print("slack in ps")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
