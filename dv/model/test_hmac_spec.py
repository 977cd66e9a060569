"""AES-CBC, AES-CTR and NULL ESP with HMAC against scapy."""

import random

import pytest
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

from model import crypto, hmac_spec
from model.header import H


def make_sa(rng, cipher, auth, tunnel, esn):
    return {
        "spi": rng.getrandbits(32),
        "key": rng.randbytes(rng.choice((16, 24, 32))),
        "auth_key": rng.randbytes(hmac_spec.AUTHS[auth][3]),
        "salt": rng.randbytes(4),
        "tunnel": tunnel,
        "outer_ipv6": False,
        "template": bytes(IP(src="192.0.2.1", dst="192.0.2.2", ttl=9)),
        "esn": esn,
        "cipher": cipher,
        "auth": auth,
    }


@pytest.mark.parametrize("cipher", [hmac_spec.CIPHER_NULL, hmac_spec.CIPHER_CBC, hmac_spec.CIPHER_CTR])
@pytest.mark.parametrize("auth", sorted(hmac_spec.AUTHS))
def test_against_scapy(cipher, auth):
    rng = random.Random(cipher * 10 + auth)
    for tunnel in (True, False):
        for esn in (False, True):
            sa = make_sa(rng, cipher, auth, tunnel, esn)
            for payload_length in (0, 1, 13, 14, 15, 16, 17, 63, 64, rng.randrange(65, 1500)):
                header = IP(src="10.0.0.1", dst="10.0.0.2", proto=17) if rng.random() < 0.5 else IPv6(nh=17)
                inner = bytes(header / Raw(rng.randbytes(payload_length))) if payload_length else bytes(header)
                seq = rng.getrandbits(64) if esn else rng.randrange(1, 2**32)
                iv = rng.randbytes(16) if cipher == hmac_spec.CIPHER_CBC else None
                packet = hmac_spec.encapsulate(sa, inner, seq, iv)
                assert len(packet) == hmac_spec.outbound_length(sa, inner)
                result = hmac_spec.decapsulate(sa, packet, H, high=seq >> 32)
                assert result.status == H.ST_SUCCESS
                if tunnel:
                    assert result.output == inner
                damaged = bytearray(packet)
                damaged[-1 - rng.randrange(hmac_spec.icv_bytes(sa))] ^= 1
                assert hmac_spec.decapsulate(sa, bytes(damaged), H, high=seq >> 32).status == H.ST_ICV_MISMATCH
                if esn:
                    assert hmac_spec.decapsulate(sa, packet, H, high=(seq >> 32) ^ 1).status == H.ST_ICV_MISMATCH
