"""AES lane CBC slots against the cryptography package, beside the GCM and CBC decrypt stream."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from aes_model import (
    CBC_BEAT_FIELDS,
    CBC_OPEN_FIELDS,
    CBC_SLOTS,
    CBC_WINDOW_BEATS,
    LANE_IN_FIELDS,
    LANE_OUT_FIELDS,
    CbcPacket,
    cbc_chain,
    pack,
    unpack,
)
from aes_tests import KEY_LENGTHS, check_beats, random_packet, start, stream_of

PIPELINE_DEPTH = 29


def random_cbc(rng, key_length=None, blocks=None):
    key_length = key_length or rng.choice(KEY_LENGTHS)
    blocks = blocks or rng.randint(1, 94)
    return CbcPacket(rng.randbytes(key_length), rng.randbytes(16), rng.randbytes(16 * blocks))


class SlotState:
    def __init__(self, index, packet, slot, cycle):
        self.index = index
        self.beats = deque(packet.beats(slot))
        self.total = len(self.beats)
        self.credits = CBC_WINDOW_BEATS
        self.opened = cycle
        self.done = 0
        self.reads = 0
        self.final_seen = False


class LaneBench:
    """Drives the block stream and the CBC slot ports the way an ESP framer would: slots
    opened in order, window writes and reads in bursts of up to four beats, random gaps and
    back-pressure. Collects the stream beats and the ciphertext of every slot packet."""

    def __init__(self, dut, rng, packets=(), stream_blocks=(), stream_expected=0,
                 out_ready=1.0, data_ready=1.0, write_gap=0.0, stream_gap=0.0,
                 read_burst=CBC_WINDOW_BEATS):
        self.dut = dut
        self.rng = rng
        self.packets = list(packets)
        self.pending = deque(range(len(self.packets)))
        self.results = [b"" for _ in self.packets]
        self.finished = [False] * len(self.packets)
        self.stream_words = [pack(LANE_IN_FIELDS, block) for block in stream_blocks]
        self.stream_expected = stream_expected
        self.out_ready = out_ready
        self.data_ready = data_ready
        self.write_gap = write_gap
        self.stream_gap = stream_gap
        self.read_burst_beats = read_burst
        self.free = list(range(CBC_SLOTS))
        self.slots = {}
        self.responses = deque()
        self.write_burst = None
        self.read_burst = None
        self.received = []
        self.issue_cycles = []
        self.accept_cycles = []
        self.max_open = 0

    def slot_step(self, cycle):
        dut, rng = self.dut, self.rng

        # Notices shown in this cycle
        if int(dut.lane_esp_cbc_credit_valid.value):
            state = self.slots.get(int(dut.lane_esp_cbc_credit_slot.value))
            assert state is not None, "credit for a closed slot"
            state.credits += 1
            assert state.credits <= CBC_WINDOW_BEATS, "more credits than window beats"
        if int(dut.lane_esp_cbc_done_valid.value):
            state = self.slots.get(int(dut.lane_esp_cbc_done_slot.value))
            assert state is not None, "done beat for a closed slot"
            assert not state.final_seen, "done beat after the final one"
            state.done += 1
            state.final_seen = bool(int(dut.lane_esp_cbc_done_last.value))
            assert state.final_seen == (state.done == state.total), "final beat flag misplaced"

        # Read responses
        take = rng.random() < self.data_ready
        dut.esp_lane_cbc_data_ready.value = int(take)
        if take and int(dut.lane_esp_cbc_data_valid.value):
            beat = unpack(CBC_BEAT_FIELDS, int(dut.lane_esp_cbc_data.value))
            index, slot, final = self.responses.popleft()
            assert beat["slot"] == slot, f"response for slot {beat['slot']}, expected {slot}"
            assert beat["last"] == int(final), f"packet {index}: last flag {beat['last']}"
            packet = self.packets[index]
            remaining = (len(packet.ciphertext) - len(self.results[index])) // 16
            assert beat["blocks"] == min(2, remaining), f"packet {index}: {beat['blocks']} blocks"
            data = beat["data"].to_bytes(32, "big")[: 16 * beat["blocks"]]
            if beat["blocks"] == 1:
                assert beat["data"] & ((1 << 128) - 1) == 0, "empty half not zero"
            self.results[index] += data
            if final:
                self.finished[index] = True

        # Open the next packet in a free slot
        dut.esp_lane_cbc_open_valid.value = 0
        if self.pending and self.free and int(dut.lane_esp_cbc_open_ready.value):
            slot = self.free.pop(rng.randrange(len(self.free)))
            index = self.pending.popleft()
            self.slots[slot] = SlotState(index, self.packets[index], slot, cycle)
            self.max_open = max(self.max_open, len(self.slots))
            dut.esp_lane_cbc_open.value = pack(CBC_OPEN_FIELDS,
                                               self.packets[index].open_fields(slot))
            dut.esp_lane_cbc_open_valid.value = 1

        # Input window bursts
        dut.esp_lane_cbc_write_valid.value = 0
        if self.write_burst is None and rng.random() >= self.write_gap:
            ready = [slot for slot, state in self.slots.items()
                     if state.opened < cycle and state.beats
                     and state.credits >= min(CBC_WINDOW_BEATS, len(state.beats))]
            if ready:
                slot = rng.choice(ready)
                self.write_burst = [slot, min(CBC_WINDOW_BEATS, len(self.slots[slot].beats))]
        if self.write_burst and int(dut.lane_esp_cbc_write_ready.value):
            slot = self.write_burst[0]
            state = self.slots[slot]
            assert state.credits > 0
            state.credits -= 1
            dut.esp_lane_cbc_write.value = pack(CBC_BEAT_FIELDS, state.beats.popleft())
            dut.esp_lane_cbc_write_valid.value = 1
            self.write_burst[1] -= 1
            if self.write_burst[1] == 0:
                self.write_burst = None

        # Output window bursts, the whole burst announced before its first read
        dut.esp_lane_cbc_read_valid.value = 0
        if self.read_burst is None:
            ready = [slot for slot, state in self.slots.items()
                     if state.done - state.reads >= min(self.read_burst_beats,
                                                        state.total - state.reads)
                     and state.reads < state.total]
            if ready:
                slot = rng.choice(ready)
                state = self.slots[slot]
                self.read_burst = [slot, min(self.read_burst_beats, state.total - state.reads)]
        if self.read_burst and int(dut.lane_esp_cbc_read_ready.value):
            slot = self.read_burst[0]
            state = self.slots[slot]
            state.reads += 1
            final = state.reads == state.total
            self.responses.append((state.index, slot, final))
            dut.esp_lane_cbc_read_slot.value = slot
            dut.esp_lane_cbc_read_valid.value = 1
            self.read_burst[1] -= 1
            if self.read_burst[1] == 0:
                self.read_burst = None
            if final:
                # The slot closes with this read and can be opened again next cycle
                del self.slots[slot]
                self.free.append(slot)

    async def run(self, limit=None):
        dut, rng = self.dut, self.rng
        total_blocks = sum(len(packet.plaintext) // 16 for packet in self.packets)
        limit = limit or 40 * (total_blocks + len(self.stream_words)) + 2000
        index, holding, cycle = 0, False, 0
        while (index < len(self.stream_words) or len(self.received) < self.stream_expected
               or not all(self.finished)):
            await FallingEdge(dut.clk)
            cycle += 1
            assert cycle < limit, (
                f"stalled: {index} stream blocks in, {len(self.received)} beats out, "
                f"{sum(self.finished)} of {len(self.packets)} slot packets done")
            if int(dut.cbc_lane_issue_valid.value):
                self.issue_cycles.append(cycle)
            self.slot_step(cycle)

            if index < len(self.stream_words) and (holding or rng.random() >= self.stream_gap):
                dut.esp_lane_valid.value = 1
                dut.esp_lane_block.value = self.stream_words[index]
                holding = True
            else:
                dut.esp_lane_valid.value = 0
            if holding and int(dut.lane_esp_ready.value):
                self.accept_cycles.append(cycle)
                index += 1
                holding = False
            take = rng.random() < self.out_ready
            dut.esp_lane_ready.value = int(take)
            if take and int(dut.lane_esp_valid.value):
                self.received.append(unpack(LANE_OUT_FIELDS, int(dut.lane_esp_block.value)))

        dut.esp_lane_valid.value = 0
        dut.esp_lane_cbc_open_valid.value = 0
        dut.esp_lane_cbc_write_valid.value = 0
        dut.esp_lane_cbc_read_valid.value = 0
        dut.esp_lane_ready.value = 1
        dut.esp_lane_cbc_data_ready.value = 1
        for _ in range(40):
            await FallingEdge(dut.clk)
            assert not int(dut.lane_esp_valid.value), "extra stream beat"
            assert not int(dut.lane_esp_cbc_data_valid.value), "extra slot beat"
            assert not int(dut.lane_esp_cbc_done_valid.value), "extra done notice"
        assert not self.slots and not self.responses

    def check(self):
        for index, packet in enumerate(self.packets):
            got, want = self.results[index], packet.ciphertext
            if got != want:
                first = next(i for i in range(min(len(got), len(want)) + 1)
                             if i >= min(len(got), len(want)) or got[i] != want[i])
                raise AssertionError(
                    f"packet {index} ({len(packet.key) * 8}-bit key, {len(want)} bytes): "
                    f"first wrong byte {first}, {len(got)} bytes received")


def rate(cycles):
    span = cycles[-1] - cycles[0] + 1
    return len(cycles) / span, span


@cocotb.test()
async def cbc_encrypt_key_sizes(dut):
    """Slot packets of every key size, from one block to 94 blocks (1,504 bytes), odd and
    even block counts."""
    await start(dut)
    rng = random.Random(1101)
    lengths = [1, 2, 3, 94, 93] + [rng.randint(1, 94) for _ in range(10)]
    packets = [random_cbc(rng, KEY_LENGTHS[i % 3], blocks) for i, blocks in enumerate(lengths)]
    bench = LaneBench(dut, rng, packets)
    await bench.run()
    bench.check()


@cocotb.test()
async def cbc_interleaved_28_backpressure(dut):
    """28 slot packets open at once under 40% read-response ready and write gaps, then 20
    more that reopen slots the cycle after they close. Every byte and every packet checked."""
    await start(dut)
    rng = random.Random(1202)
    packets = [random_cbc(rng) for _ in range(48)]
    bench = LaneBench(dut, rng, packets, data_ready=0.4, write_gap=0.2)
    await bench.run()
    bench.check()
    assert bench.max_open == CBC_SLOTS, f"only {bench.max_open} slots were open at once"
    assert all(bench.finished)


@cocotb.test()
async def cbc_decrypt_stream(dut):
    """CBC decrypt packets of every key size back to back on the block stream, at one block
    per cycle."""
    await start(dut)
    rng = random.Random(1303)
    blocks, expected = [], []
    for index in range(12):
        chain_blocks, chain_expected = cbc_chain(
            rng.randbytes(KEY_LENGTHS[index % 3]), rng.randbytes(16),
            rng.randbytes(16 * rng.randint(1, 94)), True, index)
        blocks += chain_blocks
        expected += chain_expected
    bench = LaneBench(dut, rng, stream_blocks=blocks, stream_expected=len(expected))
    await bench.run()
    check_beats(bench.received, expected)
    measured, span = rate(bench.accept_cycles)
    dut._log.info("CBC decrypt stream: %d blocks in %d cycles, %.4f blocks per cycle",
                  len(bench.accept_cycles), span, measured)
    assert measured >= 0.99, f"decrypt stream ran at {measured:.4f} blocks per cycle"


@cocotb.test()
async def gcm_and_cbc_share_lane(dut):
    """GCM packets and CBC decrypt chains on the stream while 28 slots encrypt, with
    back-pressure on both outputs."""
    await start(dut)
    rng = random.Random(1404)
    gcm = [random_packet(rng, i, length=rng.randint(1, 1500), bad_icv=rng.random() < 0.2)
           for i in range(8)]
    blocks, expected = stream_of(gcm)
    for index in range(4):
        chain_blocks, chain_expected = cbc_chain(
            rng.randbytes(rng.choice(KEY_LENGTHS)), rng.randbytes(16),
            rng.randbytes(16 * rng.randint(1, 40)), True, 8 + index)
        blocks += chain_blocks
        expected += chain_expected
    packets = [random_cbc(rng) for _ in range(36)]
    bench = LaneBench(dut, rng, packets, stream_blocks=blocks, stream_expected=len(expected),
                      out_ready=0.8, data_ready=0.8, stream_gap=0.1)
    await bench.run()
    check_beats(bench.received, expected)
    bench.check()
    dut._log.info("shared lane: %d stream blocks and %d slot blocks",
                  len(bench.accept_cycles), len(bench.issue_cycles))


@cocotb.test()
async def cbc_rate_28_open(dut):
    """Blocks per cycle with 28 slot packets of 1,504 bytes open and nothing else on the lane."""
    await start(dut)
    rng = random.Random(1505)
    count = 84 if os.environ.get("ARR_LONG") == "1" else 28
    packets = [random_cbc(rng, 32, 94) for _ in range(count)]
    bench = LaneBench(dut, rng, packets)
    await bench.run()
    bench.check()
    measured, span = rate(bench.issue_cycles)
    dut._log.info("CBC encrypt, %d slots open: %d blocks in %d cycles, %.4f blocks per cycle",
                  CBC_SLOTS, len(bench.issue_cycles), span, measured)
    results = os.environ.get("ARR_AES_RESULTS")
    if results:
        with open(results, "a") as handle:
            handle.write(f"cbc28 blocks {len(bench.issue_cycles)} cycles {span} "
                         f"rate {measured:.4f}\n")
    # 28 slots can use at most 28 of every PIPELINE_DEPTH cycles, less a few cycles per slot
    # each time a whole output window waits to be read. A lane that lost the interleave
    # would fall far below this floor.
    assert measured >= 0.9, f"{measured:.4f} blocks per cycle"


@cocotb.test()
async def cbc_rate_one_packet(dut):
    """A single slot packet runs at one block per pipeline depth when each output beat is
    read as soon as it is done. With whole 4-beat reads the block that would need a ninth
    window position waits for the first read, which costs three cycles per window."""
    await start(dut)
    rng = random.Random(1606)
    for read_burst in (1, CBC_WINDOW_BEATS):
        bench = LaneBench(dut, rng, [random_cbc(rng, 32, 94)], read_burst=read_burst)
        await bench.run()
        bench.check()
        gaps = [b - a for a, b in zip(bench.issue_cycles, bench.issue_cycles[1:])]
        dut._log.info("CBC encrypt, one packet, %d-beat reads: %d blocks, %.2f cycles per "
                      "block, spacings %s", read_burst, len(bench.issue_cycles),
                      sum(gaps) / len(gaps), sorted(set(gaps)))
        if read_burst == 1:
            assert set(gaps) == {PIPELINE_DEPTH}, f"block spacing {sorted(set(gaps))}"
        else:
            assert set(gaps) <= {PIPELINE_DEPTH, PIPELINE_DEPTH + 3}, sorted(set(gaps))


@cocotb.test()
async def cbc_reset_in_traffic(dut):
    """Reset with slots open and blocks in flight closes every slot. An open offered in the
    first cycle after reset is not taken, and the packets opened after it complete correctly."""
    await start(dut)
    rng = random.Random(1707)
    bench = LaneBench(dut, rng, [random_cbc(rng) for _ in range(20)])
    for cycle in range(1, 400):
        await FallingEdge(dut.clk)
        bench.slot_step(cycle)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for name in ("esp_lane_cbc_open_valid", "esp_lane_cbc_write_valid",
                 "esp_lane_cbc_read_valid", "esp_lane_valid"):
        getattr(dut, name).value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert not int(dut.lane_esp_cbc_open_ready.value)
        assert not int(dut.lane_esp_cbc_read_ready.value)
        assert not int(dut.lane_esp_cbc_data_valid.value)
    # An open offered in the first cycle after reset meets a low ready and is not taken
    dut.esp_lane_cbc_open.value = pack(CBC_OPEN_FIELDS, random_cbc(rng).open_fields(0))
    dut.esp_lane_cbc_open_valid.value = 1
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.cbc_slots.slot_open.value) == 0, "open taken in the first cycle after reset"
    dut.esp_lane_cbc_open_valid.value = 0
    bench = LaneBench(dut, rng, [random_cbc(rng) for _ in range(30)], data_ready=0.7)
    await bench.run()
    bench.check()
