"""HMAC class tests: NULL, AES-CTR and inbound AES-CBC encryption with each HMAC through the
real hash cluster, with a model of the AES lanes' HMAC port."""

import hmac
import random
import struct

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from scapy.all import raw

import esp_model
from esp_model import (SA_KEYS, SA_PARAMS, ST_BAD_PADDING, ST_BUS_ERROR, ST_ICV_MISMATCH,
                       ST_MALFORMED, ST_SUCCESS, Struct, decrypt_key)

ST_UNCORRECTABLE = 10
ST_FAULT_CHECK = 11
from esp_tests import (
    FILL, FRAMER_HMAC, Job, SecurityAssociationModel, check_job, check_unpins, inner_packet, start, track,
)
from model import crypto, hmac_esp, sha

CIPHER_NULL, CIPHER_AES_GCM, CIPHER_AES_CBC, CIPHER_AES_CTR = 0, 1, 2, 3
CBC_CHAINS = 28
AUTHS = (1, 2, 3, 4)
RATE_PACKETS = 32
PACKET_BITS = 1400 * 8
CLOCK_HZ = 480e6
TARGET2_GBPS = 25.0
SA_AUTH = Struct(("inner_state", 512), ("outer_state", 512))


class HmacSecurityAssociation(SecurityAssociationModel):
    """An SA of the HMAC class, with the states that sa_add derives from its HMAC key."""

    def __init__(self, entry, index, rng, inbound, tunnel, cipher, auth, esn=False,
                 outer_ipv6=False, seq=0, key_size=2, **options):
        super().__init__(entry, index, rng, inbound, tunnel, esn, key_size, outer_ipv6, seq,
                         **options)
        self.cipher = cipher
        self.auth = auth
        info = hmac_esp.AUTHS[auth]
        self.hmac_key = bytes(rng.getrandbits(8) for _ in range(info.key_bytes))
        self.inner_state, self.outer_state = sha.hmac_states(info.alg, self.hmac_key)
        self.iv_source = random.Random(index)

    def params(self):
        fields = SA_PARAMS.unpack(super().params())
        fields.update(cipher=self.cipher, auth=self.auth)
        return SA_PARAMS.pack(fields)

    def keys(self):
        return SA_KEYS.pack(cipher_key=int.from_bytes(self.key.ljust(32, b"\0"), "big"),
                            decrypt_key=decrypt_key(self.key))

    def auth_states(self):
        return SA_AUTH.pack(inner_state=int.from_bytes(self.inner_state, "big"),
                            outer_state=int.from_bytes(self.outer_state, "big"))

    def model(self):
        return dict(cipher=self.cipher, auth=self.auth, key=self.key, salt=self.salt, spi=self.spi,
                    hmac_key=self.hmac_key, tunnel=self.tunnel, outer_ipv6=self.outer_ipv6,
                    template=raw(self.outer), esn=self.esn)


def outbound_job(env, sa, packet, offsets=(0, 0)):
    """An outbound job and its expected packet. A CBC job carries its own random IV in the
    descriptor."""
    seq = sa.expected_seq + 1
    iv = sa.iv_source.randbytes(16) if sa.cipher == CIPHER_AES_CBC else None
    output = hmac_esp.encapsulate(sa.model(), raw(packet), seq, iv)
    assert len(output) == hmac_esp.outbound_length(sa.model(), raw(packet))
    sa.expected_seq = seq
    sa.expected_packets += 1
    sa.expected_bytes += len(raw(packet))
    job = Job(sa, raw(packet), expect=dict(status=ST_SUCCESS, output=output, info=seq & 0xFFFFFFFF),
              iv=iv or bytes(16), offsets=offsets)
    return env.submit(job)


def odd_offsets(rng):
    return (1 + 2 * rng.randrange(16), 1 + 2 * rng.randrange(16))


def inbound_job(env, sa, packet, seq, corrupt=None):
    """An inbound job whose packet comes from an outbound SA of the same keys. corrupt is a
    byte offset from the end of the packet whose lowest bit is flipped."""
    iv = sa.iv_source.randbytes(16) if sa.cipher == CIPHER_AES_CBC else None
    data = bytearray(hmac_esp.encapsulate(sa.model(), raw(packet), seq, iv))
    if corrupt is not None:
        data[len(data) - corrupt] ^= 0x01
    data = bytes(data)
    result = hmac_esp.decapsulate(sa.model(), data, esp_model, high=seq >> 32)
    expect = dict(status=result.status, info=seq & 0xFFFFFFFF)
    if result.status == ST_SUCCESS:
        # The whole decrypted text is written, trailer included, and out_len covers the packet
        ip_len = 40 if data[0] >> 4 == 6 else (data[0] & 15) * 4
        text_len = (len(data) - ip_len - hmac_esp.ESP_HEADER_BYTES - hmac_esp.IV_BYTES[sa.cipher]
                    - hmac_esp.AUTHS[sa.auth].icv_bytes)
        expect.update(output=result.output, write_limit=text_len if sa.tunnel else ip_len + text_len)
    return env.submit(Job(sa, data, expect=expect))


