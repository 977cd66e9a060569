"""Inbound anti-replay, ESN inference and the per-SA commit, seen from the ports."""

import struct

import cocotb
from cocotb.triggers import ClockCycles
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

from axi_mem import DECERR, SLVERR
from driver import inner_packet, sa_fields
from model import crypto, layouts, replay
from model.header import H
from top_corners import same_set
from top_esp import add_sas, bring_up

WINDOW = replay.WINDOW
LOW_WORD = replay.LOW_WORD


# packets
def inbound_sa(rng, index, esn=False, top=0, **extra):
    return sa_fields(rng, index, inbound=True, esn=esn, replay=True, seq=top, **extra)


def genuine(rng, fields, number, size=120):
    """ESP packet for the full sequence number, built by scapy with the SA's ESN setting."""
    return crypto.encapsulate(fields.as_dict(), inner_packet(rng, size), number)


def forged(rng, fields, number, size=120):
    packet = bytearray(genuine(rng, fields, number, size))
    packet[-1 - rng.randrange(16)] ^= 1 << rng.randrange(8)
    return bytes(packet)


def sealed(fields, number, plaintext):
    """IPv4 tunnel packet around plaintext (trailer included) with a good ICV."""
    low = number & 0xFFFFFFFF
    header = struct.pack("!II", fields.spi, low) + number.to_bytes(8, "big")
    aad = header[:8]
    if fields.esn:
        aad = header[:4] + (number >> 32).to_bytes(4, "big") + header[4:8]
    body = AESGCM(fields.key).encrypt(fields.salt + number.to_bytes(8, "big"), plaintext, aad)
    outer = bytearray(fields.template[:20])
    outer[2:4] = (20 + len(header) + len(body)).to_bytes(2, "big")
    outer[9] = crypto.PROTO_ESP
    outer[10:12] = crypto.ipv4_checksum(outer).to_bytes(2, "big")
    return bytes(outer) + header + body


def bad_padding(rng, fields, number):
    inner = inner_packet(rng, 96)
    return sealed(fields, number, inner + bytes([1, 3]) + bytes([2, crypto.PROTO_IPV4]))


def pad_too_long(rng, fields, number):
    inner = inner_packet(rng, 40)
    return sealed(fields, number, inner + bytes([200, crypto.PROTO_IPV4]))


# helpers
async def run(env, ring=0):
    await env.doorbell(ring)
    await env.wait_done()


def statuses(jobs):
    """Expected statuses, with a tuple where the model allows several."""
    return [tuple(sorted(c.status for c in job.candidates)) if job.candidates else job.status for job in jobs]


async def committed_window(env, ring, fields):
    """Flush the SA and compare its written-back record with the model's window."""
    env.sa_flush(ring, fields.index)
    await run(env, ring)
    sa = env.model.sas[fields.index]
    if sa.replay.window() is None:
        problems = env.model.check_inbound_order(env.scoreboard.delivered)
        assert not problems, "\n".join(problems)
    raw = env.memory.read(env.model.sa_base + layouts.SA_BYTES * fields.index, layouts.SA_BYTES)
    windows = [sa.replay.window()] if sa.replay.window() is not None else list(getattr(sa.replay, "ends", []))
    assert windows, f"SA {fields.index}: model has no single window to compare"
    problems = [replay.record_matches(raw, window) for window in windows]
    assert None in problems, f"SA {fields.index} record after flush: {problems[0]}"
    return struct.unpack_from("<Q", raw, 64)[0]


