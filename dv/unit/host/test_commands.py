"""Dispatcher tests of the loop, code RAM, acquisition and bit-sync commands.

The row's parameters say which units the build has. A command for a unit that is absent must be
rejected with UNIT_ABSENT; the rest of each test runs only where the unit is present.
"""

import random

import cocotb
import numpy as np
from azmodel.block import Block
from azmodel.commands import Command
from cocotb.triggers import ClockCycles

from host_env import *  # noqa: F403
from test_dispatch import chan_code_args, chan_start_args, expect_accept, expect_reject

SRC = 0x8000_0000_2000
SLOT_CHIPS = 4096


def loop_args(channel, enable=1, third=0, pilot=0, fll=1, window=20, coefficients=None,
              phase_lock=0x60, code_lock=0x30, aiding=0x1234):
    coefficients = coefficients or [0x0100_1234, 0x0200_2345, 0x0300_3456, 0x0400_4567,
                                    0x0500_5678, 0x0600_6789]
    arg0 = channel | enable << 8 | third << 9 | pilot << 10 | fll << 11 | window << 16
    return [arg0] + coefficients + [phase_lock | code_lock << 8 | aiding << 16]


def acq_args(band=0, capture=1, coh=1, noncoh=10, job_id=0x5A, first_bin=-10000, step=500,
             bins=41, chips_per_ms=1023, lo_rate=0x1234_5678, start=0):
    arg0 = ((band & 1) | capture << 1 | (band >> 1) << 2 | (coh - 1) << 4 | noncoh << 8
            | job_id << 16)
    return [arg0, first_bin & 0xFFFFFFFF, step | bins << 16, chips_per_ms, lo_rate,
            start & 0xFFFFFFFF, start >> 32]


def bitsync_args(channel, tint3=1, ppb=20, margin=0x0400, min_sums=50, max_sums=1000):
    return [channel | tint3 << 8 | (ppb - 1) << 10, margin, min_sums | max_sums << 16]


def weil_code_args(channel, prime=10223, shift=5, insert_at=7, slot=0):
    return chan_code_args(channel, code_type=1, length=prime + 7, a_taps=prime, a_init=shift,
                          b_taps=insert_at | 0x34 << 16, b_init=slot)


def memory_code_args(channel, length, slot):
    return chan_code_args(channel, code_type=2, length=length, a_taps=slot)


async def start_env(dut, seed=1):
    env = HostEnv(dut, seed=seed)
    await env.start()
    dut._log.info("build: %d bands, az_weil %d, az_loop %d, az_acq %d, az_bsync %d",
                  env.num_bands, env.has_weil, env.has_loop, env.has_acq, env.has_bsync)
    return env


async def start_channel(env, channel, **kwargs):
    await expect_accept(env, CHAN_CODE, chan_code_args(channel))
    await expect_accept(env, CHAN_START, chan_start_args(channel, **kwargs))


async def expect_done(env, opcode, args):
    """Push one command and check that it ends with CMD_DONE."""
    number = (await env.read(CMD_STATUS)) >> 16
    count = len(env.events)
    assert await env.command(opcode, args) == 0
    await env.idle(timeout=200_000)
    assert len(env.events) == count + 1, env.events[count:]
    event = env.events[-1]
    assert event["event_type"] == EV_CMD_DONE, event
    assert event["word1"] == (number << 16) | opcode, hex(event["word1"])


