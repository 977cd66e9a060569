"""Host memory on m_axi_*: cocotbext-axi AxiRam with latency, backpressure and error injection."""

import collections
import logging
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.constants import AxiResp

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)
DECERR = int(AxiResp.DECERR)

BEAT_BYTES = 32
MAX_BEATS = 16


def quiet(*loggers):
    for logger in loggers:
        logger.setLevel(logging.WARNING)


class ErrorRule:
    """Answers beats whose 32-byte word overlaps [start, end) with resp.

    beat narrows the hit to one beat index of a matching burst ("last" for the final
    beat), and count limits how many bursts are hit before the rule retires.
    """

    def __init__(self, start, end, resp=SLVERR, kind="read", beat=None, count=None):
        assert kind in ("read", "write")
        self.start = start
        self.end = end
        self.resp = resp
        self.kind = kind
        self.beat = beat
        self.count = count
        self.hits = 0

    def beats_hit(self, address, length):
        if self.count is not None and self.hits >= self.count:
            return set()
        hit = set()
        for index in range(length):
            word = address + BEAT_BYTES * index
            if word < self.end and word + BEAT_BYTES > self.start:
                hit.add(index)
        if hit and self.beat is not None:
            wanted = length - 1 if self.beat == "last" else self.beat
            hit = {wanted} if wanted < length else set()
        if hit:
            self.hits += 1
        return hit


class HoldRule:
    """Holds the B response of writes, or the R beats of reads, that touch [start, end).

    A held response waits until release() or for delay extra cycles, and count limits how
    many bursts are held before the rule retires. Later bursts of the same ID wait behind it,
    as AXI ordering requires, while other IDs go on.
    """

    def __init__(self, start, end, delay=None, kind="write", count=None):
        assert kind in ("read", "write")
        self.start = start
        self.end = end
        self.delay = delay
        self.kind = kind
        self.count = count
        self.released = Event()
        self.hits = 0
        self.first_hit_cycle = None
        self.sent_cycle = None

    def takes(self, kind, address, length):
        if kind != self.kind or (self.count is not None and self.hits >= self.count):
            return False
        return address < self.end and address + length * BEAT_BYTES > self.start

    def release(self):
        self.released.set()


