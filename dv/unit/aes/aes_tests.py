"""AES lane against the cryptography package: GCM packets, CBC chains, ordering, throughput."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from aes_model import (
    KEY_SIZE_CODE,
    OP_CBC_DEC,
    LANE_IN_FIELDS,
    LANE_OUT_FIELDS,
    OP_DATA,
    OP_LEN,
    Packet,
    aes_ecb,
    block_int,
    cbc_chain,
    decrypt_key,
    key_field,
    pack,
    unpack,
)

KEY_LENGTHS = (16, 24, 32)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.esp_lane_valid.value = 0
    dut.esp_lane_block.value = 0
    dut.esp_lane_ready.value = 0
    dut.esp_lane_hmac_valid.value = 0
    dut.esp_lane_hmac_block.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.lane_esp_ready.value) == 0, "ready high in reset"
    assert int(dut.lane_esp_valid.value) == 0, "valid high in reset"
    dut.rst_n.value = 1


def random_packet(rng, packet_id, key_length=None, length=None, inbound=None, bad_icv=False,
                  aad_lengths=(8, 12)):
    key_length = key_length or rng.choice(KEY_LENGTHS)
    return Packet(
        key=rng.randbytes(key_length),
        iv=rng.randbytes(12),
        aad=rng.randbytes(rng.choice(aad_lengths)),
        payload=rng.randbytes(length if length is not None else rng.randint(1, 2000)),
        inbound=rng.random() < 0.5 if inbound is None else inbound,
        bad_icv=bad_icv,
        packet_id=packet_id % 16,
    ).build()


def check_beats(received, expected):
    assert len(received) == len(expected), f"{len(received)} beats, expected {len(expected)}"
    for index, (got, want) in enumerate(zip(received, expected)):
        assert got == want, f"beat {index}: got {fmt(got)}, expected {fmt(want)}"


def fmt(beat):
    return {name: hex(value) for name, value in beat.items()}


async def run_stream(dut, blocks, expected_count, rng, gap=0.0, out_ready=1.0, limit=None):
    """Drive blocks with valid held until taken, collect beats, return (beats, accept cycles)."""
    words = [pack(LANE_IN_FIELDS, block) for block in blocks]
    received, accept_cycles = [], []
    index, holding, cycle = 0, False, 0
    limit = limit or 20 * (len(blocks) + expected_count) + 500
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
    dut.esp_lane_valid.value = 0
    await FallingEdge(dut.clk)
    dut.esp_lane_ready.value = 1
    for _ in range(40):
        await FallingEdge(dut.clk)
        assert not int(dut.lane_esp_valid.value), "extra output beat"
    return received, accept_cycles


def stream_of(packets):
    blocks, expected = [], []
    for packet in packets:
        blocks += packet.blocks
        expected += packet.expected
    return blocks, expected


@cocotb.test()
async def gcm_outbound_key_sizes(dut):
    """Back-to-back outbound packets of every key size, lengths 1 to 2000 bytes."""
    await start(dut)
    rng = random.Random(101)
    packets = [random_packet(rng, i, KEY_LENGTHS[i % 3], inbound=False) for i in range(9)]
    packets.append(random_packet(rng, 9, 16, length=1, inbound=False))
    packets.append(random_packet(rng, 10, 24, length=16, inbound=False))
    packets.append(random_packet(rng, 11, 32, length=2000, inbound=False))
    blocks, expected = stream_of(packets)
    received, _ = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)


@cocotb.test()
async def gcm_inbound_icv(dut):
    """Inbound packets with good and bad ICVs under output back-pressure."""
    await start(dut)
    rng = random.Random(202)
    packets = [
        random_packet(rng, i, inbound=True, bad_icv=(i % 3 == 1), length=rng.randint(1, 300))
        for i in range(12)
    ]
    blocks, expected = stream_of(packets)
    received, _ = await run_stream(dut, blocks, len(expected), rng, gap=0.1, out_ready=0.6)
    check_beats(received, expected)
    matches = [beat["icv_match"] for beat in received if beat["tag_beat"]]
    assert 0 in matches and 1 in matches


@cocotb.test()
async def gcm_random_backpressure(dut):
    """Mixed directions, key sizes and lengths with input gaps and 30% output ready."""
    await start(dut)
    rng = random.Random(303)
    packets = [random_packet(rng, i, bad_icv=rng.random() < 0.2) for i in range(10)]
    blocks, expected = stream_of(packets)
    received, _ = await run_stream(dut, blocks, len(expected), rng, gap=0.3, out_ready=0.3)
    check_beats(received, expected)


@cocotb.test()
async def gcm_short_packets(dut):
    """Packets of one to four GHASH blocks back to back, so each tag fold overlaps the next
    packet. The runs of empty packets (J0 and LEN only) fill the H power queue."""
    await start(dut)
    rng = random.Random(808)
    packets = [
        random_packet(rng, i, length=rng.randint(0, 40), bad_icv=rng.random() < 0.3,
                      aad_lengths=(0, 8, 12))
        for i in range(48)
    ]
    packets += [random_packet(rng, i, length=0, aad_lengths=(0,)) for i in range(40)]
    blocks, expected = stream_of(packets)
    received, _ = await run_stream(dut, blocks, len(expected), rng, out_ready=0.9)
    check_beats(received, expected)


@cocotb.test()
async def cbc_chains(dut):
    """CBC encrypt and decrypt chains of every key size, interleaved block by block."""
    await start(dut)
    rng = random.Random(404)
    chains = []
    for index, key_length in enumerate(KEY_LENGTHS * 2):
        chains.append(cbc_chain(rng.randbytes(key_length), rng.randbytes(16),
                                rng.randbytes(16 * rng.randint(1, 12)), index >= 3, index))
    blocks, expected = [], []
    position = [0] * len(chains)
    while any(position[i] < len(chains[i][0]) for i in range(len(chains))):
        for i, (chain_blocks, chain_expected) in enumerate(chains):
            if position[i] < len(chain_blocks):
                blocks.append(chain_blocks[position[i]])
                expected.append(chain_expected[position[i]])
                position[i] += 1
    received, _ = await run_stream(dut, blocks, len(expected), rng, out_ready=0.7)
    check_beats(received, expected)


def packet_pairs(packet):
    """(block, expected beat or None) in stream order for one GCM packet."""
    beats = iter(packet.expected)
    return [(block, next(beats) if block["op"] in (OP_DATA, OP_LEN) else None)
            for block in packet.blocks]


def interleave(rng, sequences):
    """Merge sequences at random, keeping the order within each one."""
    sequences = [list(sequence) for sequence in sequences if sequence]
    merged = []
    while sequences:
        sequence = rng.choice(sequences)
        merged.append(sequence.pop(0))
        if not sequence:
            sequences.remove(sequence)
    return merged


@cocotb.test()
async def mixed_gcm_and_cbc(dut):
    """CBC blocks of other keys placed between and inside GCM packets, with no bubble."""
    await start(dut)
    rng = random.Random(505)
    blocks, expected = [], []
    for i in range(8):
        packet = random_packet(rng, i, length=rng.randint(1, 200))
        chain_blocks, chain_expected = cbc_chain(
            rng.randbytes(rng.choice(KEY_LENGTHS)), rng.randbytes(16),
            rng.randbytes(16 * rng.randint(1, 3)), i % 2 == 1, 15)
        merged = interleave(rng, [packet_pairs(packet), list(zip(chain_blocks, chain_expected))])
        blocks += [block for block, _ in merged]
        expected += [beat for _, beat in merged if beat is not None]
    received, _ = await run_stream(dut, blocks, len(expected), rng, out_ready=0.8)
    check_beats(received, expected)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic drops everything in flight; traffic offered in the first cycle
    after reset completes correctly."""
    await start(dut)
    rng = random.Random(606)
    packet = random_packet(rng, 1, length=600)
    words = [pack(LANE_IN_FIELDS, block) for block in packet.blocks]
    for word in words[:20]:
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
    packets = [random_packet(rng, 2 + i) for i in range(3)]
    blocks, expected = stream_of(packets)
    # The first block is offered in the first cycle after reset, while ready is still low
    dut.esp_lane_valid.value = 1
    dut.esp_lane_block.value = pack(LANE_IN_FIELDS, blocks[0])
    dut.rst_n.value = 1
    received, _ = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)


