"""Tables of the arr_top_probe counts in a simulation log: python3 probe_report.py LOG [WINDOW ...]"""

import re
import sys

STREAMS = ["desc", "hdr", "sa", "lane0", "lane1", "lane2", "pka", "cq", "msg", "drbg"]

# Bit order of the probe's valid and ready vectors in arr_top_probe.sv
LINKS = (
    ["host>sched desc", "sched>sa req", "sched>esp job", "sa>esp hit", "sa>sched done", "esp>sched done",
     "sched>host retire", "fetch>parse", "parse>dispatch", "dispatch>select",
     "select>ingress0", "select>ingress1", "esp>lane0 block", "esp>lane1 block",
     "lane0>esp block", "lane1>esp block", "ingress0>egress0", "ingress1>egress1",
     "egress0>done", "egress1>done"]
    + [f"{stream} {kind}" for kind in ("rd_cmd", "rd_data", "wr_cmd", "wr_data", "wr_resp") for stream in STREAMS]
    + ["dma aw", "dma w", "dma b", "dma ar", "dma r", "port aw", "port w", "port b", "port ar", "port r"]
)

LEVELS = [
    "desc reads in flight", "hdr reads in flight", "sa reads in flight", "lane0 reads in flight",
    "lane1 reads in flight", "cq reads in flight", "msg reads in flight",
    "desc beats credited", "hdr beats credited", "sa beats credited", "lane0 beats credited",
    "lane1 beats credited", "hdr beats stored", "lane0 beats stored", "lane1 beats stored",
]


def parse(text):
    windows = {}
    current = None
    for line in text.splitlines():
        found = re.search(r"PROBE (window|link|level) (.*)", line)
        if not found:
            continue
        kind = found.group(1)
        values = [int(value) for value in found.group(2).split() if value.isdigit()]
        if kind == "window":
            current = windows.setdefault(values[0], {"cycles": values[1], "links": {}, "levels": {}})
        elif kind == "link":
            current["links"][values[0]] = values[1:]
        else:
            current["levels"][values[0]] = values[1:]
    return windows


def report(window, number):
    cycles = window["cycles"]
    print(f"window {number}: {cycles} cycles")
    print(f"{'interface':22} {'transfer':>9} {'stalled':>9} {'starved':>9} {'xfer/cyc':>9}")
    for index, (transfers, stalls, starves) in sorted(window["links"].items()):
        if transfers or stalls:
            print(f"{LINKS[index]:22} {transfers:9d} {stalls:9d} {starves:9d} {transfers / cycles:9.3f}")
    print(f"{'level':22} {'mean':>9} {'max':>9}")
    for index, (total, peak) in sorted(window["levels"].items()):
        if peak:
            print(f"{LEVELS[index]:22} {total / cycles:9.1f} {peak:9d}")
    print()


if __name__ == "__main__":
    windows = parse(open(sys.argv[1]).read())
    chosen = [int(value) for value in sys.argv[2:]] or sorted(windows)
    for number in chosen:
        report(windows[number], number)
