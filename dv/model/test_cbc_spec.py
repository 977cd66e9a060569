"""CBC and CTR HMAC model pieces used by the top-level CBC cases."""

import random

from scapy.layers.inet import IP
from scapy.packet import Raw

from model import crypto, drbg_iv, hmac_spec, layouts
from model.drbg import CtrDrbg
from model.header import H


def make_sa(rng, cipher, auth, esn=False):
    return {
        "spi": rng.getrandbits(32),
        "key": rng.randbytes(rng.choice((16, 24, 32))),
        "auth_key": rng.randbytes(hmac_spec.AUTHS[auth][3]),
        "salt": rng.randbytes(4),
        "tunnel": True,
        "outer_ipv6": False,
        "template": bytes(IP(src="192.0.2.1", dst="192.0.2.2", ttl=9)),
        "esn": esn,
        "cipher": cipher,
        "auth": auth,
    }


def inner(rng, payload_length):
    return bytes(IP(src="10.0.0.1", dst="10.0.0.2", proto=99) / Raw(rng.randbytes(payload_length)))


def test_padding_rules():
    rng = random.Random(11)
    sa = make_sa(rng, hmac_spec.CIPHER_CBC, 2)
    packet = inner(rng, 30)
    good = hmac_spec.trailer(sa, len(packet), 4)
    assert hmac_spec.tunnel_packet_with_trailer(sa, packet, good, 7, bytes(16)) == hmac_spec.encapsulate(sa, packet, 7, bytes(16))

    wrong_byte = bytearray(good)
    wrong_byte[1] ^= 0x40
    longest = bytes(range(1, 256)) + bytes([255, 4])
    too_long = bytes(range(1, len(good) - 1)) + bytes([len(packet) + len(good) - 1, 4])
    cases = [(bytes(wrong_byte), H.ST_BAD_PADDING), (too_long, H.ST_BAD_PADDING)]
    filler = inner(rng, 30 + (-(len(packet) + len(longest)) % 16))
    for tail, status in cases:
        forged = hmac_spec.tunnel_packet_with_trailer(sa, packet, tail, 7, bytes(16))
        assert hmac_spec.decapsulate(sa, forged, H).status == status
    forged = hmac_spec.tunnel_packet_with_trailer(sa, filler, longest, 7, bytes(16))
    result = hmac_spec.decapsulate(sa, forged, H)
    assert result.status == H.ST_SUCCESS and result.output == filler


def test_untruncated_icv():
    rng = random.Random(12)
    for auth in hmac_spec.AUTHS:
        sa = make_sa(rng, hmac_spec.CIPHER_CTR, auth, esn=True)
        seq = 5 << 32 | 9
        packet = hmac_spec.encapsulate(sa, inner(rng, 50), seq)
        digest = hmac_spec.full_digest(sa, packet, seq)
        assert packet.endswith(digest[: hmac_spec.icv_bytes(sa)])
        assert hmac_spec.with_icv(sa, packet, digest[: hmac_spec.icv_bytes(sa)]) == packet
        long_icv = hmac_spec.with_icv(sa, packet, digest)
        assert len(long_icv) == len(packet) - hmac_spec.icv_bytes(sa) + len(digest)
        assert hmac_spec.decapsulate(sa, long_icv, H, high=5).status == H.ST_ICV_MISMATCH


def test_drbg_ivs_explained():
    rng = random.Random(13)
    drbg = CtrDrbg(rng.randbytes(4000), 1024)
    drbg.instantiate(rng.randbytes(32))
    blocks = drbg_iv.output_blocks(drbg, 8, 40)
    taken = [blocks[k] for k in (1, 2, 3, 5, 9, 17, 30)]
    assert drbg_iv.explain(drbg, taken) == (8, [1, 2, 3, 5, 9, 17, 30])
    assert drbg_iv.explain(drbg, taken + [taken[0]]) is None
    assert drbg_iv.explain(drbg, taken + [rng.randbytes(16)]) is None
    # the first request is the same for every size, later ones are not
    single = drbg_iv.output_blocks(drbg, 1, 4)
    assert single[0] == blocks[0] and single[1] != blocks[1]


