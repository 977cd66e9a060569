"""ESP with AES-CBC, AES-CTR or NULL encryption and HMAC, built from the RFCs and checked with scapy."""

import hmac
import struct

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.ipsec import ESP, SecurityAssociation

from . import crypto

CIPHER_NULL = 0
CIPHER_CBC = 2
CIPHER_CTR = 3

# auth code: (scapy name, hashlib name, ICV bytes, key bytes of RFC 2404 and RFC 4868)
AUTHS = {
    1: ("HMAC-SHA1-96", "sha1", 12, 20),
    2: ("SHA2-256-128", "sha256", 16, 32),
    3: ("SHA2-384-192", "sha384", 24, 48),
    4: ("SHA2-512-256", "sha512", 32, 64),
}
SCAPY_CIPHERS = {CIPHER_NULL: "NULL", CIPHER_CBC: "AES-CBC", CIPHER_CTR: "AES-CTR"}
IV_BYTES = {CIPHER_NULL: 0, CIPHER_CBC: 16, CIPHER_CTR: 8}
ALIGNMENT = {CIPHER_NULL: 4, CIPHER_CBC: 16, CIPHER_CTR: 4}


class ModelMismatch(AssertionError):
    """Our packet and scapy's differ, so neither can be used as the expected value."""


def icv_bytes(sa):
    return AUTHS[sa["auth"]][2]


def default_iv(sa, seq):
    """The CTR IV is the sequence number. A CBC IV has to be given."""
    return seq.to_bytes(8, "big") if sa["cipher"] == CIPHER_CTR else b""


def keystream_cipher(sa, iv):
    if sa["cipher"] == CIPHER_CBC:
        return Cipher(algorithms.AES(sa["key"]), modes.CBC(iv))
    counter = sa["salt"] + iv + (1).to_bytes(4, "big")
    return Cipher(algorithms.AES(sa["key"]), modes.CTR(counter))


def integrity(sa, covered, seq):
    """Truncated HMAC over SPI to the end of the ciphertext, with the high word after it for ESN."""
    _, digest, length, _ = AUTHS[sa["auth"]]
    if sa["esn"]:
        covered += (seq >> 32).to_bytes(4, "big")
    return hmac.new(sa["auth_key"], covered, digest).digest()[:length]


def seal(sa, payload, next_header, seq, iv=None):
    iv = default_iv(sa, seq) if iv is None else iv
    assert len(iv) == IV_BYTES[sa["cipher"]]
    pad_length = -(len(payload) + 2) % ALIGNMENT[sa["cipher"]]
    plain = payload + bytes(range(1, pad_length + 1)) + bytes([pad_length, next_header])
    if sa["cipher"] == CIPHER_NULL:
        body = plain
    else:
        encryptor = keystream_cipher(sa, iv).encryptor()
        body = encryptor.update(plain) + encryptor.finalize()
    covered = struct.pack("!II", sa["spi"], seq & 0xFFFFFFFF) + iv + body
    return covered + integrity(sa, covered, seq)


def own_encapsulate(sa, packet, seq, iv=None):
    from .aead import outer_header

    if sa["tunnel"]:
        template = sa["template"][: 40 if sa["outer_ipv6"] else 20]
        next_header = crypto.PROTO_IPV4 if packet[0] >> 4 == 4 else crypto.PROTO_IPV6
        esp = seal(sa, packet, next_header, seq, iv)
        return outer_header(template, len(esp)) + esp
    header_length = crypto.ip_header_length(packet)
    next_header = packet[9] if packet[0] >> 4 == 4 else packet[6]
    esp = seal(sa, packet[header_length:], next_header, seq, iv)
    return outer_header(packet[:header_length], len(esp)) + esp


def association(sa, seq, tunnel_header):
    key = sa["key"] + sa["salt"] if sa["cipher"] == CIPHER_CTR else sa["key"]
    return SecurityAssociation(
        ESP,
        spi=sa["spi"],
        seq_num=seq & 0xFFFFFFFF,
        crypt_algo=SCAPY_CIPHERS[sa["cipher"]],
        crypt_key=key if sa["cipher"] != CIPHER_NULL else None,
        auth_algo=AUTHS[sa["auth"]][0],
        auth_key=sa["auth_key"],
        tunnel_header=tunnel_header,
        esn_en=sa["esn"],
        esn=seq >> 32,
    )


