"""AES-CBC, AES-CTR and NULL ESP with HMAC at the top level, written from the interface specification."""

import cocotb
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

from driver import inner_packet, sa_fields
from model import crypto, hmac_spec, layouts
from model.header import H
from top_esp import add_sas, bring_up

CIPHERS = (hmac_spec.CIPHER_CTR, hmac_spec.CIPHER_NULL, hmac_spec.CIPHER_CBC)
AUTHS = sorted(hmac_spec.AUTHS)
# random payloads under a protocol that scapy leaves undissected (see top_spec_chacha)
PROTO_RAW = 99


async def hmac_env(dut, seed, rings=(0,)):
    env = await bring_up(dut, seed=seed, rings=rings)
    model = hmac_spec.HmacModel(env.memory.read)
    model.sa_base = env.model.sa_base
    model.load_device_key(env.model.device_key)
    env.model = model
    env.scoreboard.model = model
    return env


def hmac_sa(rng, index, cipher, auth, key_bytes=32, **options):
    base = sa_fields(rng, index, key_bytes=key_bytes if cipher != hmac_spec.CIPHER_NULL else 16, **options)
    fields = hmac_spec.HmacSaFields(**{name: getattr(base, name) for name in base.__dataclass_fields__})
    fields.cipher = cipher
    fields.auth = auth
    fields.auth_key = rng.randbytes(hmac_spec.AUTHS[auth][3])
    if cipher == hmac_spec.CIPHER_NULL:
        fields.key = b""
        fields.key_size = 0
    return fields


def stage(env, fields, wrap_key=None):
    material = hmac_spec.staged_material(fields.cipher, fields.key, fields.auth_key)
    fields.blob = crypto.aes_key_wrap_with_padding(wrap_key or env.device_key, material)
    return env.stage_sa(fields)


def sa_add(env, ring, fields, wrap_key=None):
    address = stage(env, fields, wrap_key)
    return env.post(ring, layouts.sa_descriptor(H.OP_SA_ADD, env.next_cookie(), fields.index, address))


async def add_hmac_sas(env, ring, sa_list):
    jobs = [sa_add(env, ring, fields) for fields in sa_list]
    await env.doorbell(ring)
    await env.wait_done([ring])
    return jobs


def ip_packet(rng, version, payload_length):
    if version == 4:
        header = IP(src="10.7.7.1", dst="10.7.7.2", proto=PROTO_RAW, id=rng.getrandbits(16))
    else:
        header = IPv6(src="2001:db8::a", dst="2001:db8::b", nh=PROTO_RAW)
    return bytes(header / Raw(rng.randbytes(payload_length))) if payload_length else bytes(header)


def esp_job(env, ring, opcode, sa_index, packet, iv=bytes(16), src_pieces=1, dst_pieces=1, slack=128):
    """An ESP descriptor with its CBC IV."""
    src, src_sg = env.place(packet, src_pieces)
    capacity = len(packet) + slack
    dst, dst_sg = env.reserve(capacity, dst_pieces, tag=f"dst{env.epoch}")
    desc = layouts.esp_descriptor(opcode, env.next_cookie(), sa_index, len(packet), src, dst, capacity, src_sg, dst_sg, iv=iv)
    return env.post(ring, desc)


def peer(fields, packet, seq, iv=None):
    return hmac_spec.encapsulate(fields.as_dict(), packet, seq, iv)


def expect_all(jobs, status=H.ST_SUCCESS):
    wrong = [(job.index, job.status, job.note) for job in jobs if job.status != status]
    assert not wrong, f"model expects other statuses than {status}: {wrong[:8]}"


async def run(env, rings, timeout_cycles=1_500_000):
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=timeout_cycles)


