"""ChaCha20-Poly1305 lane against the cryptography package: RFC vectors, lengths, ICV checks,
back-pressure and throughput."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from chacha_model import (
    LANE_IN_FIELDS,
    LANE_OUT_FIELDS,
    OP_LEN,
    Packet,
    esp_aad,
    keystream,
    pack,
    unpack,
)

RFC8439_KEY = bytes(range(0x80, 0xA0))
RFC8439_NONCE = bytes.fromhex("070000004041424344454647")
RFC8439_AAD = bytes.fromhex("50515253c0c1c2c3c4c5c6c7")
RFC8439_PLAINTEXT = (
    b"Ladies and Gentlemen of the class of '99: If I could offer you only one tip for "
    b"the future, sunscreen would be it."
)
RFC8439_TAG = bytes.fromhex("1ae10b594f09e26a7e902ecbd0600691")


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.esp_lane_valid.value = 0
    dut.esp_lane_block.value = 0
    dut.esp_lane_ready.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.lane_esp_ready.value) == 0, "ready high in reset"
    assert int(dut.lane_esp_valid.value) == 0, "valid high in reset"
    dut.rst_n.value = 1


def random_packet(rng, packet_id, length=None, inbound=None, esn=None, icv_error_byte=-1):
    seq = rng.getrandbits(64)
    return Packet(
        key=rng.randbytes(32),
        nonce=rng.randbytes(12),
        aad=esp_aad(rng.getrandbits(32), seq, rng.random() < 0.5 if esn is None else esn),
        payload=rng.randbytes(rng.randint(0, 1500) if length is None else length),
        inbound=rng.random() < 0.5 if inbound is None else inbound,
        icv_error_byte=icv_error_byte,
        packet_id=packet_id % 16,
    ).build()


def stream_of(packets):
    blocks, expected = [], []
    for packet in packets:
        blocks += packet.blocks
        expected += packet.expected
    return blocks, expected


def fmt(beat):
    return {name: hex(value) for name, value in beat.items()}


def check_beats(received, expected):
    assert len(received) == len(expected), f"{len(received)} beats, expected {len(expected)}"
    for index, (got, want) in enumerate(zip(received, expected)):
        assert got == want, f"beat {index}: got {fmt(got)}, expected {fmt(want)}"


async def run_stream(dut, blocks, expected_count, rng, gap=0.0, out_ready=1.0, limit=None):
    """Drive blocks with valid held until taken and collect beats. Returns the beats, the
    accept cycle of every block and the receive cycle of every beat."""
    words = [pack(LANE_IN_FIELDS, block) for block in blocks]
    received, accept_cycles, receive_cycles = [], [], []
    index, holding, cycle = 0, False, 0
    limit = limit or 20 * (len(blocks) + expected_count) + 1000
    while index < len(words) or len(received) < expected_count:
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < limit, f"stream stalled: {index} blocks in, {len(received)} beats out"
        if index < len(words) and (holding or rng.random() >= gap):
            dut.esp_lane_valid.value = 1
            dut.esp_lane_block.value = words[index]
            holding = True
        else:
            dut.esp_lane_valid.value = 0
        # Ready is a flop output, so its value now decides the transfer at the next edge
        if holding and int(dut.lane_esp_ready.value):
            accept_cycles.append(cycle)
            index += 1
            holding = False
        take = rng.random() < out_ready
        dut.esp_lane_ready.value = int(take)
        if take and int(dut.lane_esp_valid.value):
            received.append(unpack(LANE_OUT_FIELDS, int(dut.lane_esp_block.value)))
            receive_cycles.append(cycle)
    dut.esp_lane_valid.value = 0
    await FallingEdge(dut.clk)
    dut.esp_lane_ready.value = 1
    for _ in range(60):
        await FallingEdge(dut.clk)
        assert not int(dut.lane_esp_valid.value), "extra output beat"
    return received, accept_cycles, receive_cycles


@cocotb.test()
async def rfc8439_aead_vector(dut):
    """The RFC 8439 section 2.8.2 AEAD example, sealed and opened."""
    await start(dut)
    rng = random.Random(11)
    packets = []
    for index, inbound in enumerate((False, True)):
        packet = Packet(key=RFC8439_KEY, nonce=RFC8439_NONCE, aad=RFC8439_AAD,
                        payload=RFC8439_PLAINTEXT, inbound=inbound, packet_id=index).build()
        assert packet.tag == RFC8439_TAG, "model disagrees with RFC 8439"
        packets.append(packet)
    blocks, expected = stream_of(packets)
    received, _, _ = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)
    assert received[-1]["icv_match"] == 1


@cocotb.test()
async def keystream_from_block_1(dut):
    """Outbound zero plaintext returns the ChaCha20 keystream from block 1, as given by the
    cryptography package's ChaCha20, for three keys back to back."""
    await start(dut)
    rng = random.Random(12)
    packets = []
    for index in range(3):
        packet = random_packet(rng, index, length=320, inbound=False)
        packet.payload = bytes(320)
        packet.build()
        stream = keystream(packet.key, packet.nonce, 1, 320)
        data = b"".join(beat["data"].to_bytes(16, "big") for beat in packet.expected[:-1])
        assert data == stream, "model keystream differs from ChaCha20"
        packets.append(packet)
    blocks, expected = stream_of(packets)
    received, _, _ = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)


