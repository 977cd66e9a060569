"""SA records for the HMAC algorithm pairs at the top level."""

import cocotb
from cryptography.hazmat.primitives.keywrap import aes_key_wrap_with_padding

from driver import inner_packet, sa_fields
from model import crypto, hmac_spec
from model.header import H
from top_esp import bring_up

AUTHS = {
    H.AUTH_SHA1_96: "SHA1_96",
    H.AUTH_SHA256_128: "SHA256_128",
    H.AUTH_SHA384_192: "SHA384_192",
    H.AUTH_SHA512_256: "SHA512_256",
}


def hmac_material(rng, aes_key, auth):
    """Staged key material: the AES field, then an HMAC key of the length RFC 4868 fixes."""
    hmac_key = bytes(rng.getrandbits(8) for _ in range(getattr(H, "HMAC_KEY_BYTES_" + AUTHS[auth])))
    return aes_key.ljust(H.AES_FIELD_BYTES, b"\0") + hmac_key


def staged(env, index, cipher, auth, key_bytes, material=None, **options):
    fields = sa_fields(env.rng, index, key_bytes=key_bytes, **options)
    fields.cipher, fields.auth = cipher, auth
    if cipher == H.CIPHER_NULL:
        fields.key_size = H.KEY_128
    if material is None:
        material = hmac_material(env.rng, fields.key if cipher != H.CIPHER_NULL else b"", auth)
    fields.blob = aes_key_wrap_with_padding(env.device_key, material)
    return fields


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def sa_add_algorithm_pairs(dut):
    """Every HMAC pair of the interface specification is added with its own key material, and
    its table record holds the sealed AES field and HMAC states of the model. Every pair outside
    the table is refused. One ESP job on each added SA runs against the model, and a GCM SA
    added behind them still carries packets."""
    env = await bring_up(dut, seed=131)
    model = hmac_spec.HmacModel(env.memory.read)
    model.sa_base = env.model.sa_base
    model.chacha_enabled = env.model.chacha_enabled
    model.load_device_key(env.model.device_key)
    env.model = model
    env.scoreboard.model = model
    added = []
    refused = []
    index = 9000

    # The specification's pairs, with the wrapped lengths its table gives. The AES key sizes
    # rotate over the pairs, so each cipher gets all three (the SA unit tests add every one).
    for cipher in (H.CIPHER_AES_CBC, H.CIPHER_AES_CTR, H.CIPHER_NULL):
        for auth, name in AUTHS.items():
            key_bytes = 16 if cipher == H.CIPHER_NULL else (16, 24, 32)[(cipher + auth) % 3]
            fields = staged(env, index, cipher, auth, key_bytes, inbound=index % 2 == 1)
            wrapped = getattr(H, "WRAPPED_BLOB_BYTES_" + name)
            assert len(fields.blob) == wrapped, (
                f"auth {name}: {len(fields.blob)} wrapped bytes, the header says {wrapped}")
            expected = env.sa_add(0, fields)
            assert expected.status == H.ST_SUCCESS, f"cipher {cipher} auth {name}: {expected.status}"
            added.append(fields)
            index += 1

    # Pairs outside the table
    gcm_key = bytes(32)
    outside = [
        (H.CIPHER_AES_GCM, auth, crypto.wrap_key(env.device_key, gcm_key)) for auth in AUTHS
    ] + [
        (cipher, H.AUTH_NONE, crypto.wrap_key(env.device_key, gcm_key))
        for cipher in (H.CIPHER_AES_CBC, H.CIPHER_AES_CTR, H.CIPHER_NULL)
    ] + [
        (H.CIPHER_AES_CBC, 5, aes_key_wrap_with_padding(env.device_key, bytes(96))),
        (5, H.AUTH_SHA256_128, aes_key_wrap_with_padding(env.device_key, bytes(64))),
    ]
    for cipher, auth, blob in outside:
        fields = sa_fields(env.rng, index)
        fields.cipher, fields.auth, fields.blob = cipher, auth, blob
        expected = env.sa_add(0, fields)
        assert expected.status == H.ST_MALFORMED, f"cipher {cipher} auth {auth} accepted"
        refused.append(index)
        index += 1
    await env.doorbell(0)
    await env.wait_done()

    # One job on each HMAC SA fills its entry
    jobs = []
    for fields in added:
        packet = inner_packet(env.rng, env.rng.randrange(40, 400))
        if fields.inbound:
            jobs.append(env.esp_in(0, fields.index, packet, slack=128))
        else:
            jobs.append(env.esp_out(0, fields.index, packet, slack=128))
    assert all(job.status == H.ST_SUCCESS for job, fields in zip(jobs, added) if not fields.inbound)

    good = sa_fields(env.rng, index)
    env.sa_add(0, good)
    for _ in range(4):
        env.esp_out(0, good.index, inner_packet(env.rng, env.rng.randrange(40, 1400)))
    await env.doorbell(0)
    await env.wait_done()

    for number in refused:
        raw = env.memory.read(env.model.sa_base + 512 * number, 512)
        assert not raw[0] & H.SA_FLAG_VALID, f"refused SA {number} is valid in the table"
    env.finish()
