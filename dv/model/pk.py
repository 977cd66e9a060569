"""RSA, ECDSA and ECDH jobs from the interface specification, with Python integers and the cryptography package."""

import itertools
import struct
from dataclasses import dataclass

from cryptography.exceptions import InvalidSignature
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import ec, padding, rsa, utils
from cryptography.hazmat.primitives.keywrap import InvalidUnwrap, aes_key_unwrap_with_padding, aes_key_wrap_with_padding

from . import drbg_iv
from .header import H
from .model import Expected, Model

PK_OPCODES = (H.OP_PK_RSA, H.OP_PK_ECDSA, H.OP_PK_ECDH)
PUBLIC = 0
PRIVATE = 1
MIN_BITS = 1024
MAX_BITS = 4096
SIZE_STEP = 128
WORD_BYTES = 8
WORD = 2**64

# bytes 40-63 of the PK body must be 0
PK_FORMAT = "<BBHIBBHIQQQ24s"

SHA256_DIGEST_INFO = bytes.fromhex("3031300d060960864801650304020105000420")


def words(value, count):
    return value.to_bytes(count * WORD_BYTES, "little")


def read_values(raw, counts):
    values = []
    offset = 0
    for count in counts:
        values.append(int.from_bytes(raw[offset : offset + count * WORD_BYTES], "little"))
        offset += count * WORD_BYTES
    return values


def half_words(size_bits):
    return size_bits // SIZE_STEP


def public_words(size_bits):
    return 4 * half_words(size_bits) + 2


def private_words(size_bits):
    return 11 * half_words(size_bits) + 4


def wrapped_words(size_bits):
    return private_words(size_bits) + 1


@dataclass
class RsaKey:
    size_bits: int
    p: int
    q: int
    dp: int
    dq: int
    qinv: int
    n: int
    e: int
    d: int
    package_key: object = None

    @classmethod
    def generate(cls, size_bits=1024, e=65537):
        key = rsa.generate_private_key(public_exponent=e, key_size=size_bits)
        numbers = key.private_numbers()
        public = numbers.public_numbers
        return cls(size_bits, numbers.p, numbers.q, numbers.dmp1, numbers.dmq1, numbers.iqmp, public.n, public.e,
                   numbers.d, key)

    @property
    def length(self):
        return self.size_bits // 8

    def public_record(self):
        h = half_words(self.size_bits)
        r_f = 2 ** (64 * (2 * h + 1))
        return (words(self.n, 2 * h) + words(self.e, 1) + words(r_f * r_f % self.n, 2 * h)
                + words(-pow(self.n, -1, WORD) % WORD, 1))

    def private_record(self, dp=None):
        """The cleartext private key record, with dp replaced when dp is given."""
        h = half_words(self.size_bits)
        r = 2 ** (64 * (h + 1))
        r_f = 2 ** (64 * (2 * h + 1))
        record = b"".join(words(value, h) for value in (self.p, self.q, self.dp if dp is None else dp, self.dq, self.qinv))
        record += words(self.n, 2 * h) + words(self.e, 1)
        record += words(r * r % self.p, h) + words(r * r % self.q, h) + words(r_f * r_f % self.n, 2 * h)
        record += b"".join(words(-pow(value, -1, WORD) % WORD, 1) for value in (self.p, self.q, self.n))
        assert len(record) == private_words(self.size_bits) * WORD_BYTES
        return record

    def wrapped_record(self, device_key, dp=None):
        return aes_key_wrap_with_padding(device_key, self.private_record(dp))

    # padding done by the testbench, as the caller's
    def signature_block(self, message):
        digest = hashes.Hash(hashes.SHA256())
        digest.update(message)
        info = SHA256_DIGEST_INFO + digest.finalize()
        return b"\x00\x01" + b"\xff" * (self.length - len(info) - 3) + b"\x00" + info

    def encryption_block(self, message, rng):
        filler = bytes(rng.randrange(1, 256) for _ in range(self.length - len(message) - 3))
        return b"\x00\x02" + filler + b"\x00" + message

    def package_signature(self, message):
        return self.package_key.sign(message, padding.PKCS1v15(), hashes.SHA256())

    def package_verify(self, signature, message):
        self.package_key.public_key().verify(signature, message, padding.PKCS1v15(), hashes.SHA256())

    def package_encrypt(self, message):
        return self.package_key.public_key().encrypt(message, padding.PKCS1v15())

    def package_decrypt(self, ciphertext):
        return self.package_key.decrypt(ciphertext, padding.PKCS1v15())


