"""Unit netlists of make synth and the helpers both gate-level checks share."""

import os
import re
import subprocess
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
PLATFORM = FLOW_HOME / "platforms" / "asap7"
CELL_MODELS = PLATFORM / "verilog" / "stdcell"
MACRO_MODELS = sorted((REPO / "rtl" / "common" / "macros").glob("fakeregfile_*.sv"))

# Every unit arr_top instantiates (arr_aes_lane twice, from one netlist)
UNITS = [
    "arr_host",
    "arr_sched",
    "arr_dma",
    "arr_sa",
    "arr_esp",
    "arr_aes_lane",
    "arr_chacha_lane",
    "arr_hash",
    "arr_pka",
    "arr_drbg",
    "arr_err",
]

# Handshakes, interrupts, error and status strobes, by the last word of the port name
CONTROL_PORT = re.compile(r"_(valid|ready|error|busy|idle|tick|release|reset|load|loaded|zeroize|"
                          r"instantiated|failed|applied|room)$")
CLOCK = "clk"
RESETS = ("rst_n", "core_rst_n")

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*)\s*;")
CELL_LINE = re.compile(r"^\s+(\w+_ASAP7_75t_[RLS]|fakeregfile_\w+)\s")


class NetlistError(Exception):
    pass


def control_outputs(outputs):
    """Output names that must be known out of reset. A payload beside a valid may stay unknown
    while the valid is low, and that includes a flag such as sched_host_slot_release beside
    sched_host_slot_valid, or sa_esp_state_error beside the read response sa_esp_state_rd_valid,
    which the name alone would take for a strobe."""
    names = set(outputs)
    control = []
    for name in outputs:
        stem, _, word = name.rpartition("_")
        if not CONTROL_PORT.search(name):
            continue
        if word not in ("valid", "ready") and (f"{stem}_valid" in names or f"{stem}_rd_valid" in names):
            continue
        control.append(name)
    return control


def netlist_path(syn_root, unit):
    """The flow's synthesized netlist of one unit. 1_synth.v where the flow writes it,
    otherwise 1_2_yosys.v, which is what 1_synth.odb is read from."""
    base = Path(syn_root) / unit / "results" / "asap7" / unit / "base"
    for name in ("1_synth.v", "1_2_yosys.v"):
        path = base / name
        if path.exists():
            return path
    raise NetlistError(f"no netlist under {base}")


def read_netlist(path, unit):
    """Ports of the unit's module and the cell count of the whole netlist.

    The flow writes the netlist in one go at the end of synthesis, so a file that does not
    end in endmodule is still being written."""
    with open(path, "rb") as netlist:
        netlist.seek(max(0, path.stat().st_size - 64))
        if not netlist.read().rstrip().endswith(b"endmodule"):
            raise NetlistError(f"{path} is incomplete")

    ports = []
    cells = {}
    in_unit = False
    header = re.compile(r"^module\s+" + re.escape(unit) + r"\s*\(")
    with open(path) as netlist:
        for line in netlist:
            if in_unit:
                match = PORT_LINE.match(line)
                if match:
                    direction, high, low, name = match.groups()
                    width = abs(int(high) - int(low)) + 1 if high is not None else 1
                    ports.append((direction, name, width))
                    continue
                if line.startswith("endmodule"):
                    in_unit = False
            elif header.match(line):
                in_unit = True
            match = CELL_LINE.match(line)
            if match:
                cells[match.group(1)] = cells.get(match.group(1), 0) + 1
    if not ports:
        raise NetlistError(f"module {unit} has no ports in {path}")
    names = [name for _, name, _ in ports]
    if CLOCK not in names or "rst_n" not in names:
        raise NetlistError(f"module {unit} has no clk or rst_n")
    return ports, cells


def memory_available_gib():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 2**20
    return 0.0


def wait_for_memory(needed_gib, limit_seconds, log):
    """Wait until needed_gib is available, since other flow runs share the machine."""
    start = time.monotonic()
    while memory_available_gib() < needed_gib:
        if time.monotonic() - start > limit_seconds:
            return False
        log(f"waiting for {needed_gib} GiB, {memory_available_gib():.1f} GiB available")
        time.sleep(30)
    return True


def run_measured(command, log_path, timeout, cwd=None, env=None):
    """Run command with its output in log_path. Returns (exit code, seconds, peak GiB); the
    exit code is None on a time-out."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd, env=env,
                                   start_new_session=True)
        code = None
        peak = 0
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                peak = usage.ru_maxrss
                break
            if time.monotonic() - start > timeout:
                os.killpg(process.pid, 9)
                _, status, usage = os.wait4(process.pid, 0)
                peak = usage.ru_maxrss
                break
            time.sleep(0.5)
        process.returncode = code
    # ru_maxrss is in KiB and covers the largest single process of the command
    return code, time.monotonic() - start, max(peak, 0) / 2**20