@cocotb.test()
async def throughput_1400(dut):
    """Sustained blocks per cycle of back-to-back 1,400-byte AES-256-GCM packets."""
    await start(dut)
    rng = random.Random(707)
    count = 200 if os.environ.get("ARR_LONG") == "1" else 24
    packets = [random_packet(rng, i, 32, length=1400, inbound=False) for i in range(count)]
    blocks, expected = stream_of(packets)
    received, accept_cycles = await run_stream(dut, blocks, len(expected), rng)
    check_beats(received, expected)
    span = accept_cycles[-1] - accept_cycles[0] + 1
    rate = len(accept_cycles) / span
    per_packet = span / count
    dut._log.info(
        "throughput: %d blocks in %d cycles, %.4f blocks per cycle, %.2f cycles per packet",
        len(accept_cycles), span, rate, per_packet)
    results = os.environ.get("ARR_AES_RESULTS")
    if results:
        with open(results, "w") as handle:
            handle.write(f"blocks {len(accept_cycles)} cycles {span} rate {rate:.4f}\n")
    assert rate >= 0.99, f"lane sustained only {rate:.4f} blocks per cycle"


HMAC_PORT_LATENCY = 30


def hmac_port_block(rng, index):
    """A CTR or CBC decrypt block of the HMAC framer and the result the lane must return."""
    key = rng.randbytes(rng.choice(KEY_LENGTHS))
    counter = rng.randbytes(16)
    if rng.random() < 0.3:
        data = rng.randbytes(16)
        plain = bytes(a ^ b for a, b in zip(aes_ecb(key, data, decrypt=True), counter))
        block = dict(op=OP_CBC_DEC, bytes=16, data=block_int(data),
                     counter=int.from_bytes(counter, "big"), key=decrypt_key(key),
                     key_size=KEY_SIZE_CODE[len(key)], packet=index % 16)
        beat = dict(tag_beat=0, last=0, bytes=16, data=block_int(plain), icv_match=0,
                    packet=index % 16)
        return block, beat
    count = rng.randint(1, 16)
    data = rng.randbytes(count)
    stream = aes_ecb(key, counter)
    result = bytes(a ^ b for a, b in zip(data, stream))
    block = dict(op=OP_DATA, first=int(rng.random() < 0.3), last=int(rng.random() < 0.2),
                 bytes=count, data=block_int(data), counter=int.from_bytes(counter, "big"),
                 key=key_field(key), key_size=KEY_SIZE_CODE[len(key)], packet=index % 16)
    beat = dict(tag_beat=0, last=block["last"], bytes=count, data=block_int(result), icv_match=0,
                packet=index % 16)
    return block, beat