@cocotb.test()
async def test_loop_commands(dut):
    """CHAN_LOOP stages settings; start, update and stop reach the loop engine in their order."""
    env = await start_env(dut, seed=2)
    config = await env.read(CONFIG)
    assert (config >> 2) & 3 == env.has_weil | env.has_loop << 1, f"CONFIG {config:#x}"
    env.unit_ready_rate = 0.4
    await expect_reject(env, CHAN_LOOP, loop_args(104), BAD_CHANNEL, 104)
    if not env.has_loop:
        await expect_reject(env, CHAN_LOOP, loop_args(6), UNIT_ABSENT, 6)
        await expect_reject(env, CHAN_START, chan_start_args(6, loop=1), UNIT_ABSENT, 6)
        assert env.loop_cmds == []
        dut._log.info("CHAN_LOOP and loop enable rejected without az_loop")
        return
    await expect_reject(env, CHAN_LOOP, loop_args(6, window=0), BAD_ARGUMENT, 6)
    await expect_reject(env, CHAN_LOOP, loop_args(6), CHANNEL_IDLE, 6)
    assert env.loop_cmds == []

    # Start: code engine, loop engine, then the correlator
    env.order.clear()
    await expect_accept(env, CHAN_CODE, chan_code_args(6))
    start_args = chan_start_args(6, loop=1, carrier_rate=0x0ABC_DEF0, code_rate=0x1900_0123)
    await expect_accept(env, CHAN_START, start_args)
    assert env.order == [("codeng", CODENG_SETUP, 6), ("loop", LOOP_OP_START, 6),
                         ("corr", CHAN_OP_START, 6)], env.order
    start = env.loop_cmds[-1]
    assert start["gen"] == 1 and start["loop_enable"] == 1 and start["tag"] == 0
    assert start["carrier_rate"] == 0x0ABC_DEF0 and start["code_rate"] == 0x1900_0123

    # Stage settings: nothing reaches the correlator
    rng = random.Random(4)
    for _ in range(3):
        coefficients = [rng.getrandbits(32) for _ in range(6)]
        args = loop_args(6, enable=rng.randrange(2), third=rng.randrange(2),
                         pilot=rng.randrange(2), fll=rng.randrange(2),
                         window=rng.randrange(1, 256), coefficients=coefficients,
                         phase_lock=rng.getrandbits(8), code_lock=rng.getrandbits(8),
                         aiding=rng.getrandbits(16))
        corr_count = len(env.chan_cmds)
        await expect_accept(env, CHAN_LOOP, args)
        assert len(env.chan_cmds) == corr_count, "CHAN_LOOP reached the correlator"
        stage = env.loop_cmds[-1]
        assert stage["op"] == LOOP_OP_STAGE and stage["channel"] == 6 and stage["gen"] == 1
        settings = stage["settings"]
        expected = dict(enable=args[0] >> 8 & 1, third_order=args[0] >> 9 & 1,
                        pilot=args[0] >> 10 & 1, fll=args[0] >> 11 & 1,
                        cn0_window=args[0] >> 16 & 0xFF, k1=args[1], k2=args[2], k3=args[3],
                        f1=args[4], f2=args[5], d1=args[6],
                        phase_lock_threshold=args[7] & 0xFF,
                        code_lock_threshold=args[7] >> 8 & 0xFF, aiding_ratio=args[7] >> 16)
        assert settings == expected, (settings, expected)

    # An update with the loop bit or a rate binds the staged settings and the commanded rates to
    # its tag before the correlator sees the update; one with neither leaves the loop engine alone
    def bind_fields(command):
        return tuple(command[name] for name in ("tag", "settings_bind", "carrier_set", "code_set",
                                                 "carrier_rate", "code_rate"))

    env.order.clear()
    await expect_accept(env, CHAN_UPDATE, [6 | 1 << 13 | 1 << 8, 77, 0, 0])
    assert env.order == [("loop", LOOP_OP_BIND, 6), ("corr", CHAN_OP_UPDATE, 6)], env.order
    assert bind_fields(env.loop_cmds[-1]) == (1, 1, 1, 0, 77, 0), env.loop_cmds[-1]
    assert env.chan_cmds[-1]["tag"] == 1 and env.chan_cmds[-1]["mask"]["loop"] == 1
    env.order.clear()
    await expect_accept(env, CHAN_UPDATE, [6 | 1 << 8, 78, 0, 0])
    assert env.order == [("loop", LOOP_OP_BIND, 6), ("corr", CHAN_OP_UPDATE, 6)], env.order
    assert bind_fields(env.loop_cmds[-1]) == (2, 0, 1, 0, 78, 0), env.loop_cmds[-1]
    env.order.clear()
    await expect_accept(env, CHAN_UPDATE, [6 | 1 << 9, 0, 0x1234_5678, 0])
    assert env.order == [("loop", LOOP_OP_BIND, 6), ("corr", CHAN_OP_UPDATE, 6)], env.order
    assert bind_fields(env.loop_cmds[-1]) == (3, 0, 0, 1, 0, 0x1234_5678), env.loop_cmds[-1]
    env.order.clear()
    await expect_accept(env, CHAN_UPDATE, [6 | 1 << 10, 0, 0, 3 << 8])
    assert env.order == [("corr", CHAN_OP_UPDATE, 6)], env.order
    await expect_accept(env, CHAN_UPDATE, [6 | 1 << 13, 0, 0, 0])
    assert bind_fields(env.loop_cmds[-1]) == (5, 1, 0, 0, 0, 0), env.loop_cmds[-1]

    # Stop: correlator, loop engine, bit sync, then the code engine
    env.order.clear()
    await expect_accept(env, CHAN_STOP, [6])
    expected_order = [("corr", CHAN_OP_STOP, 6), ("loop", LOOP_OP_STOP, 6)]
    if env.has_bsync:
        expected_order.append(("bsync", BSYNC_OP_STOP, 6))
    expected_order.append(("codeng", CODENG_TEARDOWN, 6))
    assert env.order == expected_order, env.order
    assert env.loop_cmds[-1]["gen"] == 1
    await expect_reject(env, CHAN_LOOP, loop_args(6), CHANNEL_IDLE, 6)

    # A restart carries the next generation
    await expect_accept(env, CHAN_START, chan_start_args(6))
    assert env.loop_cmds[-1]["op"] == LOOP_OP_START and env.loop_cmds[-1]["gen"] == 2
    assert env.loop_cmds[-1]["loop_enable"] == 0
    dut._log.info("%d loop commands checked", len(env.loop_cmds))


