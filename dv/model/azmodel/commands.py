# Command argument words

from dataclasses import dataclass, field

from . import codes

OP_CHAN_CODE = 0x01
OP_CHAN_START = 0x02
OP_CHAN_STOP = 0x03
OP_CHAN_UPDATE = 0x04
OP_CHAN_LOOP = 0x05
OP_CODE_LOAD = 0x06
OP_SECONDARY_LOAD = 0x07
OP_LEGENDRE_BUILD = 0x08
OP_ACQ = 0x09
OP_BITSYNC = 0x0A
OP_SECONDARY_SEARCH = 0x0B
OP_EPOCH = 0x0C
OP_PPS = 0x0D
OPCODE_NAMES = {
    OP_CHAN_CODE: "CHAN_CODE", OP_CHAN_START: "CHAN_START", OP_CHAN_STOP: "CHAN_STOP",
    OP_CHAN_UPDATE: "CHAN_UPDATE", OP_CHAN_LOOP: "CHAN_LOOP", OP_CODE_LOAD: "CODE_LOAD",
    OP_SECONDARY_LOAD: "SECONDARY_LOAD", OP_LEGENDRE_BUILD: "LEGENDRE_BUILD", OP_ACQ: "ACQ",
    OP_BITSYNC: "BITSYNC", OP_SECONDARY_SEARCH: "SECONDARY_SEARCH", OP_EPOCH: "EPOCH",
    OP_PPS: "PPS",
}

REJ_BAD_OPCODE = 1
REJ_BAD_CHANNEL = 2
REJ_BAD_ARGUMENT = 3
REJ_UNIT_ABSENT = 4
REJ_CHANNEL_BUSY = 5
REJ_CHANNEL_IDLE = 6
REJ_SLOT_IN_USE = 7
REJ_QUEUE_FULL = 8
REJ_LOAD_ERROR = 9
REJ_NO_CODE = 10

M32 = 0xFFFF_FFFF
PPS_STOP = 1 << 8


@dataclass
class Command:
    opcode: int
    args: list = field(default_factory=lambda: [0] * 8)

    @property
    def name(self):
        return OPCODE_NAMES.get(self.opcode, f"0x{self.opcode:02x}")


def _command(opcode, **words):
    args = [0] * 8
    for index, value in words.items():
        args[int(index[3:])] = value & M32
    return Command(opcode, args)


