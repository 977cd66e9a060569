from pathlib import Path

from common import sim


def test_hash():
    here = Path(__file__).parent
    sim.run(
        toplevel="arr_hash",
        file_lists=["rtl/common/common.f", "rtl/hash/hash.f"],
        test_module="hash_tests",
        build_name="unit_hash",
        test_dir=here,
    )