@cocotb.test()
async def test_code_load(dut):
    """CODE_LOAD reads the words into the code RAM in order and ends when the RAM reports done."""
    env = await start_env(dut, seed=5)
    rng = random.Random(9)
    for k in range(1100):
        env.memory[SRC + 8 * k] = rng.getrandbits(64)
    if not env.has_weil:
        await expect_reject(env, CODE_LOAD, [0, SRC & 0xFFFFFFFF, SRC >> 32, 100], UNIT_ABSENT)
        await expect_reject(env, LEGENDRE_BUILD, [0, 10223], UNIT_ABSENT)
        await expect_reject(env, CHAN_CODE, weil_code_args(3), UNIT_ABSENT, 3)
        assert env.weil_cmds == [] and env.rd_cmds == []
        dut._log.info("code RAM commands rejected without az_weil")
        return

    # Arguments
    low, high = SRC & 0xFFFFFFFF, SRC >> 32
    await expect_reject(env, CODE_LOAD, [0, low | 4, high, 100], BAD_ARGUMENT)
    await expect_reject(env, CODE_LOAD, [0, low, high, 0], BAD_ARGUMENT)
    await expect_reject(env, CODE_LOAD, [0, low, high, 524_289], BAD_ARGUMENT)
    await expect_reject(env, CODE_LOAD, [1, low, high, 524_288], BAD_ARGUMENT)
    await expect_reject(env, CODE_LOAD, [127, low, high, 4097], BAD_ARGUMENT)
    assert env.weil_cmds == [] and env.rd_cmds == []

    # Loads of several sizes, with the code RAM holding back words
    env.load_ready_rate = 0.4
    for slot, chips in [(5, 10230), (127, 4096), (0, 1), (64, 64 * 1000 + 1)]:
        env.order.clear()
        loads = len(env.loads)
        await expect_done(env, CODE_LOAD, [slot, low, high, chips])
        words = (chips + 63) // 64
        assert env.weil_cmds[-1] == dict(op=WEIL_OP_LOAD, slot=slot, prime=0, chips=chips)
        assert env.rd_cmds[-1] == (SRC, words)
        expected = [(env.memory[SRC + 8 * k], int(k == words - 1), 0) for k in range(words)]
        assert env.loads[loads:] == expected, "load words differ"
        assert env.order[0] == ("weil", WEIL_OP_LOAD, slot) and env.order[-1] == ("weil_done",)
    await expect_done(env, CODE_LOAD, [0, low, high, 524_288])
    assert env.rd_cmds[-1] == (SRC, 8192)

    # The command waits for the code RAM, not for the last word
    env.weil_done_delay = 400
    assert await env.command(CODE_LOAD, [3, low, high, 640]) == 0
    await ClockCycles(dut.core_clk_i, 300)
    assert (await env.read(CMD_STATUS) >> 8) & 0xFF == CODE_LOAD
    await env.idle()
    assert env.events[-1]["event_type"] == EV_CMD_DONE

    # A completion reported before the last word is still taken
    env.weil_done_early = True
    env.weil_done_delay = 3
    await expect_done(env, CODE_LOAD, [3, low, high, 6400])
    env.weil_done_early = False

    # A read error reaches the code RAM with the last word and rejects the load
    env.weil_done_delay = 20
    env.read_error_address = SRC
    env.weil_done_error = True
    loads = len(env.loads)
    await expect_reject(env, CODE_LOAD, [9, low, high, 200], LOAD_ERROR)
    assert env.loads[-1][1:] == (1, 1) and len(env.loads) - loads == 4
    env.read_error_address = None
    env.weil_done_error = False
    assert env.sec_writes == [], "a code load wrote a secondary slot"
    dut._log.info("%d code RAM words loaded", len(env.loads))


@cocotb.test()
async def test_legendre_build(dut):
    """LEGENDRE_BUILD hands the prime to the code RAM and waits for it."""
    env = await start_env(dut, seed=6)
    if not env.has_weil:
        await expect_reject(env, LEGENDRE_BUILD, [0, 10223], UNIT_ABSENT)
        return
    await expect_reject(env, LEGENDRE_BUILD, [0, 6], BAD_ARGUMENT)
    await expect_reject(env, LEGENDRE_BUILD, [0, 0], BAD_ARGUMENT)
    await expect_reject(env, LEGENDRE_BUILD, [125, 16383], BAD_ARGUMENT)
    await expect_done(env, LEGENDRE_BUILD, [124, 16383])
    assert env.weil_cmds[-1] == dict(op=WEIL_OP_BUILD, slot=124, prime=16383, chips=0)
    env.weil_done_delay = 500
    assert await env.command(LEGENDRE_BUILD, [0, 7]) == 0
    await ClockCycles(dut.core_clk_i, 400)
    assert (await env.read(CMD_STATUS) >> 8) & 0xFF == LEGENDRE_BUILD
    await env.idle()
    assert env.events[-1]["event_type"] == EV_CMD_DONE
    assert env.weil_cmds[-1] == dict(op=WEIL_OP_BUILD, slot=0, prime=7, chips=0)
    assert env.rd_cmds == [] and env.loads == []


