# Reserved argument bits

from dataclasses import dataclass, field

import cocotb
from azmodel import codes, commands
from azmodel.commands import with_reserved_bits

from host_env import *  # noqa: F403
from test_commands import DispatchMirror

SRC = 0x8000_0000_2000
START = 1 << 20
GOLD = codes.gps_ca(3)
SHORT = codes.lfsr(5, 0x12, 0x1F)
OUTPUTS = ("codeng_cmds", "chan_cmds", "loop_cmds", "bsync_cmds", "acq_jobs", "weil_cmds",
           "rd_cmds", "loads", "sec_writes", "epoch_cfgs", "pps_cfgs", "order")
REGISTERS = (("STATUS", STATUS), ("ERR_STATUS", ERR_STATUS), ("CMD_STATUS", CMD_STATUS),
             ("CMD_OVERFLOW_COUNT", CMD_OVERFLOW_COUNT), ("CMD_REJECT_COUNT", CMD_REJECT_COUNT))


# A case pushes its setup, then the command under test, then follow-up commands that show what the
# command staged (a code, loop settings or a channel that applies its secondary code)
@dataclass
class Case:
    name: str
    subject: commands.Command
    setup: list = field(default_factory=list)
    follow: list = field(default_factory=list)


def start(channel, **settings):
    values = dict(band=0, carrier_rate=0x0123_4567, code_rate=0x1900_0000, fraction=0x8000_0000,
                  chip=3, start_count=START, carrier_phase=0x4000_0000, spacing=7)
    values.update(settings)
    return commands.chan_start(channel, **values)


def running(channel, code=GOLD):
    return [commands.chan_code(channel, code), start(channel)]


def searchable(channel, slot):
    """A channel that names a loaded secondary slot with its secondary code off."""
    code = codes.CodeDef(codes.CODE_LFSR, 31, a_stages=5, a_taps=0x12, a_init=0x1F, sec_slot=slot)
    return [commands.secondary_load(slot, SRC, 30), commands.chan_code(channel, code),
            start(channel)]


