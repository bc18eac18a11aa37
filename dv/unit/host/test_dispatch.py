"""Dispatcher tests: command FIFO, validation, rejection events and the unit commands."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from host_env import *  # noqa: F403

# GPS C/A code 1: G1 = 1 + x^3 + x^10, G2 = 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10, both all ones
GOLD = dict(a_stages=10, b_stages=10, b_enable=1, length=1023, a_taps=0x204, a_init=0x3FF,
            b_taps=0x3A6, b_init=0x3FF, a_short=0, b_short=0)


def chan_code_args(channel, code_type=0, boc=0, sec_enable=0, sec_slot=0, a_stages=10, b_stages=10,
                   b_enable=0, length=1023, a_taps=0x204, a_init=0x3FF, b_taps=0, b_init=0,
                   a_short=0, b_short=0):
    arg0 = (channel | code_type << 8 | boc << 12 | sec_enable << 16 | sec_slot << 18
            | a_stages << 20 | b_stages << 25 | b_enable << 30)
    return [arg0, length, a_taps, a_init, b_taps, b_init, a_short, b_short]


def chan_start_args(channel, band=0, spacing_m1=7, loop=0, sec_index=0, carrier_rate=0x01234567,
                    code_rate=0x19000000, fraction=0x80000000, start_chip=0, dump_periods=1,
                    start=0x1000, carrier_phase=0x40000000):
    arg0 = (channel | (band & 1) << 8 | spacing_m1 << 9 | loop << 13 | (band >> 1) << 14
            | sec_index << 16)
    return [arg0, carrier_rate, code_rate, fraction, start_chip | dump_periods << 24,
            start & 0xFFFFFFFF, start >> 32, carrier_phase]


async def expect_reject(env, opcode, args, cause, channel=None):
    """Push one command and check its CMD_REJECTED event."""
    number = (await env.read(CMD_STATUS)) >> 16
    count = len(env.events)
    assert await env.command(opcode, args) == 0
    await env.idle()
    assert len(env.events) == count + 1, f"opcode {opcode:#x}: {len(env.events) - count} events"
    event = env.events[-1]
    assert event["event_type"] == EV_CMD_REJECTED, event
    word1 = event["word1"]
    assert word1 & 0xFF == opcode, f"event opcode {word1 & 0xFF:#x}"
    assert (word1 >> 8) & 0xFF == cause, f"opcode {opcode:#x}: cause {(word1 >> 8) & 0xFF}, expected {cause}"
    assert word1 >> 16 == number, f"command number {word1 >> 16}, expected {number}"
    if channel is not None:
        assert event["channel"] == channel
    return event


async def expect_accept(env, opcode, args):
    count = len(env.events)
    assert await env.command(opcode, args) == 0
    await env.idle()
    assert len(env.events) == count, f"opcode {opcode:#x} raised {env.events[count:]}"


@cocotb.test()
async def test_fifo_fill(dut):
    """The 33rd push while the dispatcher is held gets SLVERR; every command still runs in order."""
    env = HostEnv(dut)
    await env.start()
    env.event_ready = False

    # An unknown opcode holds the dispatcher on its event
    assert await env.command(0xFF, [0x5A5A0001, 2, 3, 4, 5, 6, 7, 8]) == 0
    await ClockCycles(dut.core_clk_i, 20)
    assert await env.read(CMD_STATUS) == (1 << 16) | (0xFF << 8) | 0
    for index in range(32):
        assert await env.write(CMD_OPCODE, 0xF0) == 0, f"push {index + 2} refused"
    status = await env.read(CMD_STATUS)
    assert status & 0x3F == 32 and status >> 16 == 33, hex(status)
    assert (await env.read(STATUS) >> 2) & 0x3F == 32
    assert (await env.read(STATUS) >> 1) & 1 == 1
    assert await env.write(CMD_OPCODE, 0xF1) == 2, "push into a full FIFO must get SLVERR"
    assert await env.write(CMD_OPCODE, 0xF2) == 2
    assert await env.read(CMD_OVERFLOW_COUNT) == 2
    assert await env.read(CMD_OVERFLOW_COUNT) == 0
    assert await env.read(ERR_STATUS) & 1 == 1
    assert (await env.read(CMD_STATUS)) >> 16 == 33, "a refused push took a command number"
    assert await env.read(CMD_ARG0) == 0x5A5A0001, "arguments changed"

    # Release the events queue and see every rejection in order
    env.event_ready = True
    await env.idle(timeout=20000)
    assert len(env.events) == 33
    for number, event in enumerate(env.events):
        expected_opcode = 0xFF if number == 0 else 0xF0
        assert event["event_type"] == EV_CMD_REJECTED
        assert event["word1"] == (number << 16) | (BAD_OPCODE << 8) | expected_opcode, hex(event["word1"])
    assert await env.read(CMD_REJECT_COUNT) == 33
    assert (await env.read(ERR_STATUS)) >> ERR_CMD_REJECTED & 1
    assert await env.read(CMD_STATUS) == 33 << 16
    dut._log.info("33 commands rejected in order after the overflow")


@cocotb.test()
async def test_reject_holds_next_command(dut):
    """A rejection waits for its event to be accepted before the next command runs."""
    env = HostEnv(dut)
    await env.start()
    env.event_ready = False
    dut.sample_count_i.value = 500
    await env.command(0x00)
    await env.command(EPOCH, [1000, 0, 2000, 0])
    await ClockCycles(dut.core_clk_i, 200)
    assert env.epoch_cfgs == [], "EPOCH ran before the rejection's event was accepted"
    assert (await env.read(CMD_STATUS) >> 8) & 0xFF == 0x00
    assert await env.read(CMD_STATUS) & 0x3F == 1
    env.event_ready = True
    await env.idle()
    assert len(env.events) == 1 and env.epoch_cfgs == [dict(valid=1, period=1000, first=2000)]
    assert env.events[0]["words23"] == 500, "event words 2 and 3 carry the sample count"


@cocotb.test()
async def test_bad_opcode_and_absent_units(dut):
    """Unknown opcodes and commands for units this build leaves out are rejected."""
    env = HostEnv(dut)
    await env.start()
    for opcode in [0x00, 0x0E, 0x7F, 0x80, 0xFF]:
        await expect_reject(env, opcode, [], BAD_OPCODE)
    for opcode in [CHAN_LOOP, CODE_LOAD, LEGENDRE_BUILD, ACQ, BITSYNC, SECONDARY_SEARCH]:
        await expect_reject(env, opcode, [3, 0, 0, 1, 0, 0, 0, 0], UNIT_ABSENT)

    # Weil and memory codes need az_weil
    await expect_reject(env, CHAN_CODE, chan_code_args(4, code_type=1, length=10230, a_taps=10223,
                                                       a_init=5, b_taps=7, b_init=0), UNIT_ABSENT, 4)
    await expect_reject(env, CHAN_CODE, chan_code_args(4, code_type=2, length=4092, a_taps=0),
                        UNIT_ABSENT, 4)

    # Loop enable and loop settings need az_loop
    await expect_accept(env, CHAN_CODE, chan_code_args(4))
    await expect_reject(env, CHAN_START, chan_start_args(4, loop=1), UNIT_ABSENT, 4)
    await expect_accept(env, CHAN_START, chan_start_args(4))
    await expect_reject(env, CHAN_UPDATE, [4 | 1 << 13, 0, 0, 0], UNIT_ABSENT, 4)
    assert await env.read(CMD_REJECT_COUNT) == 15


@cocotb.test()
async def test_chan_code_checks(dut):
    """CHAN_CODE rejects bad channels and fields and a busy acquisition channel."""
    env = HostEnv(dut)
    await env.start()
    await expect_reject(env, CHAN_CODE, chan_code_args(105), BAD_CHANNEL, 105)
    await expect_reject(env, CHAN_CODE, chan_code_args(127), BAD_CHANNEL, 127)
    await expect_reject(env, CHAN_CODE, chan_code_args(5, code_type=3), BAD_ARGUMENT)
    for stages in [0, 1, 18, 31]:
        await expect_reject(env, CHAN_CODE, chan_code_args(5, a_stages=stages), BAD_ARGUMENT)
        await expect_reject(env, CHAN_CODE, chan_code_args(5, b_enable=1, b_stages=stages),
                            BAD_ARGUMENT)
    for length in [0, 1]:
        await expect_reject(env, CHAN_CODE, chan_code_args(5, length=length), BAD_ARGUMENT)
    for stages in [2, 17]:
        await expect_accept(env, CHAN_CODE, chan_code_args(5, a_stages=stages, b_enable=1,
                                                           b_stages=stages, length=131071))
    await expect_accept(env, CHAN_CODE, chan_code_args(5, length=2))

    # Pseudo-channel 104 is busy while an acquisition job runs
    dut.acq_busy_i.value = 1
    await expect_reject(env, CHAN_CODE, chan_code_args(104), CHANNEL_BUSY, 104)
    dut.acq_busy_i.value = 0
    await expect_accept(env, CHAN_CODE, chan_code_args(104))
    assert env.codeng_cmds == [] and env.chan_cmds == [], "CHAN_CODE touched a unit"


def first_chip(start_chip, length):
    return (start_chip + length - 2) % length


@cocotb.test()
async def test_chan_start_stop(dut):
    """CHAN_START sets up the code engine, waits for it and starts the correlator; CHAN_STOP undoes it."""
    env = HostEnv(dut, seed=3)
    await env.start()
    env.codeng_ready_rate = 0.5
    env.corr_ready_rate = 0.5
    rng = random.Random(11)
    generation = {}
    for trial in range(12):
        channel = rng.choice([0, 17, 51, 103])
        length = rng.choice([31, 127, 1023, 2, 131071])
        start_chip = rng.choice([0, 1, 2, length - 1, rng.randrange(length)]) % length
        code = dict(GOLD, length=length, boc=rng.randrange(4), a_short=rng.randrange(1 << 17),
                    b_short=rng.randrange(1 << 17))
        await expect_accept(env, CHAN_CODE, chan_code_args(channel, **code))
        start_args = chan_start_args(channel, band=rng.randrange(env.num_bands),
                                     spacing_m1=rng.randrange(16),
                                     sec_index=rng.randrange(2048), carrier_rate=rng.getrandbits(32),
                                     code_rate=rng.getrandbits(31), fraction=rng.getrandbits(32),
                                     start_chip=start_chip, dump_periods=rng.randrange(1, 256),
                                     start=rng.getrandbits(64), carrier_phase=rng.getrandbits(32))
        env.order.clear()
        setups = len(env.codeng_cmds)
        await expect_accept(env, CHAN_START, start_args)
        generation[channel] = (generation.get(channel, 0) + 1) % 16

        # Code engine first, with the staged code and the first window chip
        setup = env.codeng_cmds[setups]
        assert env.order[:2] == [("codeng", CODENG_SETUP, channel), ("corr", CHAN_OP_START, channel)]
        assert setup["gen"] == generation[channel]
        assert setup["first_chip"] == first_chip(start_chip, length), (setup["first_chip"], start_chip)
        expected_cfg = dict(code_type=0, sec_enable=0, sec_slot=0, **code)
        assert setup["cfg"] == expected_cfg, (setup["cfg"], expected_cfg)

        # Then the correlator, with every field
        start = env.chan_cmds[-1]
        arg0 = start_args[0]
        expected = dict(op=CHAN_OP_START, channel=channel, gen=generation[channel], tag=0,
                        band=(arg0 >> 8 & 1) | (arg0 >> 14 & 1) << 1, loop_enable=0,
                        spacing=arg0 >> 9 & 0xF,
                        dump_periods=start_args[4] >> 24, boc=code["boc"], sec_enable=0,
                        sec_slot=0, sec_index=arg0 >> 16 & 0x7FF, length=length,
                        start_chip=start_chip, carrier_rate=start_args[1],
                        code_rate=start_args[2], code_fraction=start_args[3],
                        carrier_phase=start_args[7],
                        start_count=start_args[5] | start_args[6] << 32)
        for name, value in expected.items():
            assert start[name] == value, f"{name}: {start[name]:#x} != {value:#x}"

        # A second start finds the channel busy
        await expect_reject(env, CHAN_START, start_args, CHANNEL_BUSY, channel)
        assert await env.read(CHAN_STATUS + 4 * channel) & 0x1F == (generation[channel] << 1) | 1

        # Stop goes to the correlator, then tears down the code context
        env.order.clear()
        await expect_accept(env, CHAN_STOP, [channel])
        assert env.order == [("corr", CHAN_OP_STOP, channel), ("codeng", CODENG_TEARDOWN, channel)]
        assert env.chan_cmds[-1]["gen"] == generation[channel]
        assert env.codeng_cmds[-1]["gen"] == generation[channel]
        assert await env.read(CHAN_STATUS + 4 * channel) & 1 == 0
    dut._log.info("12 start and stop pairs checked")


@cocotb.test()
async def test_chan_start_waits_for_code_engine(dut):
    """The correlator start is not sent before the code engine reports its setup done."""
    env = HostEnv(dut)
    await env.start()
    env.done_delay = 300
    await expect_accept(env, CHAN_CODE, chan_code_args(8))
    await env.command(CHAN_START, chan_start_args(8))
    await ClockCycles(dut.core_clk_i, 250)
    assert len(env.codeng_cmds) == 1 and env.chan_cmds == []
    assert (await env.read(CMD_STATUS) >> 8) & 0xFF == CHAN_START
    await env.idle()
    assert len(env.chan_cmds) == 1


@cocotb.test()
async def test_chan_start_checks(dut):
    """CHAN_START rejects bad channels, fields, missing codes and bands this build leaves out."""
    env = HostEnv(dut)
    await env.start()
    await expect_reject(env, CHAN_START, chan_start_args(104), BAD_CHANNEL, 104)
    await expect_reject(env, CHAN_START, chan_start_args(9), NO_CODE, 9)
    await expect_accept(env, CHAN_CODE, chan_code_args(9, length=1023))
    await expect_reject(env, CHAN_START, chan_start_args(9, dump_periods=0), BAD_ARGUMENT)
    await expect_reject(env, CHAN_START, chan_start_args(9, code_rate=0x80000000), BAD_ARGUMENT)
    await expect_reject(env, CHAN_START, chan_start_args(9, start_chip=1023), BAD_ARGUMENT)
    await expect_reject(env, CHAN_START, chan_start_args(9, start_chip=0x1FFFF), BAD_ARGUMENT)
    # A band that the build lacks, band 3 always, comes after the channel and before the fields
    for band in range(env.num_bands, 4):
        await expect_reject(env, CHAN_START, chan_start_args(9, band=band), UNIT_ABSENT, 9)
    await expect_reject(env, CHAN_START, chan_start_args(104, band=3), BAD_CHANNEL, 104)
    await expect_reject(env, CHAN_START, chan_start_args(9, band=3, dump_periods=0), UNIT_ABSENT)
    for band in range(1, env.num_bands):
        await expect_accept(env, CHAN_START, chan_start_args(9, band=band))
        assert env.chan_cmds[-1]["band"] == band, env.chan_cmds[-1]
        await expect_accept(env, CHAN_STOP, [9])

    # Two-band firmware's encoding: a band-0 start at 1/8 chip sets ARG0[9] and stays on band 0
    await expect_accept(env, CHAN_START, chan_start_args(9, spacing_m1=1))
    assert env.chan_cmds[-1]["band"] == 0 and env.chan_cmds[-1]["spacing"] == 1, env.chan_cmds[-1]
    await expect_accept(env, CHAN_STOP, [9])

    # The staged code stays for the next start
    await expect_accept(env, CHAN_START, chan_start_args(9, start_chip=1022, code_rate=0x7FFFFFFF,
                                                         dump_periods=255))
    await expect_reject(env, CHAN_STOP, [104], BAD_CHANNEL)
    await expect_accept(env, CHAN_STOP, [9])
    await expect_accept(env, CHAN_STOP, [9])
    assert env.codeng_cmds[-1]["op"] == CODENG_TEARDOWN


def assert_bare_teardown(teardown, channel, generation):
    """A teardown names its channel and generation and carries no code fields."""
    assert teardown["op"] == CODENG_TEARDOWN and teardown["channel"] == channel, teardown
    assert teardown["gen"] == generation, f"teardown generation {teardown['gen']} != {generation}"
    loaded = {name: value for name, value in teardown["cfg"].items() if value}
    assert not loaded, f"teardown of channel {channel} carries code fields {loaded}"
    assert teardown["first_chip"] == 0, f"teardown first chip {teardown['first_chip']:#x}"


@cocotb.test()
async def test_stop_without_staged_code(dut):
    """CHAN_STOP of a channel that holds no staged code sends a teardown with no code fields, so
    no unwritten or stale code RAM word leaves the dispatcher."""
    env = HostEnv(dut)
    await env.start()

    # Stop a channel whose code RAM word no test writes, then two that earlier tests staged
    # before this test's reset
    for channel in (57, 0, 103):
        env.order.clear()
        await expect_accept(env, CHAN_STOP, [channel])
        assert env.order == [("corr", CHAN_OP_STOP, channel), ("codeng", CODENG_TEARDOWN, channel)]
        assert_bare_teardown(env.codeng_cmds[-1], channel, 0)
        dut._log.info("stop of unstaged channel %d: teardown without code fields", channel)

    # A staged code that never ran stays out of the teardown too
    await expect_accept(env, CHAN_CODE, chan_code_args(40, **GOLD))
    await expect_accept(env, CHAN_STOP, [40])
    assert_bare_teardown(env.codeng_cmds[-1], 40, 0)

    # The channel then starts with its staged code and stops again
    await expect_accept(env, CHAN_START, chan_start_args(40, start_chip=5))
    setup = env.codeng_cmds[-1]
    assert setup["op"] == CODENG_SETUP and setup["gen"] == 1
    assert setup["cfg"] == dict(code_type=0, boc=0, sec_enable=0, sec_slot=0, **GOLD), setup["cfg"]
    assert setup["first_chip"] == first_chip(5, GOLD["length"])
    await expect_accept(env, CHAN_STOP, [40])
    assert_bare_teardown(env.codeng_cmds[-1], 40, 1)
    dut._log.info("staged channel 40 stopped before and after its start")


@cocotb.test()
async def test_chan_update(dut):
    """CHAN_UPDATE carries its mask, fields and the channel's next update tag."""
    env = HostEnv(dut)
    await env.start()
    await expect_reject(env, CHAN_UPDATE, [20 | 0x1F00, 1, 2, 3], CHANNEL_IDLE, 20)
    await expect_reject(env, CHAN_UPDATE, [104, 0, 0, 0], BAD_CHANNEL)
    await expect_accept(env, CHAN_CODE, chan_code_args(20))
    await expect_accept(env, CHAN_START, chan_start_args(20))
    rng = random.Random(5)
    for tag in range(1, 300):
        mask = rng.randrange(32)
        args = [20 | mask << 8, rng.getrandbits(32), rng.getrandbits(31),
                rng.randrange(1, 256) | rng.randrange(16) << 8 | rng.randrange(2048) << 16]
        await expect_accept(env, CHAN_UPDATE, args)
        update = env.chan_cmds[-1]
        assert update["op"] == CHAN_OP_UPDATE and update["channel"] == 20 and update["gen"] == 1
        assert update["tag"] == tag % 256, f"tag {update['tag']} != {tag % 256}"
        expected_mask = dict(carrier_rate=mask & 1, code_rate=mask >> 1 & 1, spacing=mask >> 2 & 1,
                             dump_periods=mask >> 3 & 1, sec_index=mask >> 4 & 1, loop=0)
        assert update["mask"] == expected_mask
        assert update["carrier_rate"] == args[1] and update["code_rate"] == args[2]
        assert update["dump_periods"] == args[3] & 0xFF
        assert update["spacing"] == args[3] >> 8 & 0xF
        assert update["sec_index"] == args[3] >> 16 & 0x7FF
        if tag > 12:
            break

    # Enabled fields are checked, disabled ones are not
    await expect_reject(env, CHAN_UPDATE, [20 | 1 << 11, 0, 0, 0], BAD_ARGUMENT)
    await expect_reject(env, CHAN_UPDATE, [20 | 1 << 9, 0, 0x80000000, 1], BAD_ARGUMENT)
    await expect_accept(env, CHAN_UPDATE, [20 | 1 << 8, 5, 0x80000000, 0])
    assert env.chan_cmds[-1]["tag"] == 14

    # A new start restarts the tag
    await expect_accept(env, CHAN_STOP, [20])
    await expect_reject(env, CHAN_UPDATE, [20 | 1 << 8, 0, 0, 0], CHANNEL_IDLE)
    await expect_accept(env, CHAN_START, chan_start_args(20))
    await expect_accept(env, CHAN_UPDATE, [20 | 1 << 8, 0, 0, 0])
    assert env.chan_cmds[-1]["tag"] == 1 and env.chan_cmds[-1]["gen"] == 2


