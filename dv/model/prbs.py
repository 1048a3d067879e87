import numpy as np

LEVELS = np.array([-3, -1, 1, 3], dtype=np.int64)
GRAY_BITS = np.array([[0, 0], [0, 1], [1, 1], [1, 0]], dtype=np.uint8)  # per level index, MSB first

# Seed convention: the first 31 bits of the stream, MSB of the integer first.
# The checker seeds from received bits, so only the recurrence must match the testbench.
DEFAULT_SEED = 0x7FFFFFFF


def seed_bits(seed=DEFAULT_SEED):
    seed &= 0x7FFFFFFF
    if seed == 0:
        raise ValueError("PRBS31 seed must be nonzero")
    return np.array([(seed >> (30 - i)) & 1 for i in range(31)], dtype=np.uint8)


def prbs31(count, seed=DEFAULT_SEED):
    bits = np.zeros(max(count, 31), dtype=np.uint8)
    bits[:31] = seed_bits(seed)
    done = 31

    # b(n) = b(n-31) ^ b(n-28), extended by squaring the polynomial so every
    # numpy step covers 28 * 2^k new bits at once
    while done < count:
        scale = 1
        while 31 * scale * 2 <= done:
            scale *= 2
        stop = min(count, done + 28 * scale)
        bits[done:stop] = bits[done - 31 * scale:stop - 31 * scale] ^ bits[done - 28 * scale:stop - 28 * scale]
        done = stop
    return bits[:count]


def prbs31_step(state, count):
    # bit-serial form: state holds the last 31 bits, newest in bit 0
    out = np.zeros(count, dtype=np.uint8)
    for i in range(count):
        bit = ((state >> 30) ^ (state >> 27)) & 1
        state = ((state << 1) | bit) & 0x7FFFFFFF
        out[i] = bit
    return out, state


def bits_to_levels(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    pairs = bits[: len(bits) // 2 * 2].reshape(-1, 2)
    code = (pairs[:, 0].astype(np.int64) << 1) | pairs[:, 1]
    index = code ^ (code >> 1)
    return LEVELS[index]


def levels_to_bits(levels):
    index = level_index(levels)
    return GRAY_BITS[index].reshape(-1)


def level_index(levels):
    levels = np.asarray(levels, dtype=np.int64)
    if np.any((levels & 1) == 0) or np.any(np.abs(levels) > 3):
        raise ValueError("PAM4 levels must be -3, -1, +1 or +3")
    return (levels + 3) >> 1


def prbs31_symbols(count, seed=DEFAULT_SEED):
    return bits_to_levels(prbs31(2 * count, seed))
