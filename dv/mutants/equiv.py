#!/usr/bin/env python3
"""Check a surviving mutant against the original module with eqy, or with Yosys's own
equivalence passes (--engine induct)."""

import argparse
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import REPO, read_table  # noqa: E402
from run import WORK, plant  # noqa: E402

sys.path.insert(0, str(REPO / "dv"))
from common.sim import expand_file_list  # noqa: E402

SCRIPT = """[gold]
read_slang {gold} --top {top}{parameters}
prep -flatten -top {top}
memory_map

[gate]
read_slang {gate} --top {top}{parameters}
prep -flatten -top {top}
memory_map

[strategy sat]
use sat
depth {depth}
"""

# Yosys's equiv passes pair the two netlists signal by signal and prove each pair from the
# cones of the others, so a register whose next value is written in other words in the mutant
# is still matched. eqy's partitions cut at such words and lose the relation between them.
INDUCT = """read_slang {gold} --top {top}{parameters}
prep -flatten -top {top}
memory_map
opt_clean
rename {top} gold
design -stash gold
read_slang {gate} --top {top}{parameters}
prep -flatten -top {top}
memory_map
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq {depth}
equiv_induct -seq {depth}
equiv_status -assert
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--engine", choices=("eqy", "induct"), default="eqy")
    parser.add_argument("-G", dest="parameters", action="append", default=[], help="NAME=VALUE")
    arguments = parser.parse_args()

    row = next(row for row in read_table() if row["id"] == arguments.id)
    copy = WORK / row["id"]
    _, problem = plant(row, copy)
    if problem:
        sys.exit(f"{row['id']}: {problem}")

    # The whole design, because a unit's packages can come from other units, without checkers
    # because the reader takes no concurrent SVA
    gold = expand_file_list("rtl/top/top.f")
    gold = [name for name in gold if not name.endswith("_checker.sv")]
    gate = [name.replace(str(REPO), str(copy), 1) for name in gold]

    fields = dict(gold=" ".join(gold), gate=" ".join(gate), top=Path(row["file"]).stem,
                  depth=arguments.depth,
                  parameters="".join(f" -G {item}" for item in arguments.parameters))
    if arguments.engine == "induct":
        script = copy / "equiv.ys"
        script.write_text(INDUCT.format(**fields))
        command = ["yosys", "-q", "-l", "equiv.log", script.name]
    else:
        config = copy / "equiv.eqy"
        config.write_text(SCRIPT.format(**fields))
        command = ["eqy", "-f", config.name, "-j", "4"]
    result = subprocess.run(command, cwd=copy, check=False)
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