SUCCESS, ICV, REPLAY, PADDING, LIFETIME = (H.ST_SUCCESS, H.ST_ICV_MISMATCH, H.ST_REPLAY_REJECT,
                                           H.ST_BAD_PADDING, H.ST_LIFETIME_EXPIRED)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def esn_rollover_in_window(dut):
    env = await bring_up(dut, seed=111)
    rng = env.rng
    low_high = inbound_sa(rng, 7100, esn=True, top=LOW_WORD - 300)
    far_high = inbound_sa(rng, 7101, esn=True, top=0x7FFF_FFFF * LOW_WORD + LOW_WORD - 40)
    await add_sas(env, 0, [low_high, far_high])

    for fields in (low_high, far_high):
        base = fields.seq - fields.seq % LOW_WORD + LOW_WORD

        # one window holding high words N and N + 1, in flight together
        numbers = [base - 250, base - 1, base, base + 5, base - 100, base + 2, base - 3]
        jobs = [env.esp_in(0, fields.index, genuine(rng, fields, number)) for number in numbers]
        assert statuses(jobs) == [SUCCESS] * len(numbers)
        await run(env)

        # copies from both sides of the rollover, a number under the old high word still
        # in the window, and a packet genuine only with the high word two above
        jobs = [
            env.esp_in(0, fields.index, genuine(rng, fields, base - 1)),
            env.esp_in(0, fields.index, genuine(rng, fields, base)),
            env.esp_in(0, fields.index, genuine(rng, fields, base - 900)),
            env.esp_in(0, fields.index, genuine(rng, fields, base + LOW_WORD - 200)),
            env.esp_in(0, fields.index, genuine(rng, fields, base + 1)),
        ]
        assert statuses(jobs) == [REPLAY, REPLAY, SUCCESS, ICV, SUCCESS]
        await run(env)
        top = await committed_window(env, 0, fields)
        assert top == base + 5, f"SA {fields.index} top 0x{top:x}"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def window_edge_out_of_order(dut):
    env = await bring_up(dut, seed=112)
    rng = env.rng
    top = 50_000
    plain = inbound_sa(rng, 7110, top=top)
    extended = inbound_sa(rng, 7111, esn=True, top=3 * LOW_WORD + top)
    await add_sas(env, 0, [plain, extended])

    for fields in (plain, extended):
        start = fields.seq
        # left edge of the staged window, then moved by an earlier packet of the same doorbell
        numbers = [start - WINDOW, start - WINDOW + 1, start - WINDOW + 2, start - 7,
                   start + 600, start - WINDOW + 3, start + 600 - WINDOW, start + 600 - WINDOW + 1,
                   start + 600 - WINDOW + 2, start - 6]
        jobs = [env.esp_in(0, fields.index, genuine(rng, fields, number)) for number in numbers]
        below = ICV if fields.esn else REPLAY
        assert statuses(jobs) == [below, SUCCESS, SUCCESS, SUCCESS, SUCCESS, below, below, SUCCESS, SUCCESS,
                                  SUCCESS], statuses(jobs)
        await run(env)

        # moves of exactly one window and of more than two, with stale bits left behind
        base = start + 600
        jobs = [env.esp_in(0, fields.index, genuine(rng, fields, number)) for number in
                (base + WINDOW, base, base + 1, base + WINDOW - 5)]
        assert statuses(jobs) == [SUCCESS, below, SUCCESS, SUCCESS]
        base += WINDOW
        top = base + 2 * WINDOW + 300
        numbers = (top, base - WINDOW + 1 + 3 * WINDOW, base - 5 + 2 * WINDOW, base + 2 * WINDOW,
                   top - WINDOW + 1, top - 1)
        jobs = [env.esp_in(0, fields.index, genuine(rng, fields, number)) for number in numbers]
        assert statuses(jobs) == [SUCCESS] * len(numbers)
        await run(env)
        await committed_window(env, 0, fields)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def duplicates_in_flight(dut):
    env = await bring_up(dut, seed=113, rings=(0, 1, 2))
    rng = env.rng
    single = inbound_sa(rng, 7120, top=100)
    shared = inbound_sa(rng, 7121, esn=True, top=LOW_WORD + 100)
    await add_sas(env, 0, [single, shared])

    # one ring: copies back to back and apart, and a forgery ahead of the genuine packet
    jobs = []
    for number in range(101, 109):
        packet = genuine(rng, single, number, size=rng.choice([64, 700, 1400]))
        jobs.append(env.esp_in(0, single.index, packet))
        if number % 2:
            jobs.append(env.esp_in(0, single.index, packet))
    early = genuine(rng, single, 120)
    jobs.append(env.esp_in(0, single.index, forged(rng, single, 121)))
    jobs.append(env.esp_in(0, single.index, early))
    jobs.append(env.esp_in(0, single.index, genuine(rng, single, 121)))
    jobs.append(env.esp_in(0, single.index, early))
    assert statuses(jobs).count(SUCCESS) == 10 and statuses(jobs).count(REPLAY) == 5
    await run(env)

    # three rings: each number sent once per ring, so exactly one copy succeeds
    env.model.share_inbound(shared.index)
    copies = {}
    for number in range(shared.seq + 1, shared.seq + 13):
        packet = genuine(rng, shared, number, size=rng.choice([64, 400, 1400]))
        copies[number] = [env.esp_in(ring, shared.index, packet) for ring in rng.sample([0, 1, 2], 3)]
    for ring in (0, 1, 2):
        await env.doorbell(ring)
    await env.wait_done()
    for number, jobs in copies.items():
        seen = sorted(env_record_status(env, job) for job in jobs)
        assert seen == [SUCCESS, REPLAY, REPLAY], f"number 0x{number:x}: statuses {seen}"
    await committed_window(env, 0, shared)
    env.finish()