@cocotb.test()
async def test_slot_in_use(dut):
    """Loads and builds into slots of a running channel's or a queued job's code are refused."""
    env = await start_env(dut, seed=7)
    if not env.has_weil:
        return await expect_reject(env, LEGENDRE_BUILD, [10, 10223], UNIT_ABSENT)
    low, high = SRC & 0xFFFFFFFF, SRC >> 32

    # A Weil code on slots 10 to 12 (10,223 bits) and a memory code on slots 40 and 41
    await expect_accept(env, CHAN_CODE, weil_code_args(20, slot=10))
    await expect_accept(env, CHAN_START, chan_start_args(20))
    await expect_accept(env, CHAN_CODE, memory_code_args(21, 8000, 40))
    await expect_accept(env, CHAN_START, chan_start_args(21))
    await expect_accept(env, CHAN_CODE, chan_code_args(22))
    await expect_accept(env, CHAN_START, chan_start_args(22))
    cases = [(12, 1, SLOT_IN_USE), (9, 4097, SLOT_IN_USE), (13, 4096, None), (8, 8192, None),
             (41, 100, SLOT_IN_USE), (0, 524_288, SLOT_IN_USE), (42, 1, None), (39, 4096, None)]
    for slot, chips, cause in cases:
        if cause is None:
            await expect_done(env, CODE_LOAD, [slot, low, high, chips])
        else:
            await expect_reject(env, CODE_LOAD, [slot, low, high, chips], cause)
    await expect_reject(env, LEGENDRE_BUILD, [12, 7], SLOT_IN_USE)
    await expect_reject(env, LEGENDRE_BUILD, [7, 16383], SLOT_IN_USE)
    await expect_done(env, LEGENDRE_BUILD, [6, 16383])

    # Stopped channels free their slots
    await expect_accept(env, CHAN_STOP, [20])
    await expect_done(env, LEGENDRE_BUILD, [10, 10223])
    await expect_accept(env, CHAN_STOP, [21])
    await expect_done(env, CODE_LOAD, [40, low, high, 8000])

    # The code staged for acquisition counts while a job is queued or running
    await expect_accept(env, CHAN_CODE, memory_code_args(104, 4092, 90))
    dut.acq_busy_i.value = 1
    await expect_reject(env, CODE_LOAD, [90, low, high, 64], SLOT_IN_USE)
    await expect_done(env, CODE_LOAD, [91, low, high, 64])
    dut.acq_busy_i.value = 0
    await expect_done(env, CODE_LOAD, [90, low, high, 64])
    assert await env.read(CMD_REJECT_COUNT) == 7
    dut._log.info("%d code RAM commands checked against the slots in use", len(env.weil_cmds) + 9)


async def push_pair(env, args, first, second):
    """Write the shared argument words, then push two opcodes back to back."""
    for index, word in enumerate(args):
        await env.write(CMD_ARG0 + 4 * index, word)
    assert await env.write(CMD_OPCODE, first) == 0
    assert await env.write(CMD_OPCODE, second) == 0
    await env.idle(timeout=20_000)


def rejections(env, count):
    return [((e["word1"] >> 8) & 0xFF, e["word1"] & 0xFF) for e in env.events[count:]
            if e["event_type"] == EV_CMD_REJECTED]


@cocotb.test()
async def test_commands_behind_stop(dut):
    """A command right behind a CHAN_STOP or CHAN_START sees the channel as the correlator will.

    The stub correlator shows a stop or a start in its channel status only 60 cycles after it
    takes the command, as a context that waits for its next slot does.
    """
    env = await start_env(dut, seed=14)
    env.stop_status_delay = 60
    low, high = SRC & 0xFFFFFFFF, SRC >> 32
    if env.has_weil:
        await expect_accept(env, CHAN_CODE, memory_code_args(30, 8000, 30))
    else:
        await expect_accept(env, CHAN_CODE, chan_code_args(30))
    start_args = chan_start_args(30)
    await expect_accept(env, CHAN_START, start_args)

    # A restart right behind the stop is taken
    count = len(env.events)
    await push_pair(env, start_args, CHAN_STOP, CHAN_START)
    assert rejections(env, count) == [], f"restart refused: {rejections(env, count)}"
    assert [c["op"] for c in env.chan_cmds[-2:]] == [CHAN_OP_STOP, CHAN_OP_START]
    assert await env.read(CHAN_STATUS + 4 * 30) & 0x1F == (2 << 1) | 1
    dut._log.info("CHAN_START right behind CHAN_STOP accepted")

    # Commands that need a running channel are refused right behind the stop
    followers = [(CHAN_UPDATE, [30 | 1 << 8, 0x100, 0, 0])]
    if env.has_loop:
        followers.append((CHAN_LOOP, loop_args(30)))
    if env.has_bsync:
        followers.append((BITSYNC, bitsync_args(30)))
    for opcode, args in followers:
        loops, bsyncs = len(env.loop_cmds), len(env.bsync_cmds)
        count = len(env.events)
        await push_pair(env, args, CHAN_STOP, opcode)
        assert rejections(env, count) == [(CHANNEL_IDLE, opcode)], (opcode, rejections(env, count))
        assert env.chan_cmds[-1]["op"] == CHAN_OP_STOP, f"opcode {opcode:#x} reached the correlator"
        assert all(c["op"] != LOOP_OP_STAGE for c in env.loop_cmds[loops:])
        assert len(env.bsync_cmds) == bsyncs + int(env.has_bsync), "unit saw more than the stop"
        await expect_accept(env, CHAN_START, start_args)
    dut._log.info("%d commands refused right behind a stop", len(followers))

    # A load into the slots of the channel just stopped is taken (ARG0 names both)
    if env.has_weil:
        count = len(env.events)
        await push_pair(env, [30, low, high, 8000], CHAN_STOP, CODE_LOAD)
        assert rejections(env, count) == [], rejections(env, count)
        assert env.events[-1]["event_type"] == EV_CMD_DONE
        dut._log.info("CODE_LOAD right behind the stop of the slot's channel accepted")

    # A second start right behind a start that the correlator still holds is refused
    env.stop_status_delay = 1
    env.start_status_delay = 60
    await expect_accept(env, CHAN_CODE, chan_code_args(31))
    starts = len(env.chan_cmds)
    count = len(env.events)
    await push_pair(env, chan_start_args(31), CHAN_START, CHAN_START)
    assert rejections(env, count) == [(CHANNEL_BUSY, CHAN_START)], rejections(env, count)
    assert len(env.chan_cmds) == starts + 1
    dut._log.info("second CHAN_START behind a held start refused")


