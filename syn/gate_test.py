#!/usr/bin/env python3
"""One top-level case on arr_top with the unit netlists in place of the units' RTL."""

import argparse
import json
import os
import re
import shutil
import sys
import time
from pathlib import Path

from gate_lower import LibertyError, Lowering, read_liberty
from gate_netlists import (MACRO_MODELS, PLATFORM, REPO, UNITS, NetlistError, netlist_path, read_netlist,
                           run_measured, wait_for_memory)

# The libraries the flow maps to, whose functions are the same at every corner
LIBERTY = [PLATFORM / "lib" / "NLDM" / name for name in (
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
)]

DEFAULT_CASE = "top_hmac_esp.null_beside_gcm"
BUILD_NAME = "top_gate"

MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
PACKAGE = re.compile(r"^\s*package\s+\w+", re.M)
BIND = re.compile(r"^\s*bind\s+(\w+)\s+(\w+)", re.M)
UNIT_PARAMETER = re.compile(r"parameter\s+(?:int\s+unsigned\s+|int\s+|bit\s+)?(\w+)\s*=\s*([\w']+)")


def unit_parameters(unit):
    """Parameters of the unit's RTL module with their default values, the values make synth
    builds a unit with."""
    sources = [path for path in (REPO / "rtl").rglob(f"{unit}.sv")]
    if len(sources) != 1:
        raise NetlistError(f"no single RTL source for {unit}")
    text = sources[0].read_text()
    header = re.search(r"^module\s+" + unit + r"\b(.*?)\)\s*\(", text, re.M | re.S)
    if not header or "#(" not in header.group(1):
        return {}
    constants = {}
    for package in (REPO / "rtl").rglob("*_pkg.sv"):
        for name, value in re.findall(r"localparam\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*(\d+)\s*;",
                                      package.read_text()):
            constants[name] = int(value)
    parameters = {}
    for name, value in UNIT_PARAMETER.findall(header.group(1)):
        literal = re.fullmatch(r"(?:\d+'[bdh])?([0-9a-fA-F_]+)", value)
        if literal and "'h" in value:
            parameters[name] = int(literal.group(1).replace("_", ""), 16)
        elif literal and "'b" in value:
            parameters[name] = int(literal.group(1).replace("_", ""), 2)
        elif literal:
            parameters[name] = int(literal.group(1).replace("_", ""))
        elif value in constants:
            parameters[name] = constants[value]
        else:
            raise NetlistError(f"cannot evaluate {unit} parameter {name} = {value}")
    return parameters


def gate_unit(unit, netlist, work, lowering, hierarchical):
    """The netlist with its cells rewritten, whose unit module declares the parameters it was
    built with, so arr_top's overrides bind, and stops the simulation when an override asks
    for others."""
    parameters = unit_parameters(unit)
    # Verilator takes about 7 KB a cell, so a full-size model needs one run per unit
    header = ["  /*verilator hier_block*/"] if hierarchical else []
    header += [f"  parameter {name} = {value};" for name, value in parameters.items()]
    header += [f"  initial if ({name} != {value}) $fatal(1, \"{unit} netlist was built with {name} = {value}\");"
               for name, value in parameters.items()]
    path = work / f"{unit}.v"
    lowering.lower(netlist, path, {unit: header})
    return path


def wrapper_sources(gate_units):
    """arr_top's own RTL, the packages, and every checker bound only to that RTL. Each unit in
    gate_units comes from its netlist."""
    sys.path.insert(0, str(REPO / "dv"))
    from common.sim import expand_file_list

    files = expand_file_list("rtl/top/top.f")
    defines = {}
    texts = {}
    for path in files:
        texts[path] = Path(path).read_text()
        for name in MODULE.findall(texts[path]):
            defines[name] = path

    needed = set()
    pending = ["arr_top"]
    while pending:
        name = pending.pop()
        if name in needed or name in gate_units:
            continue
        needed.add(name)
        body = texts[defines[name]]
        for other in defines:
            if other != name and re.search(rf"^\s*{other}\s*(#|\w+\s*\()", body, re.M):
                pending.append(other)

        # A checker file joins once every module it binds into is RTL in this build
        for path, text in texts.items():
            binds = BIND.findall(text)
            if binds and all(target in needed for target, _ in binds):
                for _, checker in binds:
                    if checker not in needed:
                        pending.append(checker)

    chosen = []
    for path in files:
        text = texts[path]
        modules = MODULE.findall(text)
        binds = BIND.findall(text)
        if PACKAGE.search(text) or any(module in needed for module in modules):
            if not binds or all(target in needed for target, _ in binds):
                chosen.append(path)
            elif not modules:
                continue
            else:
                raise NetlistError(f"{path} defines a needed module and binds into a netlist")
        elif binds and all(target in needed for target, _ in binds):
            chosen.append(path)
    return chosen


def step_build(args):
    """Runs in a process of its own, so its time and memory are measured alone."""
    os.environ["ARR_BUILD"] = args.work
    sys.path.insert(0, str(REPO / "dv"))
    from common import sim

    if args.hierarchical:
        sim.VERILATOR_BUILD_ARGS = sim.VERILATOR_BUILD_ARGS + ["--hierarchical"]
    sources = json.loads(Path(args.sources).read_text())
    sim.build(sim.PortsOnlyVerilator(), "arr_top", sources, Path(args.work) / BUILD_NAME)
    return 0