async def finish(env, jobs):
    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()


def hmac_sa(env, rng, entry, inbound, tunnel, auth, esn=False, outer_ipv6=False, seq=0,
            cipher=CIPHER_NULL, key_size=2):
    sa = HmacSecurityAssociation(entry, 500 + entry, rng, inbound, tunnel, cipher, auth, esn,
                                 outer_ipv6, seq, key_size)
    if env.hmac_port is not None:
        env.hmac_port.decrypt_keys[(decrypt_key(sa.key), key_size)] = sa.key
    return track(env.add_sa(sa))


MODES = ((True, False, 4), (True, True, 6), (False, False, 4), (False, False, 6))


async def outbound_sweep(dut, seed, cipher, offsets=lambda rng: (0, 0)):
    """Every HMAC outbound, tunnel over IPv4 and IPv6 and transport, ESN on and off."""
    env = await start(dut, seed=seed, lane_pressure=0.3)
    rng = random.Random(seed)
    jobs = []
    entry = 0
    for auth in AUTHS:
        for tunnel, outer_ipv6, version in MODES:
            for esn in (False, True):
                seq = 0x1FFFFFFF0 if esn else 0x100
                sa = hmac_sa(env, rng, entry, False, tunnel, auth, esn, outer_ipv6, seq, cipher,
                             entry % 3)
                entry += 1
                for _ in range(2):
                    length = rng.choice((0, rng.randrange(1, 1500)))
                    jobs.append(outbound_job(env, sa, inner_packet(rng, version, length),
                                             offsets(rng)))
    await finish(env, jobs)
    for sa in env.sas.values():
        assert sa.state["seq"] == sa.expected_seq
    return env


async def inbound_sweep(dut, seed, cipher):
    """Every HMAC inbound, both modes, ESN on and off, random lengths."""
    env = await start(dut, seed=seed, lane_pressure=0.3)
    rng = random.Random(seed)
    jobs = []
    entry = 0
    for auth in AUTHS:
        for tunnel, outer_ipv6, version in MODES:
            for esn in (False, True):
                top = (5 << 32) + 100 if esn else 100
                sa = hmac_sa(env, rng, entry, True, tunnel, auth, esn, outer_ipv6, top, cipher,
                             entry % 3)
                entry += 1
                for index in range(2):
                    length = rng.choice((0, rng.randrange(1, 1500)))
                    jobs.append(inbound_job(env, sa, inner_packet(rng, version, length),
                                            top + 1 + index))
    await finish(env, jobs)
    return env


@cocotb.test()
async def null_outbound(dut):
    """NULL with every HMAC outbound, tunnel over IPv4 and IPv6 and transport, ESN on and off."""
    env = await start(dut, seed=611)
    rng = random.Random(11)
    jobs = []
    entry = 0
    for auth in AUTHS:
        for tunnel, outer_ipv6, version in ((True, False, 4), (True, True, 6), (False, False, 4),
                                            (False, False, 6)):
            for esn in (False, True):
                seq = 0x1FFFFFFF0 if esn else 0x100
                sa = hmac_sa(env, rng, entry, False, tunnel, auth, esn, outer_ipv6, seq)
                entry += 1
                for _ in range(2):
                    length = rng.choice((0, rng.randrange(1, 1500)))
                    jobs.append(outbound_job(env, sa, inner_packet(rng, version, length)))
    await finish(env, jobs)
    for sa in env.sas.values():
        assert sa.state["seq"] == sa.expected_seq


