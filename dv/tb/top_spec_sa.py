"""SA cache fills, write-backs and open marks at the top level, written from the interface specification."""

import collections
import struct

import cocotb
from cocotb.triggers import ClockCycles, First, RisingEdge

from axi_mem import SLVERR
from driver import SA_TABLE, inbound_packet, inner_packet, sa_fields
from model import crypto, hmac_spec, layouts
from model.header import H
from top_corners import same_set
from top_esp import add_sas, bring_up
from top_spec_hmac import AUTHS, add_hmac_sas, esp_job, expect_all, hmac_env, hmac_sa, peer

STATE_START = 64
MARK_END = 96
STATE_END = 224
WINDOW_START = 96
BLOB_START = 296
# a fill's first read ends here, and an HMAC SA's tail read fetches the rest of its blob
TAIL_START = 352


def record_address(sa_index):
    return SA_TABLE + layouts.SA_BYTES * sa_index


class TableWrites:
    """Write bursts to the SA table seen on the manager port, with the cycle of their response.

    Responses of one AXI ID come back in issue order, so each B is paired with the oldest
    unanswered burst of its ID."""

    def __init__(self, env):
        self.env = env
        self.unanswered = collections.defaultdict(collections.deque)
        self.bursts = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.m_axi_awvalid.value and not dut.m_axi_bvalid.value:
                # Both were low at this edge, so sleep until one rises and look at the next edge
                await First(RisingEdge(dut.m_axi_awvalid), RisingEdge(dut.m_axi_bvalid))
                continue
            cycle = self.env.memory.cycle
            if dut.m_axi_awvalid.value and dut.m_axi_awready.value:
                burst = dict(id=int(dut.m_axi_awid.value), address=int(dut.m_axi_awaddr.value),
                             beats=int(dut.m_axi_awlen.value) + 1, issued=cycle, answered=None, resp=None)
                self.unanswered[burst["id"]].append(burst)
                if SA_TABLE <= burst["address"] < SA_TABLE + 65536 * layouts.SA_BYTES:
                    self.bursts.append(burst)
            if dut.m_axi_bvalid.value and dut.m_axi_bready.value:
                queue = self.unanswered[int(dut.m_axi_bid.value)]
                if queue:
                    burst = queue.popleft()
                    burst["answered"] = cycle
                    burst["resp"] = int(dut.m_axi_bresp.value)

    def of_sa(self, sa_index):
        """(kind, burst) of one SA in issue order: a mark writes bytes 64-95 alone, a
        write-back reaches into the window."""
        base = record_address(sa_index)
        found = []
        for burst in self.bursts:
            start = burst["address"] - base
            end = start + 32 * burst["beats"]
            if not 0 <= start < layouts.SA_BYTES:
                continue
            if start == STATE_START and end == MARK_END:
                found.append(("mark", burst))
            elif start <= WINDOW_START < end and start >= STATE_START:
                found.append(("write-back", burst))
            else:
                found.append(("table", burst))
        return found

    def separate_ids(self):
        ids = collections.defaultdict(set)
        for burst in self.bursts:
            start = (burst["address"] - SA_TABLE) % layouts.SA_BYTES
            if start == STATE_START:
                ids[burst["beats"] == 1].add(burst["id"])
        self.env.dut._log.info("open marks on AXI IDs %s, write-backs on %s", sorted(ids[True]), sorted(ids[False]))
        return bool(ids[True] and ids[False] and ids[True].isdisjoint(ids[False]))

    @staticmethod
    def covers_state(burst, sa_index):
        start = burst["address"] - record_address(sa_index)
        return start < MARK_END and start + 32 * burst["beats"] > STATE_START

    def problems(self, sa_list):
        """Breaks of the open-mark order. Bursts on one ID are ordered by AXI, so the rules
        bite only between writes of the SA's state on different IDs."""
        found = []
        kinds = collections.Counter(kind for sa_index in sa_list for kind, _ in self.of_sa(sa_index))
        if not kinds["mark"] or not kinds["write-back"]:
            found.append(f"no open mark or no write-back seen: {dict(kinds)}")
        for sa_index in sa_list:
            writes = self.of_sa(sa_index)
            for position, (kind, burst) in enumerate(writes):
                if burst["answered"] is None:
                    found.append(f"SA {sa_index}: {kind} at cycle {burst['issued']} never answered")
                    continue
                earlier = [entry for entry in writes[:position] if entry[1]["id"] != burst["id"]]
                if kind == "mark":
                    for other_kind, other in earlier:
                        if other_kind == "table" and not self.covers_state(other, sa_index):
                            continue
                        if other["answered"] is None or other["answered"] > burst["issued"]:
                            found.append(f"SA {sa_index}: mark at cycle {burst['issued']} before the answer "
                                         f"({other['answered']}) of its {other_kind} issued at {other['issued']}")
                if kind == "table" and self.covers_state(burst, sa_index):
                    # An sa_add copy covers the state too. Issued before an earlier mark on
                    # another ID is answered, either may land last, and a mark landing last
                    # leaves the new record open.
                    for other_kind, other in earlier:
                        if other_kind == "mark" and (other["answered"] is None or other["answered"] > burst["issued"]):
                            found.append(f"SA {sa_index}: table write at cycle {burst['issued']} over the state before "
                                         f"the answer ({other['answered']}) of its mark issued at {other['issued']}")
                if kind == "write-back":
                    marks = [other for other_kind, other in writes[:position] if other_kind == "mark"]
                    if marks and marks[-1]["id"] != burst["id"] and (marks[-1]["answered"] is None
                                                                   or marks[-1]["answered"] > burst["issued"]):
                        found.append(f"SA {sa_index}: write-back at cycle {burst['issued']} before the answer "
                                     f"({marks[-1]['answered']}) of its mark issued at {marks[-1]['issued']}")
        return found