def env_record_status(env, expected):
    for candidate, record in env.scoreboard.delivered:
        if candidate is expected:
            return record.status
    raise AssertionError(f"no record for ring {expected.ring} desc {expected.index}")


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def replays_of_committed_packets(dut):
    env = await bring_up(dut, seed=114)
    rng = env.rng
    fields = inbound_sa(rng, 7130, esn=True, top=9 * LOW_WORD + 5000)
    await add_sas(env, 0, [fields])
    sent = {}
    for number in (5001, 5002, 5010, 4500, 4000):
        sent[number] = genuine(rng, fields, 9 * LOW_WORD + number)
        env.esp_in(0, fields.index, sent[number])
    await run(env)

    jobs = [env.esp_in(0, fields.index, sent[number]) for number in (5010, 4500, 5001, 4000, 5002)]
    jobs.append(env.esp_in(0, fields.index, genuine(rng, fields, 9 * LOW_WORD + 5009)))
    jobs.append(env.esp_in(0, fields.index, genuine(rng, fields, 9 * LOW_WORD + 5010 - WINDOW + 1)))
    assert statuses(jobs) == [REPLAY] * 5 + [SUCCESS, SUCCESS]
    await run(env)
    await committed_window(env, 0, fields)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def icv_failures_keep_the_window(dut):
    env = await bring_up(dut, seed=115)
    rng = env.rng
    plain = inbound_sa(rng, 7140, top=2000)
    extended = inbound_sa(rng, 7141, esn=True, top=LOW_WORD - 10)
    await add_sas(env, 0, [plain, extended])

    for fields in (plain, extended):
        top = fields.seq
        jobs = [
            env.esp_in(0, fields.index, forged(rng, fields, top + 3000, size=1400)),
            env.esp_in(0, fields.index, genuine(rng, fields, top - 1000)),
            env.esp_in(0, fields.index, forged(rng, fields, top + 40)),
            env.esp_in(0, fields.index, genuine(rng, fields, top + 40, size=1400)),
            env.esp_in(0, fields.index, forged(rng, fields, top + 40)),
            env.esp_in(0, fields.index, forged(rng, fields, top + 39)),
            env.esp_in(0, fields.index, genuine(rng, fields, top + 39)),
        ]
        assert statuses(jobs) == [ICV, SUCCESS, ICV, SUCCESS, REPLAY, ICV, SUCCESS]
        await run(env)
        assert await committed_window(env, 0, fields) == top + 40
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def bad_padding_keeps_the_window(dut):
    env = await bring_up(dut, seed=116)
    rng = env.rng
    plain = inbound_sa(rng, 7150, top=300)
    extended = inbound_sa(rng, 7151, esn=True, top=4 * LOW_WORD + 300)
    await add_sas(env, 0, [plain, extended])

    for fields in (plain, extended):
        top = fields.seq
        jobs = [
            env.esp_in(0, fields.index, bad_padding(rng, fields, top + 1)),
            env.esp_in(0, fields.index, pad_too_long(rng, fields, top + 2)),
            env.esp_in(0, fields.index, genuine(rng, fields, top + 1)),
            env.esp_in(0, fields.index, bad_padding(rng, fields, top + 1)),
            env.esp_in(0, fields.index, genuine(rng, fields, top + 2)),
            env.esp_in(0, fields.index, bad_padding(rng, fields, top + 900)),
        ]
        assert statuses(jobs) == [PADDING, PADDING, SUCCESS, REPLAY, SUCCESS, PADDING]
        await run(env)
        assert await committed_window(env, 0, fields) == top + 2
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def hard_lifetime_in_flight(dut):
    env = await bring_up(dut, seed=117)
    rng = env.rng
    by_packets = inbound_sa(rng, 7160, top=10, soft_packets=2, hard_packets=4)
    by_bytes = inbound_sa(rng, 7161, esn=True, top=LOW_WORD, soft_bytes=2000, hard_bytes=4000)
    await add_sas(env, 0, [by_packets, by_bytes])

    # eight packets in flight against a limit of four, with a copy and a forgery among them
    jobs = []
    for number in [11, 12, None, 12, 13, 14, 15, 16, 17]:
        if number is None:
            packet = forged(rng, by_packets, 30)
        else:
            packet = genuine(rng, by_packets, number, size=rng.choice([64, 1400]))
        jobs.append(env.esp_in(0, by_packets.index, packet))
    assert statuses(jobs) == [SUCCESS, SUCCESS, ICV, REPLAY, SUCCESS, SUCCESS] + [LIFETIME] * 3

    sizes = [900, 900, 1300, 900, 400, 64]
    jobs = [env.esp_in(0, by_bytes.index, genuine(rng, by_bytes, LOW_WORD + 1 + k, size=size))
            for k, size in enumerate(sizes)]
    assert LIFETIME in statuses(jobs)
    await run(env)
    await ClockCycles(dut.clk, 200)

    seen = sorted(int.from_bytes(data, "little") for _, data in env.sa_interrupts)
    wanted = sorted(0x5A00_0000 | index for index in env.model.sa_irq_expected)
    assert seen == wanted, f"SA interrupts {[hex(value) for value in seen]}, expected {[hex(value) for value in wanted]}"

    # a new packet after the limit is refused at dispatch
    job = env.esp_in(0, by_packets.index, genuine(rng, by_packets, 40))
    assert job.status == LIFETIME
    await run(env)
    await committed_window(env, 0, by_packets)
    await committed_window(env, 0, by_bytes)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def sequence_number_extremes(dut):
    env = await bring_up(dut, seed=118)
    rng = env.rng
    plain = inbound_sa(rng, 7170, top=0xFFFF_FF00)
    extended = inbound_sa(rng, 7171, esn=True, top=2**64 - 100)
    crossing = inbound_sa(rng, 7172, esn=True, top=LOW_WORD - 5)
    await add_sas(env, 0, [plain, extended, crossing])

    jobs = [
        env.esp_in(0, plain.index, genuine(rng, plain, 0xFFFF_FFFF)),
        env.esp_in(0, plain.index, genuine(rng, plain, 0xFFFF_FFFF)),
        env.esp_in(0, plain.index, genuine(rng, plain, 0xFFFF_FFFE)),
        env.esp_in(0, plain.index, genuine(rng, plain, 0)),
        env.esp_in(0, extended.index, genuine(rng, extended, 2**64 - 1)),
        env.esp_in(0, extended.index, genuine(rng, extended, 2**64 - 1)),
        env.esp_in(0, extended.index, genuine(rng, extended, 2**64 - 50)),
        env.esp_in(0, extended.index, genuine(rng, extended, 3)),
        env.esp_in(0, crossing.index, genuine(rng, crossing, LOW_WORD - 1)),
        env.esp_in(0, crossing.index, genuine(rng, crossing, LOW_WORD)),
        env.esp_in(0, crossing.index, genuine(rng, crossing, LOW_WORD)),
    ]
    assert statuses(jobs) == [SUCCESS, REPLAY, SUCCESS, REPLAY, SUCCESS, REPLAY, SUCCESS, REPLAY, SUCCESS, SUCCESS,
                              REPLAY]
    await run(env)
    assert await committed_window(env, 0, plain) == 0xFFFF_FFFF
    assert await committed_window(env, 0, extended) == 2**64 - 1
    assert await committed_window(env, 0, crossing) == LOW_WORD
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def sequence_zero_on_new_sa(dut):
    env = await bring_up(dut, seed=119)
    rng = env.rng
    plain = inbound_sa(rng, 7180)
    extended = inbound_sa(rng, 7181, esn=True)
    await add_sas(env, 0, [plain, extended])

    # A new SA has top 0 and an empty window, so number 0 is in the window and unseen. A
    # low word just below 2^32 is placed below 0 on an ESN SA and fails its ICV.
    jobs = []
    for fields in (plain, extended):
        jobs += [env.esp_in(0, fields.index, genuine(rng, fields, number)) for number in (0, 0, 1)]
    jobs.append(env.esp_in(0, extended.index, genuine(rng, extended, 0xFFFF_FFF0)))
    assert statuses(jobs) == [SUCCESS, REPLAY, SUCCESS] * 2 + [ICV]
    await run(env)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def anti_replay_flag_clear(dut):
    env = await bring_up(dut, seed=126)
    rng = env.rng
    plain = sa_fields(rng, 7190, inbound=True, seq=5000)
    extended = sa_fields(rng, 7191, inbound=True, esn=True, seq=LOW_WORD + 5000)
    await add_sas(env, 0, [plain, extended])

    # copies and old numbers are accepted, and the top still moves for ESN inference
    jobs = [env.esp_in(0, plain.index, genuine(rng, plain, number)) for number in (5001, 5001, 2000)]
    top = extended.seq
    for number in (top + 1, top + 1, top - 3000, top + LOW_WORD - 500):
        jobs.append(env.esp_in(0, extended.index, genuine(rng, extended, number)))
    assert statuses(jobs) == [SUCCESS, SUCCESS, SUCCESS, SUCCESS, SUCCESS, ICV, ICV]
    await run(env)
    assert await committed_window(env, 0, plain) == 5001
    assert await committed_window(env, 0, extended) == LOW_WORD + 5001
    env.finish()


