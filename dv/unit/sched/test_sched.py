from pathlib import Path

from common import sim

HERE = Path(__file__).parent


def run_build(build_name, rings, jobs):
    sim.run(
        toplevel="arr_sched",
        file_lists=["rtl/common/common.f", "rtl/sched/sched.f"],
        test_module="sched_tests",
        build_name=build_name,
        test_dir=HERE,
        parameters={"NUM_RINGS": rings, "NUM_JOBS": jobs},
        extra_env={"SCHED_NUM_RINGS": str(rings), "SCHED_NUM_JOBS": str(jobs)},
    )


def test_sched_full():
    run_build("unit_sched", 64, 256)


def test_sched_small():
    run_build("unit_sched_small", 4, 8)