@cocotb.test()
async def null_inbound(dut):
    """NULL with every HMAC inbound, both modes, ESN on and off, random lengths."""
    env = await start(dut, seed=622)
    rng = random.Random(12)
    jobs = []
    entry = 0
    for auth in AUTHS:
        for tunnel, outer_ipv6, version in ((True, False, 4), (True, True, 6), (False, False, 4),
                                            (False, False, 6)):
            for esn in (False, True):
                top = (5 << 32) + 100 if esn else 100
                sa = hmac_sa(env, rng, entry, True, tunnel, auth, esn, outer_ipv6, top)
                entry += 1
                for index in range(2):
                    length = rng.choice((0, rng.randrange(1, 1500)))
                    jobs.append(inbound_job(env, sa, inner_packet(rng, version, length),
                                            top + 1 + index))
    await finish(env, jobs)


@cocotb.test()
async def null_icv_errors(dut):
    """A one-bit error in every ICV byte position of every HMAC completes with ICV mismatch and
    leaves the window unchanged."""
    env = await start(dut, seed=633)
    rng = random.Random(13)
    jobs = []
    for entry, auth in enumerate(AUTHS):
        sa = hmac_sa(env, rng, entry, True, True, auth, seq=50)
        icv_bytes = hmac_esp.AUTHS[auth].icv_bytes
        for position in range(1, icv_bytes + 1):
            job = inbound_job(env, sa, inner_packet(rng, 4, rng.randrange(20, 200)), 60 + position,
                              corrupt=position)
            assert job.expect["status"] == ST_ICV_MISMATCH
            jobs.append(job)
        # One good packet behind them moves the window
        jobs.append(inbound_job(env, sa, inner_packet(rng, 4, 64), 200))
    window_before = {sa.entry: sa.window for sa in env.sas.values()}
    await finish(env, jobs)
    for sa in env.sas.values():
        assert sa.state["packets"] == 1, f"SA {sa.index}: {sa.state['packets']} packets counted"
        assert sa.state["seq"] == 200
        assert sa.window != window_before[sa.entry]


@cocotb.test()
async def ctr_outbound(dut):
    """AES-CTR with every HMAC and key size outbound, both modes, ESN on and off, against
    scapy, with the lanes' HMAC port busy in 30% of the cycles."""
    env = await outbound_sweep(dut, 671, CIPHER_AES_CTR)
    assert env.hmac_port.taken > 0


@cocotb.test()
async def ctr_inbound(dut):
    """AES-CTR with every HMAC and key size inbound against scapy's packets."""
    env = await inbound_sweep(dut, 672, CIPHER_AES_CTR)
    assert env.hmac_port.taken > 0


