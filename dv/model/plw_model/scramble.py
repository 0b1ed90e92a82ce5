"""PDCCH scrambling sequence and descrambling (TS 38.211 sections 5.2.1, 7.3.2.3).

sequence() is a direct Gold-sequence implementation, checked against
py3gpp.nrPRBS by the model self-checks.
"""

from functools import lru_cache

import numpy as np

GOLD_OFFSET = 1600
GOLD_DEGREE = 31
LLR_MIN = -127


@lru_cache(maxsize=4096)
def _sequence(c_init, length):
    total = length + GOLD_OFFSET + GOLD_DEGREE
    x1 = np.zeros(total, dtype=np.uint8)
    x2 = np.zeros(total, dtype=np.uint8)
    x1[0] = 1
    for i in range(GOLD_DEGREE):
        x2[i] = (c_init >> i) & 1
    for n in range(total - GOLD_DEGREE):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    bits = x1[GOLD_OFFSET:GOLD_OFFSET + length] ^ x2[GOLD_OFFSET:GOLD_OFFSET + length]
    return bits.tobytes()


def sequence(c_init, length):
    """First length bits c(0) .. c(length - 1) of the sequence for c_init."""
    return np.frombuffer(_sequence(int(c_init), int(length)), dtype=np.uint8).astype(int)


def descramble(llrs, c_init):
    """Read -128 as -127 and negate soft bit i where c(i) is 1."""
    values = np.maximum(np.asarray(llrs, dtype=np.int64), LLR_MIN)
    c = sequence(c_init, values.size)
    return np.where(c == 1, -values, values)


def scramble_bits(bits, c_init):
    """Transmit side: b XOR c."""
    b = np.asarray(bits, dtype=int)
    return b ^ sequence(c_init, b.size)