class DispatchMirror:
    """Replays every push into the block model's dispatcher, one sample apart from sample 0, with
    the argument registers kept as the block keeps them."""

    def __init__(self, env):
        self.env = env
        self.args = [0] * 8
        self.block = Block(num_bands=env.num_bands, has_weil=env.has_weil, has_loop=env.has_loop,
                           has_acq=env.has_acq, has_bsync=env.has_bsync, memory=self.read)
        self.seen = 0

    def read(self, address, length):
        words = [self.env.memory.get(address + offset, 0) for offset in range(0, length, 8)]
        return b"".join(word.to_bytes(8, "little") for word in words)

    def push(self, opcode, args=()):
        self.args[:len(args)] = args
        self.block.command(self.block.count, Command(opcode, list(self.args)))
        self.block.run(np.zeros(1), np.zeros(1), np.zeros(1), np.zeros(1))

    def check(self):
        """The unit's events since the last check must equal the model's, by type and word 1."""
        got = [(e["event_type"], e["word1"]) for e in self.env.events[self.seen:]]
        want = [(e.event_type, e.word1) for e in self.block.events[self.seen:]]
        assert got == want, f"events {got}, model {want}"
        self.seen = len(self.env.events)


async def mirrored(env, mirror, opcode, args):
    assert await env.command(opcode, args) == 0
    mirror.push(opcode, args)
    await env.idle()
    mirror.check()


async def mirrored_pair(env, mirror, args, first, second):
    await push_pair(env, args, first, second)
    mirror.push(first, args)
    mirror.push(second)
    mirror.check()


@cocotb.test()
async def test_secondary_commands_behind_stop(dut):
    """A SECONDARY_SEARCH right behind the CHAN_STOP of its channel is rejected with CHANNEL_IDLE,
    and a SECONDARY_LOAD into the slot that only the stopped channel used is taken.

    The stub correlator shows the stop only 60 cycles after it takes the command, as a context
    that waits for its next slot does.
    """
    env = await start_env(dut, seed=15)
    mirror = DispatchMirror(env)
    channel, chips = 42, 20
    slot = channel & 3
    source = SRC + 0x1000
    for k in range(4):
        env.memory[source + 8 * k] = 0x0F0F_00FF_1234_5678 * (k + 1) & (1 << 64) - 1
    load_args = [slot, source & 0xFFFFFFFF, source >> 32, chips - 1]
    await mirrored(env, mirror, SECONDARY_LOAD, load_args)

    # Run the channel on the slot with its secondary enable clear, then stop and search at once
    await mirrored(env, mirror, CHAN_CODE, chan_code_args(channel, sec_slot=slot))
    await mirrored(env, mirror, CHAN_START, chan_start_args(channel, sec_index=3))
    env.stop_status_delay = 60
    if env.has_bsync:
        searches = len(env.bsync_cmds)
        await mirrored_pair(env, mirror, [channel, 100], CHAN_STOP, SECONDARY_SEARCH)
        assert rejections(env, mirror.seen - 1) == [(CHANNEL_IDLE, SECONDARY_SEARCH)]
        assert [c["op"] for c in env.bsync_cmds[searches:]] == [BSYNC_OP_STOP], \
            "the search reached az_bsync"
        dut._log.info("SECONDARY_SEARCH right behind CHAN_STOP refused with CHANNEL_IDLE")
    else:
        await mirrored(env, mirror, CHAN_STOP, [channel])
        dut._log.info("no az_bsync in this build, so no search behind the stop")

    # Restart it applying the slot, which must refuse a load, then stop and load at once
    await ClockCycles(dut.core_clk_i, 100)
    await mirrored(env, mirror, CHAN_CODE, chan_code_args(channel, sec_enable=1, sec_slot=slot))
    await mirrored(env, mirror, CHAN_START, chan_start_args(channel, sec_index=3))
    await ClockCycles(dut.core_clk_i, 100)
    await mirrored(env, mirror, SECONDARY_LOAD, load_args)
    assert rejections(env, mirror.seen - 1) == [(SLOT_IN_USE, SECONDARY_LOAD)]

    # ARG0 names the channel and, in its two low bits, the slot
    writes = len(env.sec_writes)
    await mirrored_pair(env, mirror, [channel] + load_args[1:], CHAN_STOP, SECONDARY_LOAD)
    assert env.events[-1]["event_type"] == EV_CMD_DONE
    assert env.sec_writes[writes:] == [(slot, 0, env.memory[source])]
    dut._log.info("SECONDARY_LOAD right behind the stop of the slot's channel taken")


