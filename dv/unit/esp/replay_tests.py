"""Inbound anti-replay, ESN inference and the per-SA commit, against the sequential judge."""

import os
import random
import struct

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cryptography.hazmat.primitives.ciphers.aead import AESGCM
from scapy.all import IP, IPv6, raw

from esp_model import (
    ST_BAD_PADDING, ST_BUS_ERROR, ST_ICV_MISMATCH, ST_LIFETIME_EXPIRED, ST_REPLAY_REJECT,
    ST_SUCCESS, WINDOW_BITS, WORD, ReplayWindow,
)
from esp_tests import HANG_CYCLES, Job, SecurityAssociationModel, check_job, check_unpins, inner_packet, start


def window_bits(seen):
    bits = 0
    for number in seen:
        bits |= 1 << (number % WINDOW_BITS)
    return bits


class InboundStream:
    """Packets of one inbound SA, judged by the sequential model in submission order."""

    def __init__(self, env, entry, index, rng, esn, top=0, seen=(), tunnel=True, replay=True,
                 limits=None, packets=0, byte_count=0):
        seen = [number for number in seen if top - WINDOW_BITS < number <= top]
        self.env = env
        self.rng = rng
        self.sa = env.add_sa(SecurityAssociationModel(
            entry, index, rng, True, tunnel, esn, 2, limits=limits, seq=top, replay=replay,
            window=window_bits(seen)))
        self.sa.state["packets"] = packets
        self.sa.state["bytes"] = byte_count
        limits = self.sa.limits
        self.judge = ReplayWindow(esn, top, seen, replay, limits["hard_packets"],
                                  limits["hard_bytes"], packets, byte_count)
        self.jobs = []

    def build(self, number, length=None, version=4):
        """A genuine packet with the given full sequence number, and its decrypted output."""
        packet = inner_packet(self.rng, version, length or self.rng.randrange(40, 400))
        low, high = number & WORD, number >> 32
        scapy_sa = self.sa.scapy_sa(esn_high=high)
        scapy_sa.seq_num = low
        data = raw(scapy_sa.encrypt(packet, iv=number.to_bytes(8, "big")))
        outer = IPv6(data) if data[0] >> 4 == 6 else IP(data)
        output = raw(self.sa.scapy_sa(esn_high=high).decrypt(outer))
        return data, output

    def build_bad_padding(self, number):
        inner = raw(inner_packet(self.rng, 4, self.rng.randrange(40, 200)))
        plain = inner + bytes([1, 2, 7]) + bytes([3, 4])
        low = number & WORD
        iv = number.to_bytes(8, "big")
        header = struct.pack("!LL", self.sa.spi, low)
        aad = struct.pack("!LLL", self.sa.spi, number >> 32, low) if self.sa.esn else header
        body = header + iv + AESGCM(self.sa.key).encrypt(self.sa.salt + iv, plain, aad)
        outer = raw(IP(src="192.0.2.9", dst="192.0.2.10", proto=50, len=20 + len(body)))
        return outer + body

    def send(self, number, length=None, forged=False, bad_padding=False, dispatch_number=None,
             data=None, output=None):
        """Queue one packet whose ICV was computed with number and predict its record."""
        if data is None:
            if bad_padding:
                data, output = self.build_bad_padding(number), b""
            else:
                data, output = self.build(number, length)
        if forged:
            corrupt = bytearray(data)
            corrupt[-1] ^= 0x80
            data = bytes(corrupt)
        status = self.judge.judge(number & WORD, len(data), number, genuine=not forged,
                                  bad_padding=bad_padding, dispatch_number=dispatch_number)
        expect = dict(status=status)
        if status == ST_SUCCESS:
            expect.update(output=output, info=number & WORD, write_limit=len(data))
        job = self.env.submit(Job(self.sa, data, expect=expect))
        job.number = number
        self.jobs.append(job)
        return job

    def check(self):
        for job in self.jobs:
            check_job(self.env, job)
        assert self.sa.state["seq"] == self.judge.top, (
            f"SA {self.sa.index}: top {self.sa.state['seq']:#x}, expected {self.judge.top:#x}")
        assert self.sa.window == self.judge.bitmap(), f"SA {self.sa.index}: window bits differ"
        assert self.sa.state["packets"] == self.judge.packets, f"SA {self.sa.index}: packet count"
        assert self.sa.state["bytes"] == self.judge.bytes, f"SA {self.sa.index}: byte count"