@cocotb.test()
async def test_secondary_load(dut):
    """SECONDARY_LOAD reads memory into the slot, reports done, and guards slots in use."""
    env = HostEnv(dut)
    await env.start()
    rng = random.Random(8)
    base = 0x8000_0000_1000
    for k in range(32):
        env.memory[base + 8 * k] = rng.getrandbits(64)

    # Bad arguments
    await expect_reject(env, SECONDARY_LOAD, [2, (base & 0xFFFFFFFF) | 4, base >> 32, 99],
                        BAD_ARGUMENT)
    await expect_reject(env, SECONDARY_LOAD, [2, base & 0xFFFFFFFF, base >> 32, 2048], BAD_ARGUMENT)

    # Loads of 1, 100 and 2,048 chips
    for slot, chips in [(2, 100), (1, 1), (3, 2048)]:
        writes = len(env.sec_writes)
        number = (await env.read(CMD_STATUS)) >> 16
        assert await env.command(SECONDARY_LOAD, [slot, base & 0xFFFFFFFF, base >> 32, chips - 1]) == 0
        await env.idle()
        words = (chips + 63) // 64
        assert env.rd_cmds[-1] == (base, words)
        assert env.sec_writes[writes:] == [(slot, k, env.memory[base + 8 * k]) for k in range(words)]
        event = env.events[-1]
        assert event["event_type"] == EV_CMD_DONE
        assert event["word1"] == (number << 16) | SECONDARY_LOAD

    # A read error rejects the load
    env.read_error_address = base
    await expect_reject(env, SECONDARY_LOAD, [0, base & 0xFFFFFFFF, base >> 32, 127], LOAD_ERROR)
    env.read_error_address = None

    # A start with the secondary code takes the slot's length and checks the index
    await expect_accept(env, CHAN_CODE, chan_code_args(30, sec_enable=1, sec_slot=2))
    await expect_reject(env, CHAN_START, chan_start_args(30, sec_index=100), BAD_ARGUMENT)
    await expect_accept(env, CHAN_START, chan_start_args(30, sec_index=99))
    start = env.chan_cmds[-1]
    assert start["sec_enable"] == 1 and start["sec_slot"] == 2 and start["sec_length_m1"] == 99
    assert start["sec_index"] == 99

    # A slot used by an active channel is refused, others are not
    await expect_reject(env, SECONDARY_LOAD, [2, base & 0xFFFFFFFF, base >> 32, 63], SLOT_IN_USE)
    await expect_accept_done(env, [3, base & 0xFFFFFFFF, base >> 32, 63])

    # An update of the secondary index is checked against the slot's length
    await expect_reject(env, CHAN_UPDATE, [30 | 1 << 12, 0, 0, 100 << 16], BAD_ARGUMENT)
    await expect_accept(env, CHAN_UPDATE, [30 | 1 << 12, 0, 0, 99 << 16])
    assert env.chan_cmds[-1]["sec_length_m1"] == 99

    # An unloaded slot has no length, so a start on it is refused
    await expect_accept(env, CHAN_CODE, chan_code_args(31, sec_enable=1, sec_slot=0))
    await expect_reject(env, CHAN_START, chan_start_args(31, sec_index=0), BAD_ARGUMENT)

    # Once the channel stops, the slot is free
    await expect_accept(env, CHAN_STOP, [30])
    await expect_accept_done(env, [2, base & 0xFFFFFFFF, base >> 32, 63])


