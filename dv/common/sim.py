"""Verilator build and run helpers shared by every cocotb test."""

import fcntl
import hashlib
import json
import os
import shutil
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator

REPO = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("ARR_BUILD", REPO / "build"))

# ccache keeps its objects in the build folder. Paths inside the tree count as relative, so
# copies of the tree (the mutants) hit the same objects.
os.environ.setdefault("CCACHE_DIR", str(BUILD / "ccache"))
os.environ.setdefault("CCACHE_BASEDIR", str(REPO))

# CPUs this process may run on, which under taskset or a container quota is fewer than the
# machine has
CPUS = len(os.sched_getaffinity(0))

# C++ jobs per model build
BUILD_JOBS = int(os.environ.get("ARR_BUILD_JOBS", CPUS))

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
    "--output-split-cfuncs",
    "2000",
]

# Hot code at -O2, which runs the idle top level 30% faster than -O1 for about 10% more
# compile time. Constructors and initial blocks only run once, so -O0 is enough for them.
MAKE_ARGS = ["OPT_FAST=-O2", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]

# Shipped builds of the top level, each built once and run by every top-level test
TOP_BUILDS = {
    "top": {},
    "top_reduced": {"PKA_EN": 0, "CHACHA_EN": 0},
}


# Config that makes only the top level's ports public in the top-level models
TOP_PORTS_VLT = REPO / "dv" / "common" / "top_ports.vlt"


def relative_sources(verilate, build_dir):
    """Name the tree's sources relative to the model's build folder.

    Verilator writes each source's path into the C++ it generates (assertion messages), so
    with absolute paths no two copies of the tree share a ccache object. Relative to the build
    folder, a mutant copy names its sources exactly as the tree does."""
    for index, argument in enumerate(verilate):
        path = Path(argument)
        if path.is_absolute() and path.suffix in (".sv", ".v", ".svh") and path.is_relative_to(REPO):
            verilate[index] = os.path.relpath(path, build_dir)


class Runner(Verilator):
    """Verilator runner with our C++ job count, optimization levels and ccache."""

    ports_only = False

    def _build_command(self):
        verilate, compile_cpp = super()._build_command()
        relative_sources(verilate, self.build_dir)
        if self.ports_only:
            index = verilate.index("--public-flat-rw")
            verilate[index : index + 1] = [str(TOP_PORTS_VLT)]
        compile_cpp[compile_cpp.index("-j") + 1] = str(BUILD_JOBS)
        compile_cpp += MAKE_ARGS
        if shutil.which("ccache"):
            compile_cpp.append("OBJCACHE=ccache")
        return [verilate, compile_cpp]


class PortsOnlyVerilator(Runner):
    """Runner that keeps only the top level's ports and /*verilator public*/ signals visible.

    The stock runner makes every signal public, which stops Verilator from optimizing the
    whole block and costs most of the top level's simulation speed. A public net can also be
    written from outside, so Verilator evaluates the logic that reads it again at every
    evaluation, twice a clock cycle or more. --public-depth 1 still did that for every net
    of arr_top, which carries all the traffic between the units."""

    ports_only = True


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


def signature(runner, toplevel, sources, parameters):
    """Hash of everything a model depends on, so an unchanged model is never built twice."""
    digest = hashlib.sha256()
    settings = [toplevel, VERILATOR_BUILD_ARGS, MAKE_ARGS, sorted(parameters.items()), runner.ports_only]
    digest.update(json.dumps(settings).encode())
    if runner.ports_only:
        digest.update(TOP_PORTS_VLT.read_bytes())
    for source in sources:
        digest.update(source.encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def build(runner, toplevel, sources, build_dir, parameters=None):
    """Build a model unless build_dir already holds it.

    Test processes share models, so the first one builds under a lock and the others wait for
    it and then reuse it."""
    parameters = parameters or {}
    build_dir.mkdir(parents=True, exist_ok=True)
    wanted = signature(runner, toplevel, sources, parameters)
    stamp = build_dir / "model.sha256"
    with open(build_dir / "model.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == wanted and (build_dir / toplevel).exists():
            return
        stamp.unlink(missing_ok=True)
        runner.build(
            sources=sources,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            build_args=VERILATOR_BUILD_ARGS,
            parameters=parameters,
            timescale=("1ns", "1ps"),
        )
        stamp.write_text(wanted)


# Models this process has built or found up to date
_built = set()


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
    runner = PortsOnlyVerilator() if ports_only else Runner()
    if build_name not in _built:
        build(runner, toplevel, sources, build_dir, parameters)
        _built.add(build_name)

    env = {"PYTHONPATH": os.pathsep.join([str(REPO / "dv"), str(test_dir)])}
    env.update(extra_env or {})
    results = runner.test(
        test_module=["common.clocks", test_module],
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


def build_top(build_name):
    """Build one shipped top-level model with only its ports public, as the tests use it."""
    sources = expand_file_list("rtl/top/top.f")
    build(PortsOnlyVerilator(), "arr_top", sources, BUILD / build_name, TOP_BUILDS[build_name])


if __name__ == "__main__":
    # One after the other, so the second build takes most of its objects from ccache
    for name in sys.argv[1:] or TOP_BUILDS:
        build_top(name)