def step_run(args):
    os.environ["ARR_BUILD"] = args.work
    sys.path.insert(0, str(REPO / "dv"))
    from common import sim

    # The runner hands the simulator this process's import path, as pytest would have set it
    sys.path.insert(0, str(REPO / "dv" / "tb"))
    module, testcase = args.case.split(".")
    if args.hierarchical:
        sim.VERILATOR_BUILD_ARGS = sim.VERILATOR_BUILD_ARGS + ["--hierarchical"]
    sources = json.loads(Path(args.sources).read_text())
    sim.run(toplevel="arr_top", file_lists=[], extra_sources=sources, test_module=module, testcase=testcase,
            build_name=BUILD_NAME, test_dir=REPO / "dv" / "tb", seed=7, parameters={},
            extra_env={"ARR_TOP_BUILD": "top"}, ports_only=True)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlists", required=True, help="make synth's syn folder, holding one folder per unit")
    parser.add_argument("--work", required=True)
    parser.add_argument("--case", default=DEFAULT_CASE, help="module.testcase from dv/tb")
    parser.add_argument("--rtl-units", nargs="*", default=[],
                        help="units kept in RTL, for trying the flow out; the result is then partial")
    parser.add_argument("--hierarchical", action="store_true",
                        help="verilate each unit netlist as a block of its own, for a model too large for one run")
    parser.add_argument("--build-timeout", type=int, default=4 * 3600)
    parser.add_argument("--run-timeout", type=int, default=4 * 3600)
    parser.add_argument("--min-memory", type=float, default=8.0)
    parser.add_argument("--memory-wait", type=int, default=1800)
    parser.add_argument("--step", choices=["build", "run"], help=argparse.SUPPRESS)
    parser.add_argument("--sources", help=argparse.SUPPRESS)
    args = parser.parse_args()
    args.work = str(Path(args.work).resolve())

    if args.step == "build":
        return step_build(args)
    if args.step == "run":
        return step_run(args)

    def log(text):
        print(f"gate-test: {text}", flush=True)

    def fail(text):
        print(f"gate-test FAIL: {text}", flush=True)
        return 1

    missing = [tool for tool in ("verilator",) if not shutil.which(tool)]
    if missing:
        return fail(f"{' '.join(missing)} not on PATH")
    work = Path(args.work)
    gates = work / "gates"
    gates.mkdir(parents=True, exist_ok=True)

    # Netlists with their cells rewritten
    gate_units = [unit for unit in UNITS if unit not in args.rtl_units]
    try:
        lowering = Lowering(read_liberty(LIBERTY))
        sources = []
        total = 0
        for unit in gate_units:
            netlist = netlist_path(args.netlists, unit)
            _, cells = read_netlist(netlist, unit)
            unknown = sorted(cell for cell in cells if cell not in lowering.cells and not cell.startswith("fakeregfile"))
            if unknown:
                raise NetlistError(f"{unit} uses cells without a usable Liberty function: {' '.join(unknown)}")
            total += sum(cells.values())
            start = time.monotonic()
            sources.append(str(gate_unit(unit, netlist, gates, lowering, args.hierarchical)))
            log(f"{unit}: {sum(cells.values())} cells from {netlist}, rewritten in {time.monotonic() - start:.0f} s")
        wrapper = wrapper_sources(set(gate_units))
        sources = wrapper + [str(path) for path in MACRO_MODELS if str(path) not in wrapper] + sources
    except (NetlistError, LibertyError) as problem:
        return fail(str(problem))
    log(f"{total} cells in {len(gate_units)} netlists, RTL units: {' '.join(args.rtl_units) or 'none'}")
    (work / "sources.json").write_text(json.dumps(sources, indent=1))

    # Model
    if not wait_for_memory(args.min_memory, args.memory_wait, log):
        return fail(f"not built, under {args.min_memory} GiB available")
    command = [sys.executable, __file__, "--netlists", args.netlists, "--work", args.work,
               "--step", "build", "--sources", str(work / "sources.json")]
    if args.hierarchical:
        command.append("--hierarchical")
    code, seconds, peak = run_measured(command, work / "build.log", args.build_timeout)
    log(f"build {seconds:.0f} s, peak {peak:.1f} GiB (largest process), exit {code}")
    if code != 0:
        return fail("model build " + ("timed out" if code is None else f"failed, see {work / 'build.log'}"))

    # Case
    command[command.index("build")] = "run"
    command += ["--case", args.case]
    start = time.monotonic()
    code, seconds, peak = run_measured(command, work / "run.log", args.run_timeout)
    log(f"{args.case} {seconds:.0f} s, peak {peak:.1f} GiB, exit {code}")
    output = (work / "run.log").read_text(errors="replace")
    summary = re.findall(r"\*\* TESTS=(\d+) PASS=(\d+) FAIL=(\d+) SKIP=(\d+)", output)
    if code is None:
        return fail(f"{args.case} timed out after {time.monotonic() - start:.0f} s")
    if code != 0 or not summary or summary[-1] != ("1", "1", "0", "0"):
        return fail(f"{args.case} did not pass, see {work / 'run.log'}")
    partial = f" (partial, RTL units: {' '.join(args.rtl_units)})" if args.rtl_units else ""
    print(f"gate-test pass: {args.case} on {total} cells{partial}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
