# Spreading code generators

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

LFSR_MAX_STAGES = 17
CODE_RAM_SLOTS = 128
CODE_RAM_SLOT_CHIPS = 4096
CODE_RAM_CHIPS = CODE_RAM_SLOTS * CODE_RAM_SLOT_CHIPS
SECONDARY_MAX_CHIPS = 2048
WEIL_INSERT = 0b0110100
CODE_LFSR = 0
CODE_WEIL = 1
CODE_MEMORY = 2


# LFSR primitives

def taps_from_exponents(stages, exponents):
    taps = 1 << (stages - 1)
    for e in exponents:
        if 0 < e < stages:
            taps |= 1 << (e - 1)
    return taps


def lfsr_step(stages, taps, state):
    mask = (1 << stages) - 1
    out = (state >> (stages - 1)) & 1
    feedback = (state & taps).bit_count() & 1
    return out, ((state << 1) | feedback) & mask


def lfsr_run(stages, taps, state, count):
    mask = (1 << stages) - 1
    top = stages - 1
    chips = bytearray(count)
    for t in range(count):
        chips[t] = (state >> top) & 1
        state = ((state << 1) | ((state & taps).bit_count() & 1)) & mask
    return np.frombuffer(bytes(chips), dtype=np.uint8).copy(), state


def lfsr_state_after(stages, taps, state, steps):
    return lfsr_run(stages, taps, state, steps)[1]


@lru_cache(maxsize=256)
def _lfsr_cycle(stages, taps, init, count):
    chips, _ = lfsr_run(stages, taps, init, count)
    chips.setflags(write=False)
    return chips


def lfsr_chips(stages, taps, init, count, short=0):
    if short and short < count:
        cycle = _lfsr_cycle(stages, taps, init, short)
        return np.resize(cycle, count)
    return _lfsr_cycle(stages, taps, init, count).copy()


def lfsr_code(length, a_stages, a_taps, a_init, a_short=0,
              b_enable=False, b_stages=2, b_taps=0, b_init=0, b_short=0):
    chips = lfsr_chips(a_stages, a_taps, a_init, length, a_short)
    if b_enable:
        chips ^= lfsr_chips(b_stages, b_taps, b_init, length, b_short)
    return chips


# Legendre and Weil codes

@lru_cache(maxsize=16)
def _legendre(p):
    table = np.zeros(p, dtype=np.uint8)
    x = np.arange(1, p, dtype=np.int64)
    table[(x * x) % p] = 1
    table[0] = 0
    table.setflags(write=False)
    return table


# Bit k is 1 for a nonzero quadratic residue k, also when p is not prime
def legendre_table(p):
    return _legendre(p).copy()


def insert_chips(bits7):
    return np.array([(bits7 >> (6 - j)) & 1 for j in range(7)], dtype=np.uint8)


def weil_from_table(table, shift, insert_at, insert=WEIL_INSERT):
    p = len(table)
    k = np.arange(p)
    w = table ^ table[(k + shift) % p]
    return np.concatenate([w[:insert_at], insert_chips(insert), w[insert_at:]]).astype(np.uint8)


def weil_code(prime, shift, insert_at, insert=WEIL_INSERT):
    return weil_from_table(_legendre(prime), shift, insert_at, insert)


# Chip packing for memory images

def unpack_chips(data, count):
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:count].copy()


