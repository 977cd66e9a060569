# RTL mutants

We plant one-line faults in the RTL to check that the unit tests notice them. Each fault is a
deliberate test bug. It is applied to a copy of the tree under `build/mutants/<id>/` and is never
present in the product files. The faults are kept in `mutants.tsv`, one row per fault, and the
table is committed before any of its rows is run.

## Running

`make mutants` runs every row, as many at a time as there are CPUs the process may use (`MUTANT_JOBS` changes that). A
single row can be run with `python3 dv/mutants/run.py m07`. For each row the runner copies `rtl/`,
`dv/` and `include/`, finds the old text, replaces it with the new text and runs the row's pytest
node in the copy. When the row names cocotb testcases, only those run (through
`COCOTB_TEST_FILTER`). Because the copied `dv/common/sim.py` finds the tree from its own location,
the copy builds from the mutated RTL into its own `build/` folder. Each copy compiles with two C++
jobs and shares the ccache of the main tree, so only the mutated module and the files Verilator
regenerates around it are compiled again. This works because `dv/common/sim.py` names the
sources to Verilator relative to the model's build folder. Verilator writes each source's path
into the C++ it generates (in every assertion message), and with absolute paths no object of a
copy matched one of the tree, so every row compiled its model from scratch.

A row stops at its first failing testcase (`COCOTB_MAX_FAILURES=1`), and pytest stops at its
first failing node (`-x`). The testcases that cocotb skips after the failure are not counted.
For each row the runner prints its wall time, the part of it spent in testcases and the CPU
time of the row's processes, and at the end the totals.

A row's cost is nearly all its model build. In a fresh copy of the tree with an empty ccache,
whose DMA, DRBG and ESP unit models were built first as `make test` builds them, rows m50, m17
and m62 (three at a time, on a machine with a load average near 40) took 496 s and 152 CPU-s
with absolute source paths and 76 s and 55 CPU-s with relative ones. Of the 10 to 23 CPU-s a
row now takes, its testcases take 0 to 4 s, and the rest is Verilator, the few C++ files of
the mutated module and the link. A lower C++ optimization level for the mutants would save
little there and would miss every object that `make test` left in the cache, so the mutants
build with the same settings as the tests.

The slowest rows are those whose fault hangs a stream or a job, because the testcase then runs
until the testbench's own guard gives up. In the DMA and ESP benches that guard is 40,000
cycles (it was 200,000). No passing case of either bench comes near it: no ESP case runs more
than about 15,000 cycles in all, and no DMA stream waits more than a few thousand. Rows m14,
m63 and m64 took 396 to 487 s each with the old guard and 141 to 162 s with the new one.

Rows whose node is among the slow cases of `make test` (the list in `dv/conftest.py`) start
first, so that none of them is left running alone at the end. The other rows go by turns: the
first row of every node, then the second rows, and so on. Rows of one node compile nearly the
same model, and a row that starts after another of its node has finished finds most objects in
ccache. In a run in table order with three rows at a time on a busy machine, the host rows,
which compiled side by side, took 620 to 680 s each, while of the sched rows the first took
282 s and the three after it 84 to 130 s.

The runner first runs the testcases that killed a row last time, and the row's whole selection
only if they all pass. Where one testcase kills a row by itself, the row records only that
killer, the fastest testcase of the fastest unit testbench, so a run of the table mostly
simulates one testcase per row. Such a killer is shown by running the row alone once
(`python3 dv/mutants/run.py m48`, which runs the recorded killer first). Rows m37, m38,
m43 and m59 are killed only when their whole node runs, so they keep every killer of that run.

The old text is normally found on the recorded line. When edits above it have moved it, the
runner takes the nearest line holding exactly that text and writes the new line number into the
table. Two matches at the same distance are reported as `line ambiguous`, and such a row must be
corrected by hand.

The runner writes the outcome into the last column of the table and exits with an error unless
every row is killed, equivalent or waived.