def sa_set(index):
    """Set of an SA index by the SA unit testbench's hash (see top_corners.same_set)."""
    return (index ^ index >> 8) & 0xFF


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def replay_after_eviction_with_held_writeback(dut):
    env = await bring_up(dut, seed=120, rings=(0, 1))
    rng = env.rng
    target = inbound_sa(rng, 7190, esn=True, top=LOW_WORD + 50)
    env.install_sa(target)
    # Eight SAs in the target's set by the SA unit testbench's hash evict it in the first
    # batch. The specification leaves the hash open, so 1,100 more SAs follow until the
    # target's write-back shows up.
    crowd = [sa_fields(rng, index, key_bytes=16) for index in same_set(sa_set(target.index), 8, start=0xA0)]
    others = crowd + [sa_fields(rng, 20 + 37 * k, key_bytes=16) for k in range(1100)]
    for fields in others:
        env.install_sa(fields)

    packets = {number: genuine(rng, target, LOW_WORD + number) for number in range(51, 56)}
    for packet in packets.values():
        env.esp_in(1, target.index, packet)
    await run(env, 1)

    # Hold the write-back of the inbound SA while traffic on other SAs evicts it
    record = env.model.sa_base + layouts.SA_BYTES * target.index
    hold = env.memory.hold_b(record, record + layouts.SA_BYTES)
    cut = env.memory.cycle

    async def release_later():
        await ClockCycles(dut.clk, 30000)
        hold.release()

    cocotb.start_soon(release_later())
    for start in range(0, len(others), 16):
        for fields in others[start : start + 16]:
            env.esp_out(1, fields.index, inner_packet(rng, 64))
        await env.doorbell(1)
        await env.wait_done([1])
        if hold.hits:
            break
    await hold.released.wait()
    jobs = [env.esp_in(1, target.index, packets[number]) for number in (53, 55, 51)]
    jobs.append(env.esp_in(1, target.index, genuine(rng, target, LOW_WORD + 56)))
    assert statuses(jobs) == [REPLAY, REPLAY, REPLAY, SUCCESS]
    await env.doorbell(1)
    await env.wait_done(timeout_cycles=3_000_000)
    writes = [entry for entry in env.memory.write_log if entry[0] > cut and record <= entry[1] < record + layouts.SA_BYTES]
    assert writes, "the inbound SA was never written back, so it was not evicted"
    assert hold.hits, "no write-back was held"
    env.finish()


