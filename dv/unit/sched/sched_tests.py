"""Scheduler unit tests: host, SA lookup, engine and CQ memory models around arr_sched."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import sched_model as model

NUM_RINGS = int(os.environ.get("SCHED_NUM_RINGS", "64"))
NUM_JOBS = int(os.environ.get("SCHED_NUM_JOBS", "256"))
NUM_DONE_SRC = 4
LONG = os.environ.get("ARR_LONG") == "1"
SEED_OFFSET = int(os.environ.get("SCHED_SEED", "0"))
ST_TIMEOUT = 9
UNIT_ESP, UNIT_PKA, UNIT_DRBG = 4, 8, 9


class Job:
    def __init__(self, ring, desc_index, cookie, cq_addr, phase, data, handling):
        self.ring = ring
        self.desc_index = desc_index
        self.cookie = cookie
        self.cq_addr = cq_addr
        self.phase = phase
        self.data = data
        self.handling = handling
        self.slot = None
        self.esp_cycle = None
        self.present_cycle = None
        self.requested = False
        self.result = None
        if handling[0] == "immediate":
            self.result = (handling[1], 0, 0, 0)
        self.retired = False
        self.sent_result = None
        self.timed_out = False
        self.late_done_taken = False

    @property
    def is_esp(self):
        return self.handling[0] == "lookup" and self.handling[1] in (model.SA_OP_ESP_OUT, model.SA_OP_ESP_IN)


class Ring:
    def __init__(self, index, rng, cq_entries):
        self.index = index
        self.cq_base = 0x1000_0000 + index * 0x10_0000 + rng.randrange(0, 0x1000, 64)
        self.cq_entries = cq_entries
        self.size = 1 << 16
        self.reset_pointers()
        self.pending = collections.deque()  # jobs not yet retired, fetch order
        self.writes = collections.deque()  # CQ writes seen, awaiting their retire
        self.halted = False
        self.clear_pending = False

    def reset_pointers(self):
        self.next_index = 0
        self.cq_pos = 0
        self.passes = 1

    def next_cq(self):
        addr = self.cq_base + 16 * self.cq_pos
        phase = self.passes & 1
        self.cq_pos += 1
        if self.cq_pos == self.cq_entries:
            self.cq_pos = 0
            self.passes += 1
        return addr, phase


RESET_LOW_OUTPUTS = (
    "sched_host_desc_ready",
    "sched_host_retire_valid",
    "sched_sa_req_valid",
    "sched_esp_job_valid",
    "sched_pka_job_valid",
    "sched_drbg_job_valid",
    "sched_engine_done_ready",
    "sched_dma_wr_cmd_valid",
    "sched_dma_wr_data_valid",
    "sched_dma_wr_resp_ready",
    "sched_host_err_valid",
    "sched_err_engine_timeout_valid",
    "sched_err_timeout_report_valid",
    "sched_err_fault_report_valid",
    "sched_err_halt_valid",
    "sched_host_slot_valid",
)


def check_reset_outputs(dut):
    for name in RESET_LOW_OUTPUTS:
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"


class Env:
    """Cycle-based models. Every DUT output comes from a flop, so we read outputs and
    drive inputs at the falling edge and count a handshake for the next rising edge."""

    def __init__(self, dut, seed, **knobs):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.knobs = dict(
            desc_rate=0.7,
            fault_rate=0.2,
            sa_ready=0.7,
            drbg_ready=0.3,
            pka_ready=0.3,
            done_delay=(0, 40),
            done_rate=0.8,
            cmd_ready=0.7,
            data_ready=0.7,
            resp_delay=(1, 30),
            resp_error=0.0,
            hold_done=False,
            hold_cq=False,
            ring_limit=32,
            rings=NUM_RINGS,
            slow_delay=0,
            wdog_tick=0,
            wdog_limits=(0, 0, 0, 0, 0),
            wdog_slow_rate=0.0,
        )
        self.knobs.update(knobs)
        ring_count = self.knobs["rings"]
        self.rings = [Ring(r, self.rng, self.rng.choice([4, 8, 16, 64, 1024])) for r in range(ring_count)]
        self.busy_slots = 0
        self.sent = 0
        self.retired = 0
        self.to_send = 0
        self.script = collections.deque()
        self.host_current = None
        self.lookup_order = collections.deque()
        self.esp_order = collections.deque()
        self.drbg_order = collections.deque()
        self.pka_order = collections.deque()
        self.slots = {}
        self.done_queues = [collections.deque() for _ in range(NUM_DONE_SRC)]
        self.done_current = [None] * NUM_DONE_SRC
        self.held_done = []
        self.cq_cmds = collections.deque()
        self.resp_queue = collections.deque()
        self.resp_current = None
        self.clear_request = None
        self.errors_expected = 0
        self.err_events = []
        self.stats = collections.Counter()
        self.write_sizes = collections.Counter()
        self.retire_cycles = []
        self.make_job_weights = None
        self.first_ready = None
        self.accept_cycles = []
        self.slow_job = None
        self.hit_queue = collections.deque()
        self.timeout_reports = []
        self.engine_timeouts = 0
        self.expected_reports = []
        self.timed_out_jobs = []
        self.slot_events = collections.Counter()

    # Reset and start
    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(3):
            await FallingEdge(dut.clk)
            check_reset_outputs(dut)
        dut.rst_n.value = 1

        # The host may present a descriptor from the first cycle after reset
        released = self.cycle
        self.first_ready = None
        while self.first_ready is None:
            await self.step()
            assert self.cycle - released < NUM_JOBS + 20, "free list never came up"
        self.stats["init_cycles"] = self.first_ready - released

    def idle_inputs(self):
        dut = self.dut
        dut.host_sched_desc_valid.value = 0
        dut.host_sched_desc.value = 0
        dut.host_sched_ring_clear_valid.value = 0
        dut.host_sched_ring_clear_ring.value = 0
        dut.err_sched_scrub_valid.value = 0
        dut.err_sched_scrub_addr.value = 0
        dut.err_sched_inject_info_valid.value = 0
        dut.err_sched_inject_result_valid.value = 0
        dut.err_sched_inject_link_valid.value = 0
        dut.err_sched_inject.value = 0
        dut.err_sched_timeout_valid.value = 0
        dut.err_sched_timeout_job.value = 0
        dut.sa_sched_hit_valid.value = 0
        dut.sa_sched_hit_job.value = 0
        dut.err_sched_wdog_tick.value = 0
        dut.err_sched_wdog_limit.value = 0
        dut.sa_sched_req_ready.value = 0
        dut.drbg_sched_job_ready.value = 0
        dut.pka_sched_job_ready.value = 0
        dut.engine_sched_done_valid.value = 0
        dut.engine_sched_done.value = 0
        dut.dma_sched_wr_cmd_ready.value = 0
        dut.dma_sched_wr_data_ready.value = 0
        dut.dma_sched_wr_resp_valid.value = 0
        dut.dma_sched_wr_resp.value = 0

    # Host: descriptor source
    def make_job(self, ring, data=None):
        rng = self.rng
        cookie = rng.getrandbits(32)
        fault = None
        if data is None:
            data, fault = model.random_descriptor(rng, cookie, self.knobs["fault_rate"], self.make_job_weights)
        handling = model.classify(data, fault == "fetch_error")
        if fault is not None:
            assert handling == ("immediate", model.ST_MALFORMED) or fault == "fetch_error", (fault, handling)
            self.stats["fault_" + fault] += 1
        cookie = int.from_bytes(data[4:8], "little")
        addr, phase = ring.next_cq()
        job = Job(ring.index, ring.next_index, cookie, addr, phase, data, handling)
        ring.next_index = (ring.next_index + 1) % ring.size
        self.stats["opcode_%02x" % data[0]] += 1
        return job

    def ring_can_take(self, ring):
        limit = min(self.knobs["ring_limit"], ring.cq_entries)
        return not ring.halted and not ring.clear_pending and len(ring.pending) < limit

    def host_step(self, ready):
        dut = self.dut
        if self.host_current is None:
            job = None
            if self.script:
                ring_index, data = self.script[0]
                ring = self.rings[ring_index]
                if self.busy_slots < NUM_JOBS and self.ring_can_take(ring):
                    self.script.popleft()
                    job = self.make_job(ring, data)
            elif self.to_send > 0 and self.busy_slots < NUM_JOBS and self.rng.random() < self.knobs["desc_rate"]:
                ring = self.rng.choice(self.rings)
                if self.ring_can_take(ring):
                    job = self.make_job(ring)
                    self.to_send -= 1
            if job is not None:
                self.host_current = job
                self.busy_slots += 1
                self.rings[job.ring].pending.append(job)
        if self.host_current is not None:
            job = self.host_current
            word = int.from_bytes(job.data, "little")
            dut.host_sched_desc.value = model.FETCH_DESC.pack(
                desc=word,
                ring=job.ring,
                desc_index=job.desc_index,
                cq_addr=job.cq_addr,
                cq_phase=job.phase,
                fetch_error=int(job.handling == ("immediate", model.ST_BUS_ERROR)),
            )
            dut.host_sched_desc_valid.value = 1
            if ready:
                self.accept(job)
                self.host_current = None
        else:
            dut.host_sched_desc_valid.value = 0

    def accept(self, job):
        self.sent += 1
        self.accept_cycles.append(self.cycle)
        if job.handling[0] == "lookup":
            self.lookup_order.append(job)
            if job.is_esp:
                self.esp_order.append(job)
        elif job.handling[0] == "drbg":
            self.drbg_order.append(job)
        elif job.handling[0] == "pka":
            self.pka_order.append(job)
            self.stats["pka_routed"] += 1

    # SA lookup sink and engines
    def esp_monitor(self):
        dut = self.dut
        if not int(dut.sched_esp_job_valid.value):
            return
        assert self.esp_order, "ESP job written without an ESP descriptor"
        job = self.esp_order.popleft()
        slot = int(dut.sched_esp_job_id.value)
        fields = model.ESP_JOB.unpack(int(dut.sched_esp_job.value))
        expected = model.esp_fields(job.data, job.ring)
        assert fields == expected, f"esp_job for ring {job.ring} index {job.desc_index}: {fields} != {expected}"
        self.bind_slot(job, slot)
        job.esp_cycle = self.cycle

    def bind_slot(self, job, slot):
        assert slot < NUM_JOBS, f"slot {slot} out of range"
        if job.slot is not None:
            assert job.slot == slot, f"job moved from slot {job.slot} to {slot}"
            return
        other = self.slots.get(slot)
        assert other is None, (
            f"slot {slot} given to ring {job.ring} index {job.desc_index} "
            f"while held by ring {other.ring} index {other.desc_index}"
        )
        self.slots[slot] = job
        job.slot = slot

    def sa_step(self):
        dut = self.dut
        ready = self.rng.random() < self.knobs["sa_ready"]
        valid = int(dut.sched_sa_req_valid.value)
        if valid:
            request = model.SA_REQ.unpack(int(dut.sched_sa_req.value))
            assert self.lookup_order, f"lookup request {request} without a lookup descriptor"
            job = self.lookup_order[0]
            if job.present_cycle is None:
                job.present_cycle = self.cycle
                if job.is_esp:
                    assert job.esp_cycle is not None and job.esp_cycle <= self.cycle, "lookup request ahead of its esp_job"
            if ready:
                self.lookup_order.popleft()
                self.check_request(job, request)
                self.schedule_done(job)
                if self.knobs["wdog_tick"] and job.is_esp:
                    self.hit_queue.append((self.cycle + 2, job.slot))
        dut.sa_sched_req_ready.value = int(ready)

    def drbg_step(self):
        dut = self.dut
        ready = self.rng.random() < self.knobs["drbg_ready"]
        if int(dut.sched_drbg_job_valid.value):
            fields = model.DRBG_JOB.unpack(int(dut.sched_drbg_job.value))
            assert self.drbg_order, f"drbg job {fields} without a drbg descriptor"
            if ready:
                job = self.drbg_order.popleft()
                _, byte_count, dst_addr = job.handling
                self.bind_slot(job, fields["job"])
                expected = {"job": job.slot, "ring": job.ring, "byte_count": byte_count, "dst_addr": dst_addr}
                assert fields == expected, f"drbg job ring {job.ring} index {job.desc_index}: {fields} != {expected}"
                job.requested = True
                self.stats["drbg_jobs"] += 1
                self.schedule_done(job)
        dut.drbg_sched_job_ready.value = int(ready)

    def pka_step(self):
        dut = self.dut
        ready = self.rng.random() < self.knobs["pka_ready"]
        if int(dut.sched_pka_job_valid.value):
            fields = model.PKA_JOB.unpack(int(dut.sched_pka_job.value))
            assert self.pka_order, f"pka job {fields} without a pk descriptor"
            if ready:
                job = self.pka_order.popleft()
                _, operation, curve, size_bits, key_addr, src_addr, dst_addr = job.handling
                self.bind_slot(job, fields["job"])
                expected = {"job": job.slot, "ring": job.ring, "operation": operation, "curve": curve,
                            "size_bits": size_bits, "key_addr": key_addr, "src_addr": src_addr,
                            "dst_addr": dst_addr}
                assert fields == expected, f"pka job ring {job.ring} index {job.desc_index}: {fields} != {expected}"
                job.requested = True
                self.stats["pka_jobs"] += 1
                self.schedule_done(job)
        dut.pka_sched_job_ready.value = int(ready)

    def check_request(self, job, request):
        _, op, sa_index, record_addr = job.handling
        self.bind_slot(job, request["job"])
        assert request["op"] == op, f"op {request['op']} expected {op}"
        if sa_index is not None:
            assert request["sa_index"] == sa_index, "sa_index"
        assert request["record_addr"] == record_addr, "record_addr"
        job.requested = True
        self.stats["lookup_requests"] += 1

    def schedule_done(self, job):
        rng = self.rng
        low, high = self.knobs["done_delay"]
        status = rng.choice(model.ENGINE_STATUSES)
        job.result = (status, rng.getrandbits(1), rng.getrandbits(32), rng.getrandbits(32))
        entry = (self.cycle + rng.randint(low, high), job)
        if job is self.slow_job:
            entry = (self.cycle + self.knobs["slow_delay"], job)
        job.sent_result = job.result
        if self.knobs["wdog_tick"] and rng.random() < self.knobs["wdog_slow_rate"]:
            # Past the ESP, PKA and DRBG limits but inside the SA limit, so only jobs that
            # reached one of those classes time out
            tick = self.knobs["wdog_tick"]
            entry = (self.cycle + 4 * tick + 8, job)
            job.timed_out = job.is_esp or job.handling[0] in ("pka", "drbg")
            if job.timed_out:
                self.timed_out_jobs.append(job)
                job.result = (ST_TIMEOUT, 0, 0, 0)
                unit = UNIT_ESP if job.is_esp else {"pka": UNIT_PKA, "drbg": UNIT_DRBG}[job.handling[0]]
                self.expected_reports.append((unit, job.ring, job.slot))
            else:
                self.stats["slow_sa_commands"] += 1
        if self.knobs["hold_done"]:
            self.held_done.append(entry)
        else:
            self.done_queues[rng.randrange(NUM_DONE_SRC)].append(entry)

    def release_done(self):
        self.rng.shuffle(self.held_done)
        for due, job in self.held_done:
            self.done_queues[self.rng.randrange(NUM_DONE_SRC)].append((min(due, self.cycle), job))
        self.held_done = []

    def done_step(self):
        dut = self.dut
        ready_bits = int(dut.sched_engine_done_ready.value)
        valid_bits = 0
        word = 0
        for source in range(NUM_DONE_SRC):
            current = self.done_current[source]
            if current is None and self.rng.random() < self.knobs["done_rate"]:
                # An engine finishes whichever of its jobs is due first, not in queue order
                for entry in self.done_queues[source]:
                    if entry[0] <= self.cycle:
                        self.done_queues[source].remove(entry)
                        current = entry[1]
                        break
            if current is not None:
                status, soft, out_len, info = current.sent_result
                valid_bits |= 1 << source
                packed = model.JOB_DONE.pack(job=current.slot, status=status, soft_lifetime=soft, out_len=out_len, info=info)
                word |= packed << (model.JOB_DONE.width * source)
                if (ready_bits >> source) & 1:
                    self.stats["done_accepted"] += 1
                    if current.timed_out:
                        assert current.retired, "late done accepted before the timeout record retired"
                        current.late_done_taken = True
                        del self.slots[current.slot]
                    current = None
            self.done_current[source] = current
        dut.engine_sched_done_valid.value = valid_bits
        dut.engine_sched_done.value = word

    # CQ write sink
    def ring_of_addr(self, addr):
        for ring in self.rings:
            if ring.cq_base <= addr < ring.cq_base + 16 * ring.cq_entries:
                return ring
        raise AssertionError(f"CQ write to {addr:#x} outside every queue")

    def cq_step(self):
        dut = self.dut
        rng = self.rng
        hold = self.knobs["hold_cq"]
        cmd_ready = (not hold) and rng.random() < self.knobs["cmd_ready"]
        data_ready = (not hold) and rng.random() < self.knobs["data_ready"]
        if int(dut.sched_dma_wr_cmd_valid.value) and cmd_ready:
            cmd = model.DMA_CMD.unpack(int(dut.sched_dma_wr_cmd.value))
            assert cmd["length"] in (16, 32, 48, 64), f"CQ write of {cmd['length']} bytes"
            assert cmd["sg_count"] == 0 and cmd["offset"] == 0 and cmd["slot"] == 0
            cmd["beats"] = []
            self.cq_cmds.append(cmd)
        if int(dut.sched_dma_wr_data_valid.value) and data_ready:
            pending = [cmd for cmd in self.cq_cmds if "done" not in cmd]
            assert pending, "write data ahead of its command"
            cmd = pending[0]
            beat = model.WR_BEAT.unpack(int(dut.sched_dma_wr_data.value))
            cmd["beats"].append(beat)
            total = sum(b["bytes"] for b in cmd["beats"])
            expected_beats = (cmd["length"] + 31) // 32
            is_last = len(cmd["beats"]) == expected_beats
            assert beat["bytes"] == min(32, cmd["length"] - 32 * (len(cmd["beats"]) - 1)), "beat byte count"
            assert beat["last"] == int(is_last), "last flag"
            if is_last:
                assert total == cmd["length"]
                cmd["done"] = True
                self.cq_write(cmd)
                self.cq_cmds.remove(cmd)
        dut.dma_sched_wr_cmd_ready.value = int(cmd_ready)
        dut.dma_sched_wr_data_ready.value = int(data_ready)

        # Responses in command order
        if self.resp_current is None and self.resp_queue and self.resp_queue[0][0] <= self.cycle:
            self.resp_current = self.resp_queue.popleft()
        if self.resp_current is not None:
            _, job_id, error = self.resp_current
            dut.dma_sched_wr_resp.value = model.WR_RESP.pack(job=job_id, slot=0, error=error)
            dut.dma_sched_wr_resp_valid.value = 1
            if int(dut.sched_dma_wr_resp_ready.value):
                self.resp_current = None
        else:
            dut.dma_sched_wr_resp_valid.value = 0

    def cq_write(self, cmd):
        raw = b"".join(beat["data"].to_bytes(32, "little")[: beat["bytes"]] for beat in cmd["beats"])
        count = len(raw) // 16
        ring = self.ring_of_addr(cmd["addr"])
        assert not ring.halted, f"CQ write for halted ring {ring.index}"
        written = [w for write in ring.writes for w in write["jobs"]]
        queue = [job for job in ring.pending if job not in written]
        assert len(queue) >= count, f"ring {ring.index}: {count} records written, {len(queue)} outstanding"
        jobs = queue[:count]
        for k, job in enumerate(jobs):
            record = model.parse_record(raw[16 * k : 16 * k + 16])
            assert job.result is not None, f"ring {ring.index} index {job.desc_index} written before it completed"
            status, soft, out_len, info = job.result
            raw_expected = model.record_bytes(job.cookie, job.desc_index, status, job.phase, soft, out_len, info)
            expected = model.parse_record(raw_expected)
            assert record == expected, f"ring {ring.index} record {k}: {record} != {expected}"
            assert cmd["addr"] + 16 * k == job.cq_addr, f"record at {cmd['addr'] + 16 * k:#x}, reserved {job.cq_addr:#x}"
        error = int(self.rng.random() < self.knobs["resp_error"])
        ring.writes.append({"jobs": jobs, "error": error})
        self.write_sizes[count] += 1
        low, high = self.knobs["resp_delay"]
        due = self.cycle + self.rng.randint(low, high)
        if self.resp_queue:
            due = max(due, self.resp_queue[-1][0])
        self.resp_queue.append((due, cmd["job"], error))
        if error:
            self.stats["injected_errors"] += 1

    # Retirement and errors
    def retire_monitor(self):
        dut = self.dut
        if int(dut.sched_host_err_valid.value):
            event = model.ERR_EVENT.unpack(int(dut.sched_host_err.value))
            self.err_events.append(event)
            assert len(self.err_events) <= self.errors_expected, f"unexpected error event {event}"
        if not int(dut.sched_host_retire_valid.value):
            return
        report = model.RETIRE.unpack(int(dut.sched_host_retire.value))
        ring = self.rings[report["ring"]]
        count = report["count"]
        assert 1 <= count <= 4, f"retire count {count}"
        if report["dropped"]:
            assert ring.halted, f"ring {ring.index} dropped records while not halted"
            assert not report["cq_error"]
            jobs = [ring.pending[k] for k in range(count)]
            for job in jobs:
                assert job.result is not None, "dropped before done"
                assert job not in [w for write in ring.writes for w in write["jobs"]]
            self.stats["dropped"] += count
        elif getattr(ring, "lost_write", None) is not None:
            jobs = ring.lost_write
            ring.lost_write = None
            assert report["cq_error"] == 1 and count == len(jobs), f"lost write retired as {report}"
            ring.halted = True
            self.stats["halts"] += 1
        else:
            assert ring.writes, f"ring {ring.index} retired {count} without a write"
            write = ring.writes.popleft()
            jobs = write["jobs"]
            assert count == len(jobs), f"ring {ring.index} retired {count}, wrote {len(jobs)}"
            assert report["cq_error"] == write["error"], "cq_error"
            if write["error"]:
                ring.halted = True
                self.stats["halts"] += 1
        for job in jobs:
            assert ring.pending[0] is job
            ring.pending.popleft()
            assert not job.retired
            job.retired = True
            # A timed-out slot stays taken until its late done has gone in
            if job.timed_out:
                self.stats["timed_out_retired"] += 1
            elif job.slot is not None:
                del self.slots[job.slot]
        self.busy_slots -= count
        self.retired += count
        self.retire_cycles.append((self.cycle, count))
        if ring.halted and not ring.pending and not ring.clear_pending:
            ring.clear_pending = True
            self.clear_request = ring

    def clear_step(self):
        dut = self.dut
        dut.host_sched_ring_clear_valid.value = 0
        ring = self.clear_request
        if ring is not None and self.rng.random() < 0.3:
            dut.host_sched_ring_clear_valid.value = 1
            dut.host_sched_ring_clear_ring.value = ring.index
            ring.halted = False
            ring.clear_pending = False
            ring.reset_pointers()
            self.clear_request = None
            self.stats["clears"] += 1
            for other in self.rings:
                if other.halted and not other.pending and not other.clear_pending:
                    other.clear_pending = True
                    self.clear_request = other
                    break

    def wdog_step(self):
        dut = self.dut
        tick = self.knobs["wdog_tick"]
        dut.err_sched_wdog_tick.value = int(bool(tick) and self.cycle % tick == 0)
        dut.sa_sched_hit_valid.value = 0
        if self.hit_queue and self.hit_queue[0][0] <= self.cycle:
            _, slot = self.hit_queue.popleft()
            dut.sa_sched_hit_valid.value = 1
            dut.sa_sched_hit_job.value = slot
        if int(dut.sched_err_engine_timeout_valid.value):
            self.engine_timeouts += 1
        if int(dut.sched_err_timeout_report_valid.value):
            self.timeout_reports.append(model.ERR_EVENT.unpack(int(dut.sched_err_timeout_report.value)))

    def slot_monitor(self):
        # A held slot counts as busy for the host until the scheduler releases it. The host
        # applies these with the retire reports, before it offers the next descriptor.
        dut = self.dut
        if int(dut.sched_host_slot_valid.value):
            ring = int(dut.sched_host_slot_ring.value)
            release = int(dut.sched_host_slot_release.value)
            assert any(job.ring == ring for job in self.timed_out_jobs), f"slot event for ring {ring}"
            self.slot_events[(ring, release)] += 1
            self.busy_slots += -1 if release else 1
            held = self.slot_events[(ring, 0)] - self.slot_events[(ring, 1)]
            assert held >= 0, f"ring {ring} released a slot it never held"

    # One cycle
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        ready = int(dut.sched_host_desc_ready.value)
        if ready and self.first_ready is None:
            self.first_ready = self.cycle
        self.retire_monitor()
        self.slot_monitor()
        self.esp_monitor()
        self.host_step(ready)
        self.sa_step()
        self.drbg_step()
        self.pka_step()
        self.done_step()
        self.cq_step()
        self.clear_step()
        self.wdog_step()

    async def run_until(self, condition, limit, what):
        start = self.cycle
        progress = (self.sent, self.retired, self.cycle)
        while not condition():
            await self.step()
            assert self.cycle - start < limit, f"timeout waiting for {what} (sent {self.sent}, retired {self.retired})"
            if (self.sent, self.retired) != progress[:2]:
                progress = (self.sent, self.retired, self.cycle)
            stalled = self.cycle - progress[2] > 5000 and not self.knobs["hold_done"] and not self.knobs["hold_cq"]
            assert not stalled, f"no progress for 5000 cycles waiting for {what} (sent {self.sent}, retired {self.retired})"

    def idle(self):
        return (
            self.to_send == 0
            and not self.script
            and self.host_current is None
            and self.retired == self.sent
            and not any(ring.pending for ring in self.rings)
        )

    async def drain(self, limit=200000):
        await self.run_until(self.idle, limit, "drain")
        for _ in range(50):
            await self.step()
        assert not self.lookup_order and not self.esp_order and not self.drbg_order and not self.pka_order
        assert not self.slots, f"slots still held: {sorted(self.slots)}"
        assert len(self.err_events) == self.errors_expected

    def report(self, log):
        log.info("sent %d retired %d cycles %d", self.sent, self.retired, self.cycle)
        log.info("write sizes %s", dict(sorted(self.write_sizes.items())))
        log.info("stats %s", dict(sorted(self.stats.items())))


@cocotb.test()
async def random_traffic(dut):
    """Every opcode and fault on all rings, random delays everywhere."""
    env = Env(dut, seed=101)
    await env.start()
    env.to_send = 6000 if LONG else 1500
    await env.drain()
    env.report(dut._log)
    assert env.sent == env.retired
    assert env.write_sizes[4] > 0, "no four-record write seen"
    for name in model.FAULTS:
        assert env.stats["fault_" + name] > 0, f"fault {name} never generated"
    for opcode in model.OPCODES:
        assert env.stats["opcode_%02x" % opcode] > 0


@cocotb.test()
async def malformed_rules(dut):
    """One descriptor per validation rule on one ring, each checked from the record."""
    env = Env(dut, seed=202, sa_ready=1.0, done_delay=(0, 5))
    await env.start()
    rng = random.Random(7)
    ring = 0
    for name, (applies, fault) in model.FAULTS.items():
        opcodes = applies or (model.OP_ESP_OUT, model.OP_SA_ADD, model.OP_DRBG)
        for opcode in opcodes:
            base = model.random_valid_descriptor(rng, opcode, rng.getrandbits(32))
            if opcode == model.OP_SA_FLUSH and name != "flush_sa_index":
                base = base[:1] + bytes([0]) + base[2:]
            broken = fault(base, rng)
            assert model.classify(broken) == ("immediate", model.ST_MALFORMED), name
            env.script.append((ring, broken))
            env.script.append((ring, base))
    for opcode in (model.OP_PK_RSA, model.OP_PK_ECDSA, model.OP_PK_ECDH, model.OP_DRBG):
        env.script.append((ring, model.random_valid_descriptor(rng, opcode, rng.getrandbits(32))))
    env.script.append((ring, bytes(64)))
    requests_expected = sum(1 for _, data in env.script if model.classify(data)[0] == "lookup")
    await env.drain()
    assert env.stats["lookup_requests"] == requests_expected


@cocotb.test()
async def pka_blocked(dut):
    """A PKA that takes no job holds up neither the lookup stream, the DRBG queue nor the
    immediate path."""
    env = Env(dut, seed=919, pka_ready=0.0, ring_limit=max(1, NUM_JOBS // 8))
    env.make_job_weights = {model.OP_ESP_OUT: 6, model.OP_SA_ADD: 1, model.OP_DRBG: 1}
    await env.start()
    rng = random.Random(19)
    env.script.append((0, model.random_valid_descriptor(rng, model.OP_PK_RSA, rng.getrandbits(32))))
    await env.run_until(lambda: env.sent == 1, 1000, "pk descriptor")
    env.to_send = 1200
    await env.run_until(lambda: env.to_send == 0, 200000, "traffic behind the PKA")
    await env.run_until(lambda: env.retired >= 1000, 200000, "records behind the PKA")
    assert env.stats["pka_jobs"] == 0 and len(env.pka_order) == 1
    assert env.stats["lookup_requests"] > 0 and env.stats["drbg_jobs"] > 0
    env.knobs["pka_ready"] = 0.7
    await env.drain()
    assert env.stats["pka_jobs"] == env.stats["pka_routed"] == 1
    env.report(dut._log)


@cocotb.test()
async def slot_exhaustion(dut):
    """Fill every slot with held jobs, check intake stops, then drain."""
    lookup_only = {model.OP_ESP_OUT: 1, model.OP_ESP_IN: 1, model.OP_SA_ADD: 1}
    env = Env(dut, seed=303, fault_rate=0.0, hold_done=True, ring_limit=1 << 20)
    env.make_job_weights = lookup_only
    await env.start()
    env.to_send = NUM_JOBS + 40
    await env.run_until(lambda: env.busy_slots == NUM_JOBS and env.host_current is None, 100000, "full")
    held_at_full = env.sent
    for _ in range(200):
        await env.step()
        assert int(dut.sched_host_desc_ready.value) == 0, "ready with every slot busy"
    assert env.sent == held_at_full
    env.knobs["hold_done"] = False
    env.release_done()
    await env.drain()
    env.report(dut._log)


@cocotb.test()
async def drbg_blocked(dut):
    """A DRBG that takes no job holds up neither the lookup stream nor the immediate path."""
    env = Env(dut, seed=909, drbg_ready=0.0, ring_limit=max(1, NUM_JOBS // 8))
    env.make_job_weights = {model.OP_ESP_OUT: 6, model.OP_ESP_IN: 6, model.OP_SA_ADD: 1, model.OP_PK_RSA: 1}
    await env.start()
    rng = random.Random(9)
    env.script.append((0, model.random_valid_descriptor(rng, model.OP_DRBG, rng.getrandbits(32))))
    await env.run_until(lambda: env.sent == 1, 1000, "drbg descriptor")
    env.to_send = 1200
    await env.run_until(lambda: env.to_send == 0, 200000, "traffic behind the DRBG")
    await env.run_until(lambda: env.retired >= 1000, 200000, "records behind the DRBG")
    assert len(env.drbg_order) == 1 and env.stats["drbg_jobs"] == 0
    assert env.stats["lookup_requests"] > 0 and env.stats["opcode_20"] > 0
    env.knobs["drbg_ready"] = 0.7
    await env.drain()
    assert env.stats["drbg_jobs"] == 1
    env.report(dut._log)


@cocotb.test()
async def cq_errors_and_clear(dut):
    """SLVERR on CQ writes halts the ring, later records drop, clear restarts it."""
    env = Env(dut, seed=404, resp_error=0.05)
    await env.start()
    env.to_send = 4000 if LONG else 1200
    await env.drain()
    env.report(dut._log)
    assert env.stats["halts"] > 0 and env.stats["dropped"] > 0 and env.stats["clears"] > 0


@cocotb.test()
async def ring_independence(dut):
    """A slow head job holds only its own ring, while the other rings keep retiring."""
    env = Env(dut, seed=808, fault_rate=0.0, slow_delay=3000, ring_limit=4)
    await env.start()
    rng = random.Random(8)
    env.script.append((0, model.random_valid_descriptor(rng, model.OP_ESP_IN, rng.getrandbits(32))))
    await env.run_until(lambda: env.sent == 1, 1000, "slow job")
    env.slow_job = env.rings[0].pending[0]
    env.to_send = 2000
    await env.run_until(lambda: env.slow_job.result is not None, 2000, "slow job lookup")
    others = env.retired
    for _ in range(2000):
        await env.step()

    assert not env.slow_job.retired
    ring = env.rings[0]
    waiting = [job for job in list(ring.pending)[1:] if job.requested]
    others = env.retired - others
    dut._log.info("%d records of other rings retired behind the slow job, %d ring 0 jobs waiting", others, len(waiting))
    assert others >= min(200, 10 * (NUM_JOBS - 4)) and waiting
    await env.run_until(lambda: env.slow_job.retired, 10000, "slow job retired")
    await env.drain()


@cocotb.test()
async def retire_throughput(dut):
    """Records retired per cycle once every job is done and the CQ port is free."""
    rings = min(NUM_RINGS, max(1, NUM_JOBS // 4))
    env = Env(
        dut,
        seed=505,
        fault_rate=0.0,
        hold_cq=True,
        hold_done=True,
        sa_ready=1.0,
        done_rate=1.0,
        rings=rings,
        desc_rate=1.0,
    )
    for ring in env.rings:
        ring.cq_entries = 1024
    await env.start()
    opcodes = {model.OP_ESP_OUT: 1}
    rng = random.Random(9)
    for k in range(NUM_JOBS):
        env.script.append((k % rings, model.random_descriptor(rng, 0, 0.0, opcodes)[0]))
    await env.run_until(lambda: len(env.held_done) == NUM_JOBS, 20000, "intake")
    intake = (env.accept_cycles[-1] - env.accept_cycles[0]) / (NUM_JOBS - 1)
    dut._log.info("intake: %d descriptors, %.2f cycles per descriptor", NUM_JOBS, intake)
    assert intake <= 2.0, f"intake {intake:.2f} cycles per descriptor"

    # Each ring's head completes last, so every ring has four done jobs when it wakes
    for _, job in sorted(env.held_done, key=lambda entry: -entry[1].desc_index):
        env.done_queues[job.ring % NUM_DONE_SRC].append((env.cycle, job))
    env.held_done = []
    env.knobs["hold_done"] = False
    await env.run_until(lambda: env.stats["done_accepted"] == NUM_JOBS, 20000, "done")
    for _ in range(100):
        await env.step()
    env.knobs.update(hold_cq=False, cmd_ready=1.0, data_ready=1.0, resp_delay=(4, 4))
    start = env.cycle
    await env.drain()
    cycles = env.retire_cycles[-1][0] - start
    rate = NUM_JOBS / cycles
    dut._log.info(
        "retire throughput: %d records over %d rings in %d cycles, %.3f records per cycle", NUM_JOBS, rings, cycles, rate
    )
    env.report(dut._log)
    assert env.write_sizes == {4: NUM_JOBS // 4}, f"write sizes {env.write_sizes}"
    if rings >= 16:
        assert rate >= 0.5, f"throughput {rate:.3f} records per cycle"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in mid-traffic empties every port, then a fresh run starts from the first cycle."""
    env = Env(dut, seed=707)
    await env.start()
    env.to_send = 1000
    await env.run_until(lambda: env.sent >= 300, 20000, "traffic")
    await Timer(500, unit="ps")
    dut.rst_n.value = 0
    await Timer(1, unit="ps")
    check_reset_outputs(dut)

    fresh = Env(dut, seed=708, desc_rate=1.0)
    fresh.to_send = 600
    await fresh.start(clock=False)
    await fresh.drain()
    fresh.report(dut._log)
    assert fresh.stats["init_cycles"] >= NUM_JOBS