| Result | Meaning |
|---|---|
| killed | at least one testcase failed, including a failure from the cocotb cycle watchdog or an assertion |
| survived | every testcase passed |
| no build | Verilator rejected the mutated RTL, so the row leaves the table |
| line gone | no line of the file holds the old text, so the row leaves the table |
| line ambiguous | two lines equally near the recorded one hold the old text |
| time-out | the wall-clock limit (30 minutes) ran out, which is not a kill |
| no result | a named testcase did not run |
| equivalent | eqy proved the mutated module equal to the original |
| waived | accepted survivor with a written reason (two at most) |

## Drawing rows

`draw.py` lists the candidate lines of a unit's RTL files. It skips checkers, packages, comments,
blank lines, declarations, port lists, instance connections and `for` loops. A line counts as
control when it holds a condition or drives a signal named like a handshake, enable, state,
pointer or counter, and as data otherwise. The lines are drawn with GNU `shuf`, whose random
source is a SHA-256 stream of a fixed seed, so the same tree always gives the same draw. Lines
already in the table are never drawn again and rows are only appended.

The fault for a line is picked from a fixed list of operators by a hash of the file and line:
negated condition, enable tied high, reset value flipped (control registers only), `&&`/`||`
swapped, `==`/`!=` swapped, `<` to `<=`, `>` to `>=`, `>=` to `>`, `^` to `|`, `&`/`|` swapped,
shift reversed, increment reversed or removed, lowest bit of a sized constant flipped, inversion
removed, and a signal replaced by the next one declared with the same type.

The first 30 rows are shared by lines of RTL among the units of the first build. Units that landed
later add four rows each (2 control and 2 data), drawn with `draw.py <unit>` once the unit's own
tests passed: the hash cluster, the ChaCha20-Poly1305 lane, the
inbound commit and replay window of the ESP engine, the error manager (over `arr_err` and
`arr_ecc_ram_1r1w`), the PKA and the DRBG. The AES lane's CBC slots had four such rows (m54 to m57), which
left the table when the slots were removed in favour of the chains of the HMAC framer's AES
pass. The DMA's response
watchdog added four more with `draw.py dma --files rtl/dma/arr_dma_watchdog.sv`, and the PKA's
ECC loads (`arr_pka_ecc_load`) four with `draw.py pka --files rtl/pka/arr_pka_ecc_load.sv`, run
by the P-256 sign job, which takes four random words. The engine watchdog added four with
`draw.py sched --files rtl/sched/arr_sched_wdog.sv --rows 2 2`, run by the scheduler's
`engine_watchdog` case in the 8-slot build, and the error manager's watchdog registers and
ring quiesce state four with `draw.py err --files rtl/err/arr_err_wdog.sv
rtl/err/arr_err_quiesce.sv --rows 2 2`. The PKA's job decode (`arr_pka_job_decode`) added
four with `draw.py pka --files rtl/pka/arr_pka_job_decode.sv`. They run the RSA job tests,
except the row on the ECC public-key layout, which only verify jobs use, so its test column
names the unit's ECC failure case instead. The Montgomery lane's column, carry and top
stages (`arr_pka_mont_column`) added four with `draw.py pka --files
rtl/pka/arr_pka_mont_column.sv`, run by the squaring and product cases of the PKA datapath
test. Of these, m99 survives: it loads T0 from the even bank's write data instead of the
pair's upper word, which is the same word whenever the load happens. eqy cannot show it,
because its partitions cut at the write data word, but Yosys's own equivalence passes do
(`equiv.py m99 --engine induct`), so the row is equivalent. The same command on m97 leaves
one unproven cell and fails, as it should. Three rows left the table when their lines were
rewritten: an ESP dispatch row on the AES-GCM-only cipher check, which the dispatch classes
replaced, a hash dispatch row on the HMAC role choice, and a PKA adder row on the scratch
write of the first candidate, which the adder now writes together with the second.

| Unit | Control | Data |
|---|---|---|
| common | 1 | 0 |
| host | 2 | 2 |
| sched | 2 + 2 | 2 + 2 |
| dma | 2 + 2 | 3 + 2 |
| aes | 1 | 1 |
| esp | 3 + 2 | 1 + 2 |
| sa | 4 + 1 + 1 | 5 + 1 |
| hash | 2 + 1 | 2 + 1 |
| chacha | 2 | 2 |
| err | 2 + 1 + 2 | 2 + 1 + 2 |
| pka | 2 + 2 + 2 + 2 | 1 + 2 + 2 + 2 |
| drbg | 2 | 2 |

