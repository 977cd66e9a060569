"""Verilator build and run helpers shared by every cocotb test."""

import os
from pathlib import Path

from cocotb_tools.runner import Verilator, get_runner

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("ARR_BUILD", REPO / "build"))

VERILATOR_BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    "--output-split",
    "20000",
    "-CFLAGS",
    "-O1",
]


class PortsOnlyVerilator(Verilator):
    """Verilator runner that keeps only the top level and /*verilator public*/ signals visible.

    The stock runner makes every signal public, which stops Verilator from optimizing the
    whole block and costs most of the top level's simulation speed."""

    def _build_command(self):
        commands = super()._build_command()
        index = commands[0].index("--public-flat-rw")
        commands[0][index : index + 1] = ["--public-depth", "1"]
        return commands


def expand_file_list(path):
    """Sources named by a .f list, recursively, as absolute paths."""
    sources = []
    for line in (REPO / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            sources += expand_file_list(line[3:].strip())
        else:
            sources.append(str(REPO / line))
    return sources


def build(runner, toplevel, sources, build_dir, parameters=None):
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=VERILATOR_BUILD_ARGS,
        parameters=parameters or {},
        timescale=("1ns", "1ps"),
    )


# Models built by an earlier step (make test builds the top once for every worker)
_built = set(filter(None, os.environ.get("ARR_PREBUILT", "").split(",")))


def run(
    toplevel,
    file_lists,
    test_module,
    build_name,
    test_dir,
    extra_sources=(),
    parameters=None,
    testcase=None,
    seed=1,
    extra_env=None,
    ports_only=False,
):
    """Build toplevel with Verilator (cached per build_name) and run test_module."""
    sources = []
    for file_list in file_lists:
        sources += expand_file_list(file_list)
    sources += [str(Path(source).resolve()) for source in extra_sources]
    build_dir = BUILD / build_name
    runner = PortsOnlyVerilator() if ports_only else get_runner("verilator")
    # Verilator regenerates the model on every call, so each process builds a model once
    if build_name not in _built:
        build(runner, toplevel, sources, build_dir, parameters)
        _built.add(build_name)
    env = {"PYTHONPATH": os.pathsep.join([str(REPO / "dv"), str(test_dir)])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+" + str(seed)],
        extra_env=env,
    )
    check_results(results)


def check_results(results_xml):
    """Fail unless the results file lists at least one test and no failure."""
    import xml.etree.ElementTree as ElementTree

    tree = ElementTree.parse(results_xml)
    cases = list(tree.iter("testcase"))
    assert cases, f"no test ran ({results_xml})"
    failed = [
        case.get("name")
        for case in cases
        if case.find("failure") is not None or case.find("error") is not None
    ]
    assert not failed, f"failing tests: {failed}"


def build_top(build_name="top"):
    """Build the top-level model with only its ports public, as the top-level tests use it."""
    build(PortsOnlyVerilator(), "arr_top", expand_file_list("rtl/top/top.f"), BUILD / build_name)


if __name__ == "__main__":
    build_top()