def pk_descriptor(opcode, cookie, operation, size_bits, key_addr, src_addr, dst_addr, curve=0, flags=0, patch=None):
    raw = bytearray(struct.pack(PK_FORMAT, opcode, flags, 0, cookie, operation, curve, size_bits, 0,
                                key_addr, src_addr, dst_addr, bytes(24)))
    for offset, value in (patch or {}).items():
        raw[offset] = value
    return bytes(raw)


def crt(x, p, q, dp, dq, qinv):
    m1 = pow(x, dp, p)
    m2 = pow(x, dq, q)
    return m2 + (qinv * (m1 - m2) % p) * q


class PkModel(Model):
    """The job-level model with RSA jobs, for a build with the PKA present (pka=True) or not."""

    def __init__(self, memory_read, pka=True):
        super().__init__(memory_read)
        self.pka = pka

    def malformed(self, desc):
        if desc[0] not in PK_OPCODES or not self.pka:
            return super().malformed(desc)
        fields = struct.unpack(PK_FORMAT, desc)
        flags, reserved_2, reserved_12, tail = fields[1], fields[2], fields[7], fields[11]
        return bool(flags & ~(H.DESC_FLAG_IV_DRBG | H.DESC_FLAG_FLUSH_ALL) or reserved_2 or reserved_12 or any(tail))

    def submit(self, ring, index, desc, sa_base, any_generation_since=None):
        if desc[0] not in PK_OPCODES or not self.pka or self.malformed(desc):
            return super().submit(ring, index, desc, sa_base, any_generation_since)
        cookie = struct.unpack_from("<I", desc, 4)[0]
        expected = Expected(ring=ring, index=index, cookie=cookie, status=H.ST_MALFORMED, opcode=desc[0], desc=desc)
        judge = self.rsa if desc[0] == H.OP_PK_RSA else self.ecc
        expected.status, expected.note = judge(desc, expected)
        if desc[0] != H.OP_PK_RSA and desc[8] != ECDSA_VERIFY:
            return self.allow_random_fault(expected, "random word faulted while the DRBG starves")
        return expected

    def ecc(self, desc, expected):
        return ecc_judge(self, desc, expected)

    def rsa(self, desc, expected):
        """(status, note) of one pk_rsa job; sets the output of a successful one."""
        _, _, _, _, operation, curve, size_bits, _, key_addr, src_addr, dst_addr, _ = struct.unpack(PK_FORMAT, desc)
        expected.info = 0
        expected.out_len = 0
        if operation not in (PUBLIC, PRIVATE) or curve != 0:
            return H.ST_MALFORMED, "operation or curve"
        if size_bits % SIZE_STEP or not MIN_BITS <= size_bits <= MAX_BITS:
            return H.ST_MALFORMED, "size"

        h = half_words(size_bits)
        length = size_bits // 8
        key_words = public_words(size_bits) if operation == PUBLIC else wrapped_words(size_bits)
        reads = [(key_addr, key_words * WORD_BYTES), (src_addr, length)]
        if self._hits_bus_error(reads):
            return H.ST_BUS_ERROR, "read error"
        key_raw = self.memory(key_addr, key_words * WORD_BYTES)
        x = int.from_bytes(self.memory(src_addr, length), "big")

        if operation == PUBLIC:
            n, e = read_values(key_raw, (2 * h, 1))
            if x >= n:
                return H.ST_MALFORMED, "input not below n"
            y = pow(x, e, n)
        else:
            if self.device_key is None:
                return H.ST_KEY_UNWRAP_FAIL, "no device key"
            try:
                record = aes_key_unwrap_with_padding(self.device_key, key_raw)
            except InvalidUnwrap:
                return H.ST_KEY_UNWRAP_FAIL, "unwrap"
            if len(record) != private_words(size_bits) * WORD_BYTES:
                return H.ST_KEY_UNWRAP_FAIL, "unwrapped length"
            p, q, dp, dq, qinv, n, e = read_values(record, (h, h, h, h, h, 2 * h, 1))
            if x >= n:
                return H.ST_MALFORMED, "input not below n"
            y = crt(x, p, q, dp, dq, qinv)
            if pow(y, e, n) != x:
                return H.ST_FAULT_CHECK, "result check"

        if self._hits_bus_error([(dst_addr, length)]):
            return H.ST_BUS_ERROR, "write error"
        expected.out_len = length
        expected.output = y.to_bytes(length, "big")
        expected.dst = [(dst_addr, length)]
        return H.ST_SUCCESS, ""