The SA rows are drawn with `python3 dv/mutants/draw.py sa` once the SA unit tests pass. Before that
draw, the SA entry of `UNIT_TESTS` in `draw.py` should name a focused pytest node. `arr_aes_iter`
is only used by the SA key expansion, so its lines belong to the SA draw.

The hash cluster's requester merge (`arr_hash_requests`) and the SA engine's HMAC state requester
(`arr_sa_hmac`) came later as new modules and add one control and one data row each, drawn with
`--files` and `--rows 1 1`. The requester is tested with the cluster, so its rows name
`test_hash_sa`. Row m31 left the table when its line in `arr_hash_dispatch` was rewritten, and
m55 replaced it in the hash share. The data row drawn for `arr_sa_hmac` (m59, an encoding of its
step enum) did not build and left, and a new draw picks the same line, so that module keeps only
its control row. Row m32 follows a rename in `arr_hash_core` (the carry-save helper's local
`result` became `sum_carry`, because it hid the cluster's `result` instance once the cluster was
linted inside `arr_top`), and its fault is unchanged.

When the victim buffer gained its scrub port and injection and the error manager its victim
result port, each module added one control and one data row, drawn with `draw.py sa --files
rtl/sa/arr_sa_victim.sv --rows 1 1` and `draw.py err --files rtl/err/arr_err.sv --rows 3 2`
(`arr_err` already had three rows). The victim rows name the SA recovery cases that write
back, flush and scrub (`TESTS` in `draw.py`).

Later rows came the same way. The HMAC framer's AES pass (`arr_esp_hmac_aes`) added m87 and
m88, the SA tag and poison RAMs, the error manager and the scheduler's reorder walker m89 to
m96. Three rows left the table with their lines: m28 (a phase sum in the SA key schedule that
the iterative AES core no longer has), m72 (the victim buffer's old wait of an open mark behind
every write-back, which the mark stream replaced) and m88. Row m88 moved the AES pass's
result-queue limit. It survived, because every result in a lane or in the result queue belongs
to a block still in the pass queue and the queues are equally deep, so the pass queue's room
check always stopped a block first. eqy could not show this (its `sat` strategy cuts the
design at the changed signal), so the redundant check was removed and the checker asserts
instead that the result queue never overfills.

When the AES pass's chains moved into their own module (`arr_esp_hmac_chains`), m103 to
m106 were drawn on it with `draw.py esp --files rtl/esp/arr_esp_hmac_chains.sv --rows 2 2`
and run against `cbc_outbound_iv_drbg`, the shortest outbound CBC case. Row m105 reports a
free chain when all 28 are taken, so a packet opens over a live chain. It survived that
case, which never fills the chains, and names `cbc_outbound_28_chains` instead, which must
see all 28 chains taken at once. Rows m104 and m106 stop the intake at the first CBC packet,
and their kill comes from the 200,000-cycle limit of the testbench's job wait, so on a busy
machine they need `--timeout 3600`.
Row m39 (waived) left with its line, when the commit's tail table moved into a RAM and the
link test became `link_valid && link_behind`.
Row m23 left because it no longer builds: its new text named the iterative AES core's
`first_round`, which the core lost when its round key moved into a register. Row m24 follows its
line, which the SA repair's state-only write split in two, and keeps its fault on the repair
step's term.

## Survivors

A survivor gets a new focused test in its unit's tests, and the row then names that test. A
survivor that cannot change behaviour is checked with eqy against the original module, for example
`python3 dv/mutants/equiv.py m02 -G NUM_RINGS=4`. The script reads both trees with `read_slang`
from the whole design's file list without the checkers, flattens them and runs the `sat` strategy. The run folder is
`build/mutants/<id>/equiv/`. With `--engine induct` it runs `equiv_make`, `equiv_simple` and
`equiv_induct` in Yosys instead and asserts that no `$equiv` cell is left unproven (log in
`build/mutants/<id>/equiv.log`).