def install_hmac_sa(env, fields, damage=None):
    """Write the sealed table record of an HMAC SA straight into the table, with one blob bit
    flipped at record byte damage when given."""
    material = hmac_spec.staged_material(fields.cipher, fields.key, fields.auth_key)
    blob = bytearray(crypto.seal_key(env.device_key, fields.index, hmac_spec.sealed_material(fields.auth, material)))
    if damage is not None:
        blob[damage - BLOB_START] ^= 0x04
    fields.blob = bytes(blob)
    fields.blob_format = H.BLOB_SEALED
    env.memory.write(record_address(fields.index), layouts.sa_record(fields))
    env.model.install(fields, sealed_ok=damage is None)


def fills(env, sa_index, since=0, until=None):
    base = record_address(sa_index)
    return [cycle for cycle, _, address, _ in env.memory.read_log
            if address == base and cycle >= since and (until is None or cycle <= until)]


def dst_address(expected):
    return struct.unpack(layouts.ESP_FORMAT, expected.desc)[7]


def output_writes(env, jobs, limit):
    """Writes into the first bytes of the jobs' output buffers that landed before cycle limit."""
    spans = [(dst_address(job), dst_address(job) + 64) for job in jobs]
    return [(cycle, address) for cycle, address, _ in env.memory.write_log
            if cycle < limit and any(low <= address < high for low, high in spans)]