async def finish(env, streams, limit=HANG_CYCLES):
    jobs = [job for stream in streams for job in stream.jobs]
    await env.wait_all(jobs, limit)
    for stream in streams:
        stream.check()
    check_unpins(env, jobs)
    env.check_models()
    assert env.window_writes_alone == 0, "window written without its state"
    return jobs


def statuses(stream):
    return [job.done["status"] for job in stream.jobs]


@cocotb.test()
async def window_edge(dut):
    """Out-of-order packets just below, at and just above the left edge, then a later packet in
    flight moves the edge past some of them."""
    env = await start(dut, seed=1101)
    rng = random.Random(21)
    top = 5000
    seen = [top, top - 3, top - 1022, top - 1023, top - 700]
    stream = InboundStream(env, 3, 1200, rng, esn=False, top=top, seen=seen)
    edge = top - WINDOW_BITS + 1
    for number in (edge - 1, edge, edge + 1, edge + 2, top - 700, top - 2, top + 1):
        stream.send(number)
    stream.send(top + 300)
    for number in (edge + 3, edge + 299, edge + 300, edge + 301, top - 1, top + 2):
        stream.send(number)
    stream.send(top + 300)
    await finish(env, [stream])
    assert statuses(stream) == [
        ST_REPLAY_REJECT, ST_REPLAY_REJECT, ST_REPLAY_REJECT, ST_SUCCESS, ST_REPLAY_REJECT,
        ST_SUCCESS, ST_SUCCESS, ST_SUCCESS, ST_REPLAY_REJECT, ST_REPLAY_REJECT, ST_SUCCESS,
        ST_SUCCESS, ST_SUCCESS, ST_SUCCESS, ST_REPLAY_REJECT], statuses(stream)


@cocotb.test()
async def esn_rollover(dut):
    """ESN low-word rollover inside the window: numbers on both sides of a high-word boundary
    in flight together, inferred as N and N + 1."""
    env = await start(dut, seed=1102)
    rng = random.Random(22)
    base = (8 << 32) - 200
    seen = [base, base - 5, base - 900]
    stream = InboundStream(env, 4, 1201, rng, esn=True, top=base, seen=seen)
    plan = [base - 100, (8 << 32) + 5, base - 5, base + 150, (8 << 32) + 3, base - 900,
            (8 << 32) + 700, base + 180, (8 << 32) + 5, (8 << 32) - 1, 8 << 32,
            base - 1000]
    for number in plan:
        stream.send(number)

    # A packet whose ICV was computed with the other high word fails, and moves nothing
    stream.send((9 << 32) + 800)
    stream.send((7 << 32) + 20)
    await finish(env, [stream])
    assert statuses(stream)[-2:] == [ST_ICV_MISMATCH, ST_ICV_MISMATCH], statuses(stream)
    assert stream.judge.top == (8 << 32) + 700


