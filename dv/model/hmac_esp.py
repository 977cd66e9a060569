"""ESP with AES-CBC, AES-CTR or NULL encryption and an HMAC, and the key material of such SAs.

Packets are built by scapy. Inbound packets are judged with the cryptography package, so that
the two directions come from different implementations."""

import hmac
import struct

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.ipsec import ESP, SecurityAssociation

from . import sha
from .crypto import InboundResult, ip_header_length, ipv4_checksum, parse_ip

CIPHER_NULL, CIPHER_AES_CBC, CIPHER_AES_CTR = 0, 2, 3
AES_FIELD_BYTES = 32
ESP_HEADER_BYTES = 8


class Auth:
    def __init__(self, code, scapy_name, alg, icv_bytes, key_bytes, state_bytes):
        self.code, self.scapy_name, self.alg = code, scapy_name, alg
        self.icv_bytes, self.key_bytes, self.state_bytes = icv_bytes, key_bytes, state_bytes


# RFC 2404 and RFC 4868: ICV and key lengths. The state field is 32 or 64 bytes in the blob.
AUTHS = {
    1: Auth(1, "HMAC-SHA1-96", sha.SHA1, 12, 20, 32),
    2: Auth(2, "SHA2-256-128", sha.SHA256, 16, 32, 32),
    3: Auth(3, "SHA2-384-192", sha.SHA384, 24, 48, 64),
    4: Auth(4, "SHA2-512-256", sha.SHA512, 32, 64, 64),
}
CIPHER_NAMES = {CIPHER_NULL: "NULL", CIPHER_AES_CBC: "AES-CBC", CIPHER_AES_CTR: "AES-CTR"}
IV_BYTES = {CIPHER_NULL: 0, CIPHER_AES_CBC: 16, CIPHER_AES_CTR: 8}
ALIGN = {CIPHER_NULL: 4, CIPHER_AES_CBC: 16, CIPHER_AES_CTR: 4}


# key material
def staged_material(aes_key, auth, hmac_key):
    assert len(hmac_key) == AUTHS[auth].key_bytes, "RFC 4868 fixes the HMAC key length"
    return aes_key.ljust(AES_FIELD_BYTES, b"\0") + hmac_key


def sealed_material(aes_key, auth, hmac_key):
    """The AES field and the HMAC inner and outer states, which replace the key."""
    info = AUTHS[auth]
    inner, outer = sha.hmac_states(info.alg, hmac_key)
    return (aes_key.ljust(AES_FIELD_BYTES, b"\0") + inner[: info.state_bytes]
            + outer[: info.state_bytes])


# outbound
def _association(sa, seq_low=0, high=0, tunnel_header=None):
    cipher = sa["cipher"]
    crypt_key = None
    if cipher == CIPHER_AES_CBC:
        crypt_key = sa["key"]
    elif cipher == CIPHER_AES_CTR:
        crypt_key = sa["key"] + sa["salt"]
    return SecurityAssociation(
        ESP,
        spi=sa["spi"],
        seq_num=seq_low,
        crypt_algo=CIPHER_NAMES[cipher],
        crypt_key=crypt_key,
        auth_algo=AUTHS[sa["auth"]].scapy_name,
        auth_key=sa["hmac_key"],
        tunnel_header=tunnel_header,
        esn_en=sa["esn"],
        esn=high,
    )


def encapsulate(sa, packet, seq, iv=None):
    """ESP packet for packet under sa with the 64-bit number seq. iv is the CBC IV."""
    low, high = seq & 0xFFFFFFFF, seq >> 32
    tunnel_header = None
    if sa["tunnel"]:
        template = sa["template"]
        tunnel_header = IPv6(template[:40]) if sa["outer_ipv6"] else IP(template[:20])
    association = _association(sa, low, high, tunnel_header)
    if sa["cipher"] == CIPHER_AES_CTR:
        iv = seq.to_bytes(8, "big")
    elif sa["cipher"] == CIPHER_NULL:
        iv = b""
    encrypted = association.encrypt(parse_ip(packet), seq_num=low, iv=iv, esn_en=sa["esn"], esn=high)
    return bytes(encrypted)