def cases(env):
    last_band = env.num_bands - 1
    gold_boc = codes.gold(0x204, codes.GPS_G2_TAPS, 0x3FF, 0x155, len=1023, stages_a=10,
                          stages_b=10, short_a=1000, boc=1)
    secondary = codes.lfsr(5, 0x12, 0x1F, sec_slot=2)
    return {
        commands.OP_CHAN_CODE: [
            Case("Gold code with BOC and a short cycle", commands.chan_code(17, gold_boc),
                 follow=[start(17)]),
            Case("Weil code", commands.chan_code(18, codes.weil(10223, 5, 7, 0b1011001, 4, boc=2)),
                 follow=[start(18)]),
            Case("memory code", commands.chan_code(19, codes.mem(40, 8000, boc=3)),
                 follow=[start(19)]),
            Case("acquisition code", commands.chan_code(104, GOLD),
                 follow=[commands.acq(0, 1, 1, 0, 500, 1, 1023)]),
            Case("channel 105", commands.chan_code(105, GOLD)),
            Case("18 stages", commands.chan_code(20, codes.CodeDef(codes.CODE_LFSR, 31,
                                                                   a_stages=18, a_init=1))),
            Case("Weil length not prime + 7", commands.chan_code(
                20, codes.CodeDef(codes.CODE_WEIL, 100, prime=10223, shift=5, slot=4))),
        ],
        commands.OP_CHAN_START: [
            Case("last band, loop where built", start(21, band=last_band, spacing=3,
                                                     dump_periods=5, loop_enable=env.has_loop),
                 setup=[commands.chan_code(21, GOLD)]),
            Case("band 1", start(21, band=1), setup=[commands.chan_code(21, GOLD)]),
            Case("secondary index", start(22, sec_index=7),
                 setup=[commands.secondary_load(2, SRC, 20), commands.chan_code(22, secondary)]),
            Case("secondary index past the code", start(22, sec_index=20),
                 setup=[commands.secondary_load(2, SRC, 20), commands.chan_code(22, secondary)]),
            Case("prompt chip past the code", start(23, chip=31),
                 setup=[commands.chan_code(23, SHORT)]),
            Case("code rate of 2^31", start(23, code_rate=1 << 31),
                 setup=[commands.chan_code(23, GOLD)]),
            Case("no staged code", start(24)),
            Case("channel 104", start(104)),
            Case("running channel", start(25), setup=running(25)),
        ],
        commands.OP_CHAN_STOP: [
            Case("running channel", commands.chan_stop(26), setup=running(26)),
            Case("channel 104", commands.chan_stop(104)),
        ],
        commands.OP_CHAN_UPDATE: [
            Case("every field", commands.chan_update(27, carrier_rate=0x0765_4321,
                                                     code_rate=0x1900_0042, spacing=2,
                                                     dump_periods=4, sec_index=5,
                                                     loop=env.has_loop),
                 setup=running(27)),
            Case("spacing alone", commands.chan_update(27, spacing=9), setup=running(27)),
            Case("dump periods of 0", commands.chan_update(27, dump_periods=0), setup=running(27)),
            Case("stopped channel", commands.chan_update(28, carrier_rate=5)),
            Case("channel 104", commands.chan_update(104, code_rate=5)),
        ],
        commands.OP_CHAN_LOOP: [
            Case("settings bound by an update", commands.chan_loop(
                29, [0x0100_1234, 0x0200_2345, 0x0300_3456, 0x0400_4567, 0x0500_5678,
                     0x0600_6789], third_order=True, pilot=True, fll=True, cn0_window=50,
                phase_lock=0x60, code_lock=0x30, aiding=0x1234),
                 setup=running(29), follow=[commands.chan_update(29, loop=True)]),
            Case("C/N0 window of 0", commands.chan_loop(29, [0] * 6, cn0_window=0),
                 setup=running(29)),
            Case("stopped channel", commands.chan_loop(30, [0] * 6)),
        ],
        commands.OP_CODE_LOAD: [
            Case("1,000 chips", commands.code_load(41, SRC, 1000)),
            Case("unaligned source", commands.code_load(41, SRC + 4, 1000)),
            Case("past the last slot", commands.code_load(127, SRC, 4097)),
            Case("slot in use", commands.code_load(51, SRC, 64),
                 setup=running(31, codes.mem(50, 8000))),
        ],
        commands.OP_SECONDARY_LOAD: [
            Case("100 chips", commands.secondary_load(3, SRC, 100)),
            Case("2,049 chips", commands.secondary_load(3, SRC, 2049)),
            Case("slot in use", commands.secondary_load(2, SRC, 20),
                 setup=[commands.secondary_load(2, SRC, 20)] + running(32, secondary)),
        ],
        commands.OP_LEGENDRE_BUILD: [
            Case("prime 10,223", commands.legendre_build(6, 10223)),
            Case("prime 5", commands.legendre_build(6, 5)),
            Case("past the last slot", commands.legendre_build(125, 16383)),
            Case("slot in use", commands.legendre_build(50, 7),
                 setup=running(33, codes.mem(50, 8000))),
        ],
        commands.OP_ACQ: [
            Case("capture on the last band", commands.acq(
                last_band, 2, 4, -5000, 250, 41, 2046, job_id=0x5A, lo_rate=0xDEAD_BEEF,
                capture_count=0x1_2345_6789), setup=[commands.chan_code(104, GOLD)]),
            Case("band 1, held snapshot", commands.acq(1, 1, 16, 750, 500, 64, 1023, job_id=7,
                                                       capture=False),
                 setup=[commands.chan_code(104, GOLD)]),
            Case("17 groups", commands.acq(0, 1, 17, 0, 500, 1, 1023),
                 setup=[commands.chan_code(104, GOLD)]),
            Case("chips not a multiple of the length", commands.acq(0, 1, 1, 0, 500, 1, 1000),
                 setup=[commands.chan_code(104, GOLD)]),
            Case("no staged code", commands.acq(0, 1, 1, 0, 500, 1, 1023)),
        ],
        commands.OP_BITSYNC: [
            Case("3 ms sums", commands.bitsync(34, 3, 20, 4.0, 50, 400), setup=running(34)),
            Case("1 ms sums", commands.bitsync(34, 1, 2, 0.5, 1, 1), setup=running(34)),
            Case("21 periods per bit", commands.bitsync(34, 3, 21), setup=running(34)),
            Case("stopped channel", commands.bitsync(35)),
        ],
        commands.OP_SECONDARY_SEARCH: [
            Case("with apply", commands.secondary_search(36, 500, apply=True),
                 setup=searchable(36, 1), follow=[commands.secondary_search(36, 100)]),
            Case("without apply", commands.secondary_search(36, 4095), setup=searchable(36, 1)),
            Case("0 periods", commands.secondary_search(36, 0), setup=searchable(36, 1)),
            Case("stopped channel", commands.secondary_search(37, 100)),
        ],
        commands.OP_EPOCH: [
            Case("schedule", commands.epoch(40_920, 100_000)),
            Case("first epoch at 1", commands.epoch(100, 1)),
            Case("stop", commands.epoch(0, 0)),
        ],
        commands.OP_PPS: [
            Case("schedule", commands.pps(100_000, phase=5, period=0, width=4092)),
            Case("phase 13", commands.pps(100_000, phase=13)),
            Case("width of the period", commands.pps(100_000, period=1000, width=1000)),
            Case("stop", commands.pps_stop()),
        ],
    }