# ECC jobs (pk_ecdsa, pk_ecdh)
@dataclass
class Curve:
    code: int
    name: str
    bits: int
    p: int
    n: int
    b: int
    package_curve: object

    @property
    def words(self):
        return self.bits // 64

    @property
    def length(self):
        return self.bits // 8

    def on_curve(self, x, y):
        return x < self.p and y < self.p and (y * y - (x * x * x - 3 * x + self.b)) % self.p == 0


P256 = Curve(
    1, "P-256", 256,
    p=2**256 - 2**224 + 2**192 + 2**96 - 1,
    n=0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551,
    b=0x5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B,
    package_curve=ec.SECP256R1(),
)
P384 = Curve(
    2, "P-384", 384,
    p=2**384 - 2**128 - 2**96 + 2**32 - 1,
    n=int("FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFC7634D81F4372DDF581A0DB248B0A77AECEC196ACCC52973", 16),
    b=int("B3312FA7E23EE7E4988E056BE3F82D19181D9C6EFE8141120314088F5013875AC656398D8A2ED19D2A85C8EDD3EC2AEF", 16),
    package_curve=ec.SECP384R1(),
)
CURVES = {curve.code: curve for curve in (P256, P384)}

ECDSA_SIGN = 0x40
ECDSA_VERIFY = 0x41
ECDH_KEYGEN = 0x80
ECDH_SHARED = 0x81
ECC_OPERATIONS = {H.OP_PK_ECDSA: (ECDSA_SIGN, ECDSA_VERIFY), H.OP_PK_ECDH: (ECDH_KEYGEN, ECDH_SHARED)}
HASHES = {1: hashes.SHA256, 2: hashes.SHA384}


def ecc_private_record(curve, d, device_key):
    """d in h words, wrapped with AES Key Wrap with Padding (RFC 5649) under the device key."""
    return aes_key_wrap_with_padding(device_key, words(d, curve.words))


def ecc_public_record(curve, x, y):
    return words(x, curve.words) + words(y, curve.words)


def be(value, curve):
    return value.to_bytes(curve.length, "big")


def package_public_key(curve, x, y):
    return ec.EllipticCurvePublicNumbers(x, y, curve.package_curve).public_key()


def package_verify(curve, x, y, e, r, s):
    """True when the package accepts (r, s) on the L-byte hash e under Q = (x, y)."""
    try:
        signature = utils.encode_dss_signature(r, s)
        package_public_key(curve, x, y).verify(signature, e, ec.ECDSA(utils.Prehashed(HASHES[curve.code]())))
        return True
    except (InvalidSignature, ValueError):
        return False


def package_point(curve, d):
    numbers = ec.derive_private_key(d, curve.package_curve).public_key().public_numbers()
    return numbers.x, numbers.y


def package_shared(curve, d, x, y):
    return ec.derive_private_key(d, curve.package_curve).exchange(ec.ECDH(), package_public_key(curve, x, y))


def signature_nonce(curve, d, e, r, s):
    """The k of a signature (r, s) made with d on the L-byte hash value e."""
    return pow(s, -1, curve.n) * (e + r * d) % curve.n


def nonce_words(curve):
    return (curve.words + 2) // 2


def nonce_from_words(curve, words):
    c = sum(word << (128 * place) for place, word in enumerate(words))
    return c % 2 ** (64 * (curve.words + 1)) % curve.n


