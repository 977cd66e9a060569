"""Host memory on m_axi_*: cocotbext-axi AxiRam with latency, backpressure and error injection."""

import collections
import logging
import random
from types import SimpleNamespace

import cocotb
from cocotb.queue import Queue
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiBSource, AxiRSource
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.memory import Memory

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


class Request:
    """Signal values of one accepted beat, by port name without the prefix."""

    def __init__(self, values):
        self.__dict__.update(values)


class Sink:
    """One of AR, AW and W, accepting beats into a queue of four with seeded ready drops.

    We only wake on the clock while the DUT holds valid, and sleep on a rising valid
    otherwise, so an idle port costs nothing. Ready is driven as the stock cocotbext-axi sink
    drove it under a pause generator: the ready seen at edge k is low when the queue was full
    after the accept at edge k-1, or when the channel's drop draw of edge k-2 was set. The
    draws are taken from the memory's generator in the same order as before (AR, AW and W
    at each edge), so a seed gives the same stalls in the same cycles. Ready is not redrawn
    while valid is low, because nobody looks at it then.
    """

    def __init__(self, memory, bus, index, limit=4):
        self.memory = memory
        self.index = index
        self.limit = limit
        self.valid = next(handle for name, handle in bus._signals.items() if name.endswith("valid"))
        self.ready = next(handle for name, handle in bus._signals.items() if name.endswith("ready"))
        self.fields = [(name, handle) for name, handle in bus._signals.items() if not name.endswith(("valid", "ready"))]
        self.queue = Queue()
        self.pattern = None
        self.pattern_values = []
        self.pattern_from = 0
        self.driven = 0
        self.pop_edge = -1
        self.pops = 0
        self.task = None
        self.ready.setimmediatevalue(0)

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.driven = 0
        self.ready.value = 0
        while not self.queue.empty():
            self.queue.get_nowait()

    async def recv(self):
        item = await self.queue.get()
        edge = self.memory.cycle
        if edge != self.pop_edge:
            self.pop_edge = edge
            self.pops = 0
        self.pops += 1
        return item

    def set_pause_generator(self, generator=None):
        """Drop ready by a pattern of its own from this edge on, one value an edge, instead of by
        the memory's draws (set_ready_drop goes back to those)."""
        self.pattern = generator
        self.pattern_values = []
        self.pattern_from = self.memory.cycle

    def dropped(self, edge):
        if self.pattern is None:
            return self.memory.dropped(self.index, edge)
        offset = max(edge - self.pattern_from, 0)
        while len(self.pattern_values) <= offset:
            self.pattern_values.append(bool(next(self.pattern)))
        return self.pattern_values[offset]

    def _drive(self, edge, queued):
        """Drive the ready seen at edge + 1, from the queue after the accepts of edge."""
        ready = int(queued < self.limit and not self.dropped(edge - 1))
        if ready != self.driven:
            self.driven = ready
            self.ready.value = ready

    async def _run(self):
        clock_edge = RisingEdge(self.memory.clock)
        valid_rise = RisingEdge(self.valid)
        memory = self.memory
        while True:
            await clock_edge
            edge = memory.cycle
            if self.valid.value:
                if self.driven:
                    self.queue.put_nowait(Request({name: int(handle.value) for name, handle in self.fields}))
                self._drive(edge, self.queue.qsize())
                continue
            self._drive(edge, self.queue.qsize())

            # Idle: the DUT raises valid in the evaluation of some later edge, after the
            # consumers of that edge took their beats, so those pops are added back
            await valid_rise
            later = memory.cycle
            if later != edge:
                popped = self.pops if self.pop_edge == later else 0
                self._drive(later, self.queue.qsize() + popped)