class ArrMemory:
    def __init__(self, dut, clock, latency=200, ready_drop=0.10, seed=1, prefix="m_axi"):
        self.dut = dut
        self.clock = clock
        self.latency = latency
        self.ready_drop = ready_drop
        self.rng = random.Random(seed)

        # reset is driven from here only, so a DUT reset can leave the memory running
        self.ram = AxiRam(AxiBus.from_prefix(dut, prefix), clock, reset=None, size=2**62)
        self.read_if = self.ram.read_if
        quiet(self.read_if.log, self.ram.write_if.log)
        self.write_if = self.ram.write_if
        for stock in (self.read_if._process_read_cr, self.write_if._process_write_cr):
            stock.cancel()
        self.read_if._process_read_cr = None
        self.write_if._process_write_cr = None
        self.read_if.r_channel.queue_occupancy_limit = 4
        self.read_if.ar_channel.queue_occupancy_limit = 4
        self.write_if.aw_channel.queue_occupancy_limit = 4
        self.write_if.w_channel.queue_occupancy_limit = 4
        self.write_if.b_channel.queue_occupancy_limit = 4

        self.error_rules = []
        self.hold_rules = []
        self.allowed_writes = None
        self.write_listeners = []
        self.violations = []
        self.write_log = []
        self.burst_log = []
        self.read_log = []
        self.cycle = 0
        self.reads_in_flight = 0
        self.max_reads_in_flight = 0
        self.writes_in_flight = 0
        self.max_writes_in_flight = 0

        self._tasks = []
        self._pending_reads = collections.deque()
        self._read_ready = Event()
        self._pending_b = []
        self._b_wake = Event()

        cocotb.start_soon(self._count_cycles())
        self._install_backpressure()
        self._start()

    # backpressure
    def _drop_pattern(self):
        while True:
            yield self.rng.random() < self.ready_drop

    def _install_backpressure(self):
        for channel in (self.read_if.ar_channel, self.write_if.aw_channel, self.write_if.w_channel):
            if self.ready_drop > 0:
                channel.set_pause_generator(self._drop_pattern())
            else:
                channel.clear_pause_generator()

    def set_ready_drop(self, probability):
        self.ready_drop = probability
        self._install_backpressure()

    # processes
    def _start(self):
        self._tasks = [
            cocotb.start_soon(self._accept_reads()),
            cocotb.start_soon(self._return_reads()),
            cocotb.start_soon(self._accept_writes()),
            cocotb.start_soon(self._return_b()),
        ]

    def _stop(self):
        for task in self._tasks:
            task.cancel()
        self._tasks = []

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1

    def channels(self):
        return (
            self.read_if.ar_channel,
            self.read_if.r_channel,
            self.write_if.aw_channel,
            self.write_if.w_channel,
            self.write_if.b_channel,
        )

    def hold_reset(self, active):
        """Hold the memory system in reset (active=True) and release it; it forgets every burst."""
        if active:
            self._stop()
            for channel in self.channels():
                channel.assert_reset(True)
                channel.clear()
            self._pending_reads.clear()
            self._pending_b.clear()
            self.reads_in_flight = 0
            self.writes_in_flight = 0
        else:
            for channel in self.channels():
                channel.assert_reset(False)
            self._install_backpressure()
            self._start()

    # memory access for the testbench
    def read(self, address, length):
        return bytes(self.ram.read(address, length))

    def write(self, address, data):
        self.ram.write(address, bytes(data))

    def zero(self, address, length):
        self.ram.write(address, bytes(length))

    # injection
    def inject_error(self, start, end, resp=SLVERR, kind="read", beat=None, count=None):
        rule = ErrorRule(start, end, resp, kind, beat, count)
        self.error_rules.append(rule)
        return rule

    def hold_b(self, start, end, delay=None, count=None):
        rule = HoldRule(start, end, delay, "write", count)
        self.hold_rules.append(rule)
        return rule

    def hold_r(self, start, end, delay=None, count=None):
        rule = HoldRule(start, end, delay, "read", count)
        self.hold_rules.append(rule)
        return rule

    def _take_hold(self, kind, base, length, accepted):
        """(extra delay, rule to wait for) of a new burst whose address was taken at cycle accepted."""
        for rule in self.hold_rules:
            if rule.takes(kind, base, length):
                rule.hits += 1
                if rule.first_hit_cycle is None:
                    rule.first_hit_cycle = accepted
                if rule.delay is not None:
                    return rule.delay, None
                return 0, rule
        return 0, None

    def clear_injection(self):
        self.error_rules.clear()
        for rule in self.hold_rules:
            rule.release()
        self.hold_rules.clear()
        self._b_wake.set()

    def allow_writes(self, start, length, tag=""):
        if self.allowed_writes is None:
            self.allowed_writes = []
        self.allowed_writes.append((start, start + length, tag))

    def disallow_writes(self, tag):
        self.allowed_writes = [entry for entry in self.allowed_writes if entry[2] != tag]

    def on_write(self, start, length, callback):
        self.write_listeners.append((start, start + length, callback))

    def _error_beats(self, kind, address, length):
        beats = {}
        for rule in self.error_rules:
            if rule.kind != kind:
                continue
            for index in rule.beats_hit(address, length):
                beats.setdefault(index, rule.resp)
        return beats

    def _violation(self, text):
        self.violations.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error("memory model: %s", text)

    def _check_burst(self, kind, address, length, size, burst, cache, prot):
        if size != 5:
            self._violation(f"{kind} size {size} at 0x{address:x}")
        if burst != 1:
            self._violation(f"{kind} burst type {burst} at 0x{address:x}")
        if length > MAX_BEATS:
            self._violation(f"{kind} of {length} beats at 0x{address:x}")
        if (address & 0xFE0) + length * BEAT_BYTES > 0x1000:
            self._violation(f"{kind} at 0x{address:x} crosses 4 KB")
        if cache is not None and cache != 0b0011:
            self._violation(f"{kind} cache {cache:04b} at 0x{address:x}")
        if prot is not None and prot != 0:
            self._violation(f"{kind} prot {prot} at 0x{address:x}")

    # read path
    async def _accept_reads(self):
        channel = self.read_if.ar_channel
        while True:
            request = await channel.recv()
            address = int(request.araddr)
            length = int(request.arlen) + 1
            self._check_burst(
                "read",
                address,
                length,
                int(request.arsize),
                int(request.arburst),
                int(request.arcache) if hasattr(request, "arcache") else None,
                int(request.arprot) if hasattr(request, "arprot") else None,
            )
            base = address - address % BEAT_BYTES
            data = self.read(base, length * BEAT_BYTES)
            errors = self._error_beats("read", base, length)
            self.read_log.append((self.cycle, int(request.arid), base, length))
            delay, hold = self._take_hold("read", base, length, self.cycle)
            self._pending_reads.append(
                (self.cycle + self.latency + delay, int(request.arid), data, length, errors, hold)
            )
            self.reads_in_flight += 1
            self.max_reads_in_flight = max(self.max_reads_in_flight, self.reads_in_flight)
            self._read_ready.set()

    def _next_read(self):
        """The oldest burst that may go now, and the cycle to look again if none may."""
        blocked = set()
        wake = None
        for entry in self._pending_reads:
            due, identifier, hold = entry[0], entry[1], entry[5]
            if identifier in blocked:
                continue
            # The AR sink reports a handshake one edge late and the R source drives one
            # edge after send, so we release two cycles early to land exactly on the latency.
            held = hold is not None and not hold.released.is_set()
            if not held and due - 2 <= self.cycle:
                return entry, None
            blocked.add(identifier)
            if not held:
                wake = due - 2 if wake is None else min(wake, due - 2)
        return None, wake

    async def _return_reads(self):
        channel = self.read_if.r_channel
        while True:
            while not self._pending_reads:
                self._read_ready.clear()
                await self._read_ready.wait()
            entry, wake = self._next_read()
            if entry is None:
                if wake is not None and wake > self.cycle + 1:
                    await ClockCycles(self.clock, wake - self.cycle)
                else:
                    await RisingEdge(self.clock)
                continue
            due, identifier, data, length, errors, hold = entry
            self._pending_reads.remove(entry)
            if hold is not None:
                hold.sent_cycle = self.cycle
            for index in range(length):
                beat = channel._transaction_obj()
                beat.rid = identifier
                beat.rlast = index == length - 1
                beat.rresp = errors.get(index, OKAY)
                if index in errors:
                    beat.rdata = int.from_bytes(bytes([0xDE]) * BEAT_BYTES, "little")
                else:
                    beat.rdata = int.from_bytes(data[index * BEAT_BYTES : (index + 1) * BEAT_BYTES], "little")
                await channel.send(beat)
            self.reads_in_flight -= 1

    # write path
    async def _accept_writes(self):
        address_channel = self.write_if.aw_channel
        data_channel = self.write_if.w_channel
        while True:
            request = await address_channel.recv()
            accepted = self.cycle
            address = int(request.awaddr)
            length = int(request.awlen) + 1
            identifier = int(request.awid)
            self._check_burst(
                "write",
                address,
                length,
                int(request.awsize),
                int(request.awburst),
                int(request.awcache) if hasattr(request, "awcache") else None,
                int(request.awprot) if hasattr(request, "awprot") else None,
            )
            self.writes_in_flight += 1
            self.max_writes_in_flight = max(self.max_writes_in_flight, self.writes_in_flight)
            base = address - address % BEAT_BYTES
            errors = self._error_beats("write", base, length)
            written = 0
            for index in range(length):
                beat = await data_channel.recv()
                last = int(beat.wlast)
                if last != (index == length - 1):
                    self._violation(f"wlast {last} on beat {index} of {length} at 0x{base:x}")
                if index in errors:
                    continue
                self._store(base + index * BEAT_BYTES, int(beat.wdata), int(beat.wstrb))
                written += bin(int(beat.wstrb)).count("1")
            self.burst_log.append((self.cycle, base, written))
            response = max(errors.values(), default=OKAY)
            delay, hold = self._take_hold("write", base, length, accepted)
            self._pending_b.append([identifier, response, self.cycle + delay, hold])
            self._b_wake.set()

    def _store(self, word_address, data, strobe):
        raw = data.to_bytes(BEAT_BYTES, "little")
        start = None
        for lane in range(BEAT_BYTES + 1):
            enabled = lane < BEAT_BYTES and (strobe >> lane) & 1
            if enabled and start is None:
                start = lane
            elif not enabled and start is not None:
                self._commit(word_address + start, raw[start:lane])
                start = None

    def _commit(self, address, data):
        end = address + len(data)
        if self.allowed_writes is not None and not any(low <= address and end <= high for low, high, _ in self.allowed_writes):
            self._violation(f"write of {len(data)} bytes at 0x{address:x} outside every allowed range")
        self.write_log.append((self.cycle, address, bytes(data)))
        self.ram.write(address, data)
        for low, high, callback in self.write_listeners:
            if address < high and end > low:
                callback(address, bytes(data))

    async def _return_b(self):
        channel = self.write_if.b_channel
        while True:
            sent = False
            blocked_ids = set()
            for entry in list(self._pending_b):
                identifier, response, due, hold = entry
                if identifier in blocked_ids:
                    continue
                if (hold is not None and not hold.released.is_set()) or due > self.cycle:
                    blocked_ids.add(identifier)
                    continue
                beat = channel._transaction_obj()
                beat.bid = identifier
                beat.bresp = response
                self._pending_b.remove(entry)
                if hold is not None:
                    hold.sent_cycle = self.cycle
                await channel.send(beat)
                self.writes_in_flight -= 1
                sent = True
                blocked_ids.add(identifier)
            if not self._pending_b:
                self._b_wake.clear()
                await self._b_wake.wait()
            elif not sent:
                await RisingEdge(self.clock)

    def assert_clean(self):
        assert not self.violations, "memory model saw:\n" + "\n".join(self.violations[:20])