@cocotb.test()
async def job_table_errors(dut):
    """Single-bit job table errors are corrected, double-bit ones are reported."""
    env = Env(dut, seed=606, fault_rate=0.0, sa_ready=1.0, done_delay=(0, 0), rings=1)
    env.rings[0].cq_entries = 1024
    await env.start()
    info_ram = dut.job_table.info_ram.ram.gen_flops.memory
    result_ram = dut.job_table.result_ram.ram.gen_flops.memory

    async def one_case(corrupt, flips, seed):
        rng = random.Random(seed)
        env.knobs["hold_done"] = True
        for _ in range(2):
            env.script.append((0, model.random_valid_descriptor(rng, model.OP_ESP_OUT, rng.getrandbits(32))))
        await env.run_until(lambda: len(env.held_done) == 2, 2000, "two held jobs")
        first, second = env.held_done[0][1], env.held_done[1][1]
        env.held_done = [entry for entry in env.held_done if entry[1] is first]
        accepted = env.stats["done_accepted"]
        env.done_queues[0].append((env.cycle, second))
        await env.run_until(lambda: env.stats["done_accepted"] == accepted + 1, 2000, "second done")
        for _ in range(4):
            await env.step()

        # Flip bits of the waiting job's word
        memory = result_ram if corrupt == "result" else info_ram
        word = int(memory[second.slot].value)
        width = len(memory[second.slot].value)
        for position in rng.sample(range(width), flips):
            word ^= 1 << position
        memory[second.slot].value = word
        if flips == 2 and corrupt == "result":
            env.errors_expected += 1
            second.result = (model.ST_UNCORRECTABLE, 0, 0, 0)
        if flips == 2 and corrupt == "info":
            env.errors_expected += 1
            env.rings[0].lost_write = [first, second]

        env.knobs["hold_done"] = False
        env.release_done()
        await env.drain()
        if flips == 2:
            event = env.err_events[-1]
            assert event["unit"] == model.UNIT_SCHED and event["code"] == model.ST_UNCORRECTABLE
            assert event["ring"] == 0 and event["job"] == second.slot

    await one_case("result", 1, 1)
    await one_case("info", 1, 2)
    await one_case("result", 2, 3)
    await one_case("info", 2, 4)
    assert env.stats["halts"] == 1 and env.stats["clears"] == 1


