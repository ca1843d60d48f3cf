#!/usr/bin/env python3
# ============================================================================
# cov_report.py
# Merges case coverage and reports RTL figures per unit
# ============================================================================

import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from summary import known_failures

RTL = pathlib.Path("rtl")
COVER_FILE = "dv/checkers/tnx_cover.sv"
MEASURES = ("line", "branch")
SHARED = "shared"


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def unit_map(file_list=None, count=None):
    # Engine: units from the file lists that tnx_top.f includes, shared cells
    # from tnx_top.f itself
    units = {}
    if file_list:
        # A block's own list: counted files by name, the rest as shared cells
        for line in pathlib.Path(file_list).read_text().split():
            if line.endswith(".v"):
                counted = fnmatch.fnmatch(line, count) if count else True
                units.setdefault(line, pathlib.Path(line).stem if counted else SHARED)
        return units
    top = (RTL / "tnx_top.f").read_text().split()
    included = {pathlib.Path(name).name for name in top if name.endswith(".f")}
    for flist in sorted(RTL.glob("tnx_*.f")):
        if flist.name == "tnx_top.f" or flist.name not in included:
            continue
        for line in flist.read_text().split():
            if line.endswith(".v"):
                units.setdefault(line, flist.stem)
    for line in top:
        if line.endswith(".v"):
            units.setdefault(line, "tnx_top" if line.endswith("tnx_top.v") else "common")
    return units


def read_exclusions(path, errors):
    entries = []
    pattern = re.compile(r'^(\S+)\s+(\*|\d+|\d+-\d+)(?:/(\w+))?\s+((?:"[^"]*"\s+)*)(.*\S)\s*$')
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path}:{number}"
        match = pattern.match(text)
        if not match or len(match.group(5)) < 10:
            errors.append(f"{where}: unparsed exclusion or reason missing")
            continue
        glob, span, kind, keys, reason = match.groups()
        keys = re.findall(r'"([^"]*)"', keys)
        if span == "*":
            first, last = 1, 10**9
        else:
            bounds = [int(x) for x in span.split("-")]
            first, last = bounds[0], bounds[-1]

        # Whole files take no text key, a line one and a range two
        wanted = 0 if span == "*" else 1 if first == last else 2
        if len(keys) != wanted:
            errors.append(f"{where}: {glob} {span} needs {wanted} text key(s), has {len(keys)}")
            continue

        stale = False
        files = [str(p) for p in RTL.glob(pathlib.Path(glob).name)] if "*" in glob else [glob]
        for name in files:
            if not pathlib.Path(name).is_file():
                errors.append(f"{where}: {name} does not exist")
                stale = True
            elif keys:
                stale |= not text_matches(name, [first, last][:wanted], keys, where, errors)
        entries.append({"glob": glob, "first": first, "last": last, "kind": kind, "keys": keys,
                        "stale": stale, "reason": reason, "where": where, "points": 0, "hit": 0})
    return entries


def text_matches(name, lines, keys, where, errors):
    # Keys are the stripped source lines; a mismatch names where the text went
    source = [line.strip() for line in pathlib.Path(name).read_text().splitlines()]
    good = True
    for line, key in zip(lines, keys):
        if line <= len(source) and source[line - 1] == key:
            continue
        found = [str(n) for n, text in enumerate(source, 1) if text == key]
        now = f"found at line {', '.join(found)}" if found else "not found in the file"
        errors.append(f'{where}: {name}:{line} no longer reads "{key}", {now}')
        good = False
    return good