@cocotb.test()
async def ctr_icv_errors(dut):
    """AES-CTR packets with one flipped bit in the ICV or in the ciphertext complete with ICV
    mismatch and leave the window and the packet count alone, beside NULL packets."""
    env = await start(dut, seed=673, lane_pressure=0.3)
    rng = random.Random(17)
    jobs = []
    for entry, auth in enumerate(AUTHS):
        sa = hmac_sa(env, rng, entry, True, entry % 2 == 0, auth, seq=50, cipher=CIPHER_AES_CTR,
                     key_size=entry % 3)
        icv_bytes = hmac_esp.AUTHS[auth].icv_bytes
        for position in (1, icv_bytes // 2, icv_bytes, icv_bytes + 1, icv_bytes + 40):
            job = inbound_job(env, sa, inner_packet(rng, 4, rng.randrange(60, 300)),
                              60 + position, corrupt=position)
            assert job.expect["status"] == ST_ICV_MISMATCH
            jobs.append(job)
        jobs.append(inbound_job(env, sa, inner_packet(rng, 6, 100), 200))
        null_sa = hmac_sa(env, rng, 10 + entry, True, True, auth, seq=50)
        jobs.append(inbound_job(env, null_sa, inner_packet(rng, 4, 100), 51))
    await finish(env, jobs)
    for entry in range(len(AUTHS)):
        sa = env.sas[entry]
        assert sa.state["packets"] == 1, f"SA {sa.index}: {sa.state['packets']} packets counted"
        assert sa.state["seq"] == 200


@cocotb.test()
async def cbc_inbound(dut):
    """Inbound AES-CBC with every HMAC and key size, both modes, ESN on and off, against scapy's
    packets, with the lanes' HMAC port busy in 30% of the cycles."""
    env = await inbound_sweep(dut, 681, CIPHER_AES_CBC)
    assert env.hmac_port.taken > 0


def repadded(sa, data, pad_length):
    """data with its decrypted trailer's pad length byte replaced and the ICV made again, so
    that only the padding is wrong."""
    info = hmac_esp.AUTHS[sa.auth]
    header = crypto.ip_header_length(data)
    esp = data[header:]
    iv, body = esp[8:24], esp[24: len(esp) - info.icv_bytes]
    plain = bytearray(Cipher(algorithms.AES(sa.key), modes.CBC(iv)).decryptor().update(body))
    plain[-2] = pad_length
    body = Cipher(algorithms.AES(sa.key), modes.CBC(iv)).encryptor().update(bytes(plain))
    esp = esp[:24] + body
    seq_high = sa.state["seq"] >> 32 if sa.esn else None
    signed = esp + (struct.pack("!I", seq_high) if seq_high is not None else b"")
    icv = hmac.new(sa.hmac_key, signed, sha.NAMES[info.alg]).digest()[: info.icv_bytes]
    return data[:header] + esp + icv


@cocotb.test()
async def cbc_inbound_errors(dut):
    """Inbound AES-CBC with a flipped ICV or ciphertext bit (ICV mismatch), a wrong pad length
    under a good ICV (bad padding) and a ciphertext that is not whole blocks (malformed
    descriptor). None of them moves the window or counts, and outbound CBC, NULL and CTR
    packets pass beside them."""
    env = await start(dut, seed=682, lane_pressure=0.3)
    rng = random.Random(18)
    jobs = []
    for entry, auth in enumerate(AUTHS):
        sa = hmac_sa(env, rng, entry, True, entry % 2 == 0, auth, esn=entry == 1, seq=50,
                     cipher=CIPHER_AES_CBC, key_size=entry % 3)
        icv_bytes = hmac_esp.AUTHS[auth].icv_bytes
        for position in (1, icv_bytes, icv_bytes + 1, icv_bytes + 33):
            job = inbound_job(env, sa, inner_packet(rng, 4, rng.randrange(60, 300)), 60 + position,
                              corrupt=position)
            assert job.expect["status"] == ST_ICV_MISMATCH
            jobs.append(job)
        genuine = hmac_esp.encapsulate(sa.model(), raw(inner_packet(rng, 4, 90)), 150,
                                       sa.iv_source.randbytes(16))
        for pad_length in (200, 0x11):
            data = repadded(sa, genuine, pad_length)
            result = hmac_esp.decapsulate(sa.model(), data, esp_model, high=0)
            assert result.status == ST_BAD_PADDING
            jobs.append(env.submit(Job(sa, data, expect=dict(status=ST_BAD_PADDING, info=150))))
        short = genuine[:-hmac_esp.AUTHS[auth].icv_bytes - 5] + genuine[-hmac_esp.AUTHS[auth].icv_bytes:]
        jobs.append(env.submit(Job(sa, short, expect=dict(status=ST_MALFORMED))))
        jobs.append(inbound_job(env, sa, inner_packet(rng, 6, 100), 200))
    outbound = hmac_sa(env, rng, 9, False, True, 2, cipher=CIPHER_AES_CBC)
    jobs.append(outbound_job(env, outbound, inner_packet(rng, 4, 100)))
    # NULL and CTR packets between them
    for cipher in (CIPHER_NULL, CIPHER_AES_CTR):
        other = hmac_sa(env, rng, 10 + cipher, True, True, 2, seq=50, cipher=cipher, key_size=1)
        jobs.append(inbound_job(env, other, inner_packet(rng, 4, 300), 51))
    await finish(env, jobs)
    for entry in range(len(AUTHS)):
        sa = env.sas[entry]
        assert sa.state["packets"] == 1, f"SA {sa.index}: {sa.state['packets']} packets counted"
        assert sa.state["seq"] == 200


@cocotb.test()
async def cbc_inbound_held_output(dut):
    """Inbound AES-CBC packets whose output writes are held until the HMAC stage and the AES
    pass behind it are full, so the result queue reaches its reservation limit, and then let
    go. Every packet must still be right."""
    env = await start(dut, seed=684, lane_pressure=0.0)
    rng = random.Random(19)
    sa = hmac_sa(env, rng, 0, True, True, 2, seq=10, cipher=CIPHER_AES_CBC)
    env.writes[FRAMER_HMAC].ready_rate = 0.0
    jobs = [inbound_job(env, sa, inner_packet(rng, 4, 1400), 11 + index) for index in range(24)]
    await ClockCycles(dut.clk, 8000)
    assert all(job.done is None for job in jobs), "a job finished while its writes were held"
    env.writes[FRAMER_HMAC].ready_rate = 1.0
    await finish(env, jobs)


@cocotb.test()
async def auth_state_error(dut):
    """HMAC states that fail their SECDED check give uncorrectable memory error in both
    directions, write nothing to the destination, count no inbound packet, and leave the jobs
    of a sound SA alone."""
    env = await start(dut, seed=645)
    rng = random.Random(16)
    jobs = []
    for inbound in (False, True):
        broken = hmac_sa(env, rng, 20 + inbound, inbound, True, 2, seq=30)
        broken.auth_error = True
        sound = hmac_sa(env, rng, 22 + inbound, inbound, True, 2, seq=30)
        for index in range(3):
            for sa in (broken, sound):
                packet = inner_packet(rng, 4, rng.randrange(40, 600))
                job = inbound_job(env, sa, packet, 31 + index) if inbound else outbound_job(env, sa, packet)
                if sa is broken:
                    job.expect = dict(status=ST_UNCORRECTABLE, untouched=True)
                jobs.append(job)
    await finish(env, jobs)
    for job in jobs:
        if job.expect.get("untouched"):
            assert env.memory.read(job.dst, job.dst_length) == bytes([FILL]) * job.dst_length, \
                f"job {job.id} wrote its destination"
    assert env.sas[21].state["packets"] == 0 and env.sas[23].state["packets"] == 3


@cocotb.test()
async def refused_combinations(dut):
    """HMAC SAs without an HMAC and an output that does not fit are refused with malformed
    descriptor."""
    env = await start(dut, seed=644)
    rng = random.Random(14)
    jobs = []
    for entry, (cipher, auth) in enumerate(((CIPHER_AES_CBC, 0), (CIPHER_AES_CTR, 0),
                                            (CIPHER_NULL, 0), (CIPHER_NULL, 5))):
        sa = HmacSecurityAssociation(entry, 700 + entry, rng, False, True, cipher, 2)
        sa.auth = auth
        track(env.add_sa(sa))
        jobs.append(env.submit(Job(sa, raw(inner_packet(rng, 4, 100)),
                                   expect=dict(status=ST_MALFORMED))))
    sa = hmac_sa(env, rng, 8, False, True, 4)
    packet = raw(inner_packet(rng, 4, 100))
    fit = hmac_esp.outbound_length(sa.model(), packet)
    jobs.append(env.submit(Job(sa, packet, dst_len=fit - 1, expect=dict(status=ST_MALFORMED))))
    await finish(env, jobs)


class IdleCores:
    """Idle cycles of the hash cores by cause, sampled once a cycle. The run is split at the
    eighth and at the last packet whose closing chunk left the HMAC intake."""

    CAUSES = ("block end", "loading", "no grant", "chunks", "egress jobs", "slots", "data queue",
              "opening", "supply", "tail")
    PHASES = ("ramp", "steady", "tail")

    def __init__(self, dut, total):
        self.cores = [dut.hash.gen_core[k].core for k in range(8)]
        self.contexts = dut.hash.contexts
        self.hmac = dut.esp.gen_hmac.hmac
        self.ingress = dut.esp.gen_hmac.ingress
        self.total = total
        self.closed = 0
        self.idle = {phase: dict.fromkeys(self.CAUSES, 0) for phase in self.PHASES}
        self.busy = dict.fromkeys(self.PHASES, 0)
        self.cycles = dict.fromkeys(self.PHASES, 0)
        self.port_stalls = 0

    def starved(self):
        """Why a core with no block granted has none, the same answer for every such core."""
        hmac, ingress, contexts = self.hmac, self.ingress, self.contexts
        if int(contexts.contexts_dispatch_available.value):
            return "no grant"
        unowned = int(contexts.context_open.value) & ~int(contexts.context_owned.value)
        if unowned & ~int(contexts.context_tail_done.value):
            return "chunks"
        if self.closed >= self.total:
            return "tail"
        # INTAKE_SETUP, INTAKE_AUTH, INTAKE_OPEN, INTAKE_STREAM
        intake = int(hmac.intake_state.value)
        offered = int(hmac.ingress_hmac_valid.value)
        if intake in (1, 2):
            return "opening"
        if intake == 0 and offered and not int(hmac.slot_take.value):
            return "slots"
        if intake == 3 and offered and not int(hmac.data_room.value):
            return "data queue"
        if (int(ingress.feed_state.value) == 0 and int(ingress.feed_valid.value)
                and not int(ingress.egress_ingress_ready.value)):
            return "egress jobs"
        return "supply"

    def sample(self):
        phase = "ramp" if self.closed < 8 else "steady" if self.closed < self.total else "tail"
        self.cycles[phase] += 1
        if int(self.hmac.lane_hash_chunk_valid.value) and not int(self.hmac.hash_lane_chunk_ready.value):
            self.port_stalls += 1
        shared = None
        for core in self.cores:
            # PHASE_IDLE, PHASE_ROUND, PHASE_END, PHASE_WAIT
            core_phase = int(core.phase.value)
            if core_phase == 1:
                self.busy[phase] += 1
                continue
            if core_phase == 2:
                cause = "block end"
            elif core_phase == 3 or int(core.next_valid.value):
                cause = "loading"
            else:
                shared = shared or self.starved()
                cause = shared
            self.idle[phase][cause] += 1
        self.closed += int(self.hmac.intake_done.value)

    def report(self, log):
        for phase in self.PHASES:
            log.info("%s: %d cycles, cores busy %.3f, idle core cycles: %s", phase,
                     self.cycles[phase], self.busy[phase] / max(1, 8 * self.cycles[phase]),
                     ", ".join(f"{cause} {count}" for cause, count in self.idle[phase].items()
                               if count) or "none")
        log.info("chunks waiting at the hash cluster port: %d cycles", self.port_stalls)


async def measure_rate(dut, seed, pressure, read_latency, label, cipher=CIPHER_NULL,
                       directions=(False, True), target=True):
    """Reports the rate over the whole run, which includes the first reads and the last
    packets' hashes, and checks the rate from the eighth completion on against target 2
    unless target is False."""
    env = await start(dut, seed=seed, pressure=pressure, read_latency=read_latency,
                      lane_pressure=0.0)
    rng = random.Random(seed)
    every_job = []
    for inbound in directions:
        sa = hmac_sa(env, rng, 10 + inbound, inbound, True, 2, seq=10 if inbound else 0,
                     cipher=cipher)
        jobs = []
        for index in range(RATE_PACKETS):
            packet = inner_packet(rng, 4, 1400)
            if inbound:
                jobs.append(inbound_job(env, sa, packet, 11 + index))
            else:
                jobs.append(outbound_job(env, sa, packet))
        start_cycle = env.cycle
        busy = 0
        idle = IdleCores(dut, RATE_PACKETS)
        while any(job.done is None for job in jobs):
            await RisingEdge(dut.clk)
            busy += bin(int(dut.hash_core_busy.value)).count("1")
            idle.sample()
            assert env.cycle - start_cycle < 200000, "rate run did not finish"
        cycles = env.cycle - start_cycle
        every_job += jobs
        await finish(env, every_job)
        rate = RATE_PACKETS * PACKET_BITS * CLOCK_HZ / cycles / 1e9
        ends = sorted(job.done_cycle for job in jobs)
        steady = (RATE_PACKETS - 8) * PACKET_BITS * CLOCK_HZ / (ends[-1] - ends[7]) / 1e9
        dut._log.info("%s, %s %s HMAC-SHA-256 1,400 bytes: %d cycles for %d packets, %.2f Gb/s "
                      "at 480 MHz, %.2f Gb/s from the eighth completion on, hash cores busy %.3f",
                      label, "inbound" if inbound else "outbound",
                      {CIPHER_NULL: "NULL", CIPHER_AES_CBC: "AES-256-CBC"}[cipher], cycles,
                      RATE_PACKETS, rate, steady, busy / (8 * cycles))
        idle.report(dut._log)
        # Nothing else uses the cluster here, so a waiting chunk went to a context without room
        assert idle.port_stalls == 0, f"chunks waited {idle.port_stalls} cycles at the cluster port"
        if target:
            assert steady >= TARGET2_GBPS, f"{steady:.2f} Gb/s from the eighth completion on"


@cocotb.test()
async def null_rate(dut):
    """Outbound and inbound rate of 1,400-byte NULL with HMAC-SHA-256 tunnel packets and the
    hash cores' idle cycles by cause."""
    await measure_rate(dut, 655, 0.0, 20, "20-cycle reads")


@cocotb.test()
async def null_rate_memory_model(dut):
    """The same with 200-cycle reads and 10% ready drops on every DMA stream."""
    await measure_rate(dut, 656, 0.1, 200, "200-cycle reads, 10% drops")


@cocotb.test()
async def cbc_outbound_rate_memory_model(dut):
    """Outbound AES-256-CBC with HMAC-SHA-256 at 1,400 bytes under the same memory model, with
    the lanes' HMAC port free in every cycle, reported and not checked against a target."""
    await measure_rate(dut, 658, 0.1, 200, "200-cycle reads, 10% drops", CIPHER_AES_CBC, (False,),
                       target=False)


@cocotb.test()
async def cbc_inbound_rate_memory_model(dut):
    """Inbound AES-256-CBC with HMAC-SHA-256 at 1,400 bytes under the same memory model, with
    the lanes' HMAC port free in every cycle."""
    await measure_rate(dut, 657, 0.1, 200, "200-cycle reads, 10% drops", CIPHER_AES_CBC, (True,))


@cocotb.test()
async def cbc_outbound(dut):
    """Outbound AES-CBC with every HMAC and key size, both modes, ESN on and off, payloads of 0
    to 1,500 bytes at odd source and destination offsets, against scapy, with the lanes' HMAC
    port busy in 30% of the cycles. Once every job is done no chain of the AES pass may still
    hold one of the SAs' AES keys."""
    env = await outbound_sweep(dut, 691, CIPHER_AES_CBC, odd_offsets)
    assert env.hmac_port.taken > 0
    chains = dut.esp.gen_hmac.aes.chains
    words = int(chains.chain_key.value)
    count = len(chains.chain_valid.value)
    keys = {int.from_bytes(sa.key.ljust(32, b"\0"), "big") for sa in env.sas.values()}
    left = [chain for chain in range(count) if (words >> (256 * chain)) % (1 << 256) in keys]
    assert not left, f"chains {left} still hold an AES key"


@cocotb.test()
async def cbc_outbound_lengths(dut):
    """Every payload length from 0 to 47 bytes and around the block edges up to 1,500 in tunnel
    and transport mode, so that every pad length from 0 to 15 is seen, beside CTR packets."""
    env = await start(dut, seed=692, lane_pressure=0.2)
    rng = random.Random(21)
    tunnel = hmac_sa(env, rng, 0, False, True, 1, cipher=CIPHER_AES_CBC, key_size=0)
    transport = hmac_sa(env, rng, 1, False, False, 3, esn=True, seq=0xFFFFFFFE,
                        cipher=CIPHER_AES_CBC, key_size=1)
    ctr = hmac_sa(env, rng, 2, False, True, 2, cipher=CIPHER_AES_CTR, key_size=2)
    lengths = list(range(48)) + [1500 - k for k in range(16)] + [rng.randrange(48, 1484) for _ in range(8)]
    jobs = []
    for position, length in enumerate(lengths):
        sa = transport if position % 2 else tunnel
        jobs.append(outbound_job(env, sa, inner_packet(rng, 4 if position % 3 else 6, length),
                                 odd_offsets(rng)))
        if position % 8 == 0:
            jobs.append(outbound_job(env, ctr, inner_packet(rng, 4, rng.randrange(0, 600))))
    await finish(env, jobs)
    for sa in env.sas.values():
        assert sa.state["seq"] == sa.expected_seq


@cocotb.test()
async def cbc_outbound_w_backpressure(dut):
    """32 outbound AES-256-CBC packets of 900 to 1,460 bytes on four SAs with the write data
    ready held low first and then in 70% of the cycles. Every packet must be right."""
    env = await start(dut, seed=693, lane_pressure=0.1)
    rng = random.Random(22)
    sa_list = [hmac_sa(env, rng, entry, False, entry % 2 == 0, auth, esn=entry >= 2,
                       seq=(3 << 32) + 7 if entry >= 2 else 7, cipher=CIPHER_AES_CBC, key_size=2)
               for entry, auth in enumerate(AUTHS)]
    env.writes[FRAMER_HMAC].ready_rate = 0.0
    jobs = [outbound_job(env, sa_list[index % 4], inner_packet(rng, rng.choice((4, 6)), rng.randrange(900, 1461)),
                         odd_offsets(rng))
            for index in range(32)]
    await ClockCycles(dut.clk, 6000)
    assert all(job.done is None for job in jobs), "a job finished while its writes were held"
    env.writes[FRAMER_HMAC].ready_rate = 0.3
    await finish(env, jobs)


@cocotb.test()
async def cbc_outbound_28_chains(dut):
    """40 outbound AES-128-CBC packets of 700 to 1,000 bytes on four SAs, taken faster than the
    chains finish them, so that 28 packets are chained at once, as many as the round stages of a
    lane, and the intake then waits for a free chain. Every packet must be right."""
    env = await start(dut, seed=696, lane_pressure=0.0)
    rng = random.Random(25)
    sa_list = [hmac_sa(env, rng, entry, False, True, auth, cipher=CIPHER_AES_CBC, key_size=0)
               for entry, auth in enumerate(AUTHS)]
    chains = dut.esp.gen_hmac.aes.chains
    most = 0

    async def watch():
        nonlocal most
        while True:
            await RisingEdge(dut.clk)
            most = max(most, bin(int(chains.chain_valid.value)).count("1"))

    watcher = cocotb.start_soon(watch())
    jobs = [outbound_job(env, sa_list[index % 4], inner_packet(rng, 4, rng.randrange(700, 1001)))
            for index in range(40)]
    await finish(env, jobs)
    watcher.cancel()
    assert most == CBC_CHAINS, f"at most {most} packets were chained at once"


@cocotb.test()
async def cbc_outbound_bus_errors(dut):
    """A read error in the middle of an outbound CBC payload and a write error in the middle of
    its output complete those jobs with bus error. They keep their sequence numbers, and the
    packets around them are right."""
    env = await start(dut, seed=694, lane_pressure=0.2)
    rng = random.Random(23)
    sa = hmac_sa(env, rng, 0, False, True, 2, cipher=CIPHER_AES_CBC, key_size=2)
    jobs = []
    for error in ("none", "read", "none", "write", "read", "none"):
        job = outbound_job(env, sa, inner_packet(rng, 4, rng.randrange(600, 1400)), odd_offsets(rng))
        if error == "read":
            env.memory.read_errors.append((job.src + 500, job.src + 501))
            job.expect = dict(status=ST_BUS_ERROR)
        elif error == "write":
            env.memory.write_errors.append((job.dst + 400, job.dst + 401))
            job.expect = dict(status=ST_BUS_ERROR)
        jobs.append(job)
    await finish(env, jobs)
    assert sa.state["seq"] == sa.expected_seq
    assert env.errors_reported == 3, f"{env.errors_reported} error events for 3 failed jobs"


@cocotb.test()
async def cbc_outbound_iv_drbg(dut):
    """Outbound CBC jobs with IV_DRBG take the next random word as their IV, in job order, and a
    fault word fails its job with fault-check failure, writing nothing but keeping its number.
    Jobs with the descriptor's IV and CTR jobs with the flag take no word."""
    env = await start(dut, seed=695, lane_pressure=0.2)
    rng = random.Random(24)
    cbc = hmac_sa(env, rng, 0, False, True, 2, cipher=CIPHER_AES_CBC, key_size=2)
    transport = hmac_sa(env, rng, 1, False, False, 4, esn=True, seq=(2 << 32) + 5,
                        cipher=CIPHER_AES_CBC, key_size=0)
    ctr = hmac_sa(env, rng, 2, False, True, 1, cipher=CIPHER_AES_CTR, key_size=1)
    plan = ["drbg", "fault", "descriptor", "ctr", "drbg", "drbg", "fault", "descriptor", "drbg"]
    jobs = []
    for position, kind in enumerate(plan):
        sa = transport if position % 2 else cbc
        packet = raw(inner_packet(rng, rng.choice((4, 6)), rng.randrange(0, 900)))
        if kind == "ctr":
            job = outbound_job(env, ctr, inner_packet(rng, 4, 200))
            job.iv_drbg = True
        elif kind == "descriptor":
            job = outbound_job(env, sa, inner_packet(rng, 4, rng.randrange(0, 900)))
        else:
            seq = sa.expected_seq + 1
            sa.expected_seq = seq
            sa.expected_packets += 1
            sa.expected_bytes += len(packet)
            word = rng.getrandbits(128)
            env.rand_words.append((word, int(kind == "fault")))
            if kind == "fault":
                expect = dict(status=ST_FAULT_CHECK, untouched=True)
            else:
                output = hmac_esp.encapsulate(sa.model(), packet, seq, word.to_bytes(16, "big"))
                expect = dict(status=ST_SUCCESS, output=output, info=seq & 0xFFFFFFFF)
            job = env.submit(Job(sa, packet, expect=expect, iv=rng.randbytes(16), iv_drbg=True,
                                 offsets=odd_offsets(rng)))
        jobs.append(job)
    await finish(env, jobs)
    assert not env.rand_words and len(env.rand_taken) == 6, f"{len(env.rand_taken)} words taken"
    for job in jobs:
        if job.expect.get("untouched"):
            assert env.memory.read(job.dst, job.dst_length) == bytes([FILL]) * job.dst_length, \
                f"job {job.id} wrote its destination"
    for sa in (cbc, transport, ctr):
        assert sa.state["seq"] == sa.expected_seq
