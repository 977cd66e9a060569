"""ESP with AES-CBC, AES-CTR or NULL encryption and HMAC, built from the RFCs and checked with scapy."""

import hmac
import struct
from dataclasses import dataclass

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.layers.ipsec import ESP, SecurityAssociation

from . import crypto, layouts, sha
from .header import H
from .model import SEQ_LIMIT_ESN, SEQ_LIMIT_NO_ESN, Model, Sa, gather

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


def trailer(sa, payload_length, next_header):
    pad_length = -(payload_length + 2) % ALIGNMENT[sa["cipher"]]
    return bytes(range(1, pad_length + 1)) + bytes([pad_length, next_header])


def seal(sa, payload, next_header, seq, iv=None):
    return seal_plain(sa, payload + trailer(sa, len(payload), next_header), seq, iv)


def seal_plain(sa, plain, seq, iv=None):
    """SPI, low word, IV, ciphertext and ICV for plain, which carries its own trailer."""
    iv = default_iv(sa, seq) if iv is None else iv
    assert len(iv) == IV_BYTES[sa["cipher"]]
    if sa["cipher"] == CIPHER_NULL:
        body = plain
    else:
        encryptor = keystream_cipher(sa, iv).encryptor()
        body = encryptor.update(plain) + encryptor.finalize()
    covered = struct.pack("!II", sa["spi"], seq & 0xFFFFFFFF) + iv + body
    return covered + integrity(sa, covered, seq)


def tunnel_packet_with_trailer(sa, inner, plain_tail, seq, iv=None):
    """A tunnel packet whose plaintext is inner followed by plain_tail (padding, pad length
    and next header as given), with a good ICV. Used to build padding errors."""
    from .aead import outer_header

    esp = seal_plain(sa, inner + plain_tail, seq, iv)
    return outer_header(sa["template"][: 40 if sa["outer_ipv6"] else 20], len(esp)) + esp


def cbc_off_blocks(sa, inner, seq, iv, change):
    """A tunnel CBC packet whose ciphertext is change bytes longer (or shorter) than whole
    blocks, under a good ICV."""
    from .aead import outer_header

    next_header = crypto.PROTO_IPV4 if inner[0] >> 4 == 4 else crypto.PROTO_IPV6
    covered = seal(sa, inner, next_header, seq, iv)[: -icv_bytes(sa)]
    covered = covered + bytes(change) if change > 0 else covered[:change]
    esp = covered + integrity(sa, covered, seq)
    return outer_header(sa["template"][: 40 if sa["outer_ipv6"] else 20], len(esp)) + esp


def with_icv(sa, packet, icv):
    """packet with its ICV replaced by icv (of any length) and the outer lengths set again."""
    from .aead import outer_header

    header_length = crypto.ip_header_length(packet)
    esp = packet[header_length:-icv_bytes(sa)] + icv
    return outer_header(packet[:header_length], len(esp)) + esp


def full_digest(sa, packet, seq):
    """The HMAC of packet before truncation, for ICV truncation checks."""
    _, digest, _, _ = AUTHS[sa["auth"]]
    header_length = crypto.ip_header_length(packet)
    covered = packet[header_length:-icv_bytes(sa)]
    if sa["esn"]:
        covered += (seq >> 32).to_bytes(4, "big")
    return hmac.new(sa["auth_key"], covered, digest).digest()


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


# scapy 2.8 hashes the ESN high word after the ciphertext (RFC 4303 section 2.2.1), as the
# specification does, so outbound packets of ESN SAs are compared with scapy's as well. Its
# encrypt() takes a sequence number or high word of 0 as "use the SA's own", which is why
# the association is built with the same values.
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


def outer_header_length(sa, packet):
    return (40 if sa["outer_ipv6"] else 20) if sa["tunnel"] else crypto.ip_header_length(packet)


def outbound_length(sa, packet):
    header = outer_header_length(sa, packet)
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
    if (payload, next_header, plain[payload_length:-2]) != scapy_open(sa, packet, high << 32 | seq_low):
        raise ModelMismatch(f"HMAC ESP inbound payload for seq low 0x{seq_low:x} differs from scapy's")
    if sa["tunnel"]:
        return crypto.InboundResult(status_codes.ST_SUCCESS, payload, seq_low)

    from .aead import restored_header

    header = restored_header(packet[:header_length], next_header, len(payload))
    theirs = scapy_restored_header(sa, packet, high << 32 | seq_low, header_length)
    if theirs is not None and theirs != header:
        raise ModelMismatch(f"HMAC ESP transport header for seq low 0x{seq_low:x} differs from scapy's")
    return crypto.InboundResult(status_codes.ST_SUCCESS, header + payload, seq_low)


def scapy_restored_header(sa, packet, seq, header_length):
    """The IP header scapy's transport-mode decryption writes, or None where scapy cannot
    dissect the payload behind it."""
    try:
        decrypted = association(sa, seq, None).decrypt(crypto.parse_ip(packet), esn_en=sa["esn"], esn=seq >> 32)
    except struct.error:
        return None
    return bytes(decrypted)[:header_length]