def channels_of(case):
    named = [commands.fields(c).get("ch") for c in case.setup + [case.subject] + case.follow]
    return sorted({c for c in named if c is not None and c < NUM_CHANNELS})


async def run_case(env, case, subject):
    """Push the case from a fresh reset and return what the bench saw and the model's events."""

    # Start from reset with empty records and a new model
    await env.reset()
    env.events.clear()
    for name in OUTPUTS:
        getattr(env, name).clear()
    mirror = DispatchMirror(env)
    for command in case.setup + [subject] + case.follow:
        assert await env.command(command.opcode, command.args) == 0, f"{command.name} refused"
        mirror.push(command.opcode, command.args)
        await env.idle(timeout=200_000)

    # Read the registers that the dispatcher drives and the status of every channel named
    registers = {name: await env.read(address) for name, address in REGISTERS}
    for channel in channels_of(case):
        registers[f"CHAN_STATUS {channel}"] = await env.read(CHAN_STATUS + 4 * channel)
    seen = dict(events=list(env.events), registers=registers,
                **{name: list(getattr(env, name)) for name in OUTPUTS})
    return seen, [(e.event_type, e.word1) for e in mirror.block.events]


def event_summary(events):
    summary = []
    for event in events:
        if event["event_type"] == EV_CMD_REJECTED:
            summary.append(f"rejected with cause {event['word1'] >> 8 & 0xFF}")
        else:
            summary.append("done" if event["event_type"] == EV_CMD_DONE
                           else f"event 0x{event['event_type']:02x}")
    return summary


def differences(plain, reserved):
    return {key: (plain[key], reserved[key]) for key in plain if plain[key] != reserved[key]}


def words(command):
    return " ".join(f"{word:08x}" for word in command.args)


