#!/usr/bin/env python3
"""Plant each mutant of mutants.tsv in its own copy of the tree and run its test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import COLUMNS, REPO, TABLE, read_table  # noqa: E402

WORK = REPO / "build" / "mutants"
COPIED = ["rtl", "dv", "include"]


def plant(row, copy):
    """Copy the tree and change the one line, or return why that failed."""
    if copy.exists():
        shutil.rmtree(copy)
    for folder in COPIED:
        shutil.copytree(REPO / folder, copy / folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / row["file"]
    if not target.exists():
        return "line gone"
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        return "line gone"
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))
    return None


def outcome(row, copy, returncode, log):
    """Classify a finished run from the cocotb results files."""
    results = list((copy / "build").glob("**/*.result.xml"))
    cases = {}
    for path in results:
        for case in ElementTree.parse(path).iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            cases[case.get("name")] = failed
    if not cases and "Assertion failed" in log:
        return "killed (assertion)"
    if not cases:
        return "no build" if re.search(r"%Error|Error \d+|CalledProcessError", log) else "no result"
    wanted = [] if row["testcase"] == "-" else row["testcase"].split(",")
    missing = [name for name in wanted if name not in cases]
    if missing:
        return f"no result ({','.join(missing)} did not run)"
    failed = sorted(name for name, bad in cases.items() if bad)
    if failed:
        return f"killed ({','.join(failed)})"
    if returncode != 0:
        return "no result"
    return "survived"


def run_row(row, timeout):
    copy = WORK / row["id"]
    started = time.monotonic()
    problem = plant(row, copy)
    if problem:
        return row["id"], problem, 0.0

    env = dict(os.environ)
    for name in ("COCOTB_TEST_FILTER", "ARR_BUILD"):
        env.pop(name, None)
    if row["testcase"] != "-":
        names = "|".join(re.escape(name) for name in row["testcase"].split(","))
        env["COCOTB_TEST_FILTER"] = rf"\.({names})$"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]]
    log_path = copy / "run.log"
    with log_path.open("w") as log:
        try:
            process = subprocess.run(command, cwd=copy, env=env, stdout=log, stderr=subprocess.STDOUT,
                                     timeout=timeout, check=False)
            returncode = process.returncode
        except subprocess.TimeoutExpired:
            return row["id"], "time-out", time.monotonic() - started
    result = outcome(row, copy, returncode, log_path.read_text(errors="replace"))
    return row["id"], result, time.monotonic() - started


def write_results(results):
    """Fill in the result column and leave every other byte of the table alone."""
    lines = TABLE.read_text().split("\n")
    for index, text in enumerate(lines):
        fields = text.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in results:
            # A recorded waiver or equivalence proof stands while the mutant still survives
            if results[fields[0]] == "survived" and fields[-1].startswith(("waived", "equivalent")):
                results[fields[0]] = fields[-1]
                continue
            fields[-1] = results[fields[0]]
            lines[index] = "\t".join(fields)
    TABLE.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row)")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per row")
    arguments = parser.parse_args()

    rows = [row for row in read_table() if not arguments.ids or row["id"] in arguments.ids]
    started = time.monotonic()
    results = {}
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        for identifier, result, seconds in pool.map(lambda row: run_row(row, arguments.timeout), rows):
            print(f"{identifier}\t{result}\t{seconds:.0f} s", flush=True)
            results[identifier] = result
    write_results(results)

    summary = {}
    for result in results.values():
        key = result.split(" (")[0].split(":")[0]
        summary[key] = summary.get(key, 0) + 1
    print(f"{len(results)} rows in {time.monotonic() - started:.0f} s: "
          + ", ".join(f"{count} {key}" for key, count in sorted(summary.items())))
    return 0 if set(summary) <= {"killed", "waived", "equivalent"} else 1


if __name__ == "__main__":
    sys.exit(main())