@cocotb.test()
async def head_desc_error(dut):
    """A double-bit error in the descriptor word of a batch's first job (injected into code
    bits 17 and 111, one of them in the descriptor index). The batch writes no record and
    retires as a halt with its order lost, the capture gets no address, and the ring takes
    jobs again after its clear."""
    env = Env(dut, seed=607, fault_rate=0.0, sa_ready=1.0, done_delay=(0, 0), rings=1)
    env.rings[0].cq_entries = 1024
    await env.start()
    rng = random.Random(6)
    ring = env.rings[0]

    def esp_job():
        return (0, model.random_valid_descriptor(rng, model.OP_ESP_OUT, rng.getrandbits(32)))

    env.script.extend(esp_job() for _ in range(5))
    await env.drain()

    # Injection into the next descriptor word written
    dut.err_sched_inject.value = (17 << 12) | (1 << 11) | 111
    dut.err_sched_inject_info_valid.value = 1
    await env.step()
    dut.err_sched_inject_info_valid.value = 0
    env.script.append(esp_job())
    await env.step()
    victim = ring.pending[-1]
    assert victim.desc_index == 5
    ring.lost_write = [victim]
    env.errors_expected += 1

    halts = []
    for _ in range(500):
        await env.step()
        if int(dut.sched_err_halt_valid.value):
            halts.append((int(dut.sched_err_halt_ring.value), int(dut.sched_err_halt_lost_info.value)))
        if victim.retired and halts:
            break
    assert victim.retired and env.stats["halts"] == 1, "the batch did not retire as a halt"
    assert halts == [(0, 1)], f"halt reports {halts}"
    assert not ring.writes, "a record was written for the batch"
    event = env.err_events[-1]
    assert event["unit"] == model.UNIT_SCHED and event["code"] == model.ST_UNCORRECTABLE
    assert event["ring"] == 0 and event["job"] == victim.slot and event["addr"] == 0, f"error report {event}"

    env.script.extend(esp_job() for _ in range(3))
    await env.drain()
    assert env.stats["clears"] == 1 and env.retired == env.sent == 9


