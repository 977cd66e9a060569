"""Target 1 at full size on the shared top-level model, in a run folder of its own."""

import os
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from common import sim

HERE = Path(__file__).parent
REPO = HERE.parents[1]

# ARR_PROBE=1 adds the handshake counters of arr_top_probe.sv, in a model of its own, and
# ARR_PERF_BUILD names another model folder under build/
PROBE = os.environ.get("ARR_PROBE") == "1"
BUILD_NAME = os.environ.get("ARR_PERF_BUILD", "top_probe" if PROBE else "top")
RUN_DIR = sim.BUILD / "perf_run"


def run_top_perf():
    """Run top_perf once and return the outcome of each of its cocotb tests."""
    sources = sim.expand_file_list("rtl/top/top.f")
    if PROBE:
        sources.append(str(HERE / "arr_top_probe.sv"))
    runner = sim.PortsOnlyVerilator()
    if BUILD_NAME not in sim._built:
        sim.build(runner, "arr_top", sources, sim.BUILD / BUILD_NAME)
        sim._built.add(BUILD_NAME)

    RUN_DIR.mkdir(parents=True, exist_ok=True)
    results = RUN_DIR / "results.xml"
    results.unlink(missing_ok=True)
    # The runner exits when a test fails, and each outcome is read from the results file
    try:
        runner.test(
            test_module="top_perf",
            hdl_toplevel="arr_top",
            hdl_toplevel_lang="verilog",
            build_dir=sim.BUILD / BUILD_NAME,
            test_dir=RUN_DIR,
            results_xml=str(results),
            seed=3,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+3"],
            extra_env={"PYTHONPATH": os.pathsep.join([str(REPO / "dv"), str(HERE)])},
        )
    except SystemExit:
        pass

    assert results.exists(), f"no results file from top_perf ({results})"
    outcomes = {}
    for case in ElementTree.parse(results).iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        outcomes[case.get("name")] = "failed" if failed else "passed"
    return outcomes


# One pytest case, so a scheduler that spreads cases over workers still runs the model once
def test_perf_target1():
    """Every job succeeds, IPv4 outer headers over 64 rings reach the target (the IPv6 figure
    is printed), and one ring fed alone runs at least at one lane's rate."""
    outcomes = run_top_perf()
    assert outcomes.get("target1_gcm_tunnel") == "passed", f"jobs or scoreboard: {outcomes}"
    assert outcomes.get("target1_rate") == "passed", f"target 1 figure: {outcomes}"
    assert outcomes.get("one_ring_rate") == "passed", f"one ring: {outcomes}"
