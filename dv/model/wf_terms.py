# Term recoding and step schedule

import numpy as np

OPERAND_BITS = 16


def naf_digits(value):
    """Return the nonzero NAF digits of a 16-bit signed value as (sign, exponent) pairs."""
    digits = []
    remaining = int(value)
    exponent = 0
    while remaining != 0:
        if remaining & 1:
            digit = 2 - (remaining & 3)
            remaining -= digit
            digits.append((digit, exponent))
        remaining >>= 1
        exponent += 1
    if exponent > OPERAND_BITS:
        raise ValueError(f"operand {value} needs NAF digit {exponent - 1}")
    return digits


def _build_count_table():
    table = np.zeros(1 << OPERAND_BITS, dtype=np.int8)
    for raw in range(1 << OPERAND_BITS):
        value = raw - (1 << OPERAND_BITS) if raw >= 1 << (OPERAND_BITS - 1) else raw
        table[raw] = len(naf_digits(value))
    return table


_COUNT_TABLE = None


def term_counts(values):
    """Return the NAF term count of every element of an integer array."""
    global _COUNT_TABLE
    if _COUNT_TABLE is None:
        _COUNT_TABLE = _build_count_table()
    index = np.asarray(values, dtype=np.int64) & 0xFFFF
    return _COUNT_TABLE[index]


def step_lengths(act_counts, wgt_counts, lmin):
    """Return (L, pairs) for each step from [steps, 8, 16] term-count arrays."""
    act_counts = act_counts.astype(np.int32)
    wgt_counts = wgt_counts.astype(np.int32)
    lane_act = act_counts.max(axis=1)
    lane_wgt = wgt_counts.max(axis=1)
    busiest = (lane_act * lane_wgt).max(axis=1)
    lengths = np.maximum(np.asarray(lmin, dtype=np.int64), busiest)
    pairs = (act_counts.sum(axis=1).astype(np.int64) * wgt_counts.sum(axis=1)).sum(axis=1)
    return lengths, pairs
