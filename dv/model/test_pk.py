"""RSA key records and the pk_rsa job model against the cryptography package."""

import random

from cryptography.hazmat.primitives.asymmetric import ec, utils

from model import drbg, drbg_iv, pk
from model.header import H

DEVICE_KEY = bytes(range(32))


class Memory:
    def __init__(self):
        self.data = {}

    def write(self, address, raw):
        for offset, value in enumerate(raw):
            self.data[address + offset] = value

    def read(self, address, length):
        return bytes(self.data.get(address + offset, 0) for offset in range(length))


def job(model, memory, operation, key_raw, block, size_bits=1024, **options):
    memory.write(0x1000, key_raw)
    memory.write(0x8000, block)
    desc = pk.pk_descriptor(H.OP_PK_RSA, 1, operation, size_bits, 0x1000, 0x8000, 0x9000, **options)
    return model.submit(0, 0, desc, 0)


def test_sign_verify_encrypt():
    rng = random.Random(3)
    key = pk.RsaKey.generate()
    memory = Memory()
    model = pk.PkModel(memory.read)
    model.load_device_key(DEVICE_KEY)
    assert len(key.public_record()) == pk.public_words(1024) * 8
    assert len(key.wrapped_record(DEVICE_KEY)) == pk.wrapped_words(1024) * 8

    message = b"verify from the specification"
    signed = job(model, memory, pk.PRIVATE, key.wrapped_record(DEVICE_KEY), key.signature_block(message))
    assert signed.status == H.ST_SUCCESS and signed.output == key.package_signature(message)
    key.package_verify(signed.output, message)

    opened = job(model, memory, pk.PUBLIC, key.public_record(), signed.output)
    assert opened.status == H.ST_SUCCESS and opened.output == key.signature_block(message)

    sealed = job(model, memory, pk.PUBLIC, key.public_record(), key.encryption_block(message, rng))
    assert key.package_decrypt(sealed.output) == message

    ciphertext = key.package_encrypt(message)
    recovered = job(model, memory, pk.PRIVATE, key.wrapped_record(DEVICE_KEY), ciphertext)
    assert recovered.output.split(b"\x00", 2)[2] == message


def test_failures():
    key = pk.RsaKey.generate()
    memory = Memory()
    model = pk.PkModel(memory.read)
    model.load_device_key(DEVICE_KEY)
    block = key.signature_block(b"x")
    assert job(model, memory, pk.PRIVATE, key.wrapped_record(DEVICE_KEY, dp=key.dp ^ 2), block).status == H.ST_FAULT_CHECK
    assert job(model, memory, pk.PUBLIC, key.public_record(), key.n.to_bytes(128, "big")).status == H.ST_MALFORMED
    assert job(model, memory, pk.PRIVATE, key.wrapped_record(bytes(32)), block).status == H.ST_KEY_UNWRAP_FAIL
    assert job(model, memory, 2, key.public_record(), block).status == H.ST_MALFORMED
    assert job(model, memory, pk.PUBLIC, key.public_record(), block, curve=1).status == H.ST_MALFORMED
    assert job(model, memory, pk.PUBLIC, key.public_record(), block, size_bits=1000).status == H.ST_MALFORMED
    assert job(model, memory, pk.PUBLIC, key.public_record(), block, patch={45: 1}).status == H.ST_MALFORMED
    model.add_bus_error(0x1000, 0x1001)
    assert job(model, memory, pk.PRIVATE, key.wrapped_record(bytes(32)), block).status == H.ST_BUS_ERROR
    reduced = pk.PkModel(memory.read, pka=False)
    assert job(reduced, memory, pk.PUBLIC, key.public_record(), block).status == H.ST_MALFORMED


def test_curve_constants_match_the_package():
    for curve in (pk.P256, pk.P384):
        gx, gy = pk.package_point(curve, 1)
        assert curve.on_curve(gx, gy)
        assert pk.package_point(curve, curve.n - 1) == (gx, curve.p - gy)
        assert not curve.on_curve(gx, gy + 1)