async def flush_and_check(env, sa_list, installed):
    """Flush every dirty SA, then compare each host record with the model and with the
    record it started from outside the state bytes."""
    env.sa_flush(0, sa_list[0].index, everything=True)
    await env.doorbell(0)
    await env.wait_done()
    problems = []
    for fields in sa_list:
        raw = env.memory.read(record_address(fields.index), layouts.SA_BYTES)
        state = layouts.sa_state(raw)
        sa = env.model.sas[fields.index]
        if state.seq != sa.seq:
            problems.append(f"SA {fields.index}: host seq {state.seq}, model {sa.seq}")
        if state.state_index != fields.index or state.state_flags & ~1:
            problems.append(f"SA {fields.index}: state_index {state.state_index}, state_flags 0x{state.state_flags:x}")
        before = installed[fields.index]
        if raw[:STATE_START] != before[:STATE_START] or raw[STATE_END:] != before[STATE_END:]:
            problems.append(f"SA {fields.index}: bytes outside the state changed")
    return problems


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def thrash_with_held_writebacks(dut):
    """Twelve AES-GCM SAs in two sets on four rings, every write-back answered late, and one
    write-back held while its SA misses again and is restored from the victim buffer."""
    rings = (0, 1, 2, 3)
    env = await bring_up(dut, seed=801, rings=rings)
    rng = env.rng
    writes = TableWrites(env)
    sa_list = [sa_fields(rng, index, key_bytes=rng.choice([16, 24, 32]), esn=index % 3 == 0)
               for index in same_set(0x21, 6) + same_set(0x9C, 6, start=3)]
    installed = {}
    for fields in sa_list:
        env.install_sa(fields)
        installed[fields.index] = env.memory.read(record_address(fields.index), layouts.SA_BYTES)

    # Each SA keeps to one ring, except two shared by rings 2 and 3
    home = {fields.index: position % 4 for position, fields in enumerate(sa_list)}
    shared = [sa_list[4].index, sa_list[11].index]
    for sa_index in shared:
        env.model.sa_inexact(sa_index)

    # The held SA's first write-back waits for release(), every other one 700 cycles
    held = sa_list[0]
    base = record_address(held.index)
    hold = env.memory.hold_b(base + WINDOW_START, base + STATE_END, count=1)
    for fields in sa_list[1:]:
        address = record_address(fields.index)
        env.memory.hold_b(address + WINDOW_START, address + STATE_END, delay=700)

    async def release_later():
        while hold.first_hit_cycle is None:
            await ClockCycles(dut.clk, 64)
        await ClockCycles(dut.clk, 6000)
        hold.release()

    cocotb.start_soon(release_later())

    for round_number in range(8):
        for fields in rng.sample(sa_list, len(sa_list)):
            number = rng.choice((2, 3)) if fields.index in shared else home[fields.index]
            env.esp_out(number, fields.index, inner_packet(rng, rng.randrange(64, 400)))
        for number in rings:
            await env.doorbell(number)
        await ClockCycles(dut.clk, 1500)
    await env.wait_done(timeout_cycles=1_500_000)

    assert hold.hits and hold.sent_cycle is not None, "the held SA was never written back"
    refills = fills(env, held.index, hold.first_hit_cycle, hold.sent_cycle)
    dut._log.info("held SA filled %d times while its write-back was held", len(refills))

    # Where marks share the write-back ID, every fill's mark waits behind the held response,
    # so the lookup stalls and the re-miss can only come after it
    if writes.separate_ids():
        assert refills, "the held SA never missed while its write-back was held"
    total = sum(len(fills(env, fields.index)) for fields in sa_list)
    assert total > 2 * len(sa_list), f"only {total} fills of {len(sa_list)} SAs, so the sets never thrashed"

    problems = await flush_and_check(env, sa_list, installed)
    problems += writes.problems([fields.index for fields in sa_list])
    assert not problems, "\n".join(problems[:12])
    env.finish()


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def writeback_error_beside_fills(dut):
    """A write-back answered with SLVERR while the other SAs of its set keep filling on three
    rings, then a failed open mark on a fresh SA and on a refill waiting for its held
    write-back. Each SA is poisoned, its later jobs fail and no sequence number comes back."""
    rings = (0, 1, 2)
    env = await bring_up(dut, seed=802, rings=rings)
    rng = env.rng
    indices = same_set(0x6B, 8)
    victim = sa_fields(rng, indices[0], esn=True)
    others = [sa_fields(rng, index, key_bytes=rng.choice([16, 32])) for index in indices[1:]]
    for fields in [victim] + others:
        env.install_sa(fields)
    writes = TableWrites(env)

    for _ in range(4):
        env.esp_out(0, victim.index, inner_packet(rng, rng.randrange(64, 800)))
    await env.doorbell(0)
    await env.wait_done()
    base = record_address(victim.index)
    assert layouts.sa_state(env.memory.read(base, layouts.SA_BYTES)).state_flags & H.SA_STATE_OPEN

    # The failing write-back is answered late, behind other SAs' fills and marks
    rule = env.memory.inject_error(base + STATE_START, base + STATE_END, SLVERR, "write")
    env.memory.hold_b(base + WINDOW_START, base + STATE_END, delay=3000)
    for fields in others:
        env.model.sa_inexact(fields.index)
    for _ in range(3):
        for fields in others:
            env.esp_out(rng.choice((1, 2)), fields.index, inner_packet(rng, rng.randrange(64, 600)))
        for number in (1, 2):
            await env.doorbell(number)
    await env.wait_done(timeout_cycles=1_000_000)
    for _ in range(200):
        if rule.hits and all(burst["answered"] is not None for _, burst in writes.of_sa(victim.index)):
            break
        await ClockCycles(dut.clk, 64)
    assert rule.hits, "the victim SA was never written back"

    # Later jobs of the poisoned SA fail, the others go on filling and succeed
    env.model.sas[victim.index].poisoned = True
    jobs = []
    for _ in range(3):
        jobs.append(env.esp_out(0, victim.index, inner_packet(rng, 200)))
        for fields in others[:4]:
            env.esp_out(rng.choice((1, 2)), fields.index, inner_packet(rng, rng.randrange(64, 600)))
    assert all(job.status == H.ST_UNCORRECTABLE for job in jobs)
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=1_000_000)
    assert env.scoreboard.statuses[H.ST_UNCORRECTABLE] == 3

    state = layouts.sa_state(env.memory.read(base, layouts.SA_BYTES))
    assert state.seq == 0 and state.state_flags & H.SA_STATE_OPEN, f"victim record after the failed write-back: {state}"

    # A failed open mark poisons a fresh SA before its first job takes a number
    fresh = sa_fields(rng, same_set(0x17, 1)[0])
    env.install_sa(fresh)
    fresh_base = record_address(fresh.index)
    mark_rule = env.memory.inject_error(fresh_base + STATE_START, fresh_base + MARK_END, SLVERR, "write", count=1)
    env.model.sas[fresh.index].poisoned = True
    jobs = [env.esp_out(0, fresh.index, inner_packet(rng, 300)) for _ in range(3)]
    assert all(job.status == H.ST_UNCORRECTABLE for job in jobs)
    for fields in others[4:]:
        env.esp_out(rng.choice((1, 2)), fields.index, inner_packet(rng, rng.randrange(64, 600)))
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=1_000_000)
    assert mark_rule.hits == 1, "the fresh SA's open mark was never written"
    assert not output_writes(env, jobs, env.memory.cycle), "a job of the SA whose mark failed wrote its output"

    # A refill restored from the victim buffer sends its mark once the held write-back is
    # answered, and that mark fails. We arm the error only after the write-back has been
    # taken, because the write-back covers the mark's bytes too.
    deferred = sa_fields(rng, same_set(0x6B, 1, start=9)[0])
    env.install_sa(deferred)
    deferred_base = record_address(deferred.index)
    for _ in range(2):
        env.esp_out(0, deferred.index, inner_packet(rng, 300))
    await env.doorbell(0)
    await env.wait_done()
    hold = env.memory.hold_b(deferred_base + WINDOW_START, deferred_base + STATE_END, count=1)
    for _ in range(6):
        for fields in others:
            env.esp_out(rng.choice((1, 2)), fields.index, inner_packet(rng, 64))
        for number in (1, 2):
            await env.doorbell(number)
        for _ in range(60):
            if hold.hits:
                break
            await ClockCycles(dut.clk, 64)
        if hold.hits:
            break
    assert hold.hits, f"SA {deferred.index} was never evicted"
    late_rule = env.memory.inject_error(deferred_base + STATE_START, deferred_base + MARK_END, SLVERR, "write", count=1)
    env.model.sas[deferred.index].poisoned = True
    jobs = [env.esp_out(0, deferred.index, inner_packet(rng, 300)) for _ in range(3)]
    await env.doorbell(0)
    await release_after(env, hold, 3000, "write-back")
    await env.wait_done(timeout_cycles=1_000_000)
    assert late_rule.hits == 1, "the refill's open mark was never written"
    assert not output_writes(env, jobs, env.memory.cycle), "a job of the SA whose mark failed wrote its output"

    # sa_add replaces the poisoned SAs, and their numbers start again from 1
    env.memory.error_rules.remove(rule)
    replaced = (victim, fresh, deferred)
    for fields in replaced:
        env.sa_add(0, sa_fields(rng, fields.index))
    after = [env.esp_out(0, fields.index, inner_packet(rng, 200)) for fields in replaced]
    assert [job.seq for job in after] == [1, 1, 1]
    await env.doorbell(0)
    await env.wait_done()
    assert env.scoreboard.statuses[H.ST_UNCORRECTABLE] == 9
    problems = writes.problems(indices)
    assert not problems, "\n".join(problems[:12])
    env.finish()


