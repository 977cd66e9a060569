#!/usr/bin/env python3
"""Draw one-line RTL mutants for the named units and append them to mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
SEED = "arrowroot-mutants"

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "testcase", "result"]

# Rows per unit as (control, data), weighted by lines of RTL. The first seven units share 30 rows,
# and units that land later add their own.
SHARES = {
    "common": (1, 0),
    "host": (2, 2),
    "sched": (2, 2),
    "dma": (2, 3),
    "aes": (1, 1),
    "esp": (3, 2),
    "sa": (4, 5),
    "hash": (2, 2),
    "chacha": (2, 2),
    "err": (2, 2),
    "pka": (2, 2),
    "drbg": (2, 2),
}

HEADER = [
    "# Deliberate test bugs. Every row is a fault planted by dv/mutants/run.py in a copy of the",
    "# tree under build/mutants/<id>/ and never in the product RTL.",
    "# Rows per unit (control + data): common 1+0, host 2+2, sched 2+2, dma 2+3, aes 1+1, esp 3+2",
    "# and 2+2 for the inbound commit, sa 4+5, hash 2+2, chacha 2+2, err 2+2, pka 2+2, drbg 2+2.",
    "# Each unit's rows are drawn with `draw.py <unit>` once its unit tests pass.",
    "# Rows are only ever added, and a row is removed only when it does not build or its line is",
    "# gone.",
]

COMMON_TEST = "dv/unit/common/test_common.py::test_common"
HOST_TEST = "dv/unit/host/test_host.py::test_host"
SCHED_TEST = "dv/unit/sched/test_sched.py::test_sched_full"
DMA_TEST = "dv/unit/dma/test_dma.py::test_dma"
AES_TEST = "dv/unit/aes/test_aes.py::test_aes_lane"

# Focused test per file: pytest node and cocotb testcases ("-" when the node selects it)
TESTS = {
    "rtl/sa/arr_sa_hmac.sv": ("dv/unit/hash/test_hash.py::test_hash_sa", "-"),
    "rtl/sa/arr_sa_victim.sv": (
        "dv/unit/sa/test_sa.py::test_sa_recovery",
        "victim_buffer_scrub_and_injection,flush_all_with_failing_writebacks,window_error_on_evict"),
    "rtl/sched/arr_sched_wdog.sv": ("dv/unit/sched/test_sched.py::test_sched_small", "engine_watchdog"),
    "rtl/err/arr_err_wdog.sv": (
        "dv/unit/err/test_err.py::test_err", "engine_watchdog_registers,watchdog_limit_tick_and_timeouts"),
    "rtl/err/arr_err_quiesce.sv": ("dv/unit/err/test_err.py::test_err", "ring_quiesce_state"),
    "rtl/common/arr_fifo.sv": (COMMON_TEST, "fifo_random_traffic"),
    "rtl/common/arr_reg_slice.sv": (COMMON_TEST, "slice_random_traffic"),
    "rtl/common/arr_rr_arb.sv": (COMMON_TEST, "arbiter_round_robin"),
    "rtl/common/arr_secded_enc.sv": (COMMON_TEST, "secded_single_and_double"),
    "rtl/common/arr_secded_dec.sv": (COMMON_TEST, "secded_single_and_double"),
    "rtl/common/arr_wrr_arb.sv": (HOST_TEST, "weighted_fairness"),
    "rtl/common/arr_ram_1r1w.sv": (SCHED_TEST, "random_traffic"),
    "rtl/host/arr_host_axil.sv": (
        HOST_TEST, "register_reset_and_access,register_access_first_cycle_after_reset,soft_reset_sequence"),
    "rtl/host/arr_host_global.sv": (
        HOST_TEST, "register_reset_and_access,soft_reset_sequence,block_reset_in_traffic,"
        "interrupt_count_and_timer,keys_sa_interrupt_and_error_capture"),
    "rtl/host/arr_host_rings.sv": (
        HOST_TEST, "fetch_order_across_wrap,in_flight_limit,completion_queue_backpressure,"
        "slot_accounting,ring_stop_and_reset,completion_error_halts_ring"),
    "rtl/host/arr_host_ring.sv": (
        HOST_TEST, "fetch_order_across_wrap,in_flight_limit,completion_queue_backpressure,"
        "slot_accounting,interrupt_count_and_timer,ring_stop_and_reset,completion_error_halts_ring"),
    "rtl/host/arr_host_fetch.sv": (
        HOST_TEST, "fetch_order_across_wrap,weighted_fairness,in_flight_limit,slot_accounting,"
        "descriptor_read_error"),
    "rtl/host/arr_host_msg.sv": (
        HOST_TEST, "completion_queue_backpressure,interrupt_count_and_timer,"
        "completion_error_halts_ring,keys_sa_interrupt_and_error_capture"),
    "rtl/host/arr_host.sv": (
        HOST_TEST, "register_reset_and_access,fetch_order_across_wrap,slot_accounting,"
        "completion_error_halts_ring,keys_sa_interrupt_and_error_capture"),
    "rtl/sched/arr_sched_decode.sv": (SCHED_TEST, "malformed_rules,random_traffic"),
    "rtl/sched/arr_sched_queue.sv": (SCHED_TEST, "ring_independence,random_traffic,slot_exhaustion"),
    "rtl/sched/arr_sched_free_list.sv": (SCHED_TEST, "slot_exhaustion,random_traffic,reset_mid_traffic"),
    "rtl/sched/arr_sched_job_table.sv": (SCHED_TEST, "job_table_errors,reorder_link_errors,random_traffic"),
    "rtl/sched/arr_sched_reorder.sv": (
        SCHED_TEST, "random_traffic,retire_throughput,ring_independence,reorder_link_errors"),
    "rtl/sched/arr_sched_cq_writer.sv": (SCHED_TEST, "cq_errors_and_clear,random_traffic"),
    "rtl/sched/arr_sched.sv": (
        SCHED_TEST, "random_traffic,malformed_rules,ring_independence,reset_mid_traffic"),
    "rtl/dma/arr_dma_burst_gen.sv": (
        DMA_TEST, "read_streams_random,read_long_and_edges,write_long_and_edges,sg_underrun"),
    "rtl/dma/arr_dma_rd_align.sv": (DMA_TEST, "read_streams_random,read_long_and_edges,interleaved_slots"),
    "rtl/dma/arr_dma_wr_pack.sv": (DMA_TEST, "write_streams_random,write_long_and_edges"),
    "rtl/dma/arr_dma_wr_side.sv": (
        DMA_TEST, "write_streams_random,write_long_and_edges,write_bus_errors"),
    "rtl/dma/arr_dma_stream.sv": (
        DMA_TEST, "read_streams_random,interleaved_slots,read_bus_errors,sg_underrun"),
    "rtl/dma/arr_dma_axi.sv": (
        DMA_TEST, "read_streams_random,write_streams_random,read_bus_errors,write_bus_errors"),
    "rtl/dma/arr_dma.sv": (
        DMA_TEST, "read_streams_random,write_streams_random,soft_reset_mid_transfer"),
    "rtl/dma/arr_dma_watchdog.sv": (DMA_TEST, "watchdog_held_responses,read_streams_random"),
    "rtl/common/arr_ram_fifo.sv": (AES_TEST, "gcm_random_backpressure,mixed_gcm_and_cbc"),
    "rtl/esp/arr_esp_hdr_fetch.sv": ("dv/unit/esp/test_esp.py::test_esp[inbound_modes]", "-"),
    "rtl/esp/arr_esp_parse.sv": ("dv/unit/esp/test_esp.py::test_esp[inbound_modes]", "-"),
    "rtl/esp/arr_esp_ingress.sv": ("dv/unit/esp/test_esp.py::test_esp[inbound_modes]", "-"),
    "rtl/esp/arr_esp_egress.sv": ("dv/unit/esp/test_esp.py::test_esp[outbound_modes]", "-"),
    "rtl/esp/arr_esp_packer.sv": ("dv/unit/esp/test_esp.py::test_esp[outbound_modes]", "-"),
    "rtl/esp/arr_esp_replay.sv": ("dv/unit/esp/test_esp.py::test_replay", "-"),
    "rtl/esp/arr_esp_commit.sv": ("dv/unit/esp/test_esp.py::test_replay", "-"),
    "rtl/esp/arr_esp_hmac_aes.sv": ("dv/unit/esp/test_esp.py::test_esp_hmac[cbc_inbound_errors]", "-"),
    "rtl/esp/arr_esp_hmac_chains.sv": ("dv/unit/esp/test_esp.py::test_esp_hmac[cbc_outbound_iv_drbg]", "-"),
    "rtl/common/arr_aes_iter.sv": ("dv/unit/sa/test_sa.py::test_aes_iter", "-"),
    "rtl/sa/arr_sa_engine.sv": ("dv/unit/sa/test_sa.py::test_sa_recovery", "-"),
    "rtl/sa/arr_sa_tags.sv": ("dv/unit/sa/test_sa.py::test_sa_scrub", "-"),
    "rtl/sa/arr_sa_poison.sv": ("dv/unit/sa/test_sa.py::test_sa_scrub", "-"),
    "rtl/sa/arr_sa_events.sv": ("dv/unit/sa/test_sa.py::test_sa_recovery", "-"),
    "rtl/err/arr_err.sv": ("dv/unit/err/test_err.py::test_err", "-"),
    "rtl/common/arr_ecc_ram_1r1w.sv": ("dv/unit/err/test_err.py::test_ecc_ram", "-"),
    "rtl/pka/arr_pka_seq.sv": ("dv/unit/pka/test_pka.py", "-"),
    "rtl/pka/arr_pka_ecc_load.sv": ("dv/unit/pka/test_pka.py::test_pka_ecc_jobs[ecdsa_sign_p256]", "-"),
    "rtl/pka/arr_pka_job_decode.sv": ("dv/unit/pka/test_pka.py::test_pka_jobs", "-"),
    "rtl/pka/arr_pka_mont_column.sv": (
        "dv/unit/pka/test_pka.py::test_pka_datapath", "montgomery_squaring,montgomery_random"),
}
UNIT_TESTS = {
    "aes": (AES_TEST, "gcm_outbound_key_sizes,gcm_inbound_icv,cbc_chains,gcm_random_backpressure"),
    "esp": ("dv/unit/esp/test_esp.py::test_esp[random_traffic]", "-"),
    "sa": ("dv/unit/sa/test_sa.py::test_sa", "-"),
    "hash": ("dv/unit/hash/test_hash.py::test_hash", "-"),
    "chacha": ("dv/unit/chacha/test_chacha.py::test_chacha_lane", "-"),
    "pka": ("dv/unit/pka/test_pka.py::test_pka_datapath", "-"),
    "drbg": ("dv/unit/drbg/test_drbg.py", "-"),
}

# arr_aes_iter is only used by the SA key expansion, so its lines belong to the SA draw
UNIT_FILES = {
    "common": [
        "rtl/common/arr_fifo.sv",
        "rtl/common/arr_reg_slice.sv",
        "rtl/common/arr_rr_arb.sv",
        "rtl/common/arr_secded_enc.sv",
        "rtl/common/arr_secded_dec.sv",
        "rtl/common/arr_wrr_arb.sv",
        "rtl/common/arr_ram_1r1w.sv",
    ],
    "sa": ["rtl/common/arr_aes_iter.sv"],
    "err": ["rtl/err/arr_err.sv", "rtl/common/arr_ecc_ram_1r1w.sv"],
}

CONTROL_NAME = re.compile(
    r"valid|ready|enable|_en\b|state|count|ptr|full|empty|busy|pending|last|grant|req|ack|credit|"
    r"head|tail|push|pop|start|done|stall|hold|idle|flush|sel|index|_cnt"
)
SIZED_LITERAL = re.compile(r"\b(\d+)'([hdb])([0-9a-fA-F_]+)\b")
DECLARATION = re.compile(r"^\s*(logic(?:\s*\[[^\]]+\])*|\w+_t)\s+(\w+)\s*;")
SKIP = re.compile(
    r"^\s*(module|endmodule|import|localparam|parameter|typedef|logic|wire|genvar|for\b|case|"
    r"endcase|always|initial|function|endfunction|default\s*:|\.|`|\)|end\b|begin\b|else\b)"
)


def unit_files(unit):
    if unit in UNIT_FILES and unit != "sa":
        return UNIT_FILES[unit]
    files = sorted(str(path.relative_to(REPO)) for path in (REPO / "rtl" / unit).glob("arr_*.sv"))
    files = [name for name in files if not name.endswith(("_checker.sv", "_pkg.sv"))]
    return files + UNIT_FILES.get(unit, [])


def flip_literal(match):
    width, base, digits = match.groups()
    value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base]) ^ 1
    text = {"h": f"{value:x}", "d": f"{value}", "b": f"{value:b}"}[base].zfill(len(digits))
    return f"{width}'{base}{text}"


def neighbour(code, declarations):
    """Swap a lone right-hand signal for the next one declared with the same type."""
    match = re.search(r"(<=|=)\s*(\w+);$", code)
    if not match or match.group(2) not in declarations:
        return None
    name = match.group(2)
    kind = declarations[name]
    same = [other for other, other_kind in declarations.items() if other_kind == kind]
    if len(same) < 2:
        return None
    other = same[(same.index(name) + 1) % len(same)]
    if re.search(rf"\b{other}\b", code):
        return None
    return code[: match.start(2)] + other + code[match.end(2):]


def operators(code, in_reset, declarations):
    """Every applicable fault of the fixed list, as (operator, new code)."""
    found = []
    condition = re.match(r"^(\s*(?:end else )?if )\((.*)\)( begin)$", code)
    if condition and "rst_n" not in code:
        head, expression, tail = condition.groups()
        found.append(("negate_condition", f"{head}(!({expression})){tail}"))
        if re.fullmatch(r"\w+", expression):
            found.append(("enable_tied", f"{head}(1'b1){tail}"))
    if in_reset:
        for old, new in (("'0;", "'1;"), ("1'b0;", "1'b1;"), ("1'b1;", "1'b0;")):
            if code.endswith("<= " + old):
                found.append(("reset_value_flipped", code[: -len(old)] + new))
        return found
    for name, old, new in (
        ("and_to_or", " && ", " || "),
        ("or_to_and", " || ", " && "),
        ("eq_to_ne", " == ", " != "),
        ("ne_to_eq", " != ", " == "),
        ("lt_to_le", " < ", " <= "),
        ("gt_to_ge", " > ", " >= "),
        ("ge_to_gt", " >= ", " > "),
        ("xor_to_or", " ^ ", " | "),
        ("bitand_to_or", " & ", " | "),
        ("bitor_to_and", " | ", " & "),
        ("shift_reversed", " << ", " >> "),
    ):
        if old in code:
            found.append((name, code.replace(old, new, 1)))
    increment = re.search(r" ([+-]) 1('b1|'d1)?\b", code)
    if increment:
        opposite = "-" if increment.group(1) == "+" else "+"
        found.append(("increment_reversed", code[: increment.start(1)] + opposite + code[increment.end(1):]))
        found.append(("increment_removed", code[: increment.start()] + code[increment.end():]))
    if SIZED_LITERAL.search(code):
        found.append(("constant_bit_flipped", SIZED_LITERAL.sub(flip_literal, code, count=1)))
    inverted = re.search(r"~(\w)", code)
    if inverted:
        found.append(("inversion_removed", code[: inverted.start()] + code[inverted.start() + 1:]))
    swapped = neighbour(code, declarations)
    if swapped:
        found.append(("neighbour_signal", swapped))
    return [(name, new) for name, new in found if new != code]


def candidates(path):
    """(line number, class, operator, old, new) for every mutable line of one file."""
    lines = (REPO / path).read_text().splitlines()
    declarations = {}
    for text in lines:
        match = DECLARATION.match(text.split("//")[0])
        if match:
            declarations[match.group(2)] = re.sub(r"\s+", "", match.group(1))
    rows = []
    in_header = False
    reset_depth = 0
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0].rstrip()
        if re.match(r"^\s*module\b", code):
            in_header = True
        if in_header:
            if re.match(r"^\s*\);", code):
                in_header = False
            continue
        for token in re.findall(r"\b(?:begin|end)\b", code) if reset_depth else []:
            reset_depth += 1 if token == "begin" else -1
            if reset_depth == 0:
                break
        if re.match(r"^\s*if \(!rst_n\) begin$", code):
            reset_depth = 1
            continue
        if not code.strip() or "unused" in code:
            continue
        if SKIP.match(code) and not re.match(r"^\s*(end else )?if \(", code):
            continue
        target = re.match(r"^\s*(?:assign\s+)?([\w.\[\]]+)\s*(<=|=)", code)
        control_target = bool(target and CONTROL_NAME.search(target.group(1)))

        # Reset-value faults on control registers only
        if reset_depth and not control_target:
            continue
        found = operators(code, reset_depth > 0, declarations)
        if not found:
            continue
        control = control_target or re.search(r"\bif \(| \? ", code)
        digest = int(hashlib.sha256(f"{SEED}:{path}:{number}".encode()).hexdigest(), 16)
        operator, new = found[digest % len(found)]
        rows.append((number, "control" if control else "data", operator, text, text.replace(code, new, 1)))
    return rows


def shuffle(items, count, label):
    """Pick count items with GNU shuf and a random source derived from the fixed seed."""
    if not items or count <= 0:
        return []
    with tempfile.NamedTemporaryFile() as source:
        block = hashlib.sha256(f"{SEED}:{label}".encode()).digest()
        for _ in range(8192):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return result.stdout.split()


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or text.startswith("id\t") or not text.strip():
            continue
        rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", choices=sorted(SHARES))
    parser.add_argument("--files", nargs="+", help="new modules of the unit, drawn past its share")
    parser.add_argument("--rows", nargs=2, type=int, metavar=("CONTROL", "DATA"), default=(2, 2),
                        help="rows to draw from --files")
    arguments = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    added = []
    for unit in arguments.units:
        present = [row for row in rows if row["unit"] == unit]
        files = unit_files(unit)
        shares = SHARES[unit]
        label = unit
        if arguments.files:
            files = arguments.files
            shares = arguments.rows
            present = [row for row in present if row["file"] in files]
            label = f"{unit}:{','.join(files)}"
        pool = {"control": {}, "data": {}}
        for path in files:
            for number, kind, operator, old, new in candidates(path):
                if (path, str(number)) not in taken:
                    pool[kind][f"{path}:{number}"] = (path, number, kind, operator, old, new)
        for kind, share in zip(("control", "data"), shares):
            wanted = share - sum(1 for row in present if row["class"] == kind)
            for key in shuffle(sorted(pool[kind]), wanted, f"{label}:{kind}"):
                path, number, kind, operator, old, new = pool[kind][key]
                test, testcase = TESTS.get(path, UNIT_TESTS.get(unit, (None, None)))
                added.append({
                    "id": f"m{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                    "class": kind, "operator": operator, "old": old, "new": new,
                    "test": test, "testcase": testcase, "result": "not run",
                })
                next_id += 1

    lines = [] if rows else HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in added]
    with TABLE.open("a") as table:
        table.write("\n".join(lines) + "\n" if lines else "")
    print(f"{len(added)} rows added to {TABLE.relative_to(REPO)}", file=sys.stderr)


if __name__ == "__main__":
    main()