def ecc_job(model, memory, opcode, operation, key_raw, values, curve=pk.P256, **options):
    memory.write(0x1000, key_raw)
    memory.write(0x8000, b"".join(pk.be(value, curve) for value in values))
    desc = pk.pk_descriptor(opcode, 1, operation, curve.bits, 0x1000, 0x8000, 0x9000, curve=curve.code, **options)
    return model.submit(0, 0, desc, 0)


def test_ecc_jobs():
    rng = random.Random(9)
    memory = Memory()
    model = pk.PkModel(memory.read)
    model.load_device_key(DEVICE_KEY)
    for curve in (pk.P256, pk.P384):
        d = rng.randrange(1, curve.n)
        qx, qy = pk.package_point(curve, d)
        private = pk.ecc_private_record(curve, d, DEVICE_KEY)
        public = pk.ecc_public_record(curve, qx, qy)
        assert len(private) == 8 * (curve.words + 1)

        assert ecc_job(model, memory, H.OP_PK_ECDH, pk.ECDH_KEYGEN, private, [], curve).status == H.ST_FAULT_CHECK
        model.drbg_usable = True
        keygen = ecc_job(model, memory, H.OP_PK_ECDH, pk.ECDH_KEYGEN, private, [], curve)
        assert keygen.status == H.ST_SUCCESS and keygen.output == pk.be(qx, curve) + pk.be(qy, curve)

        peer = rng.randrange(1, curve.n)
        px, py = pk.package_point(curve, peer)
        shared = ecc_job(model, memory, H.OP_PK_ECDH, pk.ECDH_SHARED, private, [px, py], curve)
        assert shared.output == pk.package_shared(curve, peer, qx, qy)
        assert ecc_job(model, memory, H.OP_PK_ECDH, pk.ECDH_SHARED, private, [px, py + 1], curve).status == H.ST_MALFORMED

        signer = ec.derive_private_key(d, curve.package_curve)
        e = rng.randbytes(curve.length)
        r, s = utils.decode_dss_signature(signer.sign(e, ec.ECDSA(utils.Prehashed(pk.HASHES[curve.code]()))))
        value = int.from_bytes(e, "big")
        assert ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_VERIFY, public, [value, r, s], curve).status == H.ST_SUCCESS
        assert ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_VERIFY, public, [value, r, s ^ 1], curve).status == H.ST_ICV_MISMATCH
        assert ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_VERIFY, public, [value, 0, s], curve).status == H.ST_ICV_MISMATCH
        assert ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_SIGN, private, [value], curve).status == H.ST_SUCCESS
        zero = pk.ecc_private_record(curve, 0, DEVICE_KEY)
        assert ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_SIGN, zero, [value], curve).status == H.ST_MALFORMED
        assert ecc_job(model, memory, H.OP_PK_ECDH, pk.ECDSA_SIGN, private, [value], curve).status == H.ST_MALFORMED

        # a dry entropy port leaves a job that takes random words free to fail, and verify not
        model.drbg_starving = True
        either = ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_SIGN, private, [value], curve)
        assert [candidate.status for candidate in either.candidates] == [H.ST_SUCCESS, H.ST_FAULT_CHECK]
        assert ecc_job(model, memory, H.OP_PK_ECDSA, pk.ECDSA_VERIFY, public, [value, r, s], curve).candidates is None
        model.drbg_starving = False
        model.drbg_usable = False


def test_nonce_from_drbg():
    rng = random.Random(11)
    source = drbg.CtrDrbg(bytearray(rng.randbytes(4096)), 1024)
    source.instantiate()
    for curve, places in ((pk.P256, (1, 2, 3)), (pk.P384, (2, 3, 5, 6))):
        blocks = drbg_iv.output_blocks(source, 8, 8)
        k = pk.nonce_from_words(curve, [int.from_bytes(blocks[place], "big") for place in places])
        d = rng.randrange(1, curve.n)
        e = rng.randrange(2 ** (8 * curve.length))
        r = pk.package_point(curve, k)[0] % curve.n
        s = pow(k, -1, curve.n) * (e + r * d) % curve.n
        assert pk.package_verify(curve, *pk.package_point(curve, d), pk.be(e, curve), r, s)
        assert pk.signature_nonce(curve, d, e, r, s) == k
        assert pk.find_nonce(source, curve, k) == (8, places)
        assert pk.find_nonce(source, curve, (k + 1) % curve.n) is None