def read_points(path, errors):
    # Key fields are \x01name\x02value, one entry per point and instance
    points = {}
    line_re = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = line_re.match(text)
        if not match:
            errors.append(f"{path}:{number}: unparsed line")
            continue
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        try:
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                   fields.get("o", ""), fields.get("S", ""))
        except (KeyError, ValueError):
            errors.append(f"{path}:{number}: point without file, line or type")
            continue
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--readme", required=True)
    parser.add_argument("--file-list", help="rtl file list of a block reported on its own")
    parser.add_argument("--count", help="glob of the listed files that count towards the figure")
    parser.add_argument("--cover-file", default=COVER_FILE)
    parser.add_argument("--test-prefix", default="", help="prefix of the case names in the test targets")
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()

    runs = pathlib.Path(args.runs)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    errors = []
    report = []

    # Run verdicts
    passed, failed = [], []
    for case in args.cases:
        verdict = runs / case / "verdict.txt"
        data = runs / case / "coverage.dat"
        state = verdict.read_text().strip() if verdict.exists() else "FAIL no verdict"
        if state == "PASS" and data.exists():
            passed.append(data)
        else:
            failed.append((case, state if state != "PASS" else "FAIL no coverage data"))
    known = known_failures(args.readme)
    for case, state in failed:
        if f"test-{args.test_prefix}{case}" not in known:
            errors.append(f"run of {case} not merged: {state}")
    if not args.cases:
        errors.append("no cases were given")
    if not passed:
        errors.append("no run passed with coverage data")

    # Merge and annotate
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    if passed:
        try:
            step = subprocess.run([args.tool, "--write", str(merged)] + [str(p) for p in passed],
                                  capture_output=True, text=True)
            if step.returncode != 0 or not merged.exists():
                errors.append(f"{args.tool} --write failed: {step.stderr.strip()[:200]}")
            else:
                step = subprocess.run([args.tool, "--annotate", str(out / "annotated"), str(merged)],
                                      capture_output=True, text=True)
                if step.returncode != 0:
                    errors.append(f"{args.tool} --annotate failed: {step.stderr.strip()[:200]}")
        except OSError as problem:
            errors.append(f"{args.tool} could not run: {problem}")

    points = read_points(merged, errors) if merged.exists() else {}
    exclusions = read_exclusions(args.exclusions, errors)
    units = unit_map(args.file_list, args.count)

    # Points by unit, after exclusions
    tally = {}
    missed = []
    for (name, line, column, kind, comment, span), count in sorted(points.items()):
        if kind not in MEASURES or not name.startswith("rtl/"):
            continue
        rule = next((e for e in exclusions if not e["stale"] and fnmatch.fnmatch(name, e["glob"])
                     and e["first"] <= line <= e["last"]
                     and e["kind"] in (None, comment)), None)
        if rule:
            rule["points"] += 1
            rule["hit"] += count > 0
            continue
        unit = units.get(name)
        if unit is None:
            errors.append(f"{name}: not in any rtl file list")
            continue
        for group in (unit,) if unit == SHARED and args.file_list else (unit, "total"):
            cell = tally.setdefault(group, {m: [0, 0] for m in MEASURES})
            cell[kind][0] += count > 0
            cell[kind][1] += 1
        if count == 0:
            missed.append(f"{name}:{line}:{column} {kind} {comment} (lines {span})")

    for rule in exclusions:
        if rule["points"] == 0 and not rule["stale"]:
            errors.append(f"{rule['where']}: exclusion matches no coverage point")

    # Cover points of the bound checker, counted over every instance
    covers = {}
    for (name, line, column, kind, comment, span), count in points.items():
        if kind == "user" and name.endswith(args.cover_file):
            label = comment.split(".")[-1]
            covers[label] = covers.get(label, 0) + count
    declared = re.findall(r"^\s*(cover_\w+)\s*:\s*cover property",
                          pathlib.Path(args.cover_file).read_text(), re.M)
    for label in declared:
        if label not in covers:
            errors.append(f"cover point {label} has no coverage data")
    cover_missed = [label for label in declared if covers.get(label, 0) == 0]

    # Tables
    width = max([12] + [len(g) for g in tally])
    report.append(f"{'unit':{width}} {'line':>18} {'branch':>18}")
    for group in sorted(tally, key=lambda g: (g == "total", g == SHARED, g)):
        cells = [f"{percent(*tally[group][m]):6.2f}% {tally[group][m][0]:5}/{tally[group][m][1]:<5}"
                 for m in MEASURES]
        note = "  not counted" if group == SHARED and args.file_list else ""
        report.append(f"{group:{width}} {cells[0]:>18} {cells[1]:>18}{note}")
    report.append("")
    report.append("cover points")
    for label in declared:
        report.append(f"  {label:28} {covers.get(label, 0)}")
    report.append("")
    report.append("exclusions")
    for rule in exclusions:
        span = "*" if rule["last"] == 10**9 else f"{rule['first']}-{rule['last']}"
        span += f"/{rule['kind']}" if rule["kind"] else ""
        state = "stale" if rule["stale"] else f"{rule['points']} points, {rule['hit']} hit"
        key = f" | {rule['keys'][0][:60]}" if rule["keys"] else ""
        report.append(f"  {rule['glob']} {span}: {state}{key}")
    report.append("")
    report.append(f"runs merged {len(passed)}, runs not merged {len(failed)}")
    for case, state in failed:
        note = ", known issue" if f"test-{args.test_prefix}{case}" in known else ""
        report.append(f"  {case}: {state}{note}")
    report.append("")
    report.append(f"missed points ({len(missed)})")
    report.extend("  " + m for m in missed)

    total = tally.get("total", {m: [0, 0] for m in MEASURES})
    figures = {m: percent(*total[m]) for m in MEASURES}
    if not total["line"][1]:
        errors.append("no RTL line points found")
    below = [m for m in MEASURES if figures[m] < args.target]
    verdict = "PASS" if not (errors or below or cover_missed) else "FAIL"
    summary = (f"coverage {verdict}: line {figures['line']:.2f}%, branch {figures['branch']:.2f}% "
               f"(target {args.target:g}%), cover points {len(declared) - len(cover_missed)}/"
               f"{len(declared)}, runs {len(passed)}/{len(args.cases)}")

    lines = [verdict, summary] + [f"error: {e}" for e in errors]
    lines += [f"cover point not reached: {c}" for c in cover_missed] + [""] + report
    (out / "coverage.txt").write_text("\n".join(lines) + "\n")

    for line in lines[2:]:
        if line.startswith(("error", "cover point not")):
            print(line)
    for case, state in failed:
        if f"test-{args.test_prefix}{case}" in known:
            print(f"run not merged: {case}: {state}, known issue")
    print("\n".join(report[:len(tally) + 1]))
    print(summary)
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
