"""Software side of the testbench: rings, descriptors, SA records, keys and completions."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer

from axi_mem import ArrMemory
from common import sim
from model import choices, crypto, layouts
from model.header import H
from model.layouts import Record, SaFields
from model.model import Model
from regs import Regs, ResetAbort
from scoreboard import Scoreboard


CLOCK_NS = 2
RING_AREA = 0x1_0000_0000
CQ_AREA = 0x2_0000_0000
IRQ_AREA = 0x3_0000_0000
SA_TABLE = 0x4_0000_0000
BUFFER_AREA = 0x10_0000_0000
AREA_STRIDE = 0x10_0000
SA_TABLE_BYTES = 65536 * layouts.SA_BYTES
SA_IRQ_ADDRESS = IRQ_AREA + 0x8000
ERR_IRQ_ADDRESS = IRQ_AREA + 0x8100


class Allocator:
    def __init__(self, base):
        self.next = base

    def take(self, size, align=64, offset=0):
        start = (self.next + align - 1) // align * align + offset
        self.next = start + size
        return start


class Ring:
    def __init__(self, number, size_log2, cq_log2):
        self.number = number
        self.size_log2 = size_log2
        self.cq_log2 = cq_log2
        self.base = RING_AREA + number * AREA_STRIDE
        self.cq_base = CQ_AREA + number * AREA_STRIDE
        self.irq_address = IRQ_AREA + number * 64
        self.tail = 0
        self.doorbell_tail = 0
        self.consumed = 0
        self.consume = True
        self.interrupts = []
        self.irq_hooked = False

    @property
    def entries(self):
        return 1 << self.size_log2

    @property
    def cq_entries(self):
        return 1 << self.cq_log2

    def clear_counters(self):
        self.tail = 0
        self.doorbell_tail = 0
        self.consumed = 0


class Env:
    """Clock, reset, memory, registers, model and scoreboard around arr_top."""

    def __init__(self, dut, seed=1, latency=200, ready_drop=0.10):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = ArrMemory(dut, dut.clk, latency=latency, ready_drop=ready_drop, seed=seed)
        self.regs = Regs(dut)
        self.model = Model(self.memory.read)
        self.model.sa_base = SA_TABLE
        self.model.chacha_enabled = bool(
            sim.TOP_BUILDS[os.environ.get("ARR_TOP_BUILD", "top")].get("CHACHA_EN", 1))
        self.scoreboard = Scoreboard(self.memory, self.model, dut._log)
        self.buffers = Allocator(BUFFER_AREA)
        self.rings = {}
        self.device_key = bytes(self.rng.getrandbits(8) for _ in range(32))
        self.cookie = 0x1000
        self.sa_interrupts = []
        self.error_interrupts = []
        self._collector = None
        self.epoch = 0
        self.poll_cycles = 32

        self.memory.allow_writes(SA_TABLE, SA_TABLE_BYTES, "table")
        self.memory.allow_writes(IRQ_AREA, 0x10000, "irq")
        self.memory.on_write(SA_IRQ_ADDRESS, 4, lambda address, data: self.sa_interrupts.append((self.memory.cycle, data)))
        self.memory.on_write(ERR_IRQ_ADDRESS, 4, lambda address, data: self.error_interrupts.append((self.memory.cycle, data)))

    # clock and reset
    async def start(self, reset_cycles=8):
        await self.hold_inputs_in_reset()
        await ClockCycles(self.dut.clk, reset_cycles)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 4)

    async def hold_inputs_in_reset(self):
        """Assert rst_n before the first clock edge, with a falling edge the asynchronous resets see."""
        self.dut.rst_n.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_n.value = 0
        self.dut.entropy_valid.value = 0
        self.dut.entropy_data.value = 0
        self.dut.device_key.value = 0
        self.dut.device_key_valid.value = 0
        await Timer(1, unit="ns")
        # The clock toggles in the simulator rather than in a Python task
        Clock(self.dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()

    def after_block_reset(self):
        dropped = self.scoreboard.forget()
        self.model.after_reset()
        self.model.zeroize()
        for ring in self.rings.values():
            ring.clear_counters()
            self.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)
        return dropped

    async def soft_reset(self, timeout_cycles=200000):
        await self.regs.write(H.REG_CTRL, H.CTRL_SOFT_RESET)
        for _ in range(timeout_cycles // 16):
            status = await self.regs.read(H.REG_STATUS)
            if not status & H.STATUS_SOFT_RESET_BUSY:
                return self.after_block_reset()
            await self.memory.wait_cycles(16)
        raise AssertionError("STATUS.SOFT_RESET_BUSY never cleared")

    # global setup
    async def configure(self, key=True):
        await self.regs.write64(H.REG_SA_BASE_LO, H.REG_SA_BASE_HI, SA_TABLE)
        await self.regs.write64(H.REG_SA_IRQ_ADDR_LO, H.REG_SA_IRQ_ADDR_HI, SA_IRQ_ADDRESS)
        await self.regs.write(H.REG_SA_IRQ_DATA, 0x5A00_0000)
        await self.regs.write64(H.REG_ERR_IRQ_ADDR_LO, H.REG_ERR_IRQ_ADDR_HI, ERR_IRQ_ADDRESS)
        await self.regs.write(H.REG_ERR_IRQ_DATA, 0xE0E0_0001)
        if key:
            await self.load_device_key()

    async def load_device_key(self, key=None):
        key = key or self.device_key
        byteorder = "little" if choices.DEVICE_KEY_FIRST_BYTE_LOW else "big"
        self.dut.device_key.value = int.from_bytes(key, byteorder)
        self.dut.device_key_valid.value = 1
        await self.regs.write(H.REG_KEY_CMD, H.KEY_CMD_LOAD)
        for _ in range(2000):
            if await self.regs.read(H.REG_KEY_STATUS) & H.KEY_STATUS_LOADED:
                break
            await self.memory.wait_cycles(8)
        else:
            raise AssertionError("KEY_STATUS.LOADED never set")
        self.dut.device_key_valid.value = 0
        self.model.load_device_key(key)

    async def setup_ring(self, number, size_log2=8, cq_log2=8, weight=1, limit=32, irq_threshold=None, irq_timer=0):
        ring = self.rings.get(number) or Ring(number, size_log2, cq_log2)
        ring.size_log2 = size_log2
        ring.cq_log2 = cq_log2
        self.rings[number] = ring
        self.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)
        self.memory.allow_writes(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES, f"cq{number}")
        write = self.regs.write_ring
        await write(number, H.RING_BASE_LO, ring.base & 0xFFFFFFFF)
        await write(number, H.RING_BASE_HI, ring.base >> 32)
        await write(number, H.RING_SIZE, size_log2)
        await write(number, H.RING_CQ_BASE_LO, ring.cq_base & 0xFFFFFFFF)
        await write(number, H.RING_CQ_BASE_HI, ring.cq_base >> 32)
        await write(number, H.RING_CQ_SIZE, cq_log2)
        await write(number, H.RING_CFG, weight << H.RING_CFG_WEIGHT_SHIFT | limit << H.RING_CFG_LIMIT_SHIFT)
        await write(number, H.RING_IRQ_ADDR_LO, ring.irq_address & 0xFFFFFFFF)
        await write(number, H.RING_IRQ_ADDR_HI, ring.irq_address >> 32)
        await write(number, H.RING_IRQ_DATA, 0x1C00_0000 | number)
        if irq_threshold is not None:
            if not ring.irq_hooked:
                ring.irq_hooked = True
                self.memory.on_write(ring.irq_address, 4, lambda address, data, ring=ring: ring.interrupts.append((self.memory.cycle, data)))
            await write(number, H.RING_IRQ_CFG, H.RING_IRQ_CFG_ENABLE | irq_threshold)
            await write(number, H.RING_IRQ_TIMER, irq_timer)
        await write(number, H.RING_CMD, H.RING_CMD_START)
        return ring

    async def ring_command(self, number, command):
        await self.regs.write_ring(number, H.RING_CMD, command)

    async def wait_ring_reset(self, number, timeout_cycles=200000, failure=None):
        """Poll the ring's STATUS every 16 cycles until its reset is no longer busy, and return
        the STATUS that showed it."""
        for _ in range(timeout_cycles // 16):
            status = await self.regs.read_ring(number, H.RING_STATUS)
            if not status & H.RING_STATUS_RESET_BUSY:
                return status
            await self.memory.wait_cycles(16)
        raise AssertionError(failure or f"ring {number} reset never finished")

    async def ring_reset(self, number, timeout_cycles=200000):
        await self.ring_command(number, H.RING_CMD_RESET)
        await self.wait_ring_reset(number, timeout_cycles)
        ring = self.rings[number]
        ring.clear_counters()
        self.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)

    # buffers
    def place(self, data, pieces=1, offset=None):
        """Write data flat (pieces=1) or over an SG list of pieces; returns (address, sg_count)."""
        if pieces == 1:
            address = self.buffers.take(len(data) + 64, offset=self.rng.randrange(32) if offset is None else offset)
            self.memory.write(address, data)
            return address, 0
        cuts = sorted(self.rng.sample(range(1, len(data)), pieces - 1)) if len(data) > pieces else []
        bounds = [0] + cuts + [len(data)]
        entries = b""
        for start, end in zip(bounds, bounds[1:]):
            address = self.buffers.take(end - start + 64, offset=self.rng.randrange(32))
            self.memory.write(address, data[start:end])
            entries += layouts.sg_entry(address, end - start)
        for _ in range(pieces - len(bounds) + 1):
            entries += layouts.sg_entry(0, 0)
        table = self.buffers.take(len(entries), align=16)
        self.memory.write(table, entries)
        return table, len(entries) // layouts.SG_BYTES

    def reserve(self, capacity, pieces=1, tag="dst"):
        """Output space flat or over pieces SG entries, writable by the block."""
        if pieces == 1:
            address = self.buffers.take(capacity + 64, offset=self.rng.randrange(32))
            self.memory.zero(address, capacity)
            self.memory.allow_writes(address, capacity, tag)
            return address, 0
        sizes = [capacity // pieces] * pieces
        sizes[-1] += capacity - sum(sizes)
        entries = b""
        for size in sizes:
            address = self.buffers.take(size + 64, offset=self.rng.randrange(32))
            self.memory.zero(address, size)
            self.memory.allow_writes(address, size, tag)
            entries += layouts.sg_entry(address, size)
        table = self.buffers.take(len(entries), align=16)
        self.memory.write(table, entries)
        return table, pieces

    # descriptors
    def next_cookie(self):
        self.cookie += 1
        return self.cookie

    def post(self, number, desc, any_generation_since=None):
        ring = self.rings[number]
        assert ring.tail - ring.consumed < ring.entries - 1, f"ring {number} full"
        index = ring.tail % ring.entries
        self.memory.write(ring.base + index * layouts.DESC_BYTES, desc)
        expected = self.model.submit(number, index, desc, SA_TABLE, any_generation_since)
        self.scoreboard.expect(expected)
        ring.tail += 1
        return expected

    async def doorbell(self, number):
        ring = self.rings[number]
        if ring.doorbell_tail != ring.tail:
            ring.doorbell_tail = ring.tail
            await self.regs.write_ring(number, H.RING_TAIL, ring.tail % ring.entries)

    def room(self, number):
        ring = self.rings[number]
        return ring.entries - 1 - (ring.tail - ring.consumed)

    def stage_sa(self, fields, wrap_key=None):
        if not fields.blob:
            fields.blob = crypto.wrap_key(wrap_key or self.device_key, fields.key)
        record = layouts.sa_record(fields)
        address = self.buffers.take(layouts.SA_BYTES, align=64)
        self.memory.write(address, record)
        return address

    def install_sa(self, fields, tamper=False):
        """Write a sealed table record directly, as a completed sa_add would leave it."""
        material = fields.key + bytes(crypto.KEY_MATERIAL_BYTES - len(fields.key))
        blob = bytearray(crypto.seal_key(self.device_key, fields.index, material))
        if tamper:
            blob[20] ^= 0x10
        fields.blob = bytes(blob)
        fields.blob_format = H.BLOB_SEALED
        record = layouts.sa_record(fields)
        self.memory.write(SA_TABLE + layouts.SA_BYTES * fields.index, record)
        self.model.install(fields, sealed_ok=not tamper)

    def sa_add(self, number, fields, wrap_key=None):
        address = self.stage_sa(fields, wrap_key)
        return self.post(number, layouts.sa_descriptor(H.OP_SA_ADD, self.next_cookie(), fields.index, address))

    def sa_delete(self, number, sa_index):
        return self.post(number, layouts.sa_descriptor(H.OP_SA_DELETE, self.next_cookie(), sa_index))

    def sa_flush(self, number, sa_index, everything=False):
        flags = H.DESC_FLAG_FLUSH_ALL if everything else 0
        return self.post(number, layouts.sa_descriptor(H.OP_SA_FLUSH, self.next_cookie(), sa_index, flags=flags))

    def esp(self, number, opcode, sa_index, packet, src_pieces=1, dst_pieces=1, slack=64, dst_len=None,
            any_generation_since=None, read_error=None, write_error=None):
        src, src_sg = self.place(packet, src_pieces)
        capacity = len(packet) + slack if dst_len is None else dst_len
        dst, dst_sg = self.reserve(max(capacity, 1), dst_pieces, tag=f"dst{self.epoch}")
        if read_error is not None:
            span = len(packet) if src_sg == 0 else layouts.SG_BYTES * src_sg
            self.memory.inject_error(src, src + span, read_error, "read")
            self.model.add_bus_error(src, src + span)
        if write_error is not None:
            for address, length in self.pieces(dst, dst_sg, capacity):
                self.memory.inject_error(address, address + length, write_error, "write")
                self.model.add_bus_error(address, address + length)
        desc = layouts.esp_descriptor(
            opcode, self.next_cookie(), sa_index, len(packet), src, dst, capacity, src_sg, dst_sg
        )
        return self.post(number, desc, any_generation_since)

    def pieces(self, address, sg_count, length):
        if sg_count == 0:
            return [(address, length)]
        entries = self.memory.read(address, layouts.SG_BYTES * sg_count)
        return [entry[:2] for entry in layouts.sg_entries(entries)]

    def esp_out(self, number, sa_index, packet, **options):
        return self.esp(number, H.OP_ESP_OUT, sa_index, packet, **options)

    def esp_in(self, number, sa_index, packet, **options):
        return self.esp(number, H.OP_ESP_IN, sa_index, packet, **options)

    # completions
    def start_collector(self):
        if self._collector is None:
            self._collector = cocotb.start_soon(self._collect())

    async def _collect(self):
        while True:
            await self.memory.wait_cycles(self.poll_cycles)
            for ring in list(self.rings.values()):
                if ring.consume:
                    try:
                        await self.drain(ring)
                    except ResetAbort:
                        break

    async def drain(self, ring, acknowledge=True):
        taken = 0
        while True:
            slot = ring.consumed % ring.cq_entries
            raw = self.memory.read(ring.cq_base + slot * layouts.RECORD_BYTES, layouts.RECORD_BYTES)
            phase = ((ring.consumed // ring.cq_entries) + 1) & 1
            record = Record.unpack(raw)
            if (record.flags & H.CQ_FLAG_PHASE) != phase:
                break
            self.scoreboard.record(ring.number, record, phase)
            ring.consumed += 1
            taken += 1
        if taken and acknowledge:
            await self.regs.write_ring(ring.number, H.RING_CQ_HEAD, ring.consumed % ring.cq_entries)
        return taken

    async def wait_done(self, rings=None, timeout_cycles=400000, stall_cycles=30000):
        """Wait for every expected record; fail on the timeout or when no record arrives for stall_cycles."""
        rings = list(self.rings) if rings is None else rings
        start = self.memory.cycle
        progress = (sum(self.scoreboard.completed.values()), start)
        while any(self.scoreboard.outstanding(number) for number in rings):
            done = sum(self.scoreboard.completed.values())
            if done != progress[0]:
                progress = (done, self.memory.cycle)
            now = self.memory.cycle
            if now - start > timeout_cycles or now - progress[1] > stall_cycles:
                left = {number: self.scoreboard.outstanding(number) for number in rings if self.scoreboard.outstanding(number)}
                raise AssertionError(f"completions missing at cycle {now} (last record at {progress[1]}): {left}")
            await self.memory.wait_cycles(64)
        if not self.scoreboard.outstanding():
            self.model.sync_inbound()

    def finish(self):
        self.scoreboard.check_sequence_sets()
        for problem in self.model.check_inbound_order(self.scoreboard.delivered):
            self.scoreboard.error(problem)
        self.scoreboard.assert_clean()
        self.memory.assert_clean()


def sa_fields(rng, index, key_bytes=32, inbound=False, tunnel=True, esn=False, outer_ipv6=False, **extra):
    from scapy.layers.inet import IP
    from scapy.layers.inet6 import IPv6

    if outer_ipv6:
        template = bytes(IPv6(src=f"fd00::{index:x}", dst="fd00::ffff", hlim=64, tc=0, fl=index & 0xFFFFF))
    else:
        template = bytes(IP(src=f"192.0.{(index >> 8) & 255}.{index & 255}", dst="198.51.100.1", ttl=64, id=index & 0xFFFF))
    return SaFields(
        index=index,
        key=bytes(rng.getrandbits(8) for _ in range(key_bytes)),
        salt=bytes(rng.getrandbits(8) for _ in range(4)),
        spi=0xC0000000 | index,
        inbound=inbound,
        tunnel=tunnel,
        esn=esn,
        outer_ipv6=outer_ipv6,
        template=template,
        **extra,
    )


def inner_packet(rng, size, version=4, options=False):
    from scapy.layers.inet import IP, UDP, IPOption_NOP
    from scapy.layers.inet6 import IPv6
    from scapy.packet import Raw

    if version == 4:
        header = IP(src="10.1.2.3", dst="10.4.5.6", ttl=rng.randrange(1, 255), id=rng.randrange(65536))
        if options:
            header.options = [IPOption_NOP()] * (4 * rng.randrange(1, 10))
        overhead = 20 + (len(header.options) if options else 0) + 8
    else:
        header = IPv6(src="2001:db8::1", dst="2001:db8::2", hlim=rng.randrange(1, 255))
        overhead = 48
    body = bytes(rng.getrandbits(8) for _ in range(max(size - overhead, 0)))
    return bytes(header / UDP(sport=rng.randrange(1024, 65535), dport=4500) / Raw(body))


def inbound_packet(fields, inner, seq):
    """An ESP packet as a peer would send it, built by scapy."""
    return crypto.encapsulate(dict(fields.as_dict(), esn=False), inner, seq)