async def check_opcode(dut, opcode):
    env = HostEnv(dut, seed=opcode)
    await env.start()
    for k in range(32):
        env.memory[SRC + 8 * k] = (0x0F0F_00FF_1234_5678 * (k + 1)) & ((1 << 64) - 1)
    faults = []
    case_list = cases(env)[opcode]
    for case in case_list:

        # Run the case as encoded and with reserved bits, and hold both to the model
        reserved = with_reserved_bits(case.subject)
        plain_seen, plain_model = await run_case(env, case, case.subject)
        reserved_seen, reserved_model = await run_case(env, case, reserved)
        got = [(e["event_type"], e["word1"]) for e in plain_seen["events"]]
        assert got == plain_model, f"{case.name}: events {got}, model {plain_model}"
        assert reserved_model == plain_model, f"{case.name}: the model reads a reserved bit"
        outcome = event_summary(plain_seen["events"])

        # List every case that the reserved bits change, then fail once for all of them
        diff = differences(plain_seen, reserved_seen)
        if diff:
            faults.append(case.name)
            dut._log.error("%s %s: ARG0 to ARG7 %s as encoded, %s with reserved bits; expected "
                           "%s, seen %s; differing %s", case.subject.name, case.name,
                           words(case.subject), words(reserved), outcome,
                           event_summary(reserved_seen["events"]), diff)
        else:
            dut._log.info("%s %s: %s alike with reserved bits (%s)", case.subject.name,
                          case.name, outcome or "accepted", words(reserved))
    name = commands.OPCODE_NAMES[opcode]
    assert not faults, f"{name}: reserved bits changed " + ", ".join(faults)


@cocotb.test()
async def test_reserved_chan_code(dut):
    """CHAN_CODE ignores reserved bits, in every code type's layout."""
    await check_opcode(dut, commands.OP_CHAN_CODE)


@cocotb.test()
async def test_reserved_chan_start(dut):
    """CHAN_START ignores reserved bits, the future band bit ARG0[14] among them."""
    await check_opcode(dut, commands.OP_CHAN_START)


@cocotb.test()
async def test_reserved_chan_stop(dut):
    """CHAN_STOP ignores reserved bits."""
    await check_opcode(dut, commands.OP_CHAN_STOP)


@cocotb.test()
async def test_reserved_chan_update(dut):
    """CHAN_UPDATE ignores reserved bits."""
    await check_opcode(dut, commands.OP_CHAN_UPDATE)


@cocotb.test()
async def test_reserved_chan_loop(dut):
    """CHAN_LOOP ignores reserved bits."""
    await check_opcode(dut, commands.OP_CHAN_LOOP)


@cocotb.test()
async def test_reserved_code_load(dut):
    """CODE_LOAD ignores reserved bits."""
    await check_opcode(dut, commands.OP_CODE_LOAD)


@cocotb.test()
async def test_reserved_secondary_load(dut):
    """SECONDARY_LOAD ignores reserved bits."""
    await check_opcode(dut, commands.OP_SECONDARY_LOAD)


@cocotb.test()
async def test_reserved_legendre_build(dut):
    """LEGENDRE_BUILD ignores reserved bits."""
    await check_opcode(dut, commands.OP_LEGENDRE_BUILD)


@cocotb.test()
async def test_reserved_acq(dut):
    """ACQ ignores reserved bits, the future band bit ARG0[2] among them."""
    await check_opcode(dut, commands.OP_ACQ)


@cocotb.test()
async def test_reserved_bitsync(dut):
    """BITSYNC ignores reserved bits."""
    await check_opcode(dut, commands.OP_BITSYNC)


@cocotb.test()
async def test_reserved_secondary_search(dut):
    """SECONDARY_SEARCH ignores reserved bits."""
    await check_opcode(dut, commands.OP_SECONDARY_SEARCH)


@cocotb.test()
async def test_reserved_epoch(dut):
    """EPOCH ignores reserved bits (its four words are named whole, the unused ones are set)."""
    await check_opcode(dut, commands.OP_EPOCH)


@cocotb.test()
async def test_reserved_pps(dut):
    """PPS ignores reserved bits."""
    await check_opcode(dut, commands.OP_PPS)