def outbound_length(sa, packet):
    header = (40 if sa["outer_ipv6"] else 20) if sa["tunnel"] else ip_header_length(packet)
    payload = len(packet) if sa["tunnel"] else len(packet) - header
    padded = payload + 2
    padded += -padded % ALIGN[sa["cipher"]]
    return header + ESP_HEADER_BYTES + IV_BYTES[sa["cipher"]] + padded + AUTHS[sa["auth"]].icv_bytes


# inbound
def decapsulate(sa, packet, status_codes, high=0):
    """Inbound processing as the block must do it: ICV first, then decryption and padding."""
    info = AUTHS[sa["auth"]]
    header_length = ip_header_length(packet)
    iv_bytes = IV_BYTES[sa["cipher"]]
    minimum = ESP_HEADER_BYTES + iv_bytes + 2 + info.icv_bytes
    if header_length is None or len(packet) < header_length + minimum:
        return InboundResult(status_codes.ST_MALFORMED)
    esp = packet[header_length:]
    spi, seq_low = struct.unpack_from("!II", esp, 0)
    if spi != sa["spi"]:
        return InboundResult(status_codes.ST_MALFORMED, seq_low=seq_low)
    if sa["cipher"] == CIPHER_AES_CBC and (len(esp) - ESP_HEADER_BYTES - iv_bytes - info.icv_bytes) % 16:
        return InboundResult(status_codes.ST_MALFORMED, seq_low=seq_low)

    authenticated = esp[: len(esp) - info.icv_bytes]
    if sa["esn"]:
        authenticated += high.to_bytes(4, "big")
    icv = hmac.new(sa["hmac_key"], authenticated, sha.NAMES[info.alg]).digest()[: info.icv_bytes]
    if not hmac.compare_digest(icv, esp[len(esp) - info.icv_bytes:]):
        return InboundResult(status_codes.ST_ICV_MISMATCH, seq_low=seq_low)

    iv = esp[ESP_HEADER_BYTES: ESP_HEADER_BYTES + iv_bytes]
    body = esp[ESP_HEADER_BYTES + iv_bytes: len(esp) - info.icv_bytes]
    if sa["cipher"] == CIPHER_AES_CBC:
        decryptor = Cipher(algorithms.AES(sa["key"]), modes.CBC(iv)).decryptor()
        plain = decryptor.update(body) + decryptor.finalize()
    elif sa["cipher"] == CIPHER_AES_CTR:
        counter = sa["salt"] + iv + (1).to_bytes(4, "big")
        decryptor = Cipher(algorithms.AES(sa["key"]), modes.CTR(counter)).decryptor()
        plain = decryptor.update(body) + decryptor.finalize()
    else:
        plain = body

    pad_length, next_header = plain[-2], plain[-1]
    if pad_length > len(plain) - 2 or plain[len(plain) - 2 - pad_length: len(plain) - 2] != bytes(
            range(1, pad_length + 1)):
        return InboundResult(status_codes.ST_BAD_PADDING, seq_low=seq_low)
    payload = plain[: len(plain) - 2 - pad_length]
    if sa["tunnel"]:
        return InboundResult(status_codes.ST_SUCCESS, payload, seq_low)
    header = bytearray(packet[:header_length])
    if packet[0] >> 4 == 4:
        header[9] = next_header
        header[2:4] = (header_length + len(payload)).to_bytes(2, "big")
        header[10:12] = ipv4_checksum(header).to_bytes(2, "big")
    else:
        header[6] = next_header
        header[4:6] = len(payload).to_bytes(2, "big")
    return InboundResult(status_codes.ST_SUCCESS, bytes(header) + payload, seq_low)
