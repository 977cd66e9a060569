"""ESP engine tests: outbound and inbound AES-GCM against scapy, limits, errors, back-pressure."""

import os
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cryptography.hazmat.primitives.ciphers.aead import AESGCM
from scapy.all import IP, TCP, UDP, IPv6, Raw, raw
from scapy.layers.ipsec import ESP, SecurityAssociation

from esp_model import (
    DMA_CMD, DMA_RD_BEAT, DMA_WR_BEAT, DMA_WR_RESP, ESP_JOB, JOB_DONE, KEY_BYTES, LANE_IN,
    LANE_OUT, SA_HIT, SA_KEYS, SA_PARAMS, SA_STATE, ST_BAD_PADDING, ST_BUS_ERROR,
    ST_ICV_MISMATCH, ST_LIFETIME_EXPIRED, ST_MALFORMED, ST_SEQ_EXHAUSTED, ST_SUCCESS, HmacPortModel,
    LaneModel,
    Memory, Pins, PortArray, ReadStream, WriteStream, aes_block, gf_multiply,
)

LANES = 2
# DMA streams of the framers: the AES lanes, the ChaCha lane and the HMAC framer
FRAMERS = 4
FRAMER_HMAC = 3
LANE_RTL = os.environ.get("ESP_LANE_RTL") == "1"
SA_LATENCY = 3
MEMORY_BYTES = 1 << 24
BUFFER_STRIDE = 1 << 12
FILL = 0xEE


class SecurityAssociationModel:
    """One SA entry as the SA cache would hold it, with its scapy counterpart."""

    def __init__(self, entry, index, rng, inbound, tunnel, esn=False, key_size=2, outer_ipv6=False,
                 seq=0, limits=None, replay=False, window=0):
        self.entry = entry
        self.index = index
        self.inbound = inbound
        self.tunnel = tunnel
        self.esn = esn
        self.key_size = key_size
        self.outer_ipv6 = outer_ipv6
        self.key = bytes(rng.getrandbits(8) for _ in range(KEY_BYTES[key_size]))
        self.salt = bytes(rng.getrandbits(8) for _ in range(4))
        self.spi = rng.getrandbits(32) | 1
        self.limits = dict(soft_bytes=0, hard_bytes=0, soft_packets=0, hard_packets=0)
        self.limits.update(limits or {})
        self.state = dict(seq=seq, bytes=0, packets=0, soft_fired=0)
        self.replay = replay
        self.window = window
        if outer_ipv6:
            self.outer = IPv6(src="2001:db8::1", dst="2001:db8::2", hlim=63, nh=50)
        else:
            self.outer = IP(src="192.0.2.1", dst="198.51.100.7", ttl=61, id=0x4242, proto=50)

    def template(self):
        header = raw(self.outer)
        return int.from_bytes(header + bytes(64 - len(header)), "little")

    def params(self):
        return SA_PARAMS.pack(
            inbound=int(self.inbound), tunnel=int(self.tunnel), esn=int(self.esn),
            replay_enable=int(self.replay), outer_ipv6=int(self.outer_ipv6), cipher=1, key_size=self.key_size, spi=self.spi,
            salt=int.from_bytes(self.salt, "little"), tunnel_template=self.template(), **self.limits)

    def keys(self):
        powers = [int.from_bytes(aes_block(self.key, bytes(16)), "big")]
        for _ in range(3):
            powers.append(gf_multiply(powers[-1], powers[0]))
        return SA_KEYS.pack(cipher_key=int.from_bytes(self.key + bytes(32 - len(self.key)), "big"),
                            hash_h1=powers[0], hash_h2=powers[1], hash_h3=powers[2], hash_h4=powers[3])

    def scapy_sa(self, esn_high=0):
        return SecurityAssociation(
            ESP, spi=self.spi, crypt_algo="AES-GCM", crypt_key=self.key + self.salt,
            tunnel_header=self.outer if self.tunnel else None, esn_en=self.esn, esn=esn_high)


def inner_packet(rng, version, length, options=False):
    """An IP packet of about length bytes, IPv4 (optionally with options) or IPv6."""
    if version == 4:
        header = IP(src="10.1.0.1", dst="10.2.0.2", ttl=rng.randrange(1, 255), id=rng.getrandbits(16))
        if options:
            header.options = [b"\x01" * (4 * rng.randrange(1, 10) - 1) + b"\x00"]
    else:
        header = IPv6(src="fd00::1", dst="fd00::2", hlim=rng.randrange(1, 255))
    upper = UDP(sport=4500, dport=rng.getrandbits(16)) if rng.random() < 0.5 else TCP(sport=80, dport=1234)
    packet = header / upper
    pad = max(0, length - len(raw(packet)))
    payload = bytes(rng.getrandbits(8) for _ in range(pad))
    return header.__class__(raw(packet / Raw(payload)))


class Job:
    def __init__(self, sa, data, dst_len=None, expect=None, iv=bytes(16), offsets=(0, 0),
                 iv_drbg=False):
        self.sa = sa
        self.data = data
        self.dst_len = dst_len
        self.expect = expect or {}
        self.iv = iv
        self.iv_drbg = iv_drbg
        self.offsets = offsets
        self.id = None
        self.done = None


# Jobs still open after this many cycles have hung. No case runs longer than about 15,000
# cycles in all, and a mutant that loses a job is killed here, so a long wait only costs
# mutant time.
HANG_CYCLES = 40_000


