#!/usr/bin/env python3
"""Each unit's synthesized netlist in Icarus from X through reset, every control output checked."""

import argparse
import shutil
import sys
from pathlib import Path

from gate_netlists import (CELL_MODELS, CLOCK, MACRO_MODELS, RESETS, UNITS, NetlistError,
                           control_outputs, netlist_path, read_netlist, run_measured, wait_for_memory)


def idle_value(name, width):
    """Readies are held high, so a unit that offers nothing is never stalled. Every other input
    (valids, strobes, payloads) is held low."""
    value = (1 << width) - 1 if name.endswith("_ready") else 0
    return f"{width}'h{value:x}"


def testbench(unit, ports, reset_cycles, check_cycles):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    control_names = control_outputs([name for name, _ in outputs])
    control = [(name, width) for name, width in outputs if name in control_names]
    data = [(name, width) for name, width in outputs if name not in control_names]
    resets = [name for name, _ in inputs if name in RESETS]

    def declare(kind, name, width):
        return f"  {kind} {f'[{width - 1}:0] ' if width > 1 else ''}{name};"

    lines = ["`timescale 1ns/10ps", "module gate_reset_tb;", ""]
    lines += [declare("reg", name, width) for name, width in inputs]
    lines += [declare("wire", name, width) for name, width in outputs]
    lines += [f"  reg seen_{index};" for index in range(len(control))]
    lines += ["  integer cycle;", "  integer unknown;", ""]

    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines += [f"  {unit} dut (", connections, "  );", ""]

    lines += ["  initial begin", f"    {CLOCK} = 1'b0;", f"    forever #1 {CLOCK} = ~{CLOCK};", "  end", ""]

    lines += ["  task check_control;", "    begin"]
    for index, (name, _) in enumerate(control):
        lines += [
            f"      if (((^{name}) === 1'bx) && !seen_{index}) begin",
            f"        seen_{index} = 1'b1;",
            "        unknown = unknown + 1;",
            f'        $display("gate_reset unknown {name} cycle %0d value %b", cycle, {name});',
            "      end",
        ]
    lines += ["    end", "  endtask", ""]

    # Reset falls at time 0, an event from X, so the asynchronous resets act before the
    # first edge. It rises at a falling edge, half a period clear of the flops' sampling.
    lines += ["  initial begin"]
    lines += [f"    {name} = {idle_value(name, width)};" for name, width in inputs
              if name != CLOCK and name not in RESETS]
    lines += [f"    {name} = 1'b0;" for name in resets]
    lines += [f"    seen_{index} = 1'b0;" for index in range(len(control))]
    lines += ["    unknown = 0;", "    cycle = 0;",
              f"    repeat ({reset_cycles}) @(posedge {CLOCK});", f"    @(negedge {CLOCK});"]
    lines += [f"    {name} = 1'b1;" for name in resets]
    lines += [f"    for (cycle = 1; cycle <= {check_cycles}; cycle = cycle + 1) begin",
              f"      @(negedge {CLOCK});", "      check_control;", "    end"]
    for name, _ in data:
        lines += [f'    if ((^{name}) === 1\'bx) $display("gate_reset data_unknown {name}");']
    lines += [f'    $display("gate_reset checked {len(control)} control outputs, {len(data)} data outputs");',
              '    $display("gate_reset done %0d", unknown);', "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines), [name for name, _ in control]


def check_unit(unit, args, log):
    """One unit: returns (passed, row of figures)."""
    row = {"unit": unit}
    try:
        netlist = netlist_path(args.netlists, unit)
        ports, cells = read_netlist(netlist, unit)
    except NetlistError as problem:
        row["result"] = f"FAIL ({problem})"
        return False, row
    row["netlist"] = netlist.name
    row["cells"] = sum(cells.values())

    work = Path(args.work) / unit
    work.mkdir(parents=True, exist_ok=True)
    source, control = testbench(unit, ports, args.reset_cycles, args.check_cycles)
    (work / "gate_reset_tb.v").write_text(source)
    log(f"{unit}: {row['cells']} cells in {netlist}, {len(control)} control outputs: {' '.join(control)}")
    if not control:
        row["result"] = "FAIL (no control outputs found)"
        return False, row

    # iverilog took 2 GiB for the 207,000 cells of arr_sched
    needed = max(args.min_memory, round(row["cells"] * 12e-6, 1))
    if row["cells"] > args.large_cells and not wait_for_memory(needed, args.memory_wait, log):
        row["result"] = f"FAIL (not run, under {needed} GiB available)"
        return False, row

    cell_models = sorted(CELL_MODELS.glob("*RVT*.v")) + [CELL_MODELS / "empty.v"]
    compile_command = ["iverilog", "-g2012", "-s", "gate_reset_tb", "-o", str(work / "gate_reset.vvp"),
                       str(work / "gate_reset_tb.v"), str(netlist)]
    compile_command += [str(path) for path in cell_models + MACRO_MODELS]
    code, seconds, peak = run_measured(compile_command, work / "compile.log", args.compile_timeout)
    row["compile_s"], row["compile_gib"] = round(seconds), round(peak, 2)
    if code != 0:
        reason = "time-out" if code is None else f"exit {code}, see {work / 'compile.log'}"
        row["result"] = f"FAIL (iverilog {reason})"
        return False, row

    code, seconds, peak = run_measured(["vvp", "-n", str(work / "gate_reset.vvp")], work / "run.log",
                                       args.run_timeout, cwd=work)
    row["run_s"], row["run_gib"] = round(seconds), round(peak, 2)
    if code is None:
        row["result"] = "FAIL (vvp time-out)"
        return False, row

    output = (work / "run.log").read_text(errors="replace").splitlines()
    done = [line for line in output if line.startswith("gate_reset done ")]
    unknown = [line.split()[2] for line in output if line.startswith("gate_reset unknown ")]
    data_unknown = [line.split()[2] for line in output if line.startswith("gate_reset data_unknown ")]
    row["data_unknown"] = len(data_unknown)
    if code != 0 or len(done) != 1 or int(done[0].split()[2]) != len(unknown):
        row["result"] = f"FAIL (vvp exit {code}, output not as expected, see {work / 'run.log'})"
        return False, row
    if unknown:
        row["result"] = "FAIL (unknown: " + " ".join(unknown) + ")"
        return False, row
    row["result"] = "pass"
    return True, row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlists", required=True, help="make synth's syn folder, holding one folder per unit")
    parser.add_argument("--work", required=True)
    parser.add_argument("--units", nargs="+", default=UNITS)
    parser.add_argument("--reset-cycles", type=int, default=16)
    # Several hundred cycles, so the outputs are also watched during the table scans that
    # some units (the SA cache, for one) run after reset
    parser.add_argument("--check-cycles", type=int, default=300)
    parser.add_argument("--compile-timeout", type=int, default=3600)
    parser.add_argument("--run-timeout", type=int, default=3600)
    parser.add_argument("--large-cells", type=int, default=100000)
    parser.add_argument("--min-memory", type=float, default=8.0)
    parser.add_argument("--memory-wait", type=int, default=1800)
    args = parser.parse_args()

    def log(text):
        print(f"gate-reset: {text}", flush=True)

    missing = [tool for tool in ("iverilog", "vvp") if not shutil.which(tool)]
    if missing:
        print(f"gate-reset FAIL: {' '.join(missing)} not on PATH")
        return 1

    rows = []
    failed = []
    for unit in args.units:
        passed, row = check_unit(unit, args, log)
        rows.append(row)
        log(" ".join(f"{key}={value}" for key, value in row.items()))
        if not passed:
            failed.append(unit)

    columns = ["unit", "cells", "netlist", "compile_s", "compile_gib", "run_s", "run_gib", "data_unknown", "result"]
    print("\n" + " | ".join(columns))
    for row in rows:
        print(" | ".join(str(row.get(column, "-")) for column in columns))
    print(f"gate-reset {'pass' if not failed else 'FAIL: ' + ' '.join(failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
