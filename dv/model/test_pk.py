"""RSA key records and the pk_rsa job model against the cryptography package."""

import random

from model import pk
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