async def rekey_burst(env, target):
    """Jobs of target, sa_delete, sa_add with a new key and more jobs, in that order on ring 0."""
    rng = env.rng
    before = [env.esp_out(0, target.index, inner_packet(rng, rng.randrange(64, 600))) for _ in range(3)]
    env.sa_delete(0, target.index)
    env.sa_add(0, sa_fields(rng, target.index, key_bytes=rng.choice([16, 24, 32])))
    after = [env.esp_out(0, target.index, inner_packet(rng, rng.randrange(64, 600))) for _ in range(3)]
    assert [job.seq for job in after] == [1, 2, 3], f"model numbers after sa_add {[job.seq for job in after]}"
    await env.doorbell(0)
    return before


async def evict(env, writes, target, partners, since):
    """Partner jobs until target's entry has been written back after cycle since."""
    for _ in range(6):
        for fields in partners:
            env.esp_out(1, fields.index, inner_packet(env.rng, 64))
        await env.doorbell(1)
        await env.wait_done()
        if any(kind == "write-back" and burst["issued"] >= since for kind, burst in writes.of_sa(target.index)):
            return
    raise AssertionError(f"SA {target.index} was never evicted")


async def release_after(env, hold, cycles, label):
    for _ in range(600):
        if hold.hits:
            break
        await ClockCycles(env.dut.clk, 64)
    assert hold.hits, f"no {label} was held"
    await ClockCycles(env.dut.clk, cycles)
    hold.release()


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def rekey_behind_held_writes(dut):
    """sa_delete and sa_add of an SA between bursts of its jobs, first while its write-back is
    held and then while the open mark of its refill is held."""
    env = await bring_up(dut, seed=803, rings=(0, 1))
    rng = env.rng
    writes = TableWrites(env)
    indices = same_set(0xA5, 6)
    target = sa_fields(rng, indices[0])
    partners = [sa_fields(rng, index) for index in indices[1:]]
    for fields in [target] + partners:
        env.install_sa(fields)
    base = record_address(target.index)

    # Dirty and cached, then evicted by the partners with its write-back held. We post the
    # rekey only once the write-back is held, and wait for nothing while it is, because
    # marks may share its AXI ID.
    for _ in range(2):
        env.esp_out(0, target.index, inner_packet(rng, 300))
    await env.doorbell(0)
    await env.wait_done()
    hold = env.memory.hold_b(base + WINDOW_START, base + STATE_END, count=1)
    for _ in range(6):
        for fields in partners:
            env.esp_out(1, fields.index, inner_packet(rng, 64))
        await env.doorbell(1)
        for _ in range(60):
            if hold.hits:
                break
            await ClockCycles(dut.clk, 64)
        if hold.hits:
            break
    assert hold.hits, f"SA {target.index} was never evicted"
    await rekey_burst(env, target)
    await release_after(env, hold, 5000, "write-back")
    await env.wait_done(timeout_cycles=1_000_000)

    # The new entry is pushed out and brought back, so its record must carry the new numbers
    await evict(env, writes, target, partners, env.memory.cycle)
    for _ in range(2):
        env.esp_out(0, target.index, inner_packet(rng, 200))
    await env.doorbell(0)
    await env.wait_done()
    assert env.model.sas[target.index].seq == 5

    # Evicted and clean, so the next write of bytes 64-95 is the open mark of its refill. No
    # job of the SA may write its output before that mark is answered.
    await evict(env, writes, target, partners, env.memory.cycle)
    start = env.memory.cycle
    mark_hold = env.memory.hold_b(base + STATE_START, base + MARK_END, count=1)
    before = await rekey_burst(env, target)

    # The partners keep missing in the set meanwhile, and the way that waits for its mark
    # must not be evicted, or its write-back would pass the mark
    for _ in range(2):
        for fields in partners:
            env.esp_out(1, fields.index, inner_packet(rng, 64))
    await env.doorbell(1)
    await release_after(env, mark_hold, 5000, "open mark")
    await env.wait_done(timeout_cycles=1_000_000)
    held = [kind for kind, burst in writes.of_sa(target.index) if burst["issued"] >= start]
    assert held and held[0] == "mark", f"writes of SA {target.index} after the eviction: {held}"
    early = output_writes(env, before, mark_hold.sent_cycle)
    assert not early, f"outputs of SA {target.index} written before its open mark was answered: {early[:4]}"

    problems = writes.problems([fields.index for fields in [target] + partners])
    assert not problems, "\n".join(problems[:12])
    env.finish()