@cocotb.test()
async def lengths_0_to_64(dut):
    """Every payload length from 0 to 64 bytes in both directions, with and without ESN."""
    await start(dut)
    rng = random.Random(13)
    packets = []
    for length in range(65):
        for inbound in (False, True):
            packets.append(random_packet(rng, len(packets), length=length, inbound=inbound,
                                         esn=bool((length + inbound) % 2)))
    blocks, expected = stream_of(packets)
    received, _, _ = await run_stream(dut, blocks, len(expected), rng, out_ready=0.8)
    check_beats(received, expected)


@cocotb.test()
async def random_lengths(dut):
    """Random lengths up to 1,500 bytes, both directions, ESN on and off, some bad ICVs."""
    await start(dut)
    rng = random.Random(14)
    count = 120 if os.environ.get("ARR_LONG") == "1" else 40
    packets = [
        random_packet(rng, index,
                      icv_error_byte=rng.randrange(16) if rng.random() < 0.2 else -1)
        for index in range(count)
    ]
    blocks, expected = stream_of(packets)
    received, _, _ = await run_stream(dut, blocks, len(expected), rng, gap=0.2, out_ready=0.5)
    check_beats(received, expected)


@cocotb.test()
async def icv_error_each_byte(dut):
    """A one-bit ICV error in each of the 16 bytes and a match, each packet alone. The tag
    beat must come the same number of cycles after the length block every time."""
    await start(dut)
    rng = random.Random(15)
    template = random_packet(rng, 0, length=100, inbound=True)
    latencies = {}
    for error_byte in [-1] + list(range(16)):
        packet = Packet(key=template.key, nonce=template.nonce, aad=template.aad,
                        payload=template.payload, inbound=True, icv_error_byte=error_byte,
                        packet_id=error_byte % 16).build()
        received, accepts, receives = await run_stream(dut, packet.blocks, len(packet.expected),
                                                       rng)
        check_beats(received, packet.expected)
        assert received[-1]["icv_match"] == int(error_byte < 0)
        length_accept = accepts[[b["op"] for b in packet.blocks].index(OP_LEN)]
        latencies[error_byte] = receives[-1] - length_accept
    dut._log.info("tag latency after the length block: %s", latencies)
    assert len(set(latencies.values())) == 1, f"tag latency depends on the ICV: {latencies}"


@cocotb.test()
async def back_to_back_backpressure(dut):
    """Short and medium packets back to back with random input gaps and output ready, then
    a stretch of nearly stopped output that fills every buffer."""
    await start(dut)
    rng = random.Random(16)
    packets = [
        random_packet(rng, index, length=rng.choice([0, 1, 15, 16, 17, rng.randint(0, 300)]),
                      icv_error_byte=rng.randrange(16) if rng.random() < 0.3 else -1)
        for index in range(60)
    ]
    blocks, expected = stream_of(packets)
    received, _, _ = await run_stream(dut, blocks, len(expected), rng, gap=0.3, out_ready=0.3)
    check_beats(received, expected)
    packets = [random_packet(rng, index, length=rng.randint(0, 200)) for index in range(30)]
    blocks, expected = stream_of(packets)
    received, _, _ = await run_stream(dut, blocks, len(expected), rng, out_ready=0.05,
                                      limit=200000)
    check_beats(received, expected)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic drops everything in flight, and traffic offered in the first cycle
    after reset completes correctly."""
    await start(dut)
    rng = random.Random(17)
    packet = random_packet(rng, 1, length=600)
    for word in [pack(LANE_IN_FIELDS, block) for block in packet.blocks][:20]:
        await FallingEdge(dut.clk)
        dut.esp_lane_valid.value = 1
        dut.esp_lane_block.value = word
        dut.esp_lane_ready.value = 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.esp_lane_valid.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert not int(dut.lane_esp_ready.value) and not int(dut.lane_esp_valid.value)
    packets = [random_packet(rng, 2 + index) for index in range(3)]
    blocks, expected = stream_of(packets)
    dut.esp_lane_valid.value = 1
    dut.esp_lane_block.value = pack(LANE_IN_FIELDS, blocks[0])
    dut.rst_n.value = 1
    received, _, _ = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)


@cocotb.test()
async def throughput_1400(dut):
    """Payload bits per 10 cycles of back-to-back outbound 1,400-byte packets, counted between
    tag beats once the lane has filled."""
    await start(dut)
    rng = random.Random(18)
    count = 100 if os.environ.get("ARR_LONG") == "1" else 24
    warmup = 4
    packets = [random_packet(rng, index, length=1400, inbound=False) for index in range(count)]
    blocks, expected = stream_of(packets)
    received, _, receives = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)
    tag_cycles = [cycle for beat, cycle in zip(received, receives) if beat["tag_beat"]]
    span = tag_cycles[-1] - tag_cycles[warmup - 1]
    rate = 10 * 1400 * 8 * (count - warmup) / span
    dut._log.info("throughput: %d packets of 1,400 bytes in %d cycles, %.1f bits per 10 cycles",
                  count - warmup, span, rate)
    results = os.environ.get("ARR_CHACHA_RESULTS")
    if results:
        with open(results, "w") as handle:
            handle.write(f"packets {count - warmup} cycles {span} bits_per_10 {rate:.1f}\n")
    assert rate >= 512, f"lane sustained only {rate:.1f} bits per 10 cycles"
