#!/usr/bin/env python3
"""Plant each mutant of mutants.tsv in its own copy of the tree and run its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import COLUMNS, REPO, TABLE, read_table  # noqa: E402

sys.path.insert(0, str(REPO / "dv"))
from conftest import SLOW_CASES, slow_rank  # noqa: E402

WORK = REPO / "build" / "mutants"
COPIED = ["rtl", "dv", "include"]


def find_line(lines, row):
    """Line number of the row's old text, following it when edits above have moved it.

    The recorded line wins while it still holds the text. Otherwise the nearest line holding
    exactly that text is taken, and a tie between two lines is an error."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number, None
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if not matches:
        return None, "line gone"
    matches.sort(key=lambda match: abs(match - number))
    if len(matches) > 1 and abs(matches[0] - number) == abs(matches[1] - number):
        return None, f"line ambiguous ({matches[0]} and {matches[1]})"
    return matches[0], None


def plant(row, copy):
    """Copy the tree and change the one line. Returns the line used, or why that failed."""
    if copy.exists():
        shutil.rmtree(copy)
    for folder in COPIED:
        shutil.copytree(REPO / folder, copy / folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = copy / row["file"]
    if not target.exists():
        return None, "line gone"
    lines = target.read_text().split("\n")
    number, problem = find_line(lines, row)
    if problem:
        return None, problem
    lines[number - 1] = row["new"]
    target.write_text("\n".join(lines))
    return number, None


def outcome(wanted, copy, returncode, log):
    """Classify a finished run from the cocotb results files."""
    cases = {}
    for path in (copy / "build").glob("**/*.result.xml"):
        for case in ElementTree.parse(path).iter("testcase"):
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            # Testcases after the first failure are scored as failed without running
            if problem is not None and problem.get("type") == "RegressionTerminated":
                continue
            cases[case.get("name")] = problem is not None
    if not cases and "Assertion failed" in log:
        return "killed (assertion)"
    if not cases:
        return "no build" if re.search(r"%Error|Error \d+|CalledProcessError", log) else "no result"
    failed = sorted(name for name, bad in cases.items() if bad)
    if failed:
        return f"killed ({','.join(failed)})"
    missing = [name for name in wanted if name not in cases]
    if missing:
        return f"no result ({','.join(missing)} did not run)"
    if returncode != 0:
        return "no result"
    return "survived"


def last_killers(row):
    """Testcases that killed the row on its last run. They go first, because one failing
    testcase is enough, and the row's whole selection runs only if they all pass."""
    match = re.fullmatch(r"killed \(([\w,]+)\)", row["result"])
    if not match or match.group(1) == "assertion":
        return None
    return match.group(1).split(",")


def run_tests(row, copy, env, names, timeout):
    """Run the row's pytest node, limited to the named cocotb testcases when there are any."""
    env = dict(env)
    env["COCOTB_MAX_FAILURES"] = "1"
    if names:
        pattern = "|".join(re.escape(name) for name in names)
        env["COCOTB_TEST_FILTER"] = rf"\.({pattern})$"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]]
    log_path = copy / "run.log"
    with log_path.open("a") as log:
        log.write(f"== testcases: {','.join(names) if names else 'all of the node'}\n")
        log.flush()
        # wait4 gives the CPU time of pytest and everything it waited for (build and simulator)
        process = subprocess.Popen(command, cwd=copy, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        return "time-out", cpu
    return outcome(names, copy, process.returncode, log_path.read_text(errors="replace")), cpu


def testcase_seconds(copy):
    """Wall seconds spent in cocotb testcases, which leaves the model build as the rest."""
    total = 0.0
    for path in (copy / "build").glob("**/*.result.xml"):
        total += sum(float(case.get("time", 0)) for case in ElementTree.parse(path).iter("testcase"))
    return total


def node_rank(node):
    """Place of a row's pytest node among the slow cases of make test, slowest first."""
    path, _, name = node.partition("::")
    rank = slow_rank(f"{Path(path).name}::{name}")
    return len(SLOW_CASES) if rank is None else rank


def schedule(rows):
    """Order the rows for the pool. Rows of slow nodes go first, so that none is left running
    alone at the end. The others go by turns, the first row of each node, then the second rows
    and so on. Rows of one node build nearly the same model, so a later row finds most of its
    objects in ccache, which it would not if it compiled beside the first."""
    turns = {}
    keyed = []
    for row in rows:
        turn = turns.get(row["test"], 0)
        turns[row["test"]] = turn + 1
        keyed.append(((node_rank(row["test"]), turn), row))
    return [row for _, row in sorted(keyed, key=lambda pair: pair[0])]


def run_row(row, timeout, build_jobs):
    copy = WORK / row["id"]
    started = time.monotonic()
    number, problem = plant(row, copy)
    if problem:
        return row["id"], problem, row["line"], 0.0, 0.0, 0.0

    env = dict(os.environ)
    for name in ("COCOTB_TEST_FILTER", "ARR_BUILD"):
        env.pop(name, None)
    env["ARR_BUILD_JOBS"] = str(build_jobs)
    # Mutants of one unit differ in one module, so the copies share one ccache
    env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    env.setdefault("CCACHE_BASEDIR", str(REPO))

    selection = [] if row["testcase"] == "-" else row["testcase"].split(",")
    killers = last_killers(row)
    if killers and selection:
        killers = [name for name in killers if name in selection]
    result = None
    cpu = 0.0
    if killers and killers != selection:
        result, cpu = run_tests(row, copy, env, killers, timeout)
    # The model stays built in the copy, so the second run only simulates
    if result is None or result == "survived" or result.startswith("no result"):
        result, more = run_tests(row, copy, env, selection, timeout)
        cpu += more
    return row["id"], result, str(number), time.monotonic() - started, cpu, testcase_seconds(copy)


def write_results(results, numbers):
    """Fill in the result and line columns and leave every other byte of the table alone."""
    lines = TABLE.read_text().split("\n")
    line_column = COLUMNS.index("line")
    for index, text in enumerate(lines):
        fields = text.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in results:
            fields[line_column] = numbers[fields[0]]
            # A recorded waiver or equivalence proof stands while the mutant still survives
            if results[fields[0]] == "survived" and fields[-1].startswith(("waived", "equivalent")):
                results[fields[0]] = fields[-1]
            else:
                fields[-1] = results[fields[0]]
            lines[index] = "\t".join(fields)
    TABLE.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row)")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="rows run at once (default: the CPUs this process may use)")
    parser.add_argument("--build-jobs", type=int, default=2, help="C++ jobs per row's build")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per row")
    arguments = parser.parse_args()

    rows = [row for row in read_table() if not arguments.ids or row["id"] in arguments.ids]
    rows = schedule(rows)
    started = time.monotonic()
    results = {}
    numbers = {}
    cpu_total = 0.0
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        runs = [pool.submit(run_row, row, arguments.timeout, arguments.build_jobs) for row in rows]
        for run in as_completed(runs):
            identifier, result, number, seconds, cpu, simulated = run.result()
            cpu_total += cpu
            print(f"{identifier}\t{result}\t{seconds:.0f} s, {simulated:.0f} s in testcases, {cpu:.0f} CPU-s",
                  flush=True)
            results[identifier] = result
            numbers[identifier] = number
    write_results(results, numbers)

    summary = {}
    for result in results.values():
        key = result.split(" (")[0].split(":")[0]
        summary[key] = summary.get(key, 0) + 1
    print(f"{len(results)} rows in {time.monotonic() - started:.0f} s and {cpu_total:.0f} CPU-s: "
          + ", ".join(f"{count} {key}" for key, count in sorted(summary.items())))
    return 0 if set(summary) <= {"killed", "waived", "equivalent"} else 1


if __name__ == "__main__":
    sys.exit(main())