async def run_with_hmac_port(dut, blocks, expected_count, seed, hmac_blocks, hmac_rate):
    """run_stream with gaps in the stream, and the HMAC port offered a block in hmac_rate of the
    cycles that leave the stream idle. Returns the stream beats and accept cycles and the HMAC
    port (accept cycle, block) and (cycle, beat)."""
    rng = random.Random(seed)
    side = random.Random(seed + 1)
    gaps = random.Random(seed + 2)
    words = [pack(LANE_IN_FIELDS, block) for block in blocks]
    received, accept_cycles, taken, results = [], [], [], []
    index, holding, cycle, offered = 0, False, 0, 0
    limit = 20 * (len(blocks) + expected_count + len(hmac_blocks)) + 500
    while (index < len(words) or len(received) < expected_count or offered < len(hmac_blocks)
           or len(results) < len(taken)):
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < limit, f"stalled: {index} blocks in, {len(received)} beats out"
        if int(dut.lane_esp_hmac_valid.value):
            results.append((cycle, unpack(LANE_OUT_FIELDS, int(dut.lane_esp_hmac_block.value))))
        # A stream block, once offered, is held until taken
        stream_valid = index < len(words) and (holding or gaps.random() < 0.75)
        dut.esp_lane_valid.value = int(stream_valid)
        if stream_valid:
            dut.esp_lane_block.value = words[index]
        stream_taken = stream_valid and int(dut.lane_esp_ready.value)
        if stream_taken:
            accept_cycles.append(cycle)
            index += 1
        holding = stream_valid and not stream_taken
        offer = not stream_valid and offered < len(hmac_blocks) and side.random() < hmac_rate
        dut.esp_lane_hmac_valid.value = int(offer)
        if offer:
            dut.esp_lane_hmac_block.value = pack(LANE_IN_FIELDS, hmac_blocks[offered])
            taken.append((cycle, offered))
            offered += 1
        take = rng.random() < 0.8
        dut.esp_lane_ready.value = int(take)
        if take and int(dut.lane_esp_valid.value):
            received.append(unpack(LANE_OUT_FIELDS, int(dut.lane_esp_block.value)))
    dut.esp_lane_valid.value = 0
    dut.esp_lane_hmac_valid.value = 0
    await FallingEdge(dut.clk)
    dut.esp_lane_ready.value = 1
    for _ in range(40):
        await FallingEdge(dut.clk)
        assert not int(dut.lane_esp_valid.value), "extra output beat"
        assert not int(dut.lane_esp_hmac_valid.value), "extra HMAC port beat"
    return received, accept_cycles, taken, results


@cocotb.test()
async def hmac_port_beside_gcm(dut):
    """CTR and CBC decrypt blocks on the HMAC port, offered in every cycle that a GCM stream with
    gaps leaves idle, come back exactly HMAC_PORT_LATENCY cycles later with cryptography's AES
    result, and the GCM stream is taken in the same cycles and gives the same beats as without
    them."""
    await start(dut)
    rng = random.Random(808)
    packets = [random_packet(rng, i, length=rng.randint(1, 900)) for i in range(12)]
    blocks, expected = stream_of(packets)
    hmac_pairs = [hmac_port_block(rng, i) for i in range(600)]
    hmac_blocks = [block for block, _ in hmac_pairs]

    alone, alone_cycles, _, _ = await run_with_hmac_port(dut, blocks, len(expected), 81, [], 0.0)
    check_beats(alone, expected)
    received, accept_cycles, taken, results = await run_with_hmac_port(
        dut, blocks, len(expected), 81, hmac_blocks, 1.0)
    check_beats(received, expected)
    assert accept_cycles == alone_cycles, "the GCM stream was taken in other cycles beside the HMAC port"

    assert len(taken) == len(hmac_blocks) and len(results) == len(taken)
    for (accept, block_index), (cycle, beat) in zip(taken, results):
        assert cycle - accept == HMAC_PORT_LATENCY, \
            f"HMAC block {block_index}: result after {cycle - accept} cycles"
        assert beat == hmac_pairs[block_index][1], \
            f"HMAC block {block_index}: got {fmt(beat)}, expected {fmt(hmac_pairs[block_index][1])}"
    dut._log.info("HMAC port: %d blocks in %d cycles beside %d stream blocks", len(taken),
                  taken[-1][0] - taken[0][0] + 1, len(blocks))