def scapy_open(sa, packet, seq):
    """Payload, next header and padding from scapy's ICV check and decryption.

    We stop at scapy's ESP layer, because its decrypt() then dissects the payload by
    protocol and rebuilds it, which changes a payload that does not parse (an empty UDP
    datagram comes back with a fresh UDP header)."""
    association_ = association(sa, seq, None)
    esp = crypto.parse_ip(packet)[ESP]
    association_.auth_algo.verify(esp, association_.auth_key, esn_en=sa["esn"], esn=seq >> 32)
    opened = association_.crypt_algo.decrypt(association_, esp, association_.crypt_key, association_.auth_algo.icv_size,
                                              esn_en=sa["esn"], esn=seq >> 32)
    return bytes(opened.data), opened.nh, bytes(opened.padding)


# SA records and the job model for HMAC SAs
KEY_FIELD_BYTES = 32
AES_KEY_BYTES = {0: 16, 1: 24, 2: 32}
KEY_SIZES = {CIPHER_NULL: (0,), CIPHER_CBC: (0, 1, 2), CIPHER_CTR: (0, 1, 2)}


def is_hmac_pair(cipher, auth):
    return cipher in KEY_SIZES and auth in AUTHS


def staged_material(cipher, key, auth_key):
    aes_field = key + bytes(KEY_FIELD_BYTES - len(key)) if cipher != CIPHER_NULL else bytes(KEY_FIELD_BYTES)
    return aes_field + auth_key


def wrapped_length(material_length):
    return (material_length + 7) // 8 * 8 + 8


@dataclass
class HmacSaFields(layouts.SaFields):
    auth_key: bytes = b""

    def as_dict(self):
        return dict(super().as_dict(), auth=self.auth, auth_key=self.auth_key)


