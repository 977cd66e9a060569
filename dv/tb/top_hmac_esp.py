"""NULL, AES-CTR and inbound AES-CBC encryption with HMAC at the top level, against the HMAC
job-level model and scapy."""

import cocotb

from model import crypto, hmac_esp, hmac_spec
from model.header import H
from top_esp import add_sas
from driver import inner_packet, sa_fields
from top_spec_hmac import AUTHS, add_hmac_sas, esp_job, expect_all, hmac_env, hmac_sa, ip_packet, peer, run


def scapy_agrees(fields, packet, seq):
    """The model's packet must be the one scapy builds from the same SA."""
    sa = fields.as_dict()
    mine = hmac_esp.encapsulate(dict(sa, hmac_key=fields.auth_key), packet, seq)
    assert mine == peer(fields, packet, seq), f"SA {fields.index}: model and scapy differ"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def null_every_hmac(dut):
    """NULL with each HMAC both ways, tunnel and transport, ESN on and off, payloads of 0 to
    1,500 bytes, scatter-gather on both sides."""
    env = await hmac_env(dut, seed=711, rings=(0, 1, 2))
    rng = env.rng
    outbound, inbound = [], []
    for offset, auth in enumerate(AUTHS):
        options = dict(tunnel=offset % 2 == 0, outer_ipv6=offset == 2, esn=offset % 3 == 1)
        outbound.append(hmac_sa(rng, 7001 + offset, hmac_spec.CIPHER_NULL, auth, **options))
        inbound.append(hmac_sa(rng, 7101 + offset, hmac_spec.CIPHER_NULL, auth, inbound=True,
                               replay=True, **options))
    expect_all(await add_hmac_sas(env, 0, outbound + inbound))

    jobs = []
    for out_sa, in_sa in zip(outbound, inbound):
        for seq, length in enumerate((0, rng.randrange(1, 64), rng.randrange(64, 1501)), start=1):
            pieces = rng.randrange(1, 5)
            packet = ip_packet(rng, rng.choice((4, 6)), length)
            jobs.append(esp_job(env, 1, H.OP_ESP_OUT, out_sa.index, packet, src_pieces=pieces,
                                dst_pieces=5 - pieces))
            packet = ip_packet(rng, rng.choice((4, 6)), length)
            scapy_agrees(in_sa, packet, seq)
            jobs.append(esp_job(env, 2, H.OP_ESP_IN, in_sa.index, peer(in_sa, packet, seq),
                                src_pieces=5 - pieces, dst_pieces=pieces))
    expect_all(jobs)
    await run(env, (1, 2))
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def null_icv_error_each_byte(dut):
    """A one-bit error in every ICV byte of each HMAC completes with ICV mismatch and leaves the
    window as it was, so the genuine packets of the same numbers pass afterwards."""
    env = await hmac_env(dut, seed=712, rings=(0, 1))
    rng = env.rng
    sa_list = [hmac_sa(rng, 7201 + offset, hmac_spec.CIPHER_NULL, auth, inbound=True, replay=True,
                       esn=offset % 2 == 1) for offset, auth in enumerate(AUTHS)]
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
            genuine.append(esp_job(env, 1, H.OP_ESP_IN, fields.index,
                                   peer(fields, inner_packet(rng, 150), 10 + position)))
    expect_all(genuine)
    await run(env, (1,))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def null_beside_gcm(dut):
    """NULL with HMAC-SHA-256 on two rings and AES-GCM on two others, every record checked."""
    rings = (0, 1, 2, 3)
    env = await hmac_env(dut, seed=713, rings=rings)
    rng = env.rng
    null_out = hmac_sa(rng, 7301, hmac_spec.CIPHER_NULL, 2, esn=True)
    null_in = hmac_sa(rng, 7302, hmac_spec.CIPHER_NULL, 2, inbound=True, replay=True)
    gcm_out = sa_fields(rng, 7303, esn=True)
    gcm_in = sa_fields(rng, 7304, inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, [null_out, null_in]))
    await add_sas(env, 0, [gcm_out, gcm_in])

    jobs = []
    for seq in range(1, 17):
        size = rng.randrange(64, 1501)
        jobs.append(esp_job(env, 0, H.OP_ESP_OUT, 7301, inner_packet(rng, size)))
        jobs.append(esp_job(env, 1, H.OP_ESP_IN, 7302, peer(null_in, inner_packet(rng, size), seq)))
        jobs.append(env.esp_out(2, 7303, inner_packet(rng, size), slack=128))
        jobs.append(env.esp_in(3, 7304, crypto.encapsulate(gcm_in.as_dict(), inner_packet(rng, size), seq)))
    expect_all(jobs)
    await run(env, rings)
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ctr_every_hmac(dut):
    """AES-CTR with each HMAC both ways, tunnel and transport, IPv4 and IPv6, ESN on and off,
    every key size, a one-bit ICV error on each inbound SA, and AES-GCM on another ring."""
    rings = (0, 1, 2, 3)
    env = await hmac_env(dut, seed=714, rings=rings)
    rng = env.rng
    outbound, inbound = [], []
    for offset, auth in enumerate(AUTHS):
        options = dict(tunnel=offset % 2 == 0, outer_ipv6=offset == 2, esn=offset % 3 == 1,
                       key_bytes=(16, 24, 32, 32)[offset])
        outbound.append(hmac_sa(rng, 7401 + offset, hmac_spec.CIPHER_CTR, auth, **options))
        inbound.append(hmac_sa(rng, 7411 + offset, hmac_spec.CIPHER_CTR, auth, inbound=True,
                               replay=True, **options))
    gcm_out = sa_fields(rng, 7421, esn=True)
    expect_all(await add_hmac_sas(env, 0, outbound + inbound))
    await add_sas(env, 0, [gcm_out])

    jobs, forged = [], []
    for out_sa, in_sa in zip(outbound, inbound):
        for seq, length in enumerate((0, rng.randrange(1, 64), rng.randrange(64, 1501)), start=1):
            packet = ip_packet(rng, rng.choice((4, 6)), length)
            jobs.append(esp_job(env, 1, H.OP_ESP_OUT, out_sa.index, packet))
            packet = ip_packet(rng, rng.choice((4, 6)), length)
            scapy_agrees(in_sa, packet, seq)
            jobs.append(esp_job(env, 2, H.OP_ESP_IN, in_sa.index, peer(in_sa, packet, seq)))
        icv = hmac_spec.AUTHS[in_sa.auth][2]
        packet = bytearray(peer(in_sa, inner_packet(rng, 200), 4))
        packet[len(packet) - 1 - rng.randrange(icv)] ^= 1 << rng.randrange(8)
        forged.append(esp_job(env, 2, H.OP_ESP_IN, in_sa.index, bytes(packet)))
    for _ in range(8):
        jobs.append(env.esp_out(3, 7421, inner_packet(rng, rng.randrange(64, 1501)), slack=128))
    expect_all(jobs)
    expect_all(forged, H.ST_ICV_MISMATCH)
    await run(env, rings[1:])
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def cbc_inbound_every_hmac(dut):
    """Inbound AES-CBC with each HMAC, tunnel and transport, IPv4 and IPv6, ESN on and off,
    every key size, a one-bit ICV error on each SA, beside AES-GCM on another ring."""
    rings = (0, 1, 2)
    env = await hmac_env(dut, seed=715, rings=rings)
    rng = env.rng
    sa_list = []
    for offset, auth in enumerate(AUTHS):
        sa_list.append(hmac_sa(rng, 7501 + offset, hmac_spec.CIPHER_CBC, auth, inbound=True,
                               replay=True, tunnel=offset % 2 == 0, outer_ipv6=offset == 2,
                               esn=offset % 3 == 1, key_bytes=(16, 24, 32, 32)[offset]))
    gcm_in = sa_fields(rng, 7511, inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, sa_list))
    await add_sas(env, 0, [gcm_in])

    jobs, forged = [], []
    for fields in sa_list:
        for seq, length in enumerate((0, rng.randrange(1, 64), rng.randrange(64, 1501)), start=1):
            packet = ip_packet(rng, rng.choice((4, 6)), length)
            jobs.append(esp_job(env, 1, H.OP_ESP_IN, fields.index,
                                peer(fields, packet, seq, rng.randbytes(16))))
        icv = hmac_spec.AUTHS[fields.auth][2]
        packet = bytearray(peer(fields, inner_packet(rng, 200), 4, rng.randbytes(16)))
        packet[len(packet) - 1 - rng.randrange(icv)] ^= 1 << rng.randrange(8)
        forged.append(esp_job(env, 1, H.OP_ESP_IN, fields.index, bytes(packet)))
    for seq in range(1, 9):
        packet = crypto.encapsulate(gcm_in.as_dict(), inner_packet(rng, rng.randrange(64, 1501)), seq)
        jobs.append(env.esp_in(2, 7511, packet))
    expect_all(jobs)
    expect_all(forged, H.ST_ICV_MISMATCH)
    await run(env, rings[1:])
    env.finish()