@cocotb.test()
async def test_acq(dut):
    """ACQ checks its fields, the staged code and the queue, then queues the job."""
    env = await start_env(dut, seed=8)
    if not env.has_acq:
        await expect_reject(env, ACQ, acq_args(), UNIT_ABSENT)
        assert env.acq_jobs == []
        return

    # A band that the build lacks, band 3 always, is refused before the field checks
    for band in range(env.num_bands, 4):
        await expect_reject(env, ACQ, acq_args(band=band), UNIT_ABSENT)
    await expect_reject(env, ACQ, acq_args(band=3, noncoh=0), UNIT_ABSENT)

    # Field checks come before the staged code, and the code before the queue
    await expect_reject(env, ACQ, acq_args(noncoh=0), BAD_ARGUMENT)
    await expect_reject(env, ACQ, acq_args(chips_per_ms=255), BAD_ARGUMENT)
    await expect_reject(env, ACQ, acq_args(), NO_CODE)
    await expect_accept(env, CHAN_CODE, chan_code_args(104, length=1023))
    for args in [acq_args(noncoh=17, coh=1), acq_args(coh=2, noncoh=9), acq_args(coh=16, noncoh=2),
                 acq_args(bins=0), acq_args(bins=65), acq_args(chips_per_ms=0),
                 acq_args(chips_per_ms=2047), acq_args(chips_per_ms=1022)]:
        await expect_reject(env, ACQ, args, BAD_ARGUMENT)
    dut.acq_queue_full_i.value = 1
    await expect_reject(env, ACQ, acq_args(chips_per_ms=1000), BAD_ARGUMENT)
    await expect_reject(env, ACQ, acq_args(), QUEUE_FULL)
    dut.acq_queue_full_i.value = 0
    assert env.acq_jobs == []

    # A queued job carries every field, the command number and the staged code
    env.unit_ready_rate = 0.3
    code = dict(code_type=0, boc=1, sec_enable=0, sec_slot=0, a_stages=10, b_stages=10,
                b_enable=1, length=1023, a_taps=0x204, a_init=0x3FF, b_taps=0x3A6, b_init=0x3FF,
                a_short=0, b_short=0)
    await expect_accept(env, CHAN_CODE, chan_code_args(104, **{k: v for k, v in code.items()
                                                               if k != "code_type"}))
    for coh, noncoh in [(1, 16), (16, 1), (4, 4)]:
        args = acq_args(band=env.num_bands - 1, coh=coh, noncoh=noncoh, job_id=coh * 15,
                        first_bin=-5000, step=250, bins=64, chips_per_ms=2046,
                        lo_rate=0xDEAD_BEEF, start=0x1_2345_6789)
        number = (await env.read(CMD_STATUS)) >> 16
        await expect_accept(env, ACQ, args)
        job = env.acq_jobs[-1]
        expected = dict(number=number, job_id=coh * 15, band=env.num_bands - 1, capture=1,
                        coh_m1=coh - 1, noncoh=noncoh, first_bin_hz=(-5000) & 0xFFFFFFFF,
                        bin_step_hz=250, bin_count=64, chips_per_ms=2046, lo_rate=0xDEAD_BEEF,
                        start_count=0x1_2345_6789, code=code)
        assert job == expected, (job, expected)

    # Every band of the build queues its job, and a band-0 capture, which sets ARG0[1], stays on
    # band 0 as two-band firmware encodes it
    for band in range(env.num_bands):
        await expect_accept(env, ACQ, acq_args(band=band, capture=1))
        job = env.acq_jobs[-1]
        assert job["band"] == band and job["capture"] == 1, job

    # A chip rate below 256 per millisecond is refused even where the code length divides it
    for length, chips, accepted in [(3, 255, False), (3, 258, True), (2, 254, False),
                                    (2, 256, True), (31, 248, False), (31, 279, True)]:
        await expect_accept(env, CHAN_CODE, chan_code_args(104, a_stages=17, length=length))
        jobs = len(env.acq_jobs)
        if accepted:
            await expect_accept(env, ACQ, acq_args(chips_per_ms=chips))
            assert len(env.acq_jobs) == jobs + 1 and env.acq_jobs[-1]["chips_per_ms"] == chips
        else:
            await expect_reject(env, ACQ, acq_args(chips_per_ms=chips), BAD_ARGUMENT)

    # The code length must divide the chips per millisecond
    rng = random.Random(12)
    checked = 0
    for _ in range(24):
        length = rng.choice([2, 3, 31, 511, 1023, 4092, 10230, 16383, 131071, rng.randrange(2, 20000)])
        chips = rng.choice([length * rng.randrange(1, max(2, 16384 // length)),
                            rng.randrange(1, 16384)])
        if chips >= 16384:
            continue
        await expect_accept(env, CHAN_CODE, chan_code_args(104, a_stages=17, length=length))
        jobs = len(env.acq_jobs)
        if chips % length == 0 and chips >= 256:
            await expect_accept(env, ACQ, acq_args(chips_per_ms=chips))
            assert len(env.acq_jobs) == jobs + 1
        else:
            await expect_reject(env, ACQ, acq_args(chips_per_ms=chips), BAD_ARGUMENT)
        checked += 1
    dut._log.info("%d chip rates checked against the code length", checked)


@cocotb.test()
async def test_bitsync(dut):
    """BITSYNC checks its fields, the channel and the slots, and passes the sample count."""
    env = await start_env(dut, seed=9)
    await expect_reject(env, BITSYNC, bitsync_args(104), BAD_CHANNEL, 104)
    if not env.has_bsync:
        await expect_reject(env, BITSYNC, bitsync_args(12), UNIT_ABSENT, 12)
        await expect_reject(env, SECONDARY_SEARCH, [12, 100], UNIT_ABSENT, 12)
        assert env.bsync_cmds == []
        return
    for args in [bitsync_args(12, ppb=21), bitsync_args(12, tint3=1, ppb=2),
                 bitsync_args(12, tint3=0, ppb=1), bitsync_args(12, min_sums=0),
                 bitsync_args(12, min_sums=481, max_sums=500),
                 bitsync_args(12, min_sums=10, max_sums=9)]:
        await expect_reject(env, BITSYNC, args, BAD_ARGUMENT, 12)
    await expect_reject(env, BITSYNC, bitsync_args(12), CHANNEL_IDLE, 12)
    await start_channel(env, 12)
    dut.bsync_slots_full_i.value = 1
    await expect_reject(env, BITSYNC, bitsync_args(12), QUEUE_FULL, 12)
    dut.bsync_slots_full_i.value = 0

    env.unit_ready_rate = 0.3
    for tint3, ppb, count in [(1, 20, 0x1234_5678_9ABC), (0, 2, 7), (1, 3, 1 << 63), (0, 64 - 44, 0)]:
        dut.sample_count_i.value = count
        args = bitsync_args(12, tint3=tint3, ppb=ppb, margin=0xBEEF, min_sums=3, max_sums=3)
        await expect_accept(env, BITSYNC, args)
        command = env.bsync_cmds[-1]
        assert command == dict(op=BSYNC_OP_START, channel=12, gen=1, sample_count=count,
                               tint3=tint3, ppb_m1=ppb - 1, margin=0xBEEF, min_sums=3, max_sums=3,
                               apply=0, periods=0, sec_slot=0, sec_length_m1=0), command
    assert env.chan_cmds[-1]["op"] == CHAN_OP_START, "BITSYNC reached the correlator"


@cocotb.test()
async def test_secondary_search(dut):
    """SECONDARY_SEARCH needs a running channel without its secondary code, a loaded slot and an
    idle search, and a search with apply makes the channel count as applying the code."""
    env = await start_env(dut, seed=10)
    await expect_reject(env, SECONDARY_SEARCH, [104, 100], BAD_CHANNEL, 104)
    if not env.has_bsync:
        await expect_reject(env, SECONDARY_SEARCH, [13, 100], UNIT_ABSENT, 13)
        return
    await expect_reject(env, SECONDARY_SEARCH, [13, 0], BAD_ARGUMENT, 13)
    await expect_reject(env, SECONDARY_SEARCH, [13, 100], CHANNEL_IDLE, 13)

    # Slot 0 was never loaded, so it has no code to search
    await start_channel(env, 13)
    await expect_reject(env, SECONDARY_SEARCH, [13, 100], BAD_ARGUMENT, 13)

    # Load a 20-chip secondary code into slot 3
    dut._log.info("loading a 20-chip secondary code into slot 3")
    load_args = [3, SRC & 0xFFFFFFFF, SRC >> 32, 19]
    for k in range(4):
        env.memory[SRC + 8 * k] = 0xF00F_0F0F_0000_1234 + k
    await expect_done_secondary(env, load_args)

    # Refuse a channel that applies the code from its start
    await expect_accept(env, CHAN_CODE, chan_code_args(14, sec_enable=1, sec_slot=3))
    await expect_accept(env, CHAN_START, chan_start_args(14, sec_index=5))
    await expect_reject(env, SECONDARY_SEARCH, [14 | 1 << 8, 100], BAD_ARGUMENT, 14)

    # Start two channels that name slot 3 with the enable clear
    for channel in (15, 16):
        await expect_accept(env, CHAN_CODE, chan_code_args(channel, sec_slot=3))
        await expect_accept(env, CHAN_START, chan_start_args(channel, sec_index=7))
        start = env.chan_cmds[-1]
        assert start["channel"] == channel and start["sec_enable"] == 0, start
        assert start["sec_slot"] == 3 and start["sec_length_m1"] == 19, start
    dut.bsync_search_busy_i.value = 1
    await expect_reject(env, SECONDARY_SEARCH, [15, 100], QUEUE_FULL, 15)
    dut.bsync_search_busy_i.value = 0

    # Search without apply, which leaves the channel searchable, then with apply
    dut._log.info("searching channel 15 without and with apply")
    dut.sample_count_i.value = 0x4242
    await expect_accept(env, SECONDARY_SEARCH, [15, 1])
    assert env.bsync_cmds[-1] == dict(op=BSYNC_OP_SEARCH, channel=15, gen=1, sample_count=0x4242,
                                      tint3=0, ppb_m1=0, margin=0, min_sums=0, max_sums=0,
                                      apply=0, periods=1, sec_slot=3, sec_length_m1=19)
    await expect_accept(env, SECONDARY_SEARCH, [15 | 1 << 8, 4095])
    assert env.bsync_cmds[-1]["apply"] == 1 and env.bsync_cmds[-1]["periods"] == 4095
    assert env.bsync_cmds[-1]["sec_slot"] == 3 and env.bsync_cmds[-1]["sec_length_m1"] == 19

    # Treat channel 15 as applying the code from then on
    dut._log.info("checking channel 15 as a channel with its secondary code")
    await expect_reject(env, SECONDARY_SEARCH, [15 | 1 << 8, 100], BAD_ARGUMENT, 15)
    await expect_reject(env, SECONDARY_SEARCH, [15, 100], BAD_ARGUMENT, 15)
    await expect_reject(env, CHAN_UPDATE, [15 | 1 << 12, 0, 0, 20 << 16], BAD_ARGUMENT, 15)
    await expect_accept(env, CHAN_UPDATE, [15 | 1 << 12, 0, 0, 19 << 16])
    await expect_accept(env, SECONDARY_SEARCH, [16, 50])
    assert env.bsync_cmds[-1]["channel"] == 16 and env.bsync_cmds[-1]["apply"] == 0

    # Keep slot 3 in use until both channels that apply it have stopped
    await expect_accept(env, CHAN_STOP, [14])
    await expect_reject(env, SECONDARY_LOAD, load_args, SLOT_IN_USE)
    await expect_accept(env, CHAN_STOP, [15])
    assert env.bsync_cmds[-1]["op"] == BSYNC_OP_STOP and env.bsync_cmds[-1]["gen"] == 1
    await expect_done_secondary(env, load_args)
    await expect_reject(env, SECONDARY_SEARCH, [15, 100], CHANNEL_IDLE, 15)

    # Restart channel 15 without the enable, which makes it searchable again
    await expect_accept(env, CHAN_START, chan_start_args(15))
    await expect_accept(env, SECONDARY_SEARCH, [15 | 1 << 8, 10])
    assert env.bsync_cmds[-1]["channel"] == 15 and env.bsync_cmds[-1]["gen"] == 2


async def expect_done_secondary(env, args):
    count = len(env.events)
    assert await env.command(SECONDARY_LOAD, args) == 0
    await env.idle()
    assert len(env.events) == count + 1 and env.events[-1]["event_type"] == EV_CMD_DONE


@cocotb.test()
async def test_second_search_before_apply(dut):
    """Between the acceptance of a search with apply and the boundary at which its phase applies,
    a second search of the channel is rejected with BAD_ARGUMENT, also while the first still runs."""
    env = await start_env(dut, seed=11)
    if not env.has_bsync:
        await expect_reject(env, SECONDARY_SEARCH, [20 | 1 << 8, 100], UNIT_ABSENT, 20)
        return
    env.memory[SRC] = 0x1234_5678
    await expect_done_secondary(env, [1, SRC & 0xFFFFFFFF, SRC >> 32, 30])
    for channel in (20, 21):
        await expect_accept(env, CHAN_CODE, chan_code_args(channel, sec_slot=1))
        await expect_accept(env, CHAN_START, chan_start_args(channel))
    await expect_accept(env, SECONDARY_SEARCH, [20 | 1 << 8, 200])
    searches = len(env.bsync_cmds)

    # The first search still runs, and the channel's own check comes before the busy search
    dut._log.info("second searches of channel 20 while its first search runs")
    dut.bsync_search_busy_i.value = 1
    await expect_reject(env, SECONDARY_SEARCH, [20 | 1 << 8, 100], BAD_ARGUMENT, 20)
    await expect_reject(env, SECONDARY_SEARCH, [20, 100], BAD_ARGUMENT, 20)
    await expect_reject(env, SECONDARY_SEARCH, [21 | 1 << 8, 100], QUEUE_FULL, 21)

    # The search has ended and its phase waits for the boundary
    dut._log.info("second search of channel 20 after its search ended, before the boundary")
    dut.bsync_search_busy_i.value = 0
    await expect_reject(env, SECONDARY_SEARCH, [20 | 1 << 8, 100], BAD_ARGUMENT, 20)
    assert len(env.bsync_cmds) == searches, env.bsync_cmds[searches:]
    await expect_accept(env, SECONDARY_SEARCH, [21, 100])
    assert env.bsync_cmds[-1]["channel"] == 21 and env.bsync_cmds[-1]["apply"] == 0


@cocotb.test()
async def test_reset_mid_command(dut):
    """A core reset in the middle of a code load leaves the dispatcher idle and working."""
    env = await start_env(dut, seed=11)
    if not env.has_weil:
        return await expect_reject(env, CODE_LOAD, [0, 0, 0, 64], UNIT_ABSENT)
    env.load_ready_rate = 0.2
    assert await env.command(CODE_LOAD, [2, SRC & 0xFFFFFFFF, SRC >> 32, 64 * 200]) == 0
    await ClockCycles(dut.core_clk_i, 150)
    assert len(env.loads) > 0 and (await env.read(CMD_STATUS) >> 8) & 0xFF == CODE_LOAD
    await env.reset()
    env.events.clear()
    env.loads.clear()
    assert await env.read(CMD_STATUS) == 0
    env.load_ready_rate = 1.0
    await expect_done(env, LEGENDRE_BUILD, [2, 11])
    assert env.loads == [], "words of the abandoned load reached the code RAM"
