#!/usr/bin/env python3
# ============================================================================
# summary.py
# Collects test results into one closing line
# ============================================================================

import argparse
import pathlib
import re
import sys


def known_failures(readme):
    # Names in backquotes inside the README's known-issues section
    text = pathlib.Path(readme).read_text()
    match = re.search(r"^## Known issues\n(.*?)(?=^## |\Z)", text, re.M | re.S)
    if not match:
        return set()
    return set(re.findall(r"``(test-[A-Za-z0-9_.-]+)``", match.group(1)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--readme", required=True)
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()

    known = known_failures(args.readme)
    passed = []
    failed = []
    for target in args.targets:
        name = target[len("test-"):] if target.startswith("test-") else target
        path = pathlib.Path(args.results) / (name + ".txt")
        status = "FAIL"
        detail = "no result file"
        if path.exists():
            lines = path.read_text().splitlines()
            if lines and lines[0].strip() in ("PASS", "FAIL"):
                status = lines[0].strip()
                detail = lines[1].strip() if len(lines) > 1 else ""
            else:
                detail = "unparsed result file"
        (passed if status == "PASS" else failed).append((target, detail))
        print(f"{status:4}  {target:40} {detail}")

    unexpected = [t for t, _ in failed if t not in known]
    for target, _ in failed:
        if target in known:
            print(f"known issue: {target}")
    for target in sorted(known - {t for t, _ in failed}):
        if target in args.targets:
            print(f"listed as a known issue but passed: {target}")

    if not args.targets:
        print("no tests were registered")
        print("0 passed, 1 failed")
        return 1
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