async def expect_accept_done(env, args):
    count = len(env.events)
    assert await env.command(SECONDARY_LOAD, args) == 0
    await env.idle()
    assert len(env.events) == count + 1 and env.events[-1]["event_type"] == EV_CMD_DONE, env.events[count:]


@cocotb.test()
async def test_epoch_and_pps(dut):
    """EPOCH and PPS program the time base after their checks."""
    env = HostEnv(dut)
    await env.start()
    dut.sample_count_i.value = 0x1_0000_0000
    await expect_accept(env, EPOCH, [100000, 0, 0x0000_1000, 0x1])
    assert env.epoch_cfgs[-1] == dict(valid=1, period=100000, first=0x1_0000_1000)
    await expect_reject(env, EPOCH, [100000, 0, 0, 1], BAD_ARGUMENT)
    await expect_reject(env, EPOCH, [1, 1, 0xFFFFFFFF, 0], BAD_ARGUMENT)
    await expect_accept(env, EPOCH, [0, 0, 0, 0])
    assert env.epoch_cfgs[-1]["valid"] == 0
    assert len(env.epoch_cfgs) == 2

    await expect_accept(env, PPS, [0x2000, 0x1, 12, 0, 65535])
    assert env.pps_cfgs[-1] == dict(valid=1, first=0x1_0000_2000, phase=12, period=40920000,
                                    width=65535)
    await expect_accept(env, PPS, [0x3000, 0x1, 0, 1000, 999])
    assert env.pps_cfgs[-1] == dict(valid=1, first=0x1_0000_3000, phase=0, period=1000, width=999)
    await expect_reject(env, PPS, [0x3000, 0x1, 13, 1000, 10], BAD_ARGUMENT)
    await expect_reject(env, PPS, [0x3000, 0x1, 3, 1000, 0], BAD_ARGUMENT)
    await expect_reject(env, PPS, [0x3000, 0x1, 3, 1000, 1000], BAD_ARGUMENT)
    await expect_accept(env, PPS, [0, 0, 1 << 8, 0, 0])
    assert env.pps_cfgs[-1]["valid"] == 0
    assert len(env.pps_cfgs) == 3


