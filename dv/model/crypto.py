"""Key handling and ESP packets from the cryptography package and scapy."""

import struct

from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM, AESSIV, ChaCha20Poly1305
from cryptography.hazmat.primitives.keywrap import (
    InvalidUnwrap,
    aes_key_unwrap_with_padding,
    aes_key_wrap_with_padding,
)
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.ipsec import ESP, SecurityAssociation

from . import choices

KEY_BYTES = {0: 16, 1: 24, 2: 32}
KEY_MATERIAL_BYTES = 32
ICV_BYTES = 16
ESP_HEADER_BYTES = 8
IV_BYTES = 8
PROTO_ESP = 50
PROTO_IPV4 = 4
PROTO_IPV6 = 41
CIPHER_CHACHA = 4


def scapy_algorithm(sa):
    return "CHACHA20-POLY1305" if sa.get("cipher") == CIPHER_CHACHA else "AES-GCM"


def aead(sa):
    """AES-GCM (RFC 4106) or ChaCha20-Poly1305 (RFC 7634) with the SA's key."""
    return ChaCha20Poly1305(sa["key"]) if sa.get("cipher") == CIPHER_CHACHA else AESGCM(sa["key"])


# keys
def wrap_key(device_key, key):
    material = key + bytes(KEY_MATERIAL_BYTES - len(key))
    return aes_key_wrap_with_padding(device_key, material)


def unwrap_key(device_key, blob):
    """Key material, or None when the integrity check fails."""
    try:
        return aes_key_unwrap_with_padding(device_key, blob)
    except InvalidUnwrap:
        return None


def table_key(device_key):
    encryptor = Cipher(algorithms.AES(device_key), modes.ECB()).encryptor()
    blocks = b"".join(value.to_bytes(16, "big") for value in (1, 2, 3, 4))
    return encryptor.update(blocks) + encryptor.finalize()


def seal_key(device_key, sa_index, material):
    return AESSIV(table_key(device_key)).encrypt(material, [sa_index.to_bytes(4, "little")])


def open_sealed(device_key, sa_index, blob):
    try:
        return AESSIV(table_key(device_key)).decrypt(blob, [sa_index.to_bytes(4, "little")])
    except InvalidTag:
        return None


# IP helpers
def ip_header_length(packet):
    version = packet[0] >> 4
    if version == 4:
        return (packet[0] & 0x0F) * 4
    if version == 6:
        return 40
    return None


def ipv4_checksum(header):
    header = bytearray(header)
    header[10:12] = b"\x00\x00"
    total = sum(struct.unpack(f"!{len(header) // 2}H", bytes(header)))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


def parse_ip(packet):
    version = packet[0] >> 4
    return IP(packet) if version == 4 else IPv6(packet)


# outbound
def encapsulate(sa, packet, seq):
    """ESP packet for packet under sa (dict of SA fields) with the 64-bit number seq."""
    from . import aead as chacha_model

    if chacha_model.is_chacha(sa):
        return chacha_model.encapsulate(sa, packet, seq)
    low = seq & 0xFFFFFFFF
    high = seq >> 32
    tunnel_header = None
    if sa["tunnel"]:
        template = sa["template"]
        tunnel_header = IPv6(template[:40]) if sa["outer_ipv6"] else IP(template[:20])
    association = SecurityAssociation(
        ESP,
        spi=sa["spi"],
        seq_num=low,
        crypt_algo=scapy_algorithm(sa),
        crypt_key=sa["key"] + sa["salt"],
        tunnel_header=tunnel_header,
        esn_en=sa["esn"],
        esn=high,
    )
    inner = parse_ip(packet)
    encrypted = association.encrypt(inner, seq_num=low, iv=seq.to_bytes(8, "big"), esn_en=sa["esn"], esn=high)
    return bytes(encrypted)


def outbound_length(sa, packet):
    header = (40 if sa["outer_ipv6"] else 20) if sa["tunnel"] else ip_header_length(packet)
    payload = len(packet) if sa["tunnel"] else len(packet) - header
    padded = payload + 2
    padded += -padded % 4
    return header + ESP_HEADER_BYTES + IV_BYTES + padded + ICV_BYTES


