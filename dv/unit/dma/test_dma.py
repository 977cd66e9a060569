from pathlib import Path

from common import sim


def test_dma():
    here = Path(__file__).parent
    sim.run(
        toplevel="dma_tb",
        file_lists=["rtl/common/common.f", "rtl/dma/dma.f"],
        extra_sources=[here / "dma_tb.sv"],
        test_module="dma_tests",
        build_name="unit_dma",
        test_dir=here,
    )
