"""ChaCha20-Poly1305 ESP (RFC 7634) packets, built from the AEAD and cross-checked with scapy."""

import struct

from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers.aead import ChaCha20Poly1305
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.ipsec import ESP, SecurityAssociation

from . import crypto, layouts
from .header import H
from .model import Model, Sa, _check_added

CIPHER_CHACHA = 4
KEY_BYTES = 32

# A ChaCha SA carries its 32-byte key with the AES-256 key_size code, the only code whose
# key fills the 32-byte key material
KEY_SIZE = 2

SCAPY_NAME = "CHACHA20-POLY1305"


class ModelMismatch(AssertionError):
    """Our packet and scapy's differ, so neither can be used as the expected value."""


def is_chacha(sa):
    return sa.get("cipher") == CIPHER_CHACHA


def associated_data(spi, seq, esn):
    low = seq & 0xFFFFFFFF
    if esn:
        return struct.pack("!III", spi, seq >> 32, low)
    return struct.pack("!II", spi, low)


def trailer(payload_length, next_header):
    pad_length = -(payload_length + 2) % 4
    return bytes(range(1, pad_length + 1)) + bytes([pad_length, next_header])


def seal(sa, payload, next_header, seq):
    """SPI, low sequence word, IV, ciphertext and ICV of one ESP packet."""
    return seal_plain(sa, payload + trailer(len(payload), next_header), seq)


def seal_plain(sa, plain, seq):
    """The ESP packet for plain, which carries its own trailer."""
    iv = seq.to_bytes(8, "big")
    aad = associated_data(sa["spi"], seq, sa["esn"])
    sealed = ChaCha20Poly1305(sa["key"]).encrypt(sa["salt"] + iv, plain, aad)
    return struct.pack("!II", sa["spi"], seq & 0xFFFFFFFF) + iv + sealed


def outer_header(header, esp_length):
    """header with protocol 50 and its lengths and checksum set for esp_length ESP bytes."""
    header = bytearray(header)
    if header[0] >> 4 == 4:
        header[2:4] = (len(header) + esp_length).to_bytes(2, "big")
        header[9] = crypto.PROTO_ESP
        header[10:12] = crypto.ipv4_checksum(header).to_bytes(2, "big")
    else:
        header[4:6] = (len(header) - 40 + esp_length).to_bytes(2, "big")
        header[6] = crypto.PROTO_ESP
    return bytes(header)


def own_encapsulate(sa, packet, seq):
    if sa["tunnel"]:
        template = sa["template"][: 40 if sa["outer_ipv6"] else 20]
        next_header = crypto.PROTO_IPV4 if packet[0] >> 4 == 4 else crypto.PROTO_IPV6
        esp = seal(sa, packet, next_header, seq)
        return outer_header(template, len(esp)) + esp
    header_length = crypto.ip_header_length(packet)
    next_header = packet[9] if packet[0] >> 4 == 4 else packet[6]
    esp = seal(sa, packet[header_length:], next_header, seq)
    return outer_header(packet[:header_length], len(esp)) + esp


def scapy_encapsulate(sa, packet, seq):
    tunnel_header = None
    if sa["tunnel"]:
        template = sa["template"]
        tunnel_header = IPv6(template[:40]) if sa["outer_ipv6"] else IP(template[:20])
    association = SecurityAssociation(
        ESP,
        spi=sa["spi"],
        seq_num=seq & 0xFFFFFFFF,
        crypt_algo=SCAPY_NAME,
        crypt_key=sa["key"] + sa["salt"],
        tunnel_header=tunnel_header,
        esn_en=sa["esn"],
        esn=seq >> 32,
    )
    encrypted = association.encrypt(
        crypto.parse_ip(packet), seq_num=seq & 0xFFFFFFFF, iv=seq.to_bytes(8, "big"), esn_en=sa["esn"], esn=seq >> 32
    )
    return bytes(encrypted)


def encapsulate(sa, packet, seq):
    """The ESP packet the block must write for packet under sa with the 64-bit number seq."""
    ours = own_encapsulate(sa, packet, seq)
    theirs = scapy_encapsulate(sa, packet, seq)
    if ours != theirs:
        position = next((i for i, (a, b) in enumerate(zip(ours, theirs)) if a != b), min(len(ours), len(theirs)))
        raise ModelMismatch(f"ChaCha ESP packet for seq 0x{seq:x} differs from scapy's at byte {position}")
    return ours


