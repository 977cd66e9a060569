"""CBC IVs drawn from the DRBG, matched against the CTR_DRBG model's output blocks."""

from .drbg import CtrDrbg

BLOCK_BYTES = 16

# The specification says the IVs are 16 bytes from the DRBG but not how many blocks one
# generate request of the random port takes. Each request size gives another stream after
# its first request, so we try the usual powers of two and accept the first that explains
# every IV.
REQUEST_SIZES = (8, 1, 2, 4, 16, 32, 64)


def twin(drbg):
    copy = CtrDrbg(drbg.entropy, drbg.reseed_interval)
    copy.position, copy.key, copy.v, copy.counter = drbg.position, drbg.key, drbg.v, drbg.counter
    return copy


def output_blocks(drbg, request_blocks, count):
    """The first count blocks that back-to-back requests of request_blocks would give."""
    state = twin(drbg)
    blocks = []
    while len(blocks) < count:
        out = state.generate(request_blocks)
        blocks += [out[i : i + BLOCK_BYTES] for i in range(0, len(out), BLOCK_BYTES)]
    return blocks[:count]


def explain(drbg, ivs, spare_blocks=48):
    """(request size, stream position of each IV) for the first request size under which
    every IV is a distinct block of the DRBG's output, or None.

    spare_blocks allows for words that other consumers took or that sit unused in buffers."""
    if len(set(ivs)) != len(ivs):
        return None
    for size in REQUEST_SIZES:
        blocks = output_blocks(drbg, size, len(ivs) + spare_blocks)
        if all(iv in blocks for iv in ivs):
            return size, [blocks.index(iv) for iv in ivs]
    return None
