# Weight reciprocal

import numpy as np

MANTISSA_W = 10


def table():
    """Reciprocal of the centre of each normalized mantissa interval, round(2^19 / (m + 0.5))."""
    mantissa = np.arange(1 << (MANTISSA_W - 1), 1 << MANTISSA_W, dtype=np.int64)
    return ((1 << 21) // (2 * mantissa + 1) + 1) >> 1


TABLE = table()


def lookup(denominator):
    """Mantissa q and exponent s with 1 / m close to q / 2^(s + 10).

    s is the position of the leading one of m, and the ten bits from the
    leading one down (zeros shifted in below 512) select the table entry.
    An input of zero gives the result of an input of one.
    """
    m = np.maximum(np.asarray(denominator, dtype=np.int64), 1)
    exponent = np.frexp(m.astype(np.float64))[1].astype(np.int64) - 1
    drop = exponent - (MANTISSA_W - 1)
    mantissa = np.where(drop >= 0, m >> np.maximum(drop, 0), m << np.maximum(-drop, 0))
    return TABLE[mantissa - (1 << (MANTISSA_W - 1))], exponent