def schedule_args(opcode, first):
    """EPOCH with N = 1000, or PPS with phase 3, period 1000 and width 1, from sample first."""
    if opcode == EPOCH:
        return [1000, 0, first & 0xFFFFFFFF, first >> 32]
    return [first & 0xFFFFFFFF, first >> 32, 3, 1000, 1]


@cocotb.test()
async def test_schedule_first_sample_rule(dut):
    """EPOCH and PPS accept a first sample above the count of the last slot that starts within
    two cycles after the check's reading of SAMPLE_COUNT, with a held slot phase."""
    env = HostEnv(dut)
    await env.start()
    count = 0x1_FFFF_FFFF
    dut.sample_count_i.value = count
    for opcode in (EPOCH, PPS):
        for phase in range(13):
            dut.slot_phase_i.value = phase
            due = phase in (0, 11, 12)
            dut._log.info("opcode %#x, slot phase %d: first sample %s %#x", opcode, phase,
                          "above" if due else "at", count + 1)
            await expect_reject(env, opcode, schedule_args(opcode, count), BAD_ARGUMENT)
            if due:
                await expect_reject(env, opcode, schedule_args(opcode, count + 1), BAD_ARGUMENT)
                await expect_accept(env, opcode, schedule_args(opcode, count + 2))
            else:
                await expect_accept(env, opcode, schedule_args(opcode, count + 1))
    dut.slot_phase_i.value = 0