def _bits(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def _signed(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


# Encoders, one per opcode

def chan_code(ch, code):
    arg0 = (ch & 0x7F) | ((code.code_type & 3) << 8) | ((code.boc & 3) << 12)
    arg0 |= (int(code.sec_enable) << 16) | ((code.sec_slot & 3) << 18)
    words = dict(arg1=code.length & 0x1FFFF)
    if code.code_type == codes.CODE_LFSR:
        arg0 |= ((code.a_stages & 0x1F) << 20) | ((code.b_stages & 0x1F) << 25)
        arg0 |= int(code.b_enable) << 30
        words.update(arg2=code.a_taps, arg3=code.a_init, arg4=code.b_taps, arg5=code.b_init,
                     arg6=code.a_short, arg7=code.b_short)
    elif code.code_type == codes.CODE_WEIL:
        words.update(arg2=code.prime, arg3=code.shift,
                     arg4=(code.insert_at & 0x3FFF) | ((code.insert & 0x7F) << 16),
                     arg5=code.slot & 0x7F)
    else:
        words.update(arg2=code.slot & 0x7F)
    return _command(OP_CHAN_CODE, arg0=arg0, **words)


def chan_start(ch, band, carrier_rate, code_rate, fraction, chip, start_count, carrier_phase=0,
               spacing=15, loop_enable=False, sec_index=0, dump_periods=1):
    arg0 = (ch & 0x7F) | ((band & 1) << 8) | ((spacing & 0xF) << 9) | (int(loop_enable) << 13)
    arg0 |= ((band >> 1 & 1) << 14) | ((sec_index & 0x7FF) << 16)
    return _command(OP_CHAN_START, arg0=arg0, arg1=carrier_rate, arg2=code_rate, arg3=fraction,
                    arg4=(chip & 0x1FFFF) | ((dump_periods & 0xFF) << 24),
                    arg5=start_count & M32, arg6=start_count >> 32, arg7=carrier_phase)


def chan_stop(ch):
    return _command(OP_CHAN_STOP, arg0=ch & 0x7F)


def chan_update(ch, carrier_rate=None, code_rate=None, spacing=None, dump_periods=None,
                sec_index=None, loop=False):
    arg0 = ch & 0x7F
    arg3 = 0
    if carrier_rate is not None:
        arg0 |= 1 << 8
    if code_rate is not None:
        arg0 |= 1 << 9
    if spacing is not None:
        arg0 |= 1 << 10
        arg3 |= (spacing & 0xF) << 8
    if dump_periods is not None:
        arg0 |= 1 << 11
        arg3 |= dump_periods & 0xFF
    if sec_index is not None:
        arg0 |= 1 << 12
        arg3 |= (sec_index & 0x7FF) << 16
    if loop:
        arg0 |= 1 << 13
    return _command(OP_CHAN_UPDATE, arg0=arg0, arg1=carrier_rate or 0, arg2=code_rate or 0,
                    arg3=arg3)


def chan_loop(ch, coefficients, enable=True, third_order=False, pilot=False, fll=False,
              cn0_window=20, phase_lock=0, code_lock=0, aiding=0):
    arg0 = (ch & 0x7F) | (int(enable) << 8) | (int(third_order) << 9) | (int(pilot) << 10)
    arg0 |= (int(fll) << 11) | ((cn0_window & 0xFF) << 16)
    k1, k2, k3, f1, f2, d1 = coefficients
    return _command(OP_CHAN_LOOP, arg0=arg0, arg1=k1, arg2=k2, arg3=k3, arg4=f1, arg5=f2,
                    arg6=d1, arg7=(phase_lock & 0xFF) | ((code_lock & 0xFF) << 8)
                    | ((aiding & 0xFFFF) << 16))


def code_load(slot, src, chips):
    return _command(OP_CODE_LOAD, arg0=slot & 0x7F, arg1=src & M32, arg2=src >> 32,
                    arg3=chips & 0xFFFFF)


def secondary_load(slot, src, chips):
    return _command(OP_SECONDARY_LOAD, arg0=slot & 3, arg1=src & M32, arg2=src >> 32,
                    arg3=(chips - 1) & 0xFFF)


def legendre_build(slot, prime):
    return _command(OP_LEGENDRE_BUILD, arg0=slot & 0x7F, arg1=prime & 0x3FFF)


def acq(band, coh, noncoh, first_bin_hz, step_hz, bins, chips_per_ms, job_id=0, capture=True,
        lo_rate=0, capture_count=0):
    arg0 = (band & 1) | (int(capture) << 1) | ((band >> 1 & 1) << 2) | (((coh - 1) & 0xF) << 4)
    arg0 |= (noncoh & 0xFF) << 8
    arg0 |= (job_id & 0xFF) << 16
    return _command(OP_ACQ, arg0=arg0, arg1=first_bin_hz, arg2=(step_hz & 0xFFFF) | ((bins & 0x7F) << 16),
                    arg3=chips_per_ms & 0x3FFF, arg4=lo_rate, arg5=capture_count & M32,
                    arg6=capture_count >> 32)


def bitsync(ch, tint_ms=3, periods_per_bit=20, margin=4.0, min_sums=50, max_sums=1000):
    arg0 = (ch & 0x7F) | ((1 if tint_ms == 3 else 0) << 8) | (((periods_per_bit - 1) & 0x3F) << 10)
    return _command(OP_BITSYNC, arg0=arg0, arg1=round(margin * 256) & 0xFFFF,
                    arg2=(min_sums & 0xFFFF) | ((max_sums & 0xFFFF) << 16))


def secondary_search(ch, periods, apply=False):
    return _command(OP_SECONDARY_SEARCH, arg0=(ch & 0x7F) | (int(apply) << 8),
                    arg1=periods & 0xFFF)


def epoch(period, first):
    return _command(OP_EPOCH, arg0=period & M32, arg1=period >> 32, arg2=first & M32,
                    arg3=first >> 32)


def pps(first, phase=0, period=0, width=4092):
    return _command(OP_PPS, arg0=first & M32, arg1=first >> 32, arg2=phase & 0xF, arg3=period,
                    arg4=width & 0xFFFF)


def pps_stop():
    return _command(OP_PPS, arg2=PPS_STOP, arg4=1)


# Decoders into named fields

def fields(cmd):
    a = cmd.args
    op = cmd.opcode
    if op == OP_CHAN_CODE:
        f = dict(ch=_bits(a[0], 0, 7), code_type=_bits(a[0], 8, 2), boc=_bits(a[0], 12, 2),
                 sec_enable=_bits(a[0], 16, 1), sec_slot=_bits(a[0], 18, 2),
                 a_stages=_bits(a[0], 20, 5), b_stages=_bits(a[0], 25, 5),
                 b_enable=_bits(a[0], 30, 1), length=_bits(a[1], 0, 17))
        if f["code_type"] == codes.CODE_LFSR:
            f.update(a_taps=_bits(a[2], 0, 17), a_init=_bits(a[3], 0, 17),
                     b_taps=_bits(a[4], 0, 17), b_init=_bits(a[5], 0, 17),
                     a_short=_bits(a[6], 0, 17), b_short=_bits(a[7], 0, 17))
        elif f["code_type"] == codes.CODE_WEIL:
            f.update(prime=_bits(a[2], 0, 14), shift=_bits(a[3], 0, 14),
                     insert_at=_bits(a[4], 0, 14), insert=_bits(a[4], 16, 7),
                     slot=_bits(a[5], 0, 7))
        else:
            f.update(slot=_bits(a[2], 0, 7))
        return f
    if op == OP_CHAN_START:
        return dict(ch=_bits(a[0], 0, 7), band=_bits(a[0], 8, 1) | _bits(a[0], 14, 1) << 1,
                    spacing=_bits(a[0], 9, 4),
                    loop_enable=_bits(a[0], 13, 1), sec_index=_bits(a[0], 16, 11),
                    carrier_rate=a[1], code_rate=a[2], fraction=a[3], chip=_bits(a[4], 0, 17),
                    dump_periods=_bits(a[4], 24, 8), start_count=a[5] | (a[6] << 32),
                    carrier_phase=a[7])
    if op == OP_CHAN_STOP:
        return dict(ch=_bits(a[0], 0, 7))
    if op == OP_CHAN_UPDATE:
        e = a[0]
        return dict(ch=_bits(e, 0, 7),
                    carrier_rate=a[1] if e >> 8 & 1 else None,
                    code_rate=a[2] if e >> 9 & 1 else None,
                    spacing=_bits(a[3], 8, 4) if e >> 10 & 1 else None,
                    dump_periods=_bits(a[3], 0, 8) if e >> 11 & 1 else None,
                    sec_index=_bits(a[3], 16, 11) if e >> 12 & 1 else None,
                    loop=bool(e >> 13 & 1))
    if op == OP_CHAN_LOOP:
        return dict(ch=_bits(a[0], 0, 7), enable=_bits(a[0], 8, 1),
                    third_order=_bits(a[0], 9, 1), pilot=_bits(a[0], 10, 1),
                    fll=_bits(a[0], 11, 1), cn0_window=_bits(a[0], 16, 8),
                    coefficients=tuple(a[1:7]), phase_lock=_bits(a[7], 0, 8),
                    code_lock=_bits(a[7], 8, 8), aiding=_bits(a[7], 16, 16))
    if op == OP_CODE_LOAD:
        return dict(slot=_bits(a[0], 0, 7), src=a[1] | (a[2] << 32), chips=_bits(a[3], 0, 20))
    if op == OP_SECONDARY_LOAD:
        return dict(slot=_bits(a[0], 0, 2), src=a[1] | (a[2] << 32),
                    chips=_bits(a[3], 0, 12) + 1)
    if op == OP_LEGENDRE_BUILD:
        return dict(slot=_bits(a[0], 0, 7), prime=_bits(a[1], 0, 14))
    if op == OP_ACQ:
        return dict(band=_bits(a[0], 0, 1) | _bits(a[0], 2, 1) << 1, capture=_bits(a[0], 1, 1),
                    coh=_bits(a[0], 4, 4) + 1,
                    noncoh=_bits(a[0], 8, 8), job_id=_bits(a[0], 16, 8),
                    first_bin_hz=_signed(a[1]), step_hz=_bits(a[2], 0, 16),
                    bins=_bits(a[2], 16, 7), chips_per_ms=_bits(a[3], 0, 14), lo_rate=a[4],
                    capture_count=a[5] | (a[6] << 32))
    if op == OP_BITSYNC:
        return dict(ch=_bits(a[0], 0, 7), tint_ms=3 if a[0] >> 8 & 1 else 1,
                    periods_per_bit=_bits(a[0], 10, 6) + 1, margin=_bits(a[1], 0, 16) / 256,
                    min_sums=_bits(a[2], 0, 16), max_sums=_bits(a[2], 16, 16))
    if op == OP_SECONDARY_SEARCH:
        return dict(ch=_bits(a[0], 0, 7), apply=_bits(a[0], 8, 1), periods=_bits(a[1], 0, 12))
    if op == OP_EPOCH:
        return dict(period=a[0] | (a[1] << 32), first=a[2] | (a[3] << 32))
    if op == OP_PPS:
        return dict(first=a[0] | (a[1] << 32), phase=_bits(a[2], 0, 4), stop=_bits(a[2], 8, 1), period=a[3],
                    width=_bits(a[4], 0, 16))
    return {}


# Bits that no field names are reserved. Find the named ones by flipping every bit through the
# decoder, from words of all ones. The bits that choose the layout (the code type of CHAN_CODE)
# keep the command's own values, so the masks are those of the command's own layout.

def _flipped(cmd, args, word, bit):
    changed = list(args)
    changed[word] ^= 1 << bit
    return Command(cmd.opcode, changed)


def named_bits(cmd):
    """Mask of the named bits of each argument word."""
    every_bit = [(word, bit) for word in range(8) for bit in range(32)]
    own = fields(cmd)
    base = [M32] * 8
    for word, bit in every_bit:
        if fields(_flipped(cmd, cmd.args, word, bit)).keys() != own.keys():
            base[word] = base[word] & ~(1 << bit) | cmd.args[word] & (1 << bit)
    reference = fields(Command(cmd.opcode, base))
    masks = [0] * 8
    for word, bit in every_bit:
        if fields(_flipped(cmd, base, word, bit)) != reference:
            masks[word] |= 1 << bit
    return masks


def with_reserved_bits(cmd):
    """The command with every reserved bit set, in unused argument words too."""
    args = [(value | ~mask) & M32 for value, mask in zip(cmd.args, named_bits(cmd))]
    return Command(cmd.opcode, args)


def code_from_fields(f):
    if f["code_type"] == codes.CODE_LFSR:
        return codes.CodeDef(codes.CODE_LFSR, f["length"], a_stages=f["a_stages"],
                             a_taps=f["a_taps"], a_init=f["a_init"], a_short=f["a_short"],
                             b_enable=bool(f["b_enable"]), b_stages=f["b_stages"],
                             b_taps=f["b_taps"], b_init=f["b_init"], b_short=f["b_short"],
                             boc=f["boc"], sec_enable=bool(f["sec_enable"]),
                             sec_slot=f["sec_slot"])
    if f["code_type"] == codes.CODE_WEIL:
        return codes.CodeDef(codes.CODE_WEIL, f["length"], prime=f["prime"], shift=f["shift"],
                             insert_at=f["insert_at"], insert=f["insert"], slot=f["slot"],
                             boc=f["boc"], sec_enable=bool(f["sec_enable"]),
                             sec_slot=f["sec_slot"])
    return codes.CodeDef(codes.CODE_MEMORY, f["length"], slot=f["slot"], boc=f["boc"],
                         sec_enable=bool(f["sec_enable"]), sec_slot=f["sec_slot"])
