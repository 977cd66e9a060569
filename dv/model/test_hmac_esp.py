"""HMAC ESP model: scapy's packets judged by the cryptography path, and the key material sizes."""

import hashlib
import hmac
import random

import pytest
from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

from model import crypto, hmac_esp, sha
from model.header import H
from model.hmac_esp import AUTHS, CIPHER_AES_CBC, CIPHER_AES_CTR, CIPHER_NULL

PAIRS = [(cipher, auth) for cipher in (CIPHER_AES_CBC, CIPHER_AES_CTR, CIPHER_NULL) for auth in AUTHS]


def make_sa(rng, cipher, auth, tunnel, esn, key_bytes=32):
    template = bytes(IP(src="192.0.2.1", dst="198.51.100.1", ttl=64, id=7))
    return {
        "cipher": cipher,
        "auth": auth,
        "key": rng.randbytes(key_bytes) if cipher != CIPHER_NULL else b"",
        "hmac_key": rng.randbytes(AUTHS[auth].key_bytes),
        "salt": rng.randbytes(4),
        "spi": rng.getrandbits(32) | 1,
        "tunnel": tunnel,
        "outer_ipv6": False,
        "template": template,
        "esn": esn,
    }


def inner(rng, size, version):
    if version == 4:
        header = IP(src="10.1.2.3", dst="10.4.5.6", ttl=9, id=rng.randrange(65536))
    else:
        header = IPv6(src="fd00::1", dst="fd00::2", hlim=9)
    return bytes(header / UDP(sport=1, dport=2) / Raw(rng.randbytes(size)))


def test_compression_against_hashlib():
    rng = random.Random(1)
    for alg in (sha.SHA1, sha.SHA256, sha.SHA384, sha.SHA512):
        for key_bytes in (1, 20, 64, 130):
            key = rng.randbytes(key_bytes)
            message = rng.randbytes(rng.randint(0, 300))
            inner_state, outer_state = sha.hmac_states(alg, key)
            # Finish the HMAC from the states with hashlib's padding rules applied by hand
            block = sha.BLOCK[alg]
            length_bytes = 16 if block == 128 else 8
            digest_bytes = hashlib.new(sha.NAMES[alg]).digest_size

            def finish(state, data, prefix):
                words = 8 if alg != sha.SHA1 else 5
                size = 8 if block == 128 else 4
                chain = [int.from_bytes(state[size * i:size * i + size], "big") for i in range(words)]
                padded = data + b"\x80"
                padded += b"\0" * ((-len(padded) - length_bytes) % block)
                padded += ((len(data) + prefix) * 8).to_bytes(length_bytes, "big")
                for start in range(0, len(padded), block):
                    chain = sha.compress(alg, chain, padded[start:start + block])
                return sha.serialize(alg, chain)[:digest_bytes]

            inner_digest = finish(inner_state, message, block)
            result = finish(outer_state, inner_digest, block)
            assert result == hmac.new(key, message, sha.NAMES[alg]).digest()


@pytest.mark.parametrize("cipher,auth", PAIRS)
def test_key_material_lengths(cipher, auth):
    """Wrapped and sealed blob lengths of the interface specification's table."""
    rng = random.Random(cipher * 10 + auth)
    device_key = rng.randbytes(32)
    aes_key = rng.randbytes(16) if cipher != CIPHER_NULL else b""
    hmac_key = rng.randbytes(AUTHS[auth].key_bytes)
    name = {1: "SHA1_96", 2: "SHA256_128", 3: "SHA384_192", 4: "SHA512_256"}[auth]
    wrapped = crypto.aes_key_wrap_with_padding(device_key, hmac_esp.staged_material(aes_key, auth, hmac_key))
    assert len(wrapped) == getattr(H, "WRAPPED_BLOB_BYTES_" + name)
    sealed = crypto.seal_key(device_key, 77, hmac_esp.sealed_material(aes_key, auth, hmac_key))
    assert len(sealed) == getattr(H, "SEALED_BLOB_BYTES_" + name)
    assert crypto.open_sealed(device_key, 77, sealed)[:32] == aes_key.ljust(32, b"\0")


@pytest.mark.parametrize("cipher,auth", PAIRS)
def test_round_trip_and_icv_errors(cipher, auth):
    rng = random.Random(100 + cipher * 10 + auth)
    for tunnel in (True, False):
        for esn in (False, True):
            sa = make_sa(rng, cipher, auth, tunnel, esn)
            for size in (0, 1, rng.randint(2, 1500)):
                packet = inner(rng, size, rng.choice((4, 6)) if tunnel else 4)
                seq = rng.getrandbits(64) if esn else rng.getrandbits(32)
                iv = rng.randbytes(16)
                encrypted = hmac_esp.encapsulate(sa, packet, seq, iv=iv)
                assert len(encrypted) == hmac_esp.outbound_length(sa, packet)
                result = hmac_esp.decapsulate(sa, encrypted, H, high=seq >> 32)
                assert result.status == H.ST_SUCCESS and result.output == packet
                assert result.seq_low == seq & 0xFFFFFFFF

                # A one-bit error in each ICV byte, and a wrong high word with ESN
                icv_start = len(encrypted) - AUTHS[auth].icv_bytes
                for position in range(icv_start, len(encrypted)):
                    damaged = bytearray(encrypted)
                    damaged[position] ^= 1 << rng.randrange(8)
                    assert hmac_esp.decapsulate(sa, bytes(damaged), H, high=seq >> 32).status == \
                        H.ST_ICV_MISMATCH
                if esn:
                    wrong = hmac_esp.decapsulate(sa, encrypted, H, high=(seq >> 32) ^ 1)
                    assert wrong.status == H.ST_ICV_MISMATCH