@cocotb.test()
async def test_schedule_before_first_sample(dut):
    """Before the first sample (count 0, slot sequencer not running) EPOCH and PPS reject a first
    sample of 0 or 1 and accept 2."""
    env = HostEnv(dut)
    await env.start()
    dut.sample_count_i.value = 0
    dut.slot_phase_i.value = 0
    for opcode in (EPOCH, PPS):
        for first in (0, 1):
            await expect_reject(env, opcode, schedule_args(opcode, first), BAD_ARGUMENT)
        await expect_accept(env, opcode, schedule_args(opcode, 2))
        dut._log.info("opcode %#x before the first sample: 0 and 1 rejected, 2 accepted", opcode)
    assert env.epoch_cfgs == [dict(valid=1, period=1000, first=2)]
    assert len(env.pps_cfgs) == 1 and env.pps_cfgs[0]["first"] == 2


@cocotb.test()
async def test_schedule_first_sample_fires(dut):
    """With slots running, every accepted EPOCH or PPS names a first sample that the new setting
    decides: above the count that the time base shows in the cycle the setting arrives."""
    env = HostEnv(dut)
    await env.start()
    rng = random.Random(21)
    trials = 200
    settings = []
    count = 5000

    async def slots():
        nonlocal count
        cycle = 0
        while True:
            await FallingEdge(dut.core_clk_i)
            phase = cycle % 13
            dut.slot_phase_i.value = phase
            # The time base shows the count of a sample from the cycle after its slot start
            if phase == 1:
                count += 1
                dut.sample_count_i.value = count
            cycle += 1

    async def watch():
        while True:
            await RisingEdge(dut.core_clk_i)
            for opcode, valid, cfg, offset in ((EPOCH, dut.epoch_cfg_valid_o, dut.epoch_cfg_o, 0),
                                               (PPS, dut.pps_cfg_valid_o, dut.pps_cfg_o, 52)):
                if int(valid.value):
                    first = (int(cfg.value) >> offset) & ((1 << 64) - 1)
                    settings.append((opcode, first, int(dut.sample_count_i.value)))

    dut.sample_count_i.value = count
    cocotb.start_soon(slots())
    cocotb.start_soon(watch())
    tight = 0
    rejected = 0
    for trial in range(trials):
        opcode = EPOCH if trial % 2 == 0 else PPS
        await ClockCycles(dut.core_clk_i, rng.randrange(1, 40))
        before = len(env.events)
        # Aim near the count at the check, since the argument writes take several slots
        assert await env.command(opcode, schedule_args(opcode, count + rng.randrange(1, 4))) == 0
        await env.idle()
        if len(env.events) > before:
            assert env.events[-1]["event_type"] == EV_CMD_REJECTED, env.events[-1]
            rejected += 1
    for opcode, first, shown in settings:
        assert first > shown, f"opcode {opcode:#x} accepted first sample {first}, but the time " \
            f"base showed {shown} when the setting arrived"
        tight += first == shown + 1
    dut._log.info("%d settings accepted (%d on the next sample), %d rejected", len(settings),
                  tight, rejected)
    assert len(settings) + rejected == trials
    assert tight > 0 and rejected > 0, "the trials never met the boundary"