class Environment:
    """Drives every input port of arr_esp from models, one decision per cycle."""

    def __init__(self, dut, seed, pressure=0.0, read_latency=20, lane_pressure=None):
        self.dut = dut
        self.rng = random.Random(seed)
        ready = 1.0 - pressure
        lane_ready = ready if lane_pressure is None else 1.0 - lane_pressure
        self.memory = Memory(MEMORY_BYTES)
        self.hdr = ReadStream(self.memory, self.rng, read_latency, ready, ready)
        self.reads = [ReadStream(self.memory, self.rng, read_latency, ready, ready) for _ in range(FRAMERS)]
        self.writes = [WriteStream(self.memory, self.rng, 10, ready) for _ in range(FRAMERS)]
        self.lanes = [LaneModel(self.rng, 12, lane_ready, lane_ready) for _ in range(LANES)]
        self.sas = {}
        self.pending_hits = []
        self.jobs = {}
        self.free_ids = list(range(256))
        self.done_ready_rate = ready
        self.cycle = 0
        self.state_reads = []
        self.window_writes = 0
        self.window_writes_alone = 0
        self.key_reads = [[] for _ in range(LANES)]
        self.unpins = {}
        self.irqs = []
        self.errors_reported = 0
        self.finished = []
        self.next_buffer = 0
        self.hit_valid = 0
        self.stopped = False
        self.arrays = {
            "dma_esp_rd_data": PortArray(dut.dma_esp_rd_data, FRAMERS, DMA_RD_BEAT.width),
            "dma_esp_wr_resp": PortArray(dut.dma_esp_wr_resp, FRAMERS, DMA_WR_RESP.width),
            "sa_esp_keys": PortArray(dut.sa_esp_keys, LANES, SA_KEYS.width),
        }
        self.bits = {name: PortArray(getattr(dut, name), FRAMERS, 1) for name in (
            "dma_esp_rd_cmd_ready", "dma_esp_rd_data_valid", "dma_esp_wr_cmd_ready",
            "dma_esp_wr_data_ready", "dma_esp_wr_resp_valid")}
        self.bits["sa_esp_key_valid"] = PortArray(dut.sa_esp_key_valid, LANES, 1)
        self.auth_port = hasattr(dut, "sa_esp_auth_valid")
        self.auth_reads = []
        if not LANE_RTL:
            self.arrays["lane_esp_block"] = PortArray(dut.lane_esp_block, LANES, LANE_OUT.width)
            for name in ("lane_esp_ready", "lane_esp_valid"):
                self.bits[name] = PortArray(getattr(dut, name), LANES, 1)
        # The lanes' HMAC port, which the engine may drive only beside an idle stream
        self.hmac_port = None
        if not LANE_RTL:
            self.hmac_port = HmacPortModel(LANES)
            self.arrays["lane_esp_hmac_block"] = PortArray(dut.lane_esp_hmac_block, LANES,
                                                           LANE_OUT.width)
            self.bits["lane_esp_hmac_valid"] = PortArray(dut.lane_esp_hmac_valid, LANES, 1)
        # The DRBG's random-word buffer for CBC IVs: (128-bit word, fault) pairs, taken in order
        self.rand_port = hasattr(dut, "drbg_esp_rand_valid")
        self.rand_words = []
        self.rand_taken = []
        self.rand_valid = 0
        self.pins = Pins(dut)
        self.ports = list(self.arrays.values()) + list(self.bits.values())

    def add_sa(self, sa):
        self.sas[sa.entry] = sa
        return sa

    def buffer(self):
        address = 0x1000 + self.next_buffer * BUFFER_STRIDE
        self.next_buffer = (self.next_buffer + 1) % (MEMORY_BYTES // BUFFER_STRIDE - 1)
        return address

    def submit(self, job):
        job.id = self.free_ids.pop(0)
        job.src = self.buffer() + job.offsets[0]
        job.dst = self.buffer() + job.offsets[1]
        self.memory.write(job.src, job.data)
        length = job.dst_len if job.dst_len is not None else len(job.data) + 128
        job.dst_length = length
        self.memory.write(job.dst, bytes([FILL]) * (length + 64))
        self.jobs[job.id] = job
        self.pending_hits.append(job)
        return job

    # Inputs that do not need a handshake
    def reset_inputs(self):
        for name in ("sched_esp_job_valid", "sched_esp_job_id", "sched_esp_job", "sa_esp_hit_valid",
                     "sa_esp_hit", "sa_esp_state_rd_valid", "sa_esp_params", "sa_esp_state",
                     "sa_esp_window", "sa_esp_state_error", "sa_esp_key_error",
                     "dma_esp_hdr_cmd_ready", "dma_esp_hdr_data_valid", "dma_esp_hdr_data",
                     "sched_esp_done_ready", "host_esp_sa_irq_ready"):
            self.pins[name] = 0
        for port in self.ports:
            port.drive()

    async def run(self):
        dut = self.dut
        pins = self.pins
        falling = FallingEdge(dut.clk)
        rising = RisingEdge(dut.clk)
        while not self.stopped:
            await falling
            self.cycle += 1
            cycle = self.cycle

            # Scheduler: write parameters, then present the hit two cycles later
            pins["sched_esp_job_valid"] = 0
            if self.pending_hits and not getattr(self.pending_hits[0], "written", False):
                job = self.pending_hits[0]
                pins["sched_esp_job_valid"] = 1
                pins["sched_esp_job_id"] = job.id
                pins["sched_esp_job"] = ESP_JOB.pack(
                    src_addr=job.src, src_len=len(job.data), dst_addr=job.dst, dst_len=job.dst_length,
                    iv=int.from_bytes(job.iv, "little"), iv_drbg=int(job.iv_drbg), ring=job.id % 64)
                job.written = cycle
            head = self.pending_hits[0] if self.pending_hits else None
            self.hit_valid = int(head is not None and getattr(head, "written", 0) and
                                 cycle >= head.written + 2 and self.rng.random() < self.done_ready_rate)
            pins["sa_esp_hit_valid"] = self.hit_valid
            if head is not None:
                pins["sa_esp_hit"] = SA_HIT.pack(job=head.id, inbound=int(head.sa.inbound),
                                                 sa_index=head.sa.index, entry=head.sa.entry,
                                                 cipher=getattr(head.sa, "cipher", 1))

            # SA state and key ports, fixed latency
            if self.state_reads:
                due = [read for read in self.state_reads if read[0] == cycle]
                pins["sa_esp_state_rd_valid"] = int(bool(due))
                if due:
                    pins["sa_esp_params"] = due[0][1]
                    pins["sa_esp_state"] = due[0][2]
                    pins["sa_esp_window"] = due[0][3]
                self.state_reads = [read for read in self.state_reads if read[0] > cycle]
            else:
                pins["sa_esp_state_rd_valid"] = 0
            for lane in range(LANES):
                reads = self.key_reads[lane]
                due = [read for read in reads if read[0] == cycle] if reads else reads
                self.bits["sa_esp_key_valid"].set(lane, int(bool(due)))
                if due:
                    self.arrays["sa_esp_keys"].set(lane, due[0][1])
                if reads:
                    self.key_reads[lane] = [read for read in reads if read[0] > cycle]
            if self.auth_port:
                due = [read for read in self.auth_reads if read[0] == cycle]
                pins["sa_esp_auth_valid"] = int(bool(due))
                if due:
                    pins["sa_esp_auth"] = due[0][1]
                    pins["sa_esp_auth_error"] = due[0][2]
                self.auth_reads = [read for read in self.auth_reads if read[0] > cycle]

            # DMA and lanes
            valid, beat = self.hdr.plan(cycle)
            pins["dma_esp_hdr_cmd_ready"] = self.hdr.cmd_ready
            pins["dma_esp_hdr_data_valid"] = valid
            pins["dma_esp_hdr_data"] = beat
            for lane in range(FRAMERS):
                valid, beat = self.reads[lane].plan(cycle)
                self.bits["dma_esp_rd_cmd_ready"].set(lane, self.reads[lane].cmd_ready)
                self.bits["dma_esp_rd_data_valid"].set(lane, valid)
                self.arrays["dma_esp_rd_data"].set(lane, beat)
                valid, response = self.writes[lane].plan(cycle)
                self.bits["dma_esp_wr_cmd_ready"].set(lane, self.writes[lane].cmd_ready)
                self.bits["dma_esp_wr_data_ready"].set(lane, self.writes[lane].data_ready)
                self.bits["dma_esp_wr_resp_valid"].set(lane, valid)
                self.arrays["dma_esp_wr_resp"].set(lane, response)
                if not LANE_RTL and lane < LANES:
                    valid, block = self.lanes[lane].plan(cycle)
                    self.bits["lane_esp_ready"].set(lane, self.lanes[lane].in_ready)
                    self.bits["lane_esp_valid"].set(lane, valid)
                    self.arrays["lane_esp_block"].set(lane, block)
            if self.hmac_port is not None:
                due = self.hmac_port.plan(cycle)
                for lane in range(LANES):
                    self.bits["lane_esp_hmac_valid"].set(lane, int(due[lane] is not None))
                    self.arrays["lane_esp_hmac_block"].set(lane, due[lane] or 0)
            if self.rand_port:
                self.rand_valid = int(bool(self.rand_words))
                pins["drbg_esp_rand_valid"] = self.rand_valid
                if self.rand_words:
                    word, fault = self.rand_words[0]
                    pins["drbg_esp_rand_word"] = word << 1 | fault
            for port in self.ports:
                port.drive()
            done_ready = int(self.rng.random() < self.done_ready_rate)
            pins["sched_esp_done_ready"] = done_ready
            irq_ready = int(self.rng.random() < self.done_ready_rate)
            pins["host_esp_sa_irq_ready"] = irq_ready

            await rising
            pins.next_edge()

            # Handshakes seen at this edge
            if self.hit_valid and pins["esp_sa_hit_ready"]:
                self.pending_hits.pop(0)
            if self.rand_valid and pins["esp_drbg_rand_ready"]:
                self.rand_taken.append(self.rand_words.pop(0))
            if pins["esp_sa_state_rd_valid"]:
                sa = self.sas[pins["esp_sa_state_rd_entry"]]
                self.state_reads.append((cycle + SA_LATENCY, sa.params(), SA_STATE.pack(sa.state),
                                         sa.window))
            if pins["esp_sa_state_wr_valid"]:
                sa = self.sas[pins["esp_sa_state_wr_entry"]]
                sa.state = SA_STATE.unpack(pins["esp_sa_state_wr"])
                if pins["esp_sa_window_wr_valid"]:
                    sa.window = pins["esp_sa_window_wr"]
                    self.window_writes += 1
            elif pins["esp_sa_window_wr_valid"]:
                self.window_writes_alone += 1
            for lane in range(LANES):
                if pins.field("esp_sa_key_rd_valid", lane, 1):
                    sa = self.sas[pins.field("esp_sa_key_rd_entry", lane, 10)]
                    self.key_reads[lane].append((cycle + SA_LATENCY, sa.keys()))
            if self.auth_port and pins["esp_sa_auth_rd_valid"]:
                sa = self.sas[pins["esp_sa_auth_rd_entry"]]
                self.auth_reads.append((cycle + SA_LATENCY, sa.auth_states(),
                                        int(getattr(sa, "auth_error", False))))
            if pins["esp_dma_hdr_cmd_valid"] and self.hdr.cmd_ready:
                self.hdr.accept(cycle, DMA_CMD.unpack(pins["esp_dma_hdr_cmd"]))
            if self.hdr.data_valid and pins["esp_dma_hdr_data_ready"]:
                self.hdr.beats.popleft()
            for lane in range(FRAMERS):
                read, write = self.reads[lane], self.writes[lane]
                if pins.field("esp_dma_rd_cmd_valid", lane, 1) and read.cmd_ready:
                    read.accept(cycle, DMA_CMD.unpack(pins.field("esp_dma_rd_cmd", lane, DMA_CMD.width)))
                if read.data_valid and pins.field("esp_dma_rd_data_ready", lane, 1):
                    read.beats.popleft()
                if pins.field("esp_dma_wr_cmd_valid", lane, 1) and write.cmd_ready:
                    write.accept_command(DMA_CMD.unpack(pins.field("esp_dma_wr_cmd", lane, DMA_CMD.width)))
                if pins.field("esp_dma_wr_data_valid", lane, 1) and write.data_ready:
                    write.accept_beat(cycle, DMA_WR_BEAT.unpack(
                        pins.field("esp_dma_wr_data", lane, DMA_WR_BEAT.width)))
                if write.resp_valid and pins.field("esp_dma_wr_resp_ready", lane, 1):
                    write.responses.popleft()
                if LANE_RTL or lane >= LANES:
                    continue
                model = self.lanes[lane]
                if pins.field("esp_lane_valid", lane, 1) and model.in_ready:
                    model.accept(cycle, LANE_IN.unpack(pins.field("esp_lane_block", lane, LANE_IN.width)))
                if model.out_valid and pins.field("esp_lane_ready", lane, 1):
                    model.output.popleft()
            if self.hmac_port is not None:
                for lane in range(LANES):
                    if pins.field("esp_lane_hmac_valid", lane, 1):
                        self.hmac_port.accept(cycle, lane, LANE_IN.unpack(pins["esp_lane_hmac_block"]),
                                              pins.field("esp_lane_valid", lane, 1))
            if pins["esp_sched_done_valid"] and done_ready:
                record = JOB_DONE.unpack(pins["esp_sched_done"])
                job = self.jobs.get(record["job"])
                assert job is not None and job.done is None, f"unexpected completion {record}"
                job.done = record
                job.done_cycle = cycle
                self.finished.append(job)
                self.free_ids.append(job.id)
            if pins["esp_sa_unpin_valid"]:
                entry = pins["esp_sa_unpin_entry"]
                self.unpins[entry] = self.unpins.get(entry, 0) + 1
            if pins["esp_host_err_valid"]:
                self.errors_reported += 1
            if pins["esp_host_sa_irq_valid"] and irq_ready:
                self.irqs.append(pins["esp_host_sa_irq_sa"])

    async def wait_all(self, jobs, limit=HANG_CYCLES):
        start = self.cycle
        while any(job.done is None for job in jobs):
            await RisingEdge(self.dut.clk)
            if self.cycle - start >= limit:
                stuck = [job for job in jobs if job.done is None]
                details = [(job.id, job.sa.index, job.sa.inbound, job.sa.tunnel, len(job.data),
                            job.expect["status"]) for job in stuck]
                self.dump()
                raise AssertionError(f"jobs did not complete: {details}")
        for _ in range(40):
            await RisingEdge(self.dut.clk)

    def dump(self):
        dut = self.dut.esp if LANE_RTL else self.dut
        names = ["hdr_fetch.pending_count", "hdr_fetch.fetch_parse_valid", "parse.parse_dispatch_valid",
                 "dispatch.inflight", "dispatch.dispatch_count", "dispatch.finish_count",
                 "dispatch_select_valid", "commit_dispatch_valid", "esp_sched_done_valid"]
        for lane in range(LANES):
            names += [f"gen_lane[{lane}].ingress.feed_state", f"gen_lane[{lane}].ingress.feed_valid",
                      f"gen_lane[{lane}].ingress.keys_valid", f"gen_lane[{lane}].ingress.queue_valid",
                      f"gen_lane[{lane}].ingress.read_wait_valid", f"gen_lane[{lane}].ingress.text_left",
                      f"gen_lane[{lane}].ingress.stream_left", f"gen_lane[{lane}].egress.state",
                      f"gen_lane[{lane}].egress.text_left", f"gen_lane[{lane}].egress.out_valid",
                      f"gen_lane[{lane}].egress.wait_valid"]
        for name in names:
            handle = dut
            for part in name.split("."):
                if "[" in part:
                    base, index = part[:-1].split("[")
                    handle = getattr(handle, base)[int(index)]
                else:
                    handle = getattr(handle, part)
            dut._log.info("%s = %s", name, handle.value)
        for lane in range(LANES):
            dut._log.info("lane %d: model out %d, read beats %d, write cmds %d, responses %d", lane,
                          len(self.lanes[lane].output), len(self.reads[lane].beats),
                          len(self.writes[lane].commands), len(self.writes[lane].responses))
        dut._log.info("hdr beats %d, pending hits %d", len(self.hdr.beats), len(self.pending_hits))
        for lane in range(LANES):
            dut._log.info("lane %d errors: %s %s", lane, self.lanes[lane].errors[:3], self.writes[lane].errors[:3])

    def check_models(self):
        for lane in range(LANES):
            assert not self.lanes[lane].errors, self.lanes[lane].errors[:5]
        for framer in range(FRAMERS):
            assert not self.writes[framer].errors, self.writes[framer].errors[:5]
        if self.hmac_port is not None:
            assert not self.hmac_port.errors, self.hmac_port.errors[:5]


async def start(dut, seed=1, pressure=0.0, read_latency=20, clock=True, lane_pressure=None):
    if clock:
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    env = Environment(dut, seed, pressure, read_latency, lane_pressure)
    dut.rst_n.value = 0
    env.reset_inputs()
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert int(dut.esp_sa_hit_ready.value) == 0, "hit ready during reset"
    assert int(dut.esp_sched_done_valid.value) == 0, "done valid during reset"
    dut.rst_n.value = 1
    cocotb.start_soon(env.run())
    return env


# Expected results, from scapy and the cryptography package
def expect_outbound(sa, packet, seq):
    scapy_sa = sa.scapy_sa(esn_high=seq >> 32)
    # scapy reads a zero seq_num argument as "not given", so the number goes in the SA instead
    scapy_sa.seq_num = seq & 0xFFFFFFFF
    encrypted = scapy_sa.encrypt(packet, iv=seq.to_bytes(8, "big"))
    return raw(encrypted)


def encrypt_inbound(sa, packet, seq):
    return raw(sa.scapy_sa().encrypt(packet, seq_num=seq, iv=seq.to_bytes(8, "big")))


def expect_inbound(sa, esp_packet):
    outer = IPv6(esp_packet) if esp_packet[0] >> 4 == 6 else IP(esp_packet)
    return raw(sa.scapy_sa().decrypt(outer))


def build_esp(sa, outer_header, payload_plain, seq, spi=None):
    """An ESP packet whose plaintext (payload, padding, trailer) is given as is."""
    iv = seq.to_bytes(8, "big")
    aad = struct.pack("!LL", spi if spi is not None else sa.spi, seq)
    cipher = AESGCM(sa.key).encrypt(sa.salt + iv, payload_plain, aad)
    return outer_header + aad + iv + cipher


def outer_ipv4(body_length):
    return raw(IP(src="192.0.2.9", dst="192.0.2.10", proto=50, len=20 + body_length))


def check_job(env, job):
    record = job.done
    expect = job.expect
    assert record is not None, f"job {job.id} did not complete"
    assert record["status"] == expect["status"], (
        f"job {job.id} (SA {job.sa.index}): status {record['status']}, expected {expect['status']}")
    if "soft" in expect:
        assert record["soft_lifetime"] == expect["soft"], f"job {job.id}: soft flag"
    if expect["status"] == ST_SUCCESS:
        output = expect["output"]
        assert record["out_len"] == len(output), (
            f"job {job.id}: out_len {record['out_len']}, expected {len(output)}")
        written = env.memory.read(job.dst, len(output))
        assert written == output, f"job {job.id}: output differs\n{written.hex()}\n{output.hex()}"
        limit = expect.get("write_limit", len(output))
        assert env.memory.read(job.dst + limit, 16) == bytes([FILL]) * 16, (
            f"job {job.id}: bytes written past {limit}")
        if "info" in expect:
            assert record["info"] == expect["info"], f"job {job.id}: info {record['info']:#x}"
    else:
        assert record["out_len"] == 0, f"job {job.id}: out_len {record['out_len']} on failure"


def check_unpins(env, jobs):
    expected = {}
    for job in jobs:
        expected[job.sa.entry] = expected.get(job.sa.entry, 0) + 1
    assert env.unpins == expected, f"unpins {env.unpins}, expected {expected}"


def outbound_job(env, sa, packet, dst_len=None):
    """Queue one outbound job and predict its result from the model SA state."""
    data = raw(packet)
    job = Job(sa, data, dst_len)
    seq = sa.expected_seq + 1
    limits = sa.limits
    packets = sa.expected_packets + 1
    byte_count = sa.expected_bytes + len(data)
    limit = (1 << 64) - 1 if sa.esn else (1 << 32) - 1
    output = expect_outbound(sa, packet, seq) if seq <= limit else b""
    if dst_len is not None and len(output) > dst_len:
        job.expect = dict(status=ST_MALFORMED)
    elif (limits["hard_packets"] and packets > limits["hard_packets"]) or (
            limits["hard_bytes"] and byte_count > limits["hard_bytes"]):
        job.expect = dict(status=ST_LIFETIME_EXPIRED)
    elif seq > limit:
        job.expect = dict(status=ST_SEQ_EXHAUSTED)
    else:
        soft = int(bool((limits["soft_packets"] and packets >= limits["soft_packets"]) or (
            limits["soft_bytes"] and byte_count >= limits["soft_bytes"])))
        job.expect = dict(status=ST_SUCCESS, output=output, info=seq & 0xFFFFFFFF, soft=soft)
        sa.expected_seq, sa.expected_packets, sa.expected_bytes = seq, packets, byte_count
    return env.submit(job)


def track(sa):
    sa.expected_seq = sa.state["seq"]
    sa.expected_packets = sa.state["packets"]
    sa.expected_bytes = sa.state["bytes"]
    return sa


@cocotb.test()
async def outbound_modes(dut):
    """Tunnel (IPv4 and IPv6 outer) and transport, every key size, ESN on and off."""
    env = await start(dut, seed=101)
    rng = random.Random(5)
    jobs = []
    entry = 0
    for key_size in (0, 1, 2):
        for tunnel, outer_ipv6, version, options in (
                (True, False, 4, False), (True, True, 6, False), (True, False, 6, False),
                (False, False, 4, True), (False, False, 6, False), (False, False, 4, False)):
            for esn in (False, True):
                seq = (0x1FFFFFFFE if esn else 0x7FFFFFF0)
                sa = track(env.add_sa(SecurityAssociationModel(
                    entry, 100 + entry, rng, False, tunnel, esn, key_size, outer_ipv6, seq)))
                entry += 1
                for _ in range(3):
                    packet = inner_packet(rng, version, rng.randrange(40, 300), options)
                    jobs.append(outbound_job(env, sa, packet))
    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()
    for sa in env.sas.values():
        assert sa.state["seq"] == sa.expected_seq and sa.state["packets"] == sa.expected_packets


@cocotb.test()
async def inbound_modes(dut):
    """Inbound tunnel and transport, IPv4 with options and IPv6, every key size."""
    env = await start(dut, seed=202)
    rng = random.Random(6)
    jobs = []
    entry = 0
    for key_size in (0, 1, 2):
        for tunnel, outer_ipv6, version, options in (
                (True, False, 4, False), (True, True, 6, False), (True, False, 6, False),
                (False, False, 4, True), (False, False, 6, False), (False, False, 4, False)):
            sa = env.add_sa(SecurityAssociationModel(
                entry, 300 + entry, rng, True, tunnel, False, key_size, outer_ipv6))
            entry += 1
            for index in range(3):
                packet = inner_packet(rng, version, rng.randrange(30, 300), options)
                esp_packet = encrypt_inbound(sa, packet, 1000 + index)
                expected = expect_inbound(sa, esp_packet)
                ip_len = 40 if esp_packet[0] >> 4 == 6 else (esp_packet[0] & 15) * 4
                cipher_len = len(esp_packet) - ip_len - 32
                limit = cipher_len if tunnel else len(raw(packet)) - len(raw(packet.payload)) + cipher_len
                job = Job(sa, esp_packet, expect=dict(status=ST_SUCCESS, output=expected,
                                                      info=1000 + index, write_limit=limit))
                jobs.append(env.submit(job))
    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()
    for sa in env.sas.values():
        count = sum(1 for job in jobs if job.sa is sa)
        assert sa.state["packets"] == count, f"inbound packets {sa.state['packets']} != {count}"
        assert sa.state["bytes"] == sum(len(job.data) for job in jobs if job.sa is sa)


@cocotb.test()
async def inbound_errors(dut):
    """ICV mismatch, bad padding, SPI mismatch, short and unparsable packets, small output."""
    env = await start(dut, seed=303)
    rng = random.Random(7)
    sa = env.add_sa(SecurityAssociationModel(0, 400, rng, True, True, False, 2))
    jobs = []
    good = encrypt_inbound(sa, inner_packet(rng, 4, 200), 77)

    # ICV mismatch: one ciphertext bit flipped
    bad = bytearray(good)
    bad[60] ^= 0x10
    jobs.append(env.submit(Job(sa, bytes(bad), expect=dict(status=ST_ICV_MISMATCH))))

    # Bad padding: pad bytes 1, 2, 4 under a valid tag, and a pad length past the payload
    inner = raw(inner_packet(rng, 4, 41))
    plain = inner + bytes([1, 2, 4, 3, 4])
    jobs.append(env.submit(Job(sa, build_esp(sa, outer_ipv4(len(plain) + 32), plain, 5),
                               expect=dict(status=ST_BAD_PADDING))))
    plain = bytes([9, 9]) + bytes([200, 4])
    jobs.append(env.submit(Job(sa, build_esp(sa, outer_ipv4(len(plain) + 32), plain, 6),
                               expect=dict(status=ST_BAD_PADDING))))

    # Valid long padding accepted: 11 pad bytes
    inner = raw(inner_packet(rng, 4, 45))
    plain = inner + bytes(range(1, 12)) + bytes([11, 4])
    packet = build_esp(sa, outer_ipv4(len(plain) + 32), plain, 8)
    jobs.append(env.submit(Job(sa, packet, expect=dict(status=ST_SUCCESS, output=inner, info=8,
                                                       write_limit=len(plain)))))

    # SPI mismatch
    jobs.append(env.submit(Job(sa, build_esp(sa, outer_ipv4(len(plain) + 32), plain, 9, spi=sa.spi ^ 4),
                               expect=dict(status=ST_MALFORMED))))

    # Too short to hold a trailer block, and an outer header of an unknown version
    short = outer_ipv4(34) + good[20:54]
    jobs.append(env.submit(Job(sa, short, expect=dict(status=ST_MALFORMED))))
    broken = bytes([0x55]) + good[1:]
    jobs.append(env.submit(Job(sa, broken, expect=dict(status=ST_MALFORMED))))

    # Output buffer smaller than the ciphertext
    jobs.append(env.submit(Job(sa, good, dst_len=100, expect=dict(status=ST_MALFORMED))))

    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()
    assert sa.state["packets"] == 1, "failed inbound packets must not count"


@cocotb.test()
async def inbound_lifetimes(dut):
    """Inbound counts only successes, at the result, and rechecks the hard limit there."""
    env = await start(dut, seed=353)
    rng = random.Random(12)
    limited = env.add_sa(SecurityAssociationModel(
        5, 450, rng, True, True, False, 1, limits=dict(soft_packets=2, hard_packets=4)))
    jobs = []
    for number in range(1, 9):
        esp_packet = encrypt_inbound(limited, inner_packet(rng, 4, 120), number)
        if number == 2:
            corrupt = bytearray(esp_packet)
            corrupt[-3] ^= 0x40
            esp_packet = bytes(corrupt)
        jobs.append(env.submit(Job(limited, esp_packet)))
    await env.wait_all(jobs)
    env.check_models()
    check_unpins(env, jobs)
    statuses = [job.done["status"] for job in jobs]
    assert statuses[1] == ST_ICV_MISMATCH, statuses
    successes = [job for job in jobs if job.done["status"] == ST_SUCCESS]
    assert len(successes) == 4, f"hard limit of 4 packets gave {statuses}"
    assert all(status in (ST_SUCCESS, ST_LIFETIME_EXPIRED) for index, status in enumerate(statuses)
               if index != 1), statuses
    assert limited.state["packets"] == 4 and limited.state["soft_fired"] == 1
    assert sum(job.done["soft_lifetime"] for job in successes) == 3, "soft flag from the second packet on"
    assert env.irqs == [450], f"SA interrupts {env.irqs}"
    for job in successes:
        outer = IP(job.data)
        assert env.memory.read(job.dst, job.done["out_len"]) == raw(limited.scapy_sa().decrypt(outer))


@cocotb.test()
async def outbound_limits(dut):
    """Sequence exhaustion, hard and soft lifetimes, the SA interrupt, malformed inputs."""
    env = await start(dut, seed=404)
    rng = random.Random(8)
    jobs = []
    exhausted = track(env.add_sa(SecurityAssociationModel(0, 500, rng, False, True, False, 0, seq=0xFFFFFFFD)))
    exhausted_esn = track(env.add_sa(SecurityAssociationModel(
        1, 501, rng, False, True, True, 1, seq=(1 << 64) - 3)))
    packets = track(env.add_sa(SecurityAssociationModel(
        2, 502, rng, False, True, False, 2, limits=dict(soft_packets=3, hard_packets=5))))
    byte_sa = track(env.add_sa(SecurityAssociationModel(
        3, 503, rng, False, False, False, 2, limits=dict(soft_bytes=400, hard_bytes=900))))
    for _ in range(4):
        jobs.append(outbound_job(env, exhausted, inner_packet(rng, 4, 64)))
        jobs.append(outbound_job(env, exhausted_esn, inner_packet(rng, 6, 64)))
    for _ in range(7):
        jobs.append(outbound_job(env, packets, inner_packet(rng, 4, 100)))
    for _ in range(6):
        jobs.append(outbound_job(env, byte_sa, inner_packet(rng, 4, 200)))

    # Inner packet that is not IP, and an output that does not fit
    bad_sa = track(env.add_sa(SecurityAssociationModel(4, 504, rng, False, True, False, 2)))
    job = Job(bad_sa, bytes([0x35]) + bytes(99), expect=dict(status=ST_MALFORMED))
    jobs.append(env.submit(job))
    jobs.append(outbound_job(env, bad_sa, inner_packet(rng, 4, 300), dst_len=200))
    jobs.append(outbound_job(env, bad_sa, inner_packet(rng, 4, 100)))

    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()
    statuses = [job.done["status"] for job in jobs if job.sa is exhausted]
    assert statuses == [ST_SUCCESS, ST_SUCCESS, ST_SEQ_EXHAUSTED, ST_SEQ_EXHAUSTED], statuses
    statuses = [job.done["status"] for job in jobs if job.sa is exhausted_esn]
    assert statuses == [ST_SUCCESS, ST_SUCCESS, ST_SEQ_EXHAUSTED, ST_SEQ_EXHAUSTED], statuses
    assert sorted(env.irqs) == [502, 503], f"SA interrupts {env.irqs}"
    assert packets.state["soft_fired"] == 1 and byte_sa.state["soft_fired"] == 1
    assert bad_sa.state["seq"] == 1, "failed jobs must not take a number"


async def count_state_writes(dut, entries):
    while True:
        await RisingEdge(dut.clk)
        if int(dut.rst_n.value) and int(dut.esp_sa_state_wr_valid.value):
            entries.append(int(dut.esp_sa_state_wr_entry.value))


@cocotb.test()
async def state_write_per_packet(dut):
    """One SA state write per outbound job that takes a number, none for expired jobs or when idle."""
    env = await start(dut, seed=909)
    rng = random.Random(12)
    writes = []
    cocotb.start_soon(count_state_writes(dut, writes))
    sa = track(env.add_sa(SecurityAssociationModel(
        0, 600, rng, False, True, False, 2, limits=dict(hard_packets=3))))

    # Jobs go one at a time with idle cycles between them, so a write without a job shows up
    jobs = []
    for _ in range(5):
        job = outbound_job(env, sa, inner_packet(rng, 4, 80))
        await env.wait_all([job])
        jobs.append(job)
        for _ in range(50):
            await RisingEdge(dut.clk)

    for job in jobs:
        check_job(env, job)
    assert [job.done["status"] for job in jobs] == [ST_SUCCESS] * 3 + [ST_LIFETIME_EXPIRED] * 2
    assert writes == [0, 0, 0], f"state writes to entries {writes}"


@cocotb.test()
async def bus_errors(dut):
    """Read errors on the header and payload streams and write errors complete with bus error."""
    env = await start(dut, seed=505)
    rng = random.Random(9)
    out_sa = track(env.add_sa(SecurityAssociationModel(0, 600, rng, False, True, False, 2)))
    in_sa = env.add_sa(SecurityAssociationModel(1, 601, rng, True, False, False, 2))
    jobs = []
    for _ in range(2):
        for inbound in (False, True):
            for error in ("none", "payload", "header", "write"):
                if not inbound and error == "header":
                    job = env.submit(Job(out_sa, raw(inner_packet(rng, 4, 300)),
                                         expect=dict(status=ST_BUS_ERROR)))
                elif not inbound:
                    job = outbound_job(env, out_sa, inner_packet(rng, 4, 300))
                else:
                    number = 50 + len(jobs)
                    esp_packet = encrypt_inbound(in_sa, inner_packet(rng, 4, 300, True), number)
                    job = env.submit(Job(in_sa, esp_packet, expect=dict(
                        status=ST_SUCCESS, output=expect_inbound(in_sa, esp_packet), info=number,
                        write_limit=len(esp_packet))))
                if error == "payload":
                    env.memory.read_errors.append((job.src + 100, job.src + 101))
                elif error == "header":
                    env.memory.read_errors.append((job.src + 2, job.src + 3))
                elif error == "write":
                    env.memory.write_errors.append((job.dst + 40, job.dst + 41))
                if error != "none":
                    job.expect = dict(status=ST_BUS_ERROR)
                jobs.append(job)
    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()
    failed = sum(1 for job in jobs if job.expect["status"] == ST_BUS_ERROR)
    assert env.errors_reported == failed, f"{env.errors_reported} error events for {failed} jobs"
    assert out_sa.state["seq"] == out_sa.expected_seq
    assert in_sa.state["packets"] == 2, "only successful inbound packets count"


VALID_OUTPUTS = ("esp_sa_hit_ready", "esp_sa_state_rd_valid", "esp_sa_state_wr_valid",
                 "esp_sa_key_rd_valid", "esp_sa_unpin_valid", "esp_dma_hdr_cmd_valid",
                 "esp_dma_hdr_data_ready", "esp_dma_rd_cmd_valid", "esp_dma_rd_data_ready",
                 "esp_dma_wr_cmd_valid", "esp_dma_wr_data_valid", "esp_dma_wr_resp_ready",
                 "esp_sched_done_valid", "esp_host_sa_irq_valid", "esp_host_err_valid")


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic idles every port, and jobs from the first cycle after it complete."""
    env = await start(dut, seed=808, pressure=0.2)
    rng = random.Random(13)
    out_sa = track(env.add_sa(SecurityAssociationModel(0, 900, rng, False, True, False, 2)))
    in_sa = env.add_sa(SecurityAssociationModel(1, 901, rng, True, False, False, 0))
    for number in range(1, 9):
        outbound_job(env, out_sa, inner_packet(rng, 4, 400))
        env.submit(Job(in_sa, encrypt_inbound(in_sa, inner_packet(rng, 6, 300), number)))
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert env.finished, "no job finished before the reset"
    assert any(job.done is None for job in env.jobs.values()), "traffic ended before the reset"

    # Reset with traffic in flight; inputs keep their last values for a while
    env.stopped = True
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        for name in VALID_OUTPUTS:
            assert int(getattr(dut, name).value) == 0, f"{name} active in reset"
        for name in ("esp_lane_valid", "esp_lane_ready"):
            if not LANE_RTL:
                assert int(getattr(dut, name).value) == 0, f"{name} active in reset"
    env = await start(dut, seed=809, pressure=0.2, clock=False)
    out_sa = track(env.add_sa(SecurityAssociationModel(0, 900, rng, False, True, False, 2, seq=77)))
    in_sa = env.add_sa(SecurityAssociationModel(1, 901, rng, True, True, False, 0))
    jobs = []
    for number in range(1, 7):
        jobs.append(outbound_job(env, out_sa, inner_packet(rng, 4, 200)))
        esp_packet = encrypt_inbound(in_sa, inner_packet(rng, 4, 150), number)
        jobs.append(env.submit(Job(in_sa, esp_packet, expect=dict(
            status=ST_SUCCESS, output=expect_inbound(in_sa, esp_packet), info=number,
            write_limit=len(esp_packet)))))
    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()


@cocotb.test()
async def random_traffic(dut):
    """Mixed jobs on several SAs under random back-pressure on every stream."""
    env = await start(dut, seed=606, pressure=0.3, read_latency=40)
    rng = random.Random(10)
    count = 300 if os.environ.get("ARR_LONG") == "1" else 60
    sas = []
    for entry in range(6):
        inbound = entry % 2 == 1
        tunnel = entry % 3 != 2
        sa = env.add_sa(SecurityAssociationModel(
            entry * 37, 700 + entry, rng, inbound, tunnel, esn=(entry == 0), key_size=entry % 3,
            outer_ipv6=(entry == 4)))
        sas.append(track(sa))
    jobs = []
    sequence = {}
    for _ in range(count):
        while len(env.free_ids) < 8:
            await RisingEdge(dut.clk)
        sa = rng.choice(sas)
        version = rng.choice((4, 6))
        packet = inner_packet(rng, version, rng.randrange(20, 700), version == 4 and rng.random() < 0.3)
        if not sa.inbound:
            jobs.append(outbound_job(env, sa, packet))
        else:
            number = sequence.get(sa.entry, 1)
            sequence[sa.entry] = number + 1
            esp_packet = encrypt_inbound(sa, packet, number)
            expected = expect_inbound(sa, esp_packet)
            job = Job(sa, esp_packet, expect=dict(status=ST_SUCCESS, output=expected, info=number,
                                                  write_limit=len(esp_packet)))
            if rng.random() < 0.1:
                corrupt = bytearray(esp_packet)
                corrupt[-1] ^= 1
                job.data = bytes(corrupt)
                job.expect = dict(status=ST_ICV_MISMATCH)
            jobs.append(env.submit(job))
        if rng.random() < 0.2:
            for _ in range(rng.randrange(1, 30)):
                await RisingEdge(dut.clk)
    await env.wait_all(jobs, limit=60000)
    for job in jobs:
        check_job(env, job)
    check_unpins(env, jobs)
    env.check_models()
    for sa in sas:
        if not sa.inbound:
            assert sa.state["seq"] == sa.expected_seq


async def measure_outbound(dut, pressure, label, clock):
    """Back-to-back 1,400-byte tunnel packets with a 200-cycle read latency."""
    env = await start(dut, seed=707, pressure=pressure, read_latency=200, clock=clock, lane_pressure=0.0)
    rng = random.Random(11)
    sas = [track(env.add_sa(SecurityAssociationModel(entry, 800 + entry, rng, False, True, False, 2)))
           for entry in range(8)]
    count = 48
    packet = inner_packet(rng, 4, 1400)
    assert len(raw(packet)) == 1400
    jobs = []
    for index in range(count):
        jobs.append(outbound_job(env, sas[index % len(sas)], packet))
    await env.wait_all(jobs)
    for job in jobs:
        check_job(env, job)
    env.check_models()
    env.stopped = True
    first = min(job.done_cycle for job in jobs)
    last = max(job.done_cycle for job in jobs)
    cycles_per_packet = (last - first) / (count - 1)
    rate = 1400 * 8 * 480e6 / cycles_per_packet / 1e9
    dut._log.info("outbound 1400-byte tunnel, %s: %.1f cycles per packet, %.1f Gb/s at 480 MHz (%s)",
                  label, cycles_per_packet, rate, "arr_aes_lane RTL" if LANE_RTL else "lane model")
    return rate


@cocotb.test()
async def outbound_throughput(dut):
    """Outbound rate with an ideal DMA, then with 10% random back-pressure on every DMA stream."""
    ideal = await measure_outbound(dut, 0.0, "no back-pressure", True)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    loaded = await measure_outbound(dut, 0.1, "10% DMA back-pressure", False)
    assert ideal >= 100.0 and loaded >= 100.0, f"{ideal:.1f} and {loaded:.1f} Gb/s"