async def random_round(env, plans, rings_of, generators):
    rng = env.rng
    for fields, generator in zip(plans, generators):
        for packet in generator():
            env.esp_in(rng.choice(rings_of[fields.index]), fields.index, packet, dst_pieces=rng.choice([1, 1, 2]))
    for ring in env.rings:
        await env.doorbell(ring)
    await env.wait_done(timeout_cycles=3_000_000)


def traffic(rng, fields, cursor, count):
    """Packets for one round: new numbers with local reordering, jumps across the window,
    copies, old numbers at and past the left edge, forgeries and bad padding."""
    limit = 2**64 - 1 if fields.esn else 2**32 - 1
    chosen = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.08:
            cursor[0] = min(cursor[0] + rng.randrange(900, 1300), limit)
            chosen.append(("genuine", cursor[0]))
        elif pick < 0.20:
            chosen.append(("genuine", max(cursor[0] - rng.randrange(WINDOW - 40, WINDOW + 40), 1)))
        elif pick < 0.28 and chosen:
            chosen.append(rng.choice(chosen))
        elif pick < 0.31:
            chosen.append(("forged", min(cursor[0] + rng.randrange(1, 60), limit)))
        elif pick < 0.33:
            chosen.append(("padding", min(cursor[0] + rng.randrange(1, 60), limit)))
        else:
            cursor[0] = min(cursor[0] + rng.randrange(1, 12), limit)
            chosen.append(("genuine", max(cursor[0] - rng.randrange(0, 30), 1)))
    for position in range(len(chosen) - 1):
        if rng.random() < 0.3:
            chosen[position], chosen[position + 1] = chosen[position + 1], chosen[position]
    packets = {}
    result = []
    for kind, number in chosen:
        if (kind, number) not in packets:
            size = rng.choice([64, 200, 600, 1400])
            if kind == "genuine":
                packets[(kind, number)] = genuine(rng, fields, number, size)
            elif kind == "forged":
                packets[(kind, number)] = forged(rng, fields, number, size)
            else:
                packets[(kind, number)] = bad_padding(rng, fields, number)
        result.append(packets[(kind, number)])
    return result


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_inbound_traffic(dut):
    rings = tuple(range(12))
    env = await bring_up(dut, seed=121, rings=rings)
    rng = env.rng
    starts = [(0, False), (5000, True), (LOW_WORD - 700, True), (0xFFFF_F000, False),
              (7 * LOW_WORD - 300, True), (2**40, True), (123_456, False), (LOW_WORD - 1500, True)]
    plans = [inbound_sa(rng, 7200 + k, esn=esn, top=top, key_bytes=rng.choice([16, 32]))
             for k, (top, esn) in enumerate(starts)]
    await add_sas(env, 0, plans)
    rings_of = {fields.index: rng.sample(rings, rng.choice([1, 1, 2, 3])) for fields in plans}
    for fields in plans:
        if len(rings_of[fields.index]) > 1:
            env.model.share_inbound(fields.index)
    cursors = {fields.index: [fields.seq] for fields in plans}

    for _ in range(3):
        generators = [lambda f=fields: traffic(rng, f, cursors[f.index], rng.randrange(14, 24)) for fields in plans]
        await random_round(env, plans, rings_of, generators)
    problems = env.model.check_inbound_order(env.scoreboard.delivered)
    assert not problems, "\n".join(problems)
    for fields in plans:
        await committed_window(env, 0, fields)
    counts = env.scoreboard.statuses
    assert counts[SUCCESS] and counts[REPLAY] and counts[ICV] and counts[PADDING], dict(counts)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def finding_halted_ring_with_uncommitted_inbound(dut):
    env = await bring_up(dut, seed=122, rings=(0, 1))
    rng = env.rng
    inbound = inbound_sa(rng, 7300, esn=True)
    outbound = sa_fields(rng, 7301)
    await add_sas(env, 0, [inbound, outbound])

    # Ring 0's packet is long, so ring 1's inbound job behind it on the same SA commits
    # thousands of cycles after ring 1 halts. Holding a write response instead would also
    # hold the completion writes that share its AXI ID.
    env.model.share_inbound(inbound.index)
    first = env.esp_in(0, inbound.index, genuine(rng, inbound, 1, size=60000))
    accepted = next(candidate for candidate in first.candidates if candidate.status == SUCCESS)
    output = accepted.dst[0][0]
    await env.doorbell(0)
    await ClockCycles(dut.clk, 100)
    ring = env.rings[1]
    env.memory.inject_error(ring.cq_base, ring.cq_base + ring.cq_entries * 16, DECERR, "write", count=1)
    env.esp_out(1, outbound.index, inner_packet(rng, 64))
    second_packet = genuine(rng, inbound, 2, size=64)
    second = env.esp_in(1, inbound.index, second_packet)
    await env.doorbell(1)

    for _ in range(2000):
        if await env.regs.read_ring(1, H.RING_STATUS) & H.RING_STATUS_HALTED:
            break
        await ClockCycles(dut.clk, 8)
    else:
        raise AssertionError("ring 1 never halted after its completion write failed")
    error = await env.regs.read_ring(1, H.RING_ERROR)
    await env.ring_command(1, H.RING_CMD_RESET)
    for _ in range(4000):
        if not await env.regs.read_ring(1, H.RING_STATUS) & H.RING_STATUS_RESET_BUSY:
            break
        await ClockCycles(dut.clk, 16)
    else:
        raise AssertionError("ring 1 reset never finished")
    done_at = env.memory.cycle
    await env.wait_done([0])
    last_output = max(cycle for cycle, address, _ in env.memory.write_log if output <= address < output + accepted.out_len)
    second.replay_job.unknown = True
    env.scoreboard.forget(1)
    ring.clear_counters()
    env.memory.zero(ring.cq_base, ring.cq_entries * 16)
    await env.wait_done([0])

    copy = env.esp_in(0, inbound.index, second_packet)
    later = env.esp_in(0, inbound.index, genuine(rng, inbound, 3))
    await run(env)
    assert env_record_status(env, copy) == REPLAY, "copy of ring 1's packet was not rejected"
    assert env_record_status(env, later) == SUCCESS
    late = [entry for entry in env.memory.write_log if entry[0] > done_at and ring.cq_base <= entry[1] < ring.cq_base + 4096]

    await env.ring_command(1, H.RING_CMD_START)
    for _ in range(4):
        env.esp_out(1, outbound.index, inner_packet(rng, 300))
    await run(env, 1)
    assert error & H.RING_ERROR_VALID and error >> H.RING_ERROR_INDEX_SHIFT == 0, f"ERROR 0x{error:08x}"
    assert done_at > last_output, (f"ring 1 reset done at cycle {done_at}, before ring 0's output was written "
                                   f"(cycle {last_output}), so its inbound job had not committed")
    assert not late, f"ring 1 record written after its reset: {late[:2]}"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def finding_halted_ring_with_record_write_in_flight(dut):
    env = await bring_up(dut, seed=123, rings=(1,))
    rng = env.rng
    fields = sa_fields(rng, 7310)
    await add_sas(env, 1, [fields])
    ring = env.rings[1]
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    env.memory.inject_error(ring.cq_base, ring.cq_base + ring.cq_entries * 16, SLVERR, "write", count=1)
    hold = env.memory.hold_b(ring.cq_base, ring.cq_base + ring.cq_entries * 16)
    ring.consume = False
    first_entry = ring.tail % ring.cq_entries
    env.esp_out(1, fields.index, inner_packet(rng, 64))
    await env.doorbell(1)
    for _ in range(2000):
        if hold.hits:
            break
        await ClockCycles(dut.clk, 8)
    else:
        raise AssertionError("no completion write for the first job")
    env.esp_out(1, fields.index, inner_packet(rng, 64))
    await env.doorbell(1)
    await ClockCycles(dut.clk, 1500)
    await env.ring_command(1, H.RING_CMD_RESET)
    await ClockCycles(dut.clk, 200)
    hold.release()
    for _ in range(4000):
        if not await env.regs.read_ring(1, H.RING_STATUS) & H.RING_STATUS_RESET_BUSY:
            break
        await ClockCycles(dut.clk, 16)
    else:
        raise AssertionError("ring 1 reset never finished")
    done_at = env.memory.cycle
    responses_left = env.memory.writes_in_flight
    await ClockCycles(dut.clk, 2000)
    late = [entry for entry in env.memory.write_log if entry[0] > done_at and ring.cq_base <= entry[1] < ring.cq_base + 4096]
    captured = await env.regs.read(H.REG_ERR_STATUS)
    address = await env.regs.read(H.REG_ERR_ADDR_HI) << 32 | await env.regs.read(H.REG_ERR_ADDR_LO)
    tail = await env.regs.read_ring(1, H.RING_CQ_TAIL)

    env.scoreboard.forget(1)
    ring.clear_counters()
    env.memory.zero(ring.cq_base, ring.cq_entries * 16)
    ring.consume = True
    await env.ring_command(1, H.RING_CMD_START)
    for _ in range(3):
        env.esp_out(1, fields.index, inner_packet(rng, 200))
    await run(env, 1)
    assert responses_left == 0, f"reset done with {responses_left} write responses outstanding"
    assert not late, f"record written after the reset: {late[:2]}"
    assert tail == 0
    code = (captured & H.ERR_STATUS_CODE_MASK) >> H.ERR_STATUS_CODE_SHIFT
    assert captured & H.ERR_STATUS_VALID and code == H.ST_BUS_ERROR, f"ERR_STATUS 0x{captured:08x}"
    assert address == ring.cq_base + 16 * first_entry, f"ERR_ADDR 0x{address:x}, expected entry {first_entry}"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def finding_high_word_changes_in_flight(dut):
    env = await bring_up(dut, seed=124)
    rng = env.rng
    fields = inbound_sa(rng, 7320, esn=True)
    await add_sas(env, 0, [fields])
    ahead = genuine(rng, fields, 0xFFFF_FC01, size=64)
    first = env.esp_in(0, fields.index, genuine(rng, fields, 1, size=1400))
    second = env.esp_in(0, fields.index, ahead)
    await run(env)
    assert env_record_status(env, first) == SUCCESS
    assert env_record_status(env, second) == ICV, "packet ahead of the inference range at dispatch was accepted"
    assert await committed_window(env, 0, fields) == 1

    again = env.esp_in(0, fields.index, ahead)
    assert again.status == SUCCESS
    await run(env)
    assert await committed_window(env, 0, fields) == 0xFFFF_FC01
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def finding_lifetime_before_high_word(dut):
    env = await bring_up(dut, seed=125)
    rng = env.rng
    fields = inbound_sa(rng, 7330, esn=True, hard_packets=2)
    await add_sas(env, 0, [fields])
    assert env.esp_in(0, fields.index, genuine(rng, fields, 1)).status == SUCCESS
    await run(env)
    jobs = [
        env.esp_in(0, fields.index, genuine(rng, fields, 2, size=1400)),
        env.esp_in(0, fields.index, genuine(rng, fields, 0xFFFF_FC02, size=64)),
    ]
    assert statuses(jobs) == [SUCCESS, LIFETIME]
    await run(env)
    assert await committed_window(env, 0, fields) == 2
    env.finish()