@cocotb.test(timeout_time=15, timeout_unit="ms")
async def gcm_and_hmac_thrash(dut):
    """AES-GCM and NULL with HMAC SAs of every digest crowding one set both ways, so fills of
    both record sizes interleave, with every record and the final host records checked."""
    rings = (0, 1, 2)
    env = await hmac_env(dut, seed=804, rings=rings)
    rng = env.rng
    writes = TableWrites(env)
    indices = same_set(0x3E, 10)
    hmac_out = [hmac_sa(rng, indices[k], hmac_spec.CIPHER_NULL, auth, esn=k == 1) for k, auth in enumerate(AUTHS)]
    gcm_out = [sa_fields(rng, indices[4 + k], key_bytes=(16, 24, 32)[k], esn=k == 0) for k in range(3)]
    hmac_in = [hmac_sa(rng, indices[7 + k], hmac_spec.CIPHER_NULL, AUTHS[k], inbound=True, replay=True) for k in range(2)]
    gcm_in = sa_fields(rng, indices[9], inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, hmac_out + hmac_in))
    await add_sas(env, 0, gcm_out + [gcm_in])

    # One more HMAC SA whose sealed blob is damaged in the part only the tail read fetches
    broken = hmac_sa(rng, same_set(0x3E, 1, start=11)[0], hmac_spec.CIPHER_NULL, 4)
    install_hmac_sa(env, broken, damage=TAIL_START + 24)
    inbound = hmac_in + [gcm_in]
    outbound = hmac_out + gcm_out
    inbound_indices = {fields.index for fields in inbound}
    gcm_indices = {fields.index for fields in gcm_out}

    # The inbound SAs' write-backs are answered late, so a re-miss takes its window from the
    # victim buffer, while the outbound ones are answered at once
    for fields in inbound:
        address = record_address(fields.index)
        env.memory.hold_b(address + WINDOW_START, address + STATE_END, delay=900)

    received = collections.defaultdict(int)
    jobs = []
    for round_number in range(6):
        order = rng.sample(outbound + inbound + [broken], len(outbound) + len(inbound) + 1)
        for position, fields in enumerate(order):
            number = (position + round_number) % 2
            if fields.index in inbound_indices:
                received[fields.index] += 1
                packet = inner_packet(rng, rng.randrange(64, 500))
                seq = received[fields.index]
                data = inbound_packet(fields, packet, seq) if fields is gcm_in else peer(fields, packet, seq)
                jobs.append(esp_job(env, 2, H.OP_ESP_IN, fields.index, data))
            elif fields is broken:
                job = esp_job(env, number, H.OP_ESP_OUT, fields.index, inner_packet(rng, rng.randrange(64, 500)))
                assert job.status == H.ST_KEY_UNWRAP_FAIL
            elif fields.index in gcm_indices:
                jobs.append(env.esp_out(number, fields.index, inner_packet(rng, rng.randrange(64, 500)), slack=128))
            else:
                jobs.append(esp_job(env, number, H.OP_ESP_OUT, fields.index, inner_packet(rng, rng.randrange(64, 500))))
        for number in rings:
            await env.doorbell(number)
        await ClockCycles(dut.clk, 2000)
    expect_all(jobs)
    await env.wait_done(timeout_cycles=1_500_000)
    assert env.scoreboard.statuses[H.ST_KEY_UNWRAP_FAIL] == 6

    total = sum(len(fills(env, index)) for index in indices)
    assert total > 2 * len(indices), f"only {total} fills of {len(indices)} SAs, so the set never thrashed"

    env.sa_flush(0, indices[0], everything=True)
    await env.doorbell(0)
    await env.wait_done()
    problems = []
    for fields in outbound + inbound:
        raw = env.memory.read(record_address(fields.index), layouts.SA_BYTES)
        state = layouts.sa_state(raw)
        wanted = received[fields.index] if fields.index in inbound_indices else env.model.sas[fields.index].seq
        if state.seq != wanted:
            problems.append(f"SA {fields.index}: host seq {state.seq}, expected {wanted}")
        if fields.index in inbound_indices:
            window = int.from_bytes(raw[WINDOW_START:STATE_END], "little")
            bits = sum(1 << n for n in range(1, wanted + 1))
            if window != bits:
                problems.append(f"SA {fields.index}: window 0x{window:x}, expected 0x{bits:x}")
            if state.packet_count != wanted:
                problems.append(f"SA {fields.index}: {state.packet_count} packets counted, expected {wanted}")
    problems += writes.problems(indices)
    assert not problems, "\n".join(problems[:12])
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def flush_behind_held_mark(dut):
    """sa_flush of an SA whose refill waits for its open mark, which in turn waits for the held
    write-back of the evicted copy."""
    env = await bring_up(dut, seed=805, rings=(0, 1))
    rng = env.rng
    writes = TableWrites(env)
    indices = same_set(0x58, 6)
    target = sa_fields(rng, indices[0], esn=True)
    partners = [sa_fields(rng, index) for index in indices[1:]]
    installed = {}
    for fields in [target] + partners:
        env.install_sa(fields)
        installed[fields.index] = env.memory.read(record_address(fields.index), layouts.SA_BYTES)
    base = record_address(target.index)

    for _ in range(3):
        env.esp_out(0, target.index, inner_packet(rng, 300))
    await env.doorbell(0)
    await env.wait_done()
    hold = env.memory.hold_b(base + WINDOW_START, base + STATE_END, count=1)
    for _ in range(6):
        for fields in partners:
            env.esp_out(1, fields.index, inner_packet(rng, 64))
        await env.doorbell(1)
        for _ in range(60):
            if hold.hits:
                break
            await ClockCycles(dut.clk, 64)
        if hold.hits:
            break
    assert hold.hits, f"SA {target.index} was never evicted"

    # re-miss, a flush of the SA, another job and a flush of every SA, all behind the held answer
    for _ in range(2):
        env.esp_out(0, target.index, inner_packet(rng, 300))
    env.sa_flush(0, target.index)
    env.esp_out(0, target.index, inner_packet(rng, 300))
    env.sa_flush(0, target.index, everything=True)
    await env.doorbell(0)
    await release_after(env, hold, 4000, "write-back")
    await env.wait_done(timeout_cycles=1_000_000)
    assert env.model.sas[target.index].seq == 6

    problems = await flush_and_check(env, [target] + partners, installed)
    problems += writes.problems(indices)
    assert not problems, "\n".join(problems[:12])
    env.finish()