class ArrMemory:
    def __init__(self, dut, clock, latency=200, ready_drop=0.10, seed=1, prefix="m_axi"):
        self.dut = dut
        self.clock = clock
        self.latency = latency
        self.latency_range = None
        self.ready_drop = ready_drop
        self.rng = random.Random(seed)

        # reset is driven from here only, so a DUT reset can leave the memory running
        bus = AxiBus.from_prefix(dut, prefix)
        self.ram = Memory(size=2**62)
        self.ar_channel = Sink(self, bus.read.ar, 0)
        self.aw_channel = Sink(self, bus.write.aw, 1)
        self.w_channel = Sink(self, bus.write.w, 2)
        self.r_channel = AxiRSource(bus.read.r, clock, None)
        self.b_channel = AxiBSource(bus.write.b, clock, None)
        quiet(self.r_channel.log, self.b_channel.log)
        # The channels by interface, under the names cocotbext-axi's AxiRam gives them
        self.read_if = SimpleNamespace(ar_channel=self.ar_channel, r_channel=self.r_channel)
        self.write_if = SimpleNamespace(aw_channel=self.aw_channel, w_channel=self.w_channel, b_channel=self.b_channel)
        self.r_channel.queue_occupancy_limit = 4
        self.b_channel.queue_occupancy_limit = 4

        self.error_rules = []
        self.hold_rules = []
        self.allowed_writes = None
        self._allowed_hit = None
        self.write_listeners = []
        self.violations = []
        self.write_log = []
        self.burst_log = []
        self.read_log = []
        self.reads_in_flight = 0
        self.max_reads_in_flight = 0
        self.writes_in_flight = 0
        self.max_writes_in_flight = 0

        # Cycle count from simulation time, anchored on the first two clock edges
        self._edges_seen = 0
        self._anchor = None
        self._period = None
        cocotb.start_soon(self._find_clock())

        self._tasks = []
        self._pending_reads = collections.deque()
        self._read_ready = Event()
        self._pending_b = []
        self._b_wake = Event()

        self._draws = bytearray()
        self._draws_from = None
        self._install_backpressure()
        self._start()

    # cycles
    async def _find_clock(self):
        edge = RisingEdge(self.clock)
        await edge
        self._edges_seen = 1
        first = get_sim_time()
        await edge
        self._period = get_sim_time() - first
        self._anchor = get_sim_time()
        self._edges_seen = 2

    @property
    def cycle(self):
        """Rising clock edges so far, counting the edge of the current time step."""
        if self._period is None:
            return self._edges_seen
        edges, phase = divmod(get_sim_time() - self._anchor, self._period)
        # A timer due on an edge may run before the clock's own callback of that time step
        if phase == 0 and not self.clock.value:
            edges -= 1
        return 2 + edges

    async def wait_cycles(self, count):
        """Return at the count-th rising edge from now, as ClockCycles does, sleeping on a timer
        up to half a period before it."""
        if count < 3 or self._period is None:
            edge = RisingEdge(self.clock)
            for _ in range(count):
                await edge
            return
        target = self._anchor + (self.cycle + count - 2) * self._period
        await Timer(target - self._period // 2 - get_sim_time(), unit="step")
        await RisingEdge(self.clock)

    # read latency
    def spread_read_latency(self, low, high, seed):
        """Answer each later read burst after a latency drawn from [low, high].

        The draws come from a generator of their own, so the ready drops keep the cycles their
        seed gave them."""
        self.latency_range = (low, high, random.Random(seed))

    def _read_latency(self):
        if self.latency_range is None:
            return self.latency
        low, high, rng = self.latency_range
        return rng.randint(low, high)

    # backpressure
    def _install_backpressure(self):
        """Restart the drop draws, as installing a new pause generator on each channel did.

        Each edge takes three draws, for AR, AW and W, and the first three are taken at once."""
        self._catch_up(self.cycle)
        self._draws = bytearray()
        self._draws_from = self.cycle
        for sink in self.sinks():
            sink.pattern = None

    def _catch_up(self, edge):
        """Take the draws the running generators would have taken up to edge."""
        if self.ready_drop > 0 and self._draws_from is not None:
            for _ in range(3 * (edge - self._draws_from + 1) - len(self._draws)):
                self.rng.random()

    def dropped(self, channel, edge):
        """Whether the channel's ready drop draw in effect from edge on was set."""
        if self.ready_drop <= 0:
            return False
        start = 3 * (max(edge, self._draws_from) - self._draws_from)
        if start >= len(self._draws):
            rng = self.rng
            probability = self.ready_drop
            self._draws.extend(rng.random() < probability for _ in range(start + 3 - len(self._draws)))
        return self._draws[start + channel]

    def set_ready_drop(self, probability):
        self._catch_up(self.cycle)
        self.ready_drop = probability
        self._draws = bytearray()
        self._draws_from = self.cycle
        for sink in self.sinks():
            sink.pattern = None

    # processes
    def _start(self):
        for sink in self.sinks():
            sink.start()
        self._tasks = [
            cocotb.start_soon(self._accept_reads()),
            cocotb.start_soon(self._return_reads()),
            cocotb.start_soon(self._accept_writes()),
            cocotb.start_soon(self._return_b()),
        ]

    def _stop(self):
        for sink in self.sinks():
            sink.stop()
        for task in self._tasks:
            task.cancel()
        self._tasks = []

    def sinks(self):
        return (self.ar_channel, self.aw_channel, self.w_channel)

    def hold_reset(self, active):
        """Hold the memory system in reset (active=True) and release it; it forgets every burst."""
        if active:
            self._stop()
            for channel in (self.r_channel, self.b_channel):
                channel.assert_reset(True)
                channel.clear()
            self._pending_reads.clear()
            self._pending_b.clear()
            self.reads_in_flight = 0
            self.writes_in_flight = 0
        else:
            for channel in (self.r_channel, self.b_channel):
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
        self._allowed_hit = None

    def _allowed(self, address, end):
        """Whether one allowed range holds [address, end). The range of the last hit is tried
        first, because beats of a burst land in the same buffer, and then the newest ones."""
        hit = self._allowed_hit
        if hit is not None and hit[0] <= address and end <= hit[1]:
            return True
        for entry in reversed(self.allowed_writes):
            if entry[0] <= address and end <= entry[1]:
                self._allowed_hit = entry
                return True
        return False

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
        channel = self.ar_channel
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
                (self.cycle + self._read_latency() + delay, int(request.arid), data, length, errors, hold)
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
        channel = self.r_channel
        while True:
            while not self._pending_reads:
                self._read_ready.clear()
                await self._read_ready.wait()
            entry, wake = self._next_read()
            if entry is None:
                if wake is not None and wake > self.cycle + 1:
                    await self.wait_cycles(wake - self.cycle)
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
        address_channel = self.aw_channel
        data_channel = self.w_channel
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
        if self.allowed_writes is not None and not self._allowed(address, end):
            self._violation(f"write of {len(data)} bytes at 0x{address:x} outside every allowed range")
        self.write_log.append((self.cycle, address, bytes(data)))
        self.ram.write(address, data)
        for low, high, callback in self.write_listeners:
            if address < high and end > low:
                callback(address, bytes(data))

    async def _return_b(self):
        channel = self.b_channel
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
