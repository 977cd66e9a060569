"""ECDSA and ECDH jobs of the PKA: curves, key records, inputs and expected results."""

from dataclasses import dataclass

from cryptography.exceptions import InvalidSignature
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import ec
from cryptography.hazmat.primitives.asymmetric.utils import Prehashed, decode_dss_signature, encode_dss_signature
from cryptography.hazmat.primitives.keywrap import aes_key_wrap_with_padding

OP_ECDSA_SIGN = 0x40
OP_ECDSA_VERIFY = 0x41
OP_ECDH_KEYGEN = 0x80
OP_ECDH_SHARED = 0x81

WORD = 64
RANDOM_WORD_BITS = 128


@dataclass(frozen=True)
class Curve:
    name: str
    code: int
    bits: int
    p: int
    n: int
    b: int
    gx: int
    gy: int
    package_curve: type
    hash_algorithm: type

    @property
    def words(self):
        return self.bits // WORD

    @property
    def size(self):
        return self.bits // 8

    def on_curve(self, x, y):
        return x < self.p and y < self.p and (y * y - x**3 + 3 * x - self.b) % self.p == 0

    def nonce_words(self):
        return (self.words + 2) // 2


# SP 800-186 domain parameters
P256 = Curve(
    name="P-256",
    code=1,
    bits=256,
    p=2**256 - 2**224 + 2**192 + 2**96 - 1,
    n=0xFFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551,
    b=0x5AC635D8AA3A93E7B3EBBD55769886BC651D06B0CC53B0F63BCE3C3E27D2604B,
    gx=0x6B17D1F2E12C4247F8BCE6E563A440F277037D812DEB33A0F4A13945D898C296,
    gy=0x4FE342E2FE1A7F9B8EE7EB4A7C0F9E162BCE33576B315ECECBB6406837BF51F5,
    package_curve=ec.SECP256R1,
    hash_algorithm=hashes.SHA256,
)

P384 = Curve(
    name="P-384",
    code=2,
    bits=384,
    p=2**384 - 2**128 - 2**96 + 2**32 - 1,
    n=int(
        "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFC7634D81F4372DDF581A0DB248B0A77AECEC196ACCC52973", 16
    ),
    b=int(
        "B3312FA7E23EE7E4988E056BE3F82D19181D9C6EFE8141120314088F5013875AC656398D8A2ED19D2A85C8EDD3EC2AEF", 16
    ),
    gx=int(
        "AA87CA22BE8B05378EB1C71EF320AD746E1D3B628BA79B9859F741E082542A385502F25DBF55296C3A545E3872760AB7", 16
    ),
    gy=int(
        "3617DE4A96262C6F5D9E98BF9292DC29F8F41DBD289A147CE9DA3113B5F0B8C00A60B1CE1D7E819D7A431D7C90EA0E5F", 16
    ),
    package_curve=ec.SECP384R1,
    hash_algorithm=hashes.SHA384,
)

CURVES = {curve.code: curve for curve in (P256, P384)}


# records and inputs
def le_words(value, count):
    return value.to_bytes(8 * count, "little")


def private_record(device_key, curve, d):
    return aes_key_wrap_with_padding(device_key, le_words(d, curve.words))


def public_record(curve, x, y):
    return le_words(x, curve.words) + le_words(y, curve.words)


def big_endian(curve, *values):
    return b"".join(value.to_bytes(curve.size, "big") for value in values)


def hash_input(curve, digest):
    """e as the job takes it: the leftmost L bytes of the digest, or the digest left-padded."""
    if len(digest) >= curve.size:
        return digest[: curve.size]
    return bytes(curve.size - len(digest)) + digest


# expected results from the cryptography package
def private_key(curve, d):
    return ec.derive_private_key(d, curve.package_curve())


def public_point(curve, d):
    numbers = private_key(curve, d).public_key().public_numbers()
    return numbers.x, numbers.y


def shared_secret(curve, d, x, y):
    peer = ec.EllipticCurvePublicNumbers(x, y, curve.package_curve()).public_key()
    return private_key(curve, d).exchange(ec.ECDH(), peer)


def signature_valid(curve, x, y, e_bytes, r, s):
    """The package's verifier on a prehashed e of L bytes."""
    public = ec.EllipticCurvePublicNumbers(x, y, curve.package_curve()).public_key()
    algorithm = ec.ECDSA(Prehashed(_prehash_algorithm(curve)))
    try:
        public.verify(encode_dss_signature(r, s), e_bytes, algorithm)
    except InvalidSignature:
        return False
    return True


def sign(curve, d, e_bytes):
    """The package's signer on a prehashed e of L bytes: (r, s)."""
    algorithm = ec.ECDSA(Prehashed(_prehash_algorithm(curve)))
    return decode_dss_signature(private_key(curve, d).sign(e_bytes, algorithm))


def _prehash_algorithm(curve):
    # An L-byte e is a digest of the curve's own hash size
    return curve.hash_algorithm()


def expected_nonce(curve, random_words):
    """k of a sign job from its random words, the blinding word first."""
    value = 0
    for index, word in enumerate(random_words[1:]):
        value |= word << (RANDOM_WORD_BITS * index)
    return (value & ((1 << (WORD * (curve.words + 1))) - 1)) % curve.n


def expected_signature(curve, d, e, k):
    """(r, s) of FIPS 186-5 for nonce k, from Python integers."""
    x, _ = public_point(curve, k)
    r = x % curve.n
    s = pow(k, -1, curve.n) * (e + r * d) % curve.n
    return r, s