class HmacModel(Model):
    """The job-level model with AES-CBC, AES-CTR and NULL SAs with HMAC."""

    def _sa_command(self, expected, desc):
        if expected.opcode != H.OP_SA_ADD:
            return super()._sa_command(expected, desc)
        _, _, _, _, sa_index, _, record_addr, _ = struct.unpack(layouts.SA_FORMAT, desc)
        staged = self.memory(record_addr, layouts.SA_BYTES)
        sa_flags, cipher, auth, key_size = struct.unpack_from("<HBBB", staged, 0)
        if not is_hmac_pair(cipher, auth):
            return super()._sa_command(expected, desc)

        expected.sa_index = sa_index
        expected.out_len = 0
        expected.info = 0
        self.commands[sa_index] = self.commands.get(sa_index, 0) + 1
        expected.command_serial = self.commands[sa_index]
        blob_length, blob_format = struct.unpack_from("<HH", staged, 288)
        material_length = KEY_FIELD_BYTES + AUTHS[auth][3]
        if (
            not sa_flags & H.SA_FLAG_VALID
            or blob_format != H.BLOB_WRAPPED
            or key_size not in KEY_SIZES[cipher]
            or blob_length != wrapped_length(material_length)
        ):
            expected.status = H.ST_MALFORMED
            return expected
        material = crypto.unwrap_key(self.device_key, staged[296 : 296 + blob_length]) if self.device_key else None
        if material is None or len(material) != material_length:
            expected.status = H.ST_KEY_UNWRAP_FAIL
            return expected

        fields = HmacSaFields(
            index=sa_index,
            key=material[: AES_KEY_BYTES[key_size]] if cipher != CIPHER_NULL else b"",
            salt=staged[12:16],
            spi=struct.unpack_from("<I", staged, 8)[0],
            inbound=bool(sa_flags & H.SA_FLAG_INBOUND),
            tunnel=bool(sa_flags & H.SA_FLAG_TUNNEL),
            esn=bool(sa_flags & H.SA_FLAG_ESN),
            replay=bool(sa_flags & 0x10),
            outer_ipv6=bool(sa_flags & H.SA_FLAG_OUTER_IPV6),
            template=staged[224:288],
            cipher=cipher,
            auth=auth,
            auth_key=material[KEY_FIELD_BYTES:],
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
        expected.table_check = lambda raw: check_table_record(raw, staged, sa_index, material, device_key)
        return expected

    def _inbound(self, expected, sa, src_pieces, destination, src_len):
        fields = sa.fields
        if fields.cipher == CIPHER_CBC and is_hmac_pair(fields.cipher, fields.auth) and src_pieces is not None \
                and not self._hits_bus_error(src_pieces):
            packet = gather(self.memory, src_pieces)
            header_length = crypto.ip_header_length(packet)
            body = len(packet) - (header_length or 0) - crypto.ESP_HEADER_BYTES - IV_BYTES[CIPHER_CBC] - icv_bytes(fields.as_dict())
            # A CBC body that is not whole blocks cannot be parsed, so the job fails at
            # dispatch and never reaches the commit
            if header_length is not None and body > 0 and body % 16:
                expected.status = H.ST_MALFORMED
                expected.note = "CBC ciphertext not whole blocks"
                return expected
        return super()._inbound(expected, sa, src_pieces, destination, src_len)

    def _outbound(self, expected, sa, src_pieces, destination, src_len):
        fields = sa.fields
        if not is_hmac_pair(fields.cipher, fields.auth):
            return super()._outbound(expected, sa, src_pieces, destination, src_len)
        sa_dict = fields.as_dict()
        iv = expected.desc[40:56] if fields.cipher == CIPHER_CBC else None
        drbg_iv = fields.cipher == CIPHER_CBC and bool(expected.desc[1] & H.DESC_FLAG_IV_DRBG)
        packet = gather(self.memory, src_pieces) if src_pieces is not None else None
        length = outbound_length(sa_dict, packet) if packet is not None else 0
        if length > destination[2]:
            expected.status = H.ST_MALFORMED
            return expected
        packets_after = sa.packet_count + 1
        bytes_after = sa.byte_count + src_len
        if (fields.hard_packets and packets_after > fields.hard_packets) or (fields.hard_bytes and bytes_after > fields.hard_bytes):
            expected.status = H.ST_LIFETIME_EXPIRED
            return expected
        if sa.seq + 1 > (SEQ_LIMIT_ESN if fields.esn else SEQ_LIMIT_NO_ESN):
            expected.status = H.ST_SEQ_EXHAUSTED
            return expected

        sa.seq += 1
        sa.packet_count = packets_after
        sa.byte_count = bytes_after
        sa.changed = True
        expected.seq = sa.seq
        expected.exact_seq = not sa.inexact
        expected.soft = bool(fields.soft_packets and packets_after >= fields.soft_packets) or bool(
            fields.soft_bytes and bytes_after >= fields.soft_bytes)
        if expected.soft and not sa.soft_fired:
            sa.soft_fired = True
            self.sa_irq_expected.append(fields.index)
        if drbg_iv and not self.drbg_usable:
            status = H.ST_FAULT_CHECK
        elif packet is None or self._hits_bus_error(src_pieces):
            status = H.ST_BUS_ERROR
        else:
            status = self._destination(expected, destination, length)
        if status != H.ST_SUCCESS:
            expected.status = status
            expected.soft = None
            expected.note = "IV_DRBG with no random word" if status == H.ST_FAULT_CHECK else expected.note
            sa.inexact = True
            return expected

        expected.status = H.ST_SUCCESS
        expected.out_len = length
        expected.info = sa.seq & 0xFFFFFFFF
        if drbg_iv:
            # The IV is whatever the DRBG gave, so the packet is built around the IV found in
            # the output, and the test checks the IVs against the DRBG model separately
            header_length = outer_header_length(sa_dict, packet)
            expected.packet_for_seq = lambda seq: encapsulate(
                sa_dict, packet, seq, gather(self.memory, expected.dst)[header_length + 8 : header_length + 24])
            sa.inexact = sa.inexact or self.drbg_starving
            return self.allow_random_fault(expected, "IV_DRBG with a fault word while the DRBG starves")
        expected.packet_for_seq = lambda seq: encapsulate(sa_dict, packet, seq, iv)
        return expected


def sealed_material(auth, material):
    """The AES field and the HMAC inner and outer state fields that replace the HMAC key."""
    state_bytes = 32 if auth in (1, 2) else 64
    alg = {1: sha.SHA1, 2: sha.SHA256, 3: sha.SHA384, 4: sha.SHA512}[auth]
    inner, outer = sha.hmac_states(alg, material[KEY_FIELD_BYTES:])
    return material[:KEY_FIELD_BYTES] + inner[:state_bytes] + outer[:state_bytes]


def check_table_record(raw, staged, sa_index, material, device_key):
    problems = []
    if raw[0:64] != staged[0:64]:
        problems.append("bytes 0-63 differ from the staged record")
    if raw[224:288] != staged[224:288]:
        problems.append("template differs from the staged record")
    if struct.unpack_from("<I", raw, 92)[0] != sa_index:
        problems.append("state_index")
    cipher, auth = staged[2], staged[3]
    state_bytes = 32 if auth in (1, 2) else 64
    blob_length, blob_format = struct.unpack_from("<HH", raw, 288)
    if (blob_length, blob_format) != (16 + KEY_FIELD_BYTES + 2 * state_bytes, H.BLOB_SEALED):
        problems.append(f"blob length {blob_length} format {blob_format}")
    expected_blob = crypto.seal_key(device_key, sa_index, sealed_material(auth, material))
    if raw[296 : 296 + len(expected_blob)] != expected_blob:
        problems.append("sealed blob differs from AES-SIV of the AES field and the HMAC states")
    return "; ".join(problems) or None