def every_pair(rng, first_index, **options):
    sa_list = []
    for offset, (cipher, auth) in enumerate((cipher, auth) for cipher in CIPHERS for auth in AUTHS):
        tunnel = offset % 3 != 2
        sa_list.append(hmac_sa(rng, first_index + offset, cipher, auth, key_bytes=(16, 24, 32)[offset % 3], tunnel=tunnel,
                               outer_ipv6=offset % 4 == 1, esn=offset % 2 == 1, **options))
    return sa_list


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def outbound_every_pair(dut):
    env = await hmac_env(dut, seed=501, rings=(0, 1))
    rng = env.rng
    sa_list = every_pair(rng, 5001)
    added = await add_hmac_sas(env, 0, sa_list)
    expect_all(added)

    jobs = []
    for fields in sa_list:
        for length in (0, rng.randrange(1, 64), rng.randrange(64, 1481)):
            jobs.append(esp_job(env, 1, H.OP_ESP_OUT, fields.index, ip_packet(rng, rng.choice((4, 6)), length), iv=rng.randbytes(16)))
    expect_all(jobs)
    await run(env, (1,))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def inbound_every_pair(dut):
    env = await hmac_env(dut, seed=502, rings=(0, 1))
    rng = env.rng
    sa_list = every_pair(rng, 5101, inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, sa_list))

    jobs = []
    for fields in sa_list:
        for seq, length in enumerate((12, rng.randrange(13, 64), rng.randrange(64, 1481)), start=1):
            iv = rng.randbytes(16) if fields.cipher == hmac_spec.CIPHER_CBC else None
            jobs.append(esp_job(env, 1, H.OP_ESP_IN, fields.index, peer(fields, ip_packet(rng, rng.choice((4, 6)), length), seq, iv)))
    expect_all(jobs)
    await run(env, (1,))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def cbc_lengths_and_scatter_gather(dut):
    env = await hmac_env(dut, seed=503, rings=(0, 1, 2))
    rng = env.rng
    outbound = hmac_sa(rng, 5201, hmac_spec.CIPHER_CBC, 2, tunnel=False)
    inbound = hmac_sa(rng, 5202, hmac_spec.CIPHER_CBC, 2, tunnel=False, inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, [outbound, inbound]))

    jobs = []
    for seq, length in enumerate(range(12, 65), start=1):
        pieces = 1 + length % 16
        jobs.append(esp_job(env, 1, H.OP_ESP_OUT, 5201, ip_packet(rng, 4, length), iv=rng.randbytes(16),
                            src_pieces=min(pieces, 4), dst_pieces=17 - pieces))
        packet = peer(inbound, ip_packet(rng, 6, length), seq, rng.randbytes(16))
        jobs.append(esp_job(env, 2, H.OP_ESP_IN, 5202, packet, src_pieces=pieces, dst_pieces=2))
    expect_all(jobs)
    await run(env, (1, 2))
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def icv_error_in_each_byte(dut):
    env = await hmac_env(dut, seed=504, rings=(0, 1))
    rng = env.rng
    sa_list = [
        hmac_sa(rng, 5301, hmac_spec.CIPHER_CTR, 4, inbound=True, replay=True, esn=True),
        hmac_sa(rng, 5302, hmac_spec.CIPHER_NULL, 1, inbound=True, replay=True),
    ]
    expect_all(await add_hmac_sas(env, 0, sa_list))

    forged, genuine = [], []
    for fields in sa_list:
        icv = hmac_spec.AUTHS[fields.auth][2]
        for position in range(icv):
            packet = bytearray(peer(fields, inner_packet(rng, rng.randrange(60, 400)), 10 + position))
            packet[len(packet) - icv + position] ^= 1 << rng.randrange(8)
            forged.append(esp_job(env, 1, H.OP_ESP_IN, fields.index, bytes(packet)))
    expect_all(forged, H.ST_ICV_MISMATCH)
    await run(env, (1,))

    for fields in sa_list:
        for position in range(hmac_spec.AUTHS[fields.auth][2]):
            genuine.append(esp_job(env, 1, H.OP_ESP_IN, fields.index, peer(fields, inner_packet(rng, 150), 10 + position)))
    expect_all(genuine)
    await run(env, (1,))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def hmac_beside_gcm(dut):
    rings = (0, 1, 2, 3)
    env = await hmac_env(dut, seed=505, rings=rings)
    rng = env.rng
    cbc_out = hmac_sa(rng, 5401, hmac_spec.CIPHER_CBC, 2, esn=True)
    ctr_in = hmac_sa(rng, 5402, hmac_spec.CIPHER_CTR, 3, inbound=True, replay=True)
    gcm_out = sa_fields(rng, 5403, esn=True)
    gcm_in = sa_fields(rng, 5404, inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, [cbc_out, ctr_in]))
    await add_sas(env, 0, [gcm_out, gcm_in])

    jobs = []
    for seq in range(1, 25):
        size = rng.randrange(64, 1501)
        jobs.append(esp_job(env, 0, H.OP_ESP_OUT, 5401, inner_packet(rng, size), iv=rng.randbytes(16)))
        jobs.append(esp_job(env, 1, H.OP_ESP_IN, 5402, peer(ctr_in, inner_packet(rng, size), seq)))
        jobs.append(env.esp_out(2, 5403, inner_packet(rng, size), slack=128))
        jobs.append(env.esp_in(3, 5404, crypto.encapsulate(gcm_in.as_dict(), inner_packet(rng, size), seq)))
    expect_all(jobs)
    await run(env, rings)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sa_add_rules(dut):
    env = await hmac_env(dut, seed=506, rings=(0,))
    rng = env.rng
    cases = [
        ("CBC without HMAC", hmac_sa(rng, 5501, hmac_spec.CIPHER_CBC, 2), {"auth": 0}),
        ("GCM with HMAC", hmac_sa(rng, 5502, hmac_spec.CIPHER_CBC, 2), {"cipher": H.CIPHER_AES_GCM}),
        ("NULL with key size 2", hmac_sa(rng, 5503, hmac_spec.CIPHER_NULL, 2), {"key_size": 2}),
        ("auth 5", hmac_sa(rng, 5504, hmac_spec.CIPHER_CTR, 2), {"auth": 5}),
        ("blob length 72 for SHA-1", hmac_sa(rng, 5505, hmac_spec.CIPHER_CTR, 1), {"blob_length": 72}),
    ]
    jobs = []
    for name, fields, change in cases:
        address = stage(env, fields)
        staged = bytearray(env.memory.read(address, layouts.SA_BYTES))
        if "auth" in change:
            staged[3] = change["auth"]
        if "cipher" in change:
            staged[2] = change["cipher"]
        if "key_size" in change:
            staged[4] = change["key_size"]
        if "blob_length" in change:
            staged[288:290] = change["blob_length"].to_bytes(2, "little")
        env.memory.write(address, bytes(staged))
        job = env.post(0, layouts.sa_descriptor(H.OP_SA_ADD, env.next_cookie(), fields.index, address))
        assert job.status == H.ST_MALFORMED, name
        jobs.append(job)
    wrong_key = sa_add(env, 0, hmac_sa(rng, 5506, hmac_spec.CIPHER_CBC, 4), wrap_key=bytes(32))
    good = [sa_add(env, 0, hmac_sa(rng, 5507 + auth, hmac_spec.CIPHER_NULL, auth)) for auth in AUTHS]
    assert wrong_key.status == H.ST_KEY_UNWRAP_FAIL
    expect_all(good)
    await run(env, (0,))
    env.finish()
