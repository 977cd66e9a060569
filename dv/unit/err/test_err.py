from pathlib import Path

from common import sim

HERE = Path(__file__).parent


def test_err():
    sim.run(
        toplevel="arr_err",
        file_lists=["rtl/common/common.f", "rtl/err/err.f"],
        test_module="err_tests",
        build_name="unit_err",
        test_dir=HERE,
        parameters={"NUM_JOBS": 256},
    )


def test_err_small():
    sim.run(
        toplevel="arr_err",
        file_lists=["rtl/common/common.f", "rtl/err/err.f"],
        test_module="err_tests",
        build_name="unit_err_small",
        test_dir=HERE,
        parameters={"NUM_JOBS": 8},
        extra_env={"ERR_NUM_JOBS": "8"},
    )


def test_ecc_ram():
    sim.run(
        toplevel="arr_ecc_ram_1r1w",
        file_lists=["rtl/common/common.f"],
        test_module="ecc_ram_tests",
        build_name="unit_ecc_ram",
        test_dir=HERE,
        parameters={"DATA_W": 100, "DEPTH": 16, "CHUNK_W": 64},
    )
