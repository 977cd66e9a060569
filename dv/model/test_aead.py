"""ChaCha20-Poly1305 ESP model against scapy, both directions."""

import random

import pytest
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

from model import aead, crypto
from model.header import H


def make_sa(rng, tunnel, outer_ipv6, esn):
    template = bytes(IPv6(src="fd00::1", dst="fd00::2", hlim=9)) if outer_ipv6 else bytes(IP(src="192.0.2.1", dst="192.0.2.2", ttl=9, id=77))
    return {
        "spi": rng.getrandbits(32),
        "key": rng.randbytes(32),
        "salt": rng.randbytes(4),
        "tunnel": tunnel,
        "outer_ipv6": outer_ipv6,
        "template": template,
        "esn": esn,
        "cipher": aead.CIPHER_CHACHA,
    }


def make_packet(rng, version, payload_length):
    body = Raw(rng.randbytes(payload_length)) if payload_length else None
    header = IP(src="10.0.0.1", dst="10.0.0.2", proto=253, id=rng.getrandbits(16)) if version == 4 else IPv6(src="2001:db8::1", dst="2001:db8::2", nh=253)
    return bytes(header / body) if body else bytes(header)


@pytest.mark.parametrize("tunnel,outer_ipv6", [(True, False), (True, True), (False, False)])
@pytest.mark.parametrize("esn", [False, True])
def test_round_trip(tunnel, outer_ipv6, esn):
    rng = random.Random(hash((tunnel, outer_ipv6, esn)) & 0xFFFF)
    sa = make_sa(rng, tunnel, outer_ipv6, esn)
    for payload_length in list(range(65)) + [rng.randrange(65, 1500) for _ in range(8)] + [1480]:
        version = rng.choice((4, 6))
        inner = make_packet(rng, version, payload_length)
        seq = rng.choice((1, 2**32 - 1, 2**32, 2**32 + 5, rng.getrandbits(64))) if esn else rng.randrange(1, 2**32)
        packet = crypto.encapsulate(sa, inner, seq)
        assert len(packet) == crypto.outbound_length(sa, inner)
        result = crypto.decapsulate(sa, packet, H, high=seq >> 32)
        assert result.status == H.ST_SUCCESS
        assert result.output == aead.scapy_decapsulate(sa, packet, seq)
        if tunnel:
            assert result.output == inner
        else:
            assert result.output[crypto.ip_header_length(inner):] == inner[crypto.ip_header_length(inner):]


def test_icv_and_high_word():
    rng = random.Random(5)
    sa = make_sa(rng, True, False, True)
    inner = make_packet(rng, 4, 100)
    seq = 2**32 + 3
    packet = crypto.encapsulate(sa, inner, seq)
    for position in range(1, 17):
        damaged = bytearray(packet)
        damaged[-position] ^= 0x01
        assert crypto.decapsulate(sa, bytes(damaged), H, high=1).status == H.ST_ICV_MISMATCH
    assert crypto.decapsulate(sa, packet, H, high=0).status == H.ST_ICV_MISMATCH
    assert crypto.decapsulate(sa, packet, H, high=1).status == H.ST_SUCCESS