@cocotb.test()
async def duplicates_and_failures(dut):
    """Copies in flight together, replays of committed packets, ICV failures and bad padding
    that must leave the window alone, then the genuine packet with the same number."""
    env = await start(dut, seed=1103)
    rng = random.Random(23)
    stream = InboundStream(env, 5, 1202, rng, esn=False, top=100, seen=[100, 99])
    data, output = stream.build(150)
    for _ in range(3):
        stream.send(150, data=data, output=output)
    stream.send(2000, forged=True)
    stream.send(1500)
    stream.send(2000)
    stream.send(2500, bad_padding=True)
    stream.send(1800)
    stream.send(2500)
    await finish(env, [stream])
    assert statuses(stream) == [
        ST_SUCCESS, ST_REPLAY_REJECT, ST_REPLAY_REJECT, ST_ICV_MISMATCH, ST_SUCCESS, ST_SUCCESS,
        ST_BAD_PADDING, ST_SUCCESS, ST_SUCCESS], statuses(stream)

    # Replays of committed packets, all pre-rejected at dispatch
    for number in (150, 1500, 2000, 2500, 1800, 100):
        stream.send(number)
    await finish(env, [stream])
    assert statuses(stream)[-6:] == [ST_REPLAY_REJECT] * 6, statuses(stream)


@cocotb.test()
async def lifetime_in_flight(dut):
    """Hard packet and byte limits reached with several packets of the SA in flight."""
    env = await start(dut, seed=1104)
    rng = random.Random(24)
    packets = InboundStream(env, 6, 1203, rng, esn=False, top=40, seen=[40],
                            limits=dict(hard_packets=1000000, soft_packets=999990),
                            packets=999999, byte_count=5)
    byte_limited = InboundStream(env, 7, 1204, rng, esn=True, top=40, seen=[40],
                                 limits=dict(hard_bytes=3000), packets=3, byte_count=1200)
    for number in range(41, 61):
        packets.send(number, length=120)
        byte_limited.send(number, length=300)
    await finish(env, [packets, byte_limited])
    assert statuses(packets) == [ST_SUCCESS] + [ST_LIFETIME_EXPIRED] * 19, statuses(packets)
    assert statuses(byte_limited).count(ST_SUCCESS) >= 2
    assert packets.jobs[0].done["soft_lifetime"] == 1
    assert env.irqs == [1203], f"SA interrupts {env.irqs}"


@cocotb.test()
async def sequence_extremes(dut):
    """Sequence numbers 0, 2^32 - 1 and 2^64 - 1, and a number past the ESN space."""
    env = await start(dut, seed=1105)
    rng = random.Random(25)
    fresh = InboundStream(env, 8, 1205, rng, esn=False)
    fresh.send(0)
    fresh.send(0)
    fresh.send(1)
    plain = InboundStream(env, 9, 1206, rng, esn=False, top=WORD - 10, seen=[WORD - 10])
    plain.send(WORD)
    plain.send(WORD - 1)
    plain.send(WORD)
    plain.send(5)
    wide = InboundStream(env, 10, 1207, rng, esn=True, top=(1 << 64) - 20, seen=[(1 << 64) - 20])
    wide.send((1 << 64) - 1)
    wide.send((1 << 64) - 2)
    wide.send((1 << 64) - 1)
    wide.send(3)
    fresh_esn = InboundStream(env, 11, 1208, rng, esn=True)
    for number in (0, 1000, WORD):
        fresh_esn.send(number)
    await finish(env, [fresh, plain, wide, fresh_esn])

    # The top must be committed before low word 2^32 - 1 is dispatched again, because dispatch
    # would place it one word below a top of 1000
    fresh_esn.send(3000)
    await finish(env, [fresh, plain, wide, fresh_esn])
    fresh_esn.send(WORD)
    fresh_esn.send(1 << 32)
    await finish(env, [fresh, plain, wide, fresh_esn])
    assert statuses(fresh) == [ST_SUCCESS, ST_REPLAY_REJECT, ST_SUCCESS], statuses(fresh)
    assert statuses(plain) == [ST_SUCCESS, ST_SUCCESS, ST_REPLAY_REJECT, ST_REPLAY_REJECT]
    assert statuses(wide) == [ST_SUCCESS, ST_SUCCESS, ST_REPLAY_REJECT, ST_REPLAY_REJECT]
    assert wide.sa.state["seq"] == (1 << 64) - 1
    # Low word 2^32 - 1 is placed one word below a top of 1000, so its ICV fails there, while a
    # top of 3000 places it above
    assert statuses(fresh_esn) == [ST_SUCCESS, ST_SUCCESS, ST_ICV_MISMATCH, ST_SUCCESS, ST_SUCCESS,
                                   ST_SUCCESS], statuses(fresh_esn)