def decapsulate(sa, packet, status_codes, high=0):
    """Inbound result for packet under a ChaCha SA, with high the inferred high word."""
    status, seq_low = crypto.inbound_header(sa, packet, status_codes)
    if status != status_codes.ST_SUCCESS:
        return crypto.InboundResult(status, seq_low=seq_low)
    header_length = crypto.ip_header_length(packet)
    esp = packet[header_length:]
    iv = esp[8:16]
    seq = high << 32 | seq_low
    aad = associated_data(sa["spi"], seq, sa["esn"])
    try:
        plain = ChaCha20Poly1305(sa["key"]).decrypt(sa["salt"] + iv, esp[16:], aad)
    except InvalidTag:
        return crypto.InboundResult(status_codes.ST_ICV_MISMATCH, seq_low=seq_low)

    pad_length, next_header = plain[-2], plain[-1]
    body_length = len(plain) - 2 - pad_length
    if body_length < 0 or plain[body_length:-2] != bytes(range(1, pad_length + 1)):
        return crypto.InboundResult(status_codes.ST_BAD_PADDING, seq_low=seq_low)
    payload = plain[:body_length]
    if sa["tunnel"]:
        output = payload
    else:
        output = restored_header(packet[:header_length], next_header, len(payload)) + payload
    if output != scapy_decapsulate(sa, packet, seq):
        raise ModelMismatch(f"ChaCha inbound output for seq 0x{seq:x} differs from scapy's")
    return crypto.InboundResult(status_codes.ST_SUCCESS, output, seq_low)


def restored_header(header, next_header, payload_length):
    header = bytearray(header)
    if header[0] >> 4 == 4:
        header[9] = next_header
        header[2:4] = (len(header) + payload_length).to_bytes(2, "big")
        header[10:12] = crypto.ipv4_checksum(header).to_bytes(2, "big")
    else:
        header[6] = next_header
        header[4:6] = payload_length.to_bytes(2, "big")
    return bytes(header)


def scapy_decapsulate(sa, packet, seq):
    """Inner packet (tunnel) or restored packet (transport) from scapy's decryption."""
    tunnel_header = None
    if sa["tunnel"]:
        tunnel_header = IPv6() if packet[0] >> 4 == 6 else IP()
    association = SecurityAssociation(
        ESP,
        spi=sa["spi"],
        crypt_algo=SCAPY_NAME,
        crypt_key=sa["key"] + sa["salt"],
        tunnel_header=tunnel_header,
        esn_en=sa["esn"],
        esn=seq >> 32,
    )
    return bytes(association.decrypt(crypto.parse_ip(packet), esn_en=sa["esn"], esn=seq >> 32))


class ChaChaModel(Model):
    """The job-level model with ChaCha20-Poly1305 SAs, accepted when the build has the lane."""

    def __init__(self, memory_read, lane=True):
        super().__init__(memory_read)
        self.lane = lane

    def _sa_command(self, expected, desc):
        _, _, _, _, sa_index, _, record_addr, _ = struct.unpack(layouts.SA_FORMAT, desc)
        staged = self.memory(record_addr, layouts.SA_BYTES) if expected.opcode == H.OP_SA_ADD else b""
        if not staged or staged[2] != CIPHER_CHACHA:
            return super()._sa_command(expected, desc)

        expected.sa_index = sa_index
        expected.out_len = 0
        expected.info = 0
        self.commands[sa_index] = self.commands.get(sa_index, 0) + 1
        expected.command_serial = self.commands[sa_index]
        sa_flags, _, _, key_size = struct.unpack_from("<HBBB", staged, 0)
        blob_length, blob_format = struct.unpack_from("<HH", staged, 288)
        if (
            not self.lane
            or not sa_flags & H.SA_FLAG_VALID
            or blob_format != H.BLOB_WRAPPED
            or blob_length != 40
            or key_size != KEY_SIZE
        ):
            expected.status = H.ST_MALFORMED
            return expected
        material = crypto.unwrap_key(self.device_key, staged[296:336]) if self.device_key else None
        if material is None:
            expected.status = H.ST_KEY_UNWRAP_FAIL
            return expected

        fields = layouts.SaFields(
            index=sa_index,
            key=material[:KEY_BYTES],
            salt=staged[12:16],
            spi=struct.unpack_from("<I", staged, 8)[0],
            inbound=bool(sa_flags & H.SA_FLAG_INBOUND),
            tunnel=bool(sa_flags & H.SA_FLAG_TUNNEL),
            esn=bool(sa_flags & H.SA_FLAG_ESN),
            replay=bool(sa_flags & 0x10),
            outer_ipv6=bool(sa_flags & H.SA_FLAG_OUTER_IPV6),
            template=staged[224:288],
            cipher=CIPHER_CHACHA,
        )
        fields.soft_bytes, fields.hard_bytes, fields.soft_packets, fields.hard_packets = struct.unpack_from("<QQQQ", staged, 32)
        state = layouts.sa_state(staged)
        generation = self.next_generation
        self.next_generation += 1
        self.sas[sa_index] = Sa(fields, generation, state.seq, state.byte_count, state.packet_count)
        self.history.setdefault(sa_index, []).append(self.sas[sa_index])
        expected.status = H.ST_SUCCESS
        expected.generation = generation
        device_key = self.device_key
        expected.table_check = lambda raw: _check_added(raw, staged, sa_index, material, device_key)
        return expected