def scapy_encapsulate(sa, packet, seq, iv=None):
    iv = default_iv(sa, seq) if iv is None else iv
    tunnel_header = None
    if sa["tunnel"]:
        template = sa["template"]
        tunnel_header = IPv6(template[:40]) if sa["outer_ipv6"] else IP(template[:20])
    encrypted = association(sa, seq, tunnel_header).encrypt(
        crypto.parse_ip(packet), seq_num=seq & 0xFFFFFFFF, iv=iv or None, esn_en=sa["esn"], esn=seq >> 32
    )
    return bytes(encrypted)


def encapsulate(sa, packet, seq, iv=None):
    """The ESP packet for packet under sa with the 64-bit number seq (and the CBC IV iv)."""
    ours = own_encapsulate(sa, packet, seq, iv)
    theirs = scapy_encapsulate(sa, packet, seq, iv)
    if ours != theirs:
        position = next((i for i, (a, b) in enumerate(zip(ours, theirs)) if a != b), min(len(ours), len(theirs)))
        raise ModelMismatch(f"HMAC ESP packet for seq 0x{seq:x} differs from scapy's at byte {position}")
    return ours


def outbound_length(sa, packet):
    header = (40 if sa["outer_ipv6"] else 20) if sa["tunnel"] else crypto.ip_header_length(packet)
    payload = len(packet) if sa["tunnel"] else len(packet) - header
    padded = payload + 2
    padded += -padded % ALIGNMENT[sa["cipher"]]
    return header + crypto.ESP_HEADER_BYTES + IV_BYTES[sa["cipher"]] + padded + icv_bytes(sa)


def decapsulate(sa, packet, status_codes, high=0):
    """Inbound result: the ICV first, then the padding, as the commit checks them."""
    header_length = crypto.ip_header_length(packet)
    minimum = crypto.ESP_HEADER_BYTES + IV_BYTES[sa["cipher"]] + 2 + icv_bytes(sa)
    if header_length is None or len(packet) < header_length + minimum:
        return crypto.InboundResult(status_codes.ST_MALFORMED)
    protocol = packet[9] if packet[0] >> 4 == 4 else packet[6]
    spi, seq_low = struct.unpack_from("!II", packet, header_length)
    if protocol != crypto.PROTO_ESP or spi != sa["spi"]:
        return crypto.InboundResult(status_codes.ST_MALFORMED, seq_low=seq_low)
    esp = packet[header_length:]
    covered, icv = esp[: -icv_bytes(sa)], esp[-icv_bytes(sa) :]
    if not hmac.compare_digest(integrity(sa, covered, high << 32 | seq_low), icv):
        return crypto.InboundResult(status_codes.ST_ICV_MISMATCH, seq_low=seq_low)

    iv_length = IV_BYTES[sa["cipher"]]
    iv = covered[8 : 8 + iv_length]
    body = covered[8 + iv_length :]
    if sa["cipher"] == CIPHER_CBC and len(body) % 16:
        return crypto.InboundResult(status_codes.ST_MALFORMED, seq_low=seq_low)
    if sa["cipher"] == CIPHER_NULL:
        plain = body
    else:
        decryptor = keystream_cipher(sa, iv).decryptor()
        plain = decryptor.update(body) + decryptor.finalize()
    pad_length, next_header = plain[-2], plain[-1]
    payload_length = len(plain) - 2 - pad_length
    if payload_length < 0 or plain[payload_length:-2] != bytes(range(1, pad_length + 1)):
        return crypto.InboundResult(status_codes.ST_BAD_PADDING, seq_low=seq_low)
    payload = plain[:payload_length]
    if sa["tunnel"]:
        return crypto.InboundResult(status_codes.ST_SUCCESS, payload, seq_low)

    from .aead import restored_header

    return crypto.InboundResult(status_codes.ST_SUCCESS, restored_header(packet[:header_length], next_header, len(payload)) + payload, seq_low)