@cocotb.test()
async def high_word_changes(dut):
    """Protocol model finding: the high word inferred at dispatch differs from the one at the
    commit, so the genuine packet completes with ICV mismatch and is accepted when sent again."""
    env = await start(dut, seed=1106)
    rng = random.Random(26)
    stream = InboundStream(env, 12, 1209, rng, esn=True)
    far = 0xFFFF_FC01
    stream.send(1, length=1400)
    # At dispatch the top is still 0, which places low word 0xFFFFFC01 one word below
    stream.send(far, length=64, dispatch_number=far - (1 << 32))
    await finish(env, [stream])
    assert statuses(stream) == [ST_SUCCESS, ST_ICV_MISMATCH], statuses(stream)
    assert stream.sa.state["seq"] == 1
    stream.send(far, length=64)
    await finish(env, [stream])
    assert statuses(stream)[-1] == ST_SUCCESS and stream.sa.state["seq"] == far


@cocotb.test()
async def lifetime_hides_high_word(dut):
    """Protocol model finding: the hard limit is checked before the high-word agreement, so a
    packet whose high word changed gets lifetime expired once the limit is reached."""
    env = await start(dut, seed=1107)
    rng = random.Random(27)
    stream = InboundStream(env, 13, 1210, rng, esn=True, limits=dict(hard_packets=2))
    stream.send(1)
    await finish(env, [stream])
    stream.send(2, length=1400)
    stream.send(0xFFFF_FC02, length=64, dispatch_number=0xFFFF_FC02 - (1 << 32))
    await finish(env, [stream])
    assert statuses(stream) == [ST_SUCCESS, ST_SUCCESS, ST_LIFETIME_EXPIRED], statuses(stream)


@cocotb.test()
async def replay_off_and_errors(dut):
    """With anti-replay off a copy is accepted again, and bus errors pass the commit without
    touching the window or holding up the next packet."""
    env = await start(dut, seed=1108)
    rng = random.Random(28)
    open_sa = InboundStream(env, 14, 1211, rng, esn=True, top=50, seen=[50], replay=False)
    data, output = open_sa.build(60)
    open_sa.send(60, data=data, output=output)
    open_sa.send(60, data=data, output=output)
    open_sa.send(20)
    # Without ESN a number below the window can be accepted, and its bit must stay clear
    plain_open = InboundStream(env, 16, 1213, rng, esn=False, top=5000, replay=False)
    for number in (5001, 5001, 2000):
        plain_open.send(number)
    guarded = InboundStream(env, 15, 1212, rng, esn=False, top=50, seen=[50])
    failing = guarded.send(70, length=300)
    env.memory.read_errors.append((failing.src + 100, failing.src + 101))
    guarded.judge = ReplayWindow(False, 50, [50])
    failing.expect = dict(status=ST_BUS_ERROR)
    guarded.send(70)
    guarded.send(69)
    await finish(env, [open_sa, plain_open, guarded])
    assert statuses(open_sa) == [ST_SUCCESS] * 3
    assert statuses(plain_open) == [ST_SUCCESS] * 3
    assert plain_open.sa.window == 1 << (5001 % WINDOW_BITS)
    assert statuses(guarded) == [ST_BUS_ERROR, ST_SUCCESS, ST_SUCCESS], statuses(guarded)