def pack_chips(chips):
    chips = np.asarray(chips, dtype=np.uint8)
    padded = np.zeros(-(-len(chips) // 64) * 64, dtype=np.uint8)
    padded[: len(chips)] = chips
    return np.packbits(padded, bitorder="little").tobytes()


class CodeRam:
    def __init__(self):
        self.bits = np.zeros(CODE_RAM_CHIPS, dtype=np.uint8)

    def load(self, slot, chips):
        chips = np.asarray(chips, dtype=np.uint8)
        start = slot * CODE_RAM_SLOT_CHIPS
        if start + len(chips) > CODE_RAM_CHIPS:
            raise ValueError("code load beyond the code RAM")
        self.bits[start : start + len(chips)] = chips

    def build_legendre(self, slot, p):
        self.load(slot, _legendre(p))

    def read(self, slot, count, offset=0):
        start = slot * CODE_RAM_SLOT_CHIPS + offset
        return self.bits[start : start + count].copy()


# Secondary codes and BOC

def secondary_chip(chips, s0, period):
    return int(chips[(s0 + period) % len(chips)])


def secondary_stream(chips, s0, count):
    chips = np.asarray(chips, dtype=np.uint8)
    return chips[(s0 + np.arange(count)) % len(chips)]


def boc_bit(sixteenth, boc):
    if boc == 0:
        return np.zeros_like(np.asarray(sixteenth), dtype=np.uint8)
    return ((np.asarray(sixteenth) >> (4 - boc)) & 1).astype(np.uint8)


# Code definitions

@dataclass(frozen=True)
class CodeDef:
    code_type: int
    length: int
    a_stages: int = 2
    a_taps: int = 0
    a_init: int = 0
    a_short: int = 0
    b_enable: bool = False
    b_stages: int = 2
    b_taps: int = 0
    b_init: int = 0
    b_short: int = 0
    prime: int = 0
    shift: int = 0
    insert_at: int = 0
    insert: int = WEIL_INSERT
    slot: int = 0
    boc: int = 0
    sec_enable: bool = False
    sec_slot: int = 0


def lfsr(stages, taps, init, length=None, short=0, boc=0, sec_slot=None):
    length = (1 << stages) - 1 if length is None else length
    return CodeDef(CODE_LFSR, length, a_stages=stages, a_taps=taps, a_init=init, a_short=short,
                   boc=boc, sec_enable=sec_slot is not None, sec_slot=sec_slot or 0)


def gold(taps_a, taps_b, init_a, init_b, len=1023, stages_a=None, stages_b=None,
         short_a=0, short_b=0, boc=0, sec_slot=None):
    stages_a = stages_a or max(taps_a.bit_length(), init_a.bit_length(), 2)
    stages_b = stages_b or max(taps_b.bit_length(), init_b.bit_length(), 2)
    return CodeDef(CODE_LFSR, len, a_stages=stages_a, a_taps=taps_a, a_init=init_a,
                   a_short=short_a, b_enable=True, b_stages=stages_b, b_taps=taps_b,
                   b_init=init_b, b_short=short_b, boc=boc, sec_enable=sec_slot is not None,
                   sec_slot=sec_slot or 0)


def weil(prime, shift, insert_at, insert=WEIL_INSERT, table_slot=0, boc=0, sec_slot=None):
    return CodeDef(CODE_WEIL, prime + 7, prime=prime, shift=shift, insert_at=insert_at,
                   insert=insert, slot=table_slot, boc=boc, sec_enable=sec_slot is not None,
                   sec_slot=sec_slot or 0)


def mem(slot, length, boc=0, sec_slot=None):
    return CodeDef(CODE_MEMORY, length, slot=slot, boc=boc, sec_enable=sec_slot is not None,
                   sec_slot=sec_slot or 0)


# GPS C/A codes as Gold codes with a delayed G2 start state

GPS_G1_TAPS = 0x204
GPS_G2_TAPS = taps_from_exponents(10, [2, 3, 6, 8, 9, 10])
GPS_CA_G2_DELAY = (5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
                   469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862)


def gps_ca(prn, boc=0, sec_slot=None):
    b_init = lfsr_state_after(10, GPS_G2_TAPS, 0x3FF, 1023 - GPS_CA_G2_DELAY[prn - 1])
    return gold(GPS_G1_TAPS, GPS_G2_TAPS, 0x3FF, b_init, len=1023, stages_a=10, stages_b=10,
                boc=boc, sec_slot=sec_slot)


# Chips of a definition

def code_chips(code, ram=None):
    if code.code_type == CODE_LFSR:
        return lfsr_code(code.length, code.a_stages, code.a_taps, code.a_init, code.a_short,
                         code.b_enable, code.b_stages, code.b_taps, code.b_init, code.b_short)
    if code.code_type == CODE_WEIL:
        if ram is None:
            table = _legendre(code.prime)
        else:
            table = ram.read(code.slot, code.prime)
        return weil_from_table(table, code.shift, code.insert_at, code.insert)
    if code.code_type == CODE_MEMORY:
        if ram is None:
            raise ValueError("a memory code needs a code RAM")
        return ram.read(code.slot, code.length)
    raise ValueError(f"unknown code type {code.code_type}")


def code_stream(code, first_chip, count, ram=None, chips=None):
    period = code_chips(code, ram) if chips is None else chips
    return period[(first_chip + np.arange(count)) % len(period)]