async def scrub_slot(env, slot):
    """One scrub of a job table slot through the error manager's port, returning the result as
    (memory, slot, corrected errors, uncorrectable)."""
    dut = env.dut
    dut.err_sched_scrub_addr.value = slot
    taken = False
    while not taken:
        taken = bool(int(dut.sched_err_scrub_ready.value))
        dut.err_sched_scrub_valid.value = 1
        await env.step()
    dut.err_sched_scrub_valid.value = 0
    for _ in range(50):
        if int(dut.sched_err_scrub_result_valid.value):
            value = int(dut.sched_err_scrub_result.value)
            return value >> 25, (value >> 9) & 0xFFFF, (value >> 1) & 0xFF, value & 1
        await env.step()
    raise AssertionError(f"no scrub result for slot {slot}")


@cocotb.test()
async def reorder_link_errors(dut):
    """Reorder link words: a single-bit error is corrected on the walk and by the scrubber, and
    an injected double-bit error ends its ring's walk at the job whose link it is. That batch
    is retired without a record as a halt with the order lost, the capture gets the job, and
    the jobs behind it stay in their slots."""
    env = Env(dut, seed=608, fault_rate=0.0, sa_ready=1.0, done_delay=(0, 0), rings=1)
    env.rings[0].cq_entries = 1024
    await env.start()
    link_ram = dut.job_table.link_ram.ram.gen_flops.memory
    rng = random.Random(8)

    async def held_jobs(count):
        env.knobs["hold_done"] = True
        for _ in range(count):
            env.script.append((0, model.random_valid_descriptor(rng, model.OP_ESP_OUT, rng.getrandbits(32))))
        await env.run_until(lambda: len(env.held_done) == count, 2000, "held jobs")
        return [entry[1] for entry in env.held_done]

    # Single-bit errors: one repaired by the scrubber, one corrected by the walk's read
    jobs = await held_jobs(3)
    clean = int(link_ram[jobs[0].slot].value)
    link_ram[jobs[0].slot].value = clean ^ (1 << 4)
    memory, slot, corrected, uncorrectable = await scrub_slot(env, jobs[0].slot)
    assert (slot, corrected, uncorrectable) == (jobs[0].slot, 1, 0), f"scrub of the link: {memory} {slot} {corrected} {uncorrectable}"
    for _ in range(4):
        await env.step()
    assert int(link_ram[jobs[0].slot].value) == clean, "the scrubber did not repair the link word"
    link_ram[jobs[1].slot].value = int(link_ram[jobs[1].slot].value) ^ (1 << 11)
    env.knobs["hold_done"] = False
    env.release_done()
    await env.drain()
    assert env.stats["halts"] == 0

    # Double-bit error injected into the next link write, made when the second job joins
    dut.err_sched_inject.value = (2 << 12) | (1 << 11) | 7
    dut.err_sched_inject_link_valid.value = 1
    await env.step()
    dut.err_sched_inject_link_valid.value = 0
    jobs = await held_jobs(3)
    memory, slot, corrected, uncorrectable = await scrub_slot(env, jobs[0].slot)
    assert (memory, slot, uncorrectable) == (model.MEM_REORDER, jobs[0].slot, 1), f"scrub of the link: {memory} {slot} {corrected} {uncorrectable}"
    env.rings[0].lost_write = [jobs[0]]
    env.errors_expected += 1
    env.knobs["hold_done"] = False
    env.release_done()
    await env.run_until(lambda: env.stats["halts"] == 1, 2000, "halt")
    for _ in range(300):
        await env.step()
    event = env.err_events[-1]
    assert event["unit"] == model.UNIT_SCHED and event["code"] == model.ST_UNCORRECTABLE
    assert event["ring"] == 0 and event["job"] == jobs[0].slot
    assert jobs[0].retired and not jobs[1].retired and not jobs[2].retired
    assert not env.rings[0].writes