@cocotb.test()
async def random_inbound(dut):
    """Random inbound traffic on several SAs with reordering inside and across the window,
    copies, forgeries and bad padding, under back-pressure on every stream."""
    env = await start(dut, seed=1109, pressure=0.2, read_latency=40)
    rng = random.Random(29)
    count = 600 if os.environ.get("ARR_LONG") == "1" else 160
    streams = []
    for index in range(6):
        esn = index % 2 == 0
        top = ((index + 3) << 32) - 600 if esn else 3000 + 5000 * index
        seen = [top - rng.randrange(WINDOW_BITS + 200) for _ in range(200)] + [top]
        streams.append(InboundStream(env, 40 + 97 * index, 1300 + index, rng, esn, top=top,
                                     seen=seen, tunnel=index != 3))
    leads = [stream.judge.top for stream in streams]
    for _ in range(count):
        while len(env.free_ids) < 8:
            await RisingEdge(dut.clk)
        pick = rng.randrange(len(streams))
        stream = streams[pick]
        roll = rng.random()
        if roll < 0.4:
            leads[pick] += rng.randrange(1, 200)
            number = leads[pick]
        elif roll < 0.5:
            number = leads[pick] + rng.randrange(WINDOW_BITS, 3 * WINDOW_BITS)
        else:
            number = leads[pick] - rng.randrange(WINDOW_BITS + 100)
        if rng.random() < 0.08 and stream.jobs:
            previous = rng.choice(stream.jobs[-6:])
            number = previous.number
        kind = rng.random()
        stream.send(number, length=rng.randrange(30, 600), forged=kind < 0.06,
                    bad_padding=0.06 <= kind < 0.1)
        if rng.random() < 0.15:
            for _ in range(rng.randrange(1, 40)):
                await RisingEdge(dut.clk)
    await finish(env, streams, limit=100000)
    outcome = {}
    for stream in streams:
        for status in statuses(stream):
            outcome[status] = outcome.get(status, 0) + 1
    dut._log.info("random inbound statuses %s", outcome)
    for status in (ST_SUCCESS, ST_REPLAY_REJECT, ST_ICV_MISMATCH, ST_BAD_PADDING):
        assert outcome.get(status, 0) > 0, f"no job ended with status {status}: {outcome}"


async def measure_inbound(dut, pressure, label, clock):
    """Back-to-back 1,400-byte inbound tunnel packets with a 200-cycle read latency, every one
    through the pre-check and the commit with anti-replay and ESN on."""
    env = await start(dut, seed=1110, pressure=pressure, read_latency=200, clock=clock,
                      lane_pressure=0.0)
    rng = random.Random(30)
    streams = [InboundStream(env, 60 + entry, 1400 + entry, rng, esn=True, top=(1 << 32) - 40)
               for entry in range(8)]
    count = 48
    for index in range(count):
        stream = streams[index % len(streams)]
        stream.send(stream.judge.top + 1 + index, length=1400)
    jobs = await finish(env, streams)
    assert all(job.done["status"] == ST_SUCCESS for job in jobs)
    env.stopped = True
    first = min(job.done_cycle for job in jobs)
    last = max(job.done_cycle for job in jobs)
    cycles_per_packet = (last - first) / (count - 1)
    rate = 1400 * 8 * 480e6 / cycles_per_packet / 1e9
    dut._log.info("inbound 1400-byte tunnel, %s: %.1f cycles per packet, %.1f Gb/s at 480 MHz",
                  label, cycles_per_packet, rate)
    return rate


@cocotb.test()
async def inbound_throughput(dut):
    """Inbound rate of the ESP engine with the commit in the path, ideal DMA and then 10%
    random back-pressure on every DMA stream, against the 95 Gb/s of target 4."""
    ideal = await measure_inbound(dut, 0.0, "no back-pressure", True)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    loaded = await measure_inbound(dut, 0.1, "10% DMA back-pressure", False)
    assert ideal >= 95.0 and loaded >= 95.0, f"{ideal:.1f} and {loaded:.1f} Gb/s"
