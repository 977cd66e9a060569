import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))


def pytest_collection_modifyitems(items):
    # Unit tests first, so their model builds start while the prebuilt top level is busy
    items.sort(key=lambda item: "/dv/tb/" in str(item.path))