@cocotb.test()
async def engine_watchdog(dut):
    """Jobs held by their engine past the class limit complete once with timeout in ring
    order, their late dones are dropped, and their slots stay taken until then. ESP jobs
    move to the ESP limit at their hit, so slow SA commands under the longer SA limit
    complete normally."""
    tick = max(2 * NUM_JOBS, 256)
    # ESP, SA, PKA, DRBG, hash
    limits = (3, 6, 3, 3, 3)
    env = Env(dut, seed=1201, wdog_tick=tick, wdog_limits=limits, wdog_slow_rate=0.05,
              pka_ready=0.7, drbg_ready=0.7, fault_rate=0.05)
    env.make_job_weights = {model.OP_ESP_OUT: 4, model.OP_ESP_IN: 2, model.OP_SA_ADD: 1, model.OP_DRBG: 1,
                            model.OP_PK_RSA: 1}
    await env.start()
    dut.err_sched_wdog_limit.value = sum(limit << (16 * index) for index, limit in enumerate(limits))
    env.to_send = 1200 if LONG else 400
    await env.run_until(lambda: env.idle() and all(job.late_done_taken for job in env.timed_out_jobs),
                        400000, "late dones")
    await env.drain(limit=400000)
    # The scan releases a held slot on its next visit after the late done
    for _ in range(2 * NUM_JOBS + 20):
        await env.step()
    env.report(dut._log)
    holds = {ring: count for (ring, release), count in env.slot_events.items() if not release}
    releases = {ring: count for (ring, release), count in env.slot_events.items() if release}
    assert holds == releases and 0 < sum(holds.values()) <= len(env.timed_out_jobs), (holds, releases)

    timed_out = env.stats["timed_out_retired"]
    assert timed_out == len(env.expected_reports) > 0, f"{timed_out} timeout records, {len(env.expected_reports)} slow jobs"
    assert env.engine_timeouts == timed_out, f"{env.engine_timeouts} timeouts taken, {timed_out} records"
    reports = sorted((r["unit"], r["ring"], r["job"]) for r in env.timeout_reports)
    assert reports == sorted(env.expected_reports), f"reports {reports}"
    assert all(report["code"] == ST_TIMEOUT for report in env.timeout_reports)
    assert int(dut.sched_err_wdog_held.value) == 0
    assert env.stats["slow_sa_commands"] > 0, "no slow SA command stayed under its limit"
