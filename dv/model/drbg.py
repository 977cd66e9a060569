"""CTR_DRBG with AES-256 and the derivation function, after NIST SP 800-90A sections 10.2.1
and 10.3.2, with the cryptography package's AES as the block cipher."""

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

SEED_BYTES = 48
DF_KEY = bytes(range(32))
INSTANTIATE_SAMPLES = 384
RESEED_SAMPLES = 256
STARTUP_SAMPLES = 1024


def aes_block(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def xor(left, right):
    return bytes(a ^ b for a, b in zip(left, right))


def block_cipher_df(data, length=SEED_BYTES):
    string = len(data).to_bytes(4, "big") + length.to_bytes(4, "big") + data + b"\x80"
    string += bytes(-len(string) % 16)
    temp = b""
    counter = 0
    while len(temp) < 48:
        chain = bytes(16)
        iv = counter.to_bytes(4, "big") + bytes(12)
        for block in [iv] + [string[i : i + 16] for i in range(0, len(string), 16)]:
            chain = aes_block(DF_KEY, xor(chain, block))
        temp += chain
        counter += 1
    key, x = temp[:32], temp[32:48]
    out = b""
    while len(out) < length:
        x = aes_block(key, x)
        out += x
    return out[:length]


class CtrDrbg:
    """Working state and the three functions, fed from one entropy byte stream."""

    def __init__(self, entropy, reseed_interval):
        self.entropy = entropy
        self.position = 0
        self.reseed_interval = reseed_interval
        self.key = None
        self.v = None
        self.counter = 0

    def take(self, count):
        samples = bytes(self.entropy[self.position : self.position + count])
        assert len(samples) == count, "entropy stream exhausted"
        self.position += count
        return samples

    def _update(self, provided):
        temp = b""
        value = int.from_bytes(self.v, "big")
        while len(temp) < SEED_BYTES:
            value = (value + 1) % (1 << 128)
            temp += aes_block(self.key, value.to_bytes(16, "big"))
        temp = xor(temp, provided)
        self.key, self.v = temp[:32], temp[32:]

    def instantiate(self, personalization=b""):
        self.take(STARTUP_SAMPLES)
        seed = block_cipher_df(self.take(INSTANTIATE_SAMPLES) + personalization)
        self.key, self.v = bytes(32), bytes(16)
        self._update(seed)
        self.counter = 1

    def reseed(self, additional=b""):
        seed = block_cipher_df(self.take(RESEED_SAMPLES) + additional)
        self._update(seed)
        self.counter = 1

    def generate(self, blocks):
        if self.counter > self.reseed_interval:
            self.reseed()
        out = b""
        value = int.from_bytes(self.v, "big")
        for _ in range(blocks):
            value = (value + 1) % (1 << 128)
            self.v = value.to_bytes(16, "big")
            out += aes_block(self.key, self.v)
        self._update(bytes(SEED_BYTES))
        self.counter += 1
        return out