class FlatMemory:
    def __init__(self):
        self.data = {}

    def write(self, address, raw):
        for offset, value in enumerate(raw):
            self.data[address + offset] = value

    def read(self, address, length):
        return bytes(self.data.get(address + offset, 0) for offset in range(length))


def test_iv_drbg_outbound():
    """An IV_DRBG job is judged around the IV found in its output, and fails while the DRBG
    gives no random words."""
    rng = random.Random(14)
    memory = FlatMemory()
    model = hmac_spec.HmacModel(memory.read)
    model.sa_base = 0x4000_0000
    model.load_device_key(rng.randbytes(32))
    fields = hmac_spec.HmacSaFields(index=5, key=rng.randbytes(32), salt=rng.randbytes(4), spi=0x1234, cipher=hmac_spec.CIPHER_CBC,
                                    auth=2, auth_key=rng.randbytes(32), template=bytes(IP(src="192.0.2.1", dst="192.0.2.2")))
    model.install(fields)
    packet = inner(rng, 100)
    memory.write(0x1000, packet)

    def post(cookie):
        desc = layouts.esp_descriptor(H.OP_ESP_OUT, cookie, 5, len(packet), 0x1000, 0x8000 + 0x1000 * cookie, 400,
                                      flags=H.DESC_FLAG_IV_DRBG, iv=bytes(16))
        return model.submit(0, cookie, desc, model.sa_base)

    assert post(1).status == H.ST_FAULT_CHECK
    model.drbg_usable = True
    expected = post(2)
    assert expected.status == H.ST_SUCCESS and expected.dst == [(0x8000 + 0x2000, expected.out_len)]
    iv = rng.randbytes(16)
    memory.write(0xA000, hmac_spec.encapsulate(fields.as_dict(), packet, 2, iv))
    assert expected.packet_for_seq(2) == memory.read(0xA000, expected.out_len)
    memory.write(0xA000 + 28, bytes(16))
    assert expected.packet_for_seq(2) != hmac_spec.encapsulate(fields.as_dict(), packet, 2, iv)

    # while the entropy port is dry the word may be good or a fault word
    model.drbg_starving = True
    either = post(3)
    assert [candidate.status for candidate in either.candidates] == [H.ST_SUCCESS, H.ST_FAULT_CHECK]
    assert either.candidates[0].out_len == expected.out_len and either.candidates[1].out_len == 0
    assert either.seq == 3 and not post(4).exact_seq


def test_cbc_off_blocks_malformed():
    """Inbound CBC ciphertext that is not whole blocks fails at dispatch, whatever its ICV."""
    rng = random.Random(15)
    memory = FlatMemory()
    model = hmac_spec.HmacModel(memory.read)
    model.sa_base = 0x4000_0000
    model.load_device_key(rng.randbytes(32))
    fields = hmac_spec.HmacSaFields(index=6, key=rng.randbytes(16), salt=rng.randbytes(4), spi=0x99, cipher=hmac_spec.CIPHER_CBC,
                                    auth=1, auth_key=rng.randbytes(20), inbound=True, replay=True,
                                    template=bytes(IP(src="192.0.2.1", dst="192.0.2.2")))
    model.install(fields)
    for cookie, change in enumerate((5, -4, 1, 0)):
        if change:
            packet = hmac_spec.cbc_off_blocks(fields.as_dict(), inner(rng, 50), 7, rng.randbytes(16), change)
        else:
            packet = hmac_spec.encapsulate(fields.as_dict(), inner(rng, 50), 7, rng.randbytes(16))
        address = 0x1000 * (cookie + 1)
        memory.write(address, packet)
        desc = layouts.esp_descriptor(H.OP_ESP_IN, cookie, 6, len(packet), address, 0x80000, 400)
        expected = model.submit(0, cookie, desc, model.sa_base)
        assert expected.status == (H.ST_SUCCESS if change == 0 else H.ST_MALFORMED), change
        assert (expected.replay_job is None) == (change != 0)