# inbound
class InboundResult:
    def __init__(self, status, output=b"", seq_low=None):
        self.status = status
        self.output = output
        self.seq_low = seq_low


def inbound_header(sa, packet, status_codes):
    """(status, low sequence word) from the outer header and ESP header of an inbound packet.

    The status is success when the packet parses and its SPI is the SA's."""
    header_length = ip_header_length(packet)
    minimum = ESP_HEADER_BYTES + IV_BYTES + ICV_BYTES + 2
    if sa.get("auth"):
        from . import hmac_esp

        minimum = (ESP_HEADER_BYTES + hmac_esp.IV_BYTES[sa["cipher"]] + 2
                   + hmac_esp.AUTHS[sa["auth"]].icv_bytes)
    if header_length is None or len(packet) < header_length + minimum:
        return status_codes.ST_MALFORMED, None
    version = packet[0] >> 4
    protocol = packet[9] if version == 4 else packet[6]
    if protocol != PROTO_ESP:
        return status_codes.ST_MALFORMED, None
    spi, seq_low = struct.unpack_from("!II", packet, header_length)
    if spi != sa["spi"]:
        return status_codes.ST_MALFORMED, seq_low
    return status_codes.ST_SUCCESS, seq_low


def decapsulate(sa, packet, status_codes, high=0):
    """Inbound processing of packet (outer header included) as the block must do it.

    high is the inferred high sequence word, used in the associated data of ESN SAs."""
    from . import aead as chacha_model
    from . import hmac_spec

    if sa.get("auth"):
        return hmac_spec.decapsulate(sa, packet, status_codes, high)
    if chacha_model.is_chacha(sa):
        return chacha_model.decapsulate(sa, packet, status_codes, high)
    status, seq_low = inbound_header(sa, packet, status_codes)
    if status != status_codes.ST_SUCCESS:
        return InboundResult(status, seq_low=seq_low)
    header_length = ip_header_length(packet)
    version = packet[0] >> 4
    esp = packet[header_length:]
    iv = esp[8:16]
    body = esp[16:]
    aad = esp[:8]
    if choices.INBOUND_AAD_ESN and sa["esn"]:
        aad = esp[:4] + high.to_bytes(4, "big") + esp[4:8]
    try:
        plain = aead(sa).decrypt(sa["salt"] + iv, body, aad)
    except InvalidTag:
        return InboundResult(status_codes.ST_ICV_MISMATCH, seq_low=seq_low)
    pad_length = plain[-2]
    next_header = plain[-1]
    if pad_length > len(plain) - 2:
        return InboundResult(status_codes.ST_BAD_PADDING, seq_low=seq_low)
    padding = plain[len(plain) - 2 - pad_length : len(plain) - 2]
    if padding != bytes(range(1, pad_length + 1)):
        return InboundResult(status_codes.ST_BAD_PADDING, seq_low=seq_low)
    payload = plain[: len(plain) - 2 - pad_length]
    if sa["tunnel"]:
        return InboundResult(status_codes.ST_SUCCESS, payload, seq_low)
    header = bytearray(packet[:header_length])
    if version == 4:
        header[9] = next_header
        header[2:4] = (header_length + len(payload)).to_bytes(2, "big")
        header[10:12] = ipv4_checksum(header).to_bytes(2, "big")
    else:
        header[6] = next_header
        header[4:6] = len(payload).to_bytes(2, "big")
    return InboundResult(status_codes.ST_SUCCESS, bytes(header) + payload, seq_low)


def scapy_decapsulate(sa, packet):
    """Inner packet from scapy's own ESP decryption, for a second opinion on success."""
    tunnel_header = None
    if sa["tunnel"]:
        tunnel_header = IPv6() if (packet[0] >> 4) == 6 else IP()
    association = SecurityAssociation(
        ESP,
        spi=sa["spi"],
        crypt_algo=scapy_algorithm(sa),
        crypt_key=sa["key"] + sa["salt"],
        tunnel_header=tunnel_header,
    )
    return bytes(association.decrypt(parse_ip(packet)))