def find_nonce(drbg, curve, k, blocks=24):
    """(request blocks, block positions) of random words from the CTR_DRBG model that give the
    nonce k, or None.

    The specification fixes which words form the nonce and that a word is read big-endian,
    but not how the random port splits its generate requests, and other jobs take words in
    between. So we try each request size and any rising choice of blocks."""
    for size in drbg_iv.REQUEST_SIZES:
        values = [int.from_bytes(block, "big") for block in drbg_iv.output_blocks(drbg, size, blocks)]
        for places in itertools.combinations(range(blocks), nonce_words(curve)):
            if nonce_from_words(curve, [values[place] for place in places]) == k:
                return size, places
    return None


def ecc_lengths(curve, operation):
    """(key record, input, output) bytes of one ECC operation, or of a sign for an unknown one."""
    length = curve.length
    inputs = {ECDSA_SIGN: length, ECDSA_VERIFY: 3 * length, ECDH_KEYGEN: 0, ECDH_SHARED: 2 * length}
    outputs = {ECDSA_SIGN: 2 * length, ECDSA_VERIFY: 0, ECDH_KEYGEN: 2 * length, ECDH_SHARED: length}
    key = 2 * length if operation == ECDSA_VERIFY else 8 * (curve.words + 1)
    return key, inputs.get(operation, length), outputs.get(operation, 2 * length)


def split_values(raw, length):
    return [int.from_bytes(raw[offset : offset + length], "big") for offset in range(0, len(raw), length)]


def ecc_judge(model, desc, expected):
    """(status, note) of one pk_ecdsa or pk_ecdh job. A sign result is random, so its output is left
    to the test, which checks the signature with the package."""
    opcode, _, _, _, operation, curve_code, size_bits, _, key_addr, src_addr, dst_addr, _ = struct.unpack(PK_FORMAT, desc)
    expected.info = 0
    expected.out_len = 0
    curve = CURVES.get(curve_code)
    if operation not in ECC_OPERATIONS[opcode] or curve is None or size_bits != curve.bits:
        return H.ST_MALFORMED, "operation, curve or size"

    key_length, input_length, output_length = ecc_lengths(curve, operation)
    reads = [(key_addr, key_length)] + ([(src_addr, input_length)] if input_length else [])
    if model._hits_bus_error(reads):
        return H.ST_BUS_ERROR, "read error"
    key_raw = model.memory(key_addr, key_length)
    values = split_values(model.memory(src_addr, input_length), curve.length) if input_length else []

    if operation == ECDSA_VERIFY:
        qx, qy = read_values(key_raw, (curve.words, curve.words))
        if not curve.on_curve(qx, qy):
            return H.ST_MALFORMED, "Q not on the curve"
        e, r, s = values
        if not (0 < r < curve.n and 0 < s < curve.n):
            return H.ST_ICV_MISMATCH, "r or s out of range"
        if not package_verify(curve, qx, qy, be(e, curve), r, s):
            return H.ST_ICV_MISMATCH, "signature"
        return H.ST_SUCCESS, ""

    if model.device_key is None:
        return H.ST_KEY_UNWRAP_FAIL, "no device key"
    try:
        d = int.from_bytes(aes_key_unwrap_with_padding(model.device_key, key_raw), "little")
    except InvalidUnwrap:
        return H.ST_KEY_UNWRAP_FAIL, "unwrap"
    if not model.drbg_usable:
        return H.ST_FAULT_CHECK, "no random word"
    if not 0 < d < curve.n:
        return H.ST_MALFORMED, "d out of range"
    if operation == ECDH_SHARED:
        px, py = values
        if not curve.on_curve(px, py):
            return H.ST_MALFORMED, "P not on the curve"
        output = package_shared(curve, d, px, py)
    elif operation == ECDH_KEYGEN:
        qx, qy = package_point(curve, d)
        output = be(qx, curve) + be(qy, curve)
    else:
        output = None

    if model._hits_bus_error([(dst_addr, output_length)]):
        return H.ST_BUS_ERROR, "write error"
    expected.out_len = output_length
    expected.output = output
    expected.dst = [(dst_addr, output_length)]
    return H.ST_SUCCESS, ""
