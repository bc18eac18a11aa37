# Command field layout tests

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes, commands


def bits(*ranges):
    mask = 0
    for high, low in ranges:
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


ALL = bits((31, 0))

# Named bits of each argument word, typed in from the field tables and paragraphs of the
# interface specification (section Commands)
CHAN_CODE_ARG0 = bits((6, 0), (9, 8), (13, 12), (16, 16), (19, 18), (24, 20), (29, 25), (30, 30))
TABLES = [
    (commands.chan_code(5, codes.gps_ca(3)),
     [CHAN_CODE_ARG0, bits((16, 0))] + [bits((16, 0))] * 6),
    (commands.chan_code(5, codes.weil(10223, 5, 7, table_slot=2)),
     [CHAN_CODE_ARG0, bits((16, 0)), bits((13, 0)), bits((13, 0)), bits((13, 0), (22, 16)),
      bits((6, 0)), 0, 0]),
    (commands.chan_code(5, codes.mem(3, 100)),
     [CHAN_CODE_ARG0, bits((16, 0)), bits((6, 0)), 0, 0, 0, 0, 0]),
    (commands.chan_start(5, 1, 1, 2, 3, 4, 1 << 40),
     [bits((6, 0), (8, 8), (12, 9), (13, 13), (14, 14), (26, 16)), ALL, ALL, ALL,
      bits((16, 0), (31, 24)),
      ALL, ALL, ALL]),
    (commands.chan_stop(5), [bits((6, 0)), 0, 0, 0, 0, 0, 0, 0]),
    (commands.chan_update(5, spacing=3),
     [bits((6, 0), (13, 8)), ALL, ALL, bits((7, 0), (11, 8), (26, 16)), 0, 0, 0, 0]),
    (commands.chan_loop(5, [1] * 6),
     [bits((6, 0), (11, 8), (23, 16)), ALL, ALL, ALL, ALL, ALL, ALL, ALL]),
    (commands.code_load(1, 0x1000, 100), [bits((6, 0)), ALL, ALL, bits((19, 0)), 0, 0, 0, 0]),
    (commands.secondary_load(1, 0x1000, 100), [bits((1, 0)), ALL, ALL, bits((11, 0)), 0, 0, 0, 0]),
    (commands.legendre_build(1, 7), [bits((6, 0)), bits((13, 0)), 0, 0, 0, 0, 0, 0]),
    (commands.acq(0, 1, 1, 0, 500, 1, 1023),
     [bits((0, 0), (1, 1), (2, 2), (7, 4), (15, 8), (23, 16)), ALL, bits((15, 0), (22, 16)),
      bits((13, 0)), ALL, ALL, ALL, 0]),
    (commands.bitsync(5), [bits((6, 0), (8, 8), (15, 10)), bits((15, 0)), ALL, 0, 0, 0, 0, 0]),
    (commands.secondary_search(5, 100), [bits((6, 0), (8, 8)), bits((11, 0)), 0, 0, 0, 0, 0, 0]),
    (commands.epoch(5, 100), [ALL, ALL, ALL, ALL, 0, 0, 0, 0]),
    (commands.pps(5), [ALL, ALL, bits((3, 0), (8, 8)), ALL, bits((15, 0)), 0, 0, 0]),
]


def test_named_bits_match_the_tables():
    for command, table in TABLES:
        derived = commands.named_bits(command)
        assert derived == table, f"{command.name}: model {[hex(m) for m in derived]}, " \
            f"tables {[hex(m) for m in table]}"
        assert all(value & ~mask == 0 for value, mask in zip(command.args, derived)), \
            f"{command.name}: the encoder sets a reserved bit"
        print(f"{command.name}: " + " ".join(f"{mask:08x}" for mask in derived))


def test_reserved_bits_leave_the_fields():
    for command, _ in TABLES:
        reserved = commands.with_reserved_bits(command)
        assert commands.fields(reserved) == commands.fields(command), command.name
        unused = [k for k, mask in enumerate(commands.named_bits(command)) if mask == 0]
        assert all(reserved.args[k] == commands.M32 for k in unused), command.name

