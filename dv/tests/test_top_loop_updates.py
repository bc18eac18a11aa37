# Loop updates and reseeds while the loops run

import numpy as np
import pyuvm

from env import regs
from azmodel import codes, commands, frontend, loop, records
from test_top_full import TAPS5, TAPS7, FullTest
from test_top_loop import FS, LoopTest, rate_word

STEERED = 5
GRID = 40
PILOT = 77

# 100-chip codes at a quarter chip per sample have 400-sample periods. The replay holds 64
# periods, 16 secondary cycles and whole carrier cycles on both bands, so it wraps seamlessly
PERIOD = 400
CODE_RATE = 1 << 30
SECONDARY = [1, 1, 0, 1]
SECONDARY_SLOT = 2
PLAY_LENGTH = 64 * PERIOD
DOPPLER = (FS / PLAY_LENGTH, -2 * FS / PLAY_LENGTH)
BAND1_CHIP_OFFSET = 50
CN0_DBHZ = 66.0
GRID_CODE = codes.lfsr(5, TAPS5, 0x1F, length=100, short=25, sec_slot=SECONDARY_SLOT)
SHARED_CODE = codes.lfsr(7, TAPS7, 0x5A, length=100)
DUMP_MS = PERIOD / FS * 1e3

# Commands go out at least 2 x MARGIN samples after a boundary, so that the dump it closed has
# passed the loop engine, and must be done MARGIN samples before the next one
MARGIN = 16
PUSH_SAMPLES = 160

CARRIER_STEP_HZ = 2_000.0
CODE_STEP = 0x8000
GRID_STEP_HZ = 150.0
PILOT_STEP_HZ = -250.0


def hz(offset, band):
    return rate_word((DOPPLER[band] + offset) / FS)


def code_lock(window):
    """Code-lock threshold a little under the power ratio of a clean window."""
    return 16 * window - 12


def settings(channel, pll_bw, dll_bw, dump_ms=DUMP_MS, spacing=7, order=2, fll_bw=0.0,
             pilot=False, window=4, phase_lock=0x80, lock=None, aiding=0.0, enable=True):
    words = loop.loop_coefficients(pll_bw, dll_bw, dump_ms, spacing=spacing, order=order,
                                   fll_bw=fll_bw)
    return commands.chan_loop(channel, words, enable=enable, third_order=order == 3, pilot=pilot,
                              fll=bool(fll_bw), cn0_window=window, phase_lock=phase_lock,
                              code_lock=code_lock(window) if lock is None else lock,
                              aiding=loop.aiding_ratio(aiding))


@pyuvm.test(timeout_time=2_000, timeout_unit="us")
class UpdatesWhileTracking(FullTest):
    """Three loop channels take loop updates and reseeds while they track, and every dump,
    measurement, LOCK event and CHAN_STATUS word must equal the block model's.

    The steered channel gets a carrier rate alone, new settings, a code rate alone, and a second
    bind before any dump carries the first one's tag. The grid channel keeps its code rate, so
    its boundaries stay on the epoch grid, and takes a bind and an update of both rates on the
    sample where its dump boundary, a short-cycle restart, its secondary wrap and an epoch
    coincide. The pilot channel runs two-period dumps and gets its first settings only while it
    runs, with a carrier rate at the next boundary, so that the bound set applies on a short dump
    while the reseed waits for a later one, and a bind where the reseeded dump closes shows which
    set ran it."""

    player_index = LoopTest.player_index

    async def body(self):
        await self.bring_up_signals()
        start = await self.start_channels()

        # Read the steered channel's status after its first window, then bind the pilot loop
        # inside a dump and reseed its carrier at the next boundary
        await self.wait_count(start + 5 * PERIOD)
        await self.compare_status(STEERED)
        pilot_bind = await self.push_in_period(
            PILOT, [settings(PILOT, 300.0, 5.0, dump_ms=2 * DUMP_MS, spacing=3, order=3,
                             fll_bw=100.0, pilot=True, window=3, aiding=0.002),
                    commands.chan_update(PILOT, loop=True)],
            accept=lambda model, boundary: model.open.whole
            and model.open.boundaries + 1 < model.dump_periods)
        pilot_carrier = hz(PILOT_STEP_HZ, 1)
        pilot_reseed = await self.push_in_period(
            PILOT, [commands.chan_update(PILOT, carrier_rate=pilot_carrier)], after=pilot_bind)
        assert pilot_reseed == pilot_bind + PERIOD, \
            f"pilot updates at {pilot_bind} and {pilot_reseed}, not one period apart"

        # Steer the carrier alone
        steered_carrier = hz(CARRIER_STEP_HZ, 1)
        carrier_at = await self.push_in_period(
            STEERED, [commands.chan_update(STEERED, carrier_rate=steered_carrier)],
            after=pilot_reseed)

        # Bind again where the reseeded dump closes. Only a set that applied on the short dump
        # runs that dump's loop, since the new bind replaces a set still waiting
        pilot_rebind = await self.push_in_period(
            PILOT, [settings(PILOT, 150.0, 2.0, dump_ms=2 * DUMP_MS, spacing=3, pilot=True,
                             window=2),
                    commands.chan_update(PILOT, loop=True)],
            accept=lambda model, boundary: model.open.boundaries + 1 >= model.dump_periods,
            after=pilot_reseed)
        assert pilot_rebind == pilot_reseed + 2 * PERIOD, \
            f"pilot rebind at {pilot_rebind}, reseed at {pilot_reseed}"

        # Bind wide settings on the steered channel, then steer its code alone
        wide_at = await self.push_in_period(
            STEERED, [settings(STEERED, 2_000.0, 20.0, fll_bw=500.0, window=3, phase_lock=0x60,
                               aiding=0.005),
                      commands.chan_update(STEERED, loop=True)],
            after=carrier_at + 2 * PERIOD)
        steered_code = (self.loop_model.channels[STEERED].code_rate + CODE_STEP) & 0xFFFF_FFFF
        code_at = await self.push_in_period(
            STEERED, [commands.chan_update(STEERED, code_rate=steered_code)],
            after=wide_at + 2 * PERIOD)

        # Bind a set with a carrier rate, and before any dump carries its tag a second set with
        # a code rate, which replaces the first set and joins the waiting reseed
        merged_carrier = hz(-CARRIER_STEP_HZ / 4, 1)
        merged_code = (steered_code - 3 * CODE_STEP) & 0xFFFF_FFFF
        replaced_at = await self.push_in_period(
            STEERED, [settings(STEERED, 50.0, 5.0, order=3, window=1, phase_lock=0xFF, lock=0xFF),
                      commands.chan_update(STEERED, carrier_rate=merged_carrier, loop=True)],
            after=code_at + PERIOD)
        second_at = await self.push_in_period(
            STEERED, [settings(STEERED, 1_000.0, 10.0, order=3, fll_bw=300.0, window=2,
                               aiding=0.005),
                      commands.chan_update(STEERED, code_rate=merged_code, loop=True)],
            after=replaced_at)
        assert second_at == replaced_at + PERIOD, \
            f"binds at {replaced_at} and {second_at}, not one period apart"

        # Bind, and command both rates in a second update, for the grid channel's boundary at
        # its secondary wrap and an epoch. The dumps carry the later tag, which reaches the
        # bind's own
        grid_carrier = hz(GRID_STEP_HZ, 0)

        def at_wrap(model, boundary):
            return (boundary - self.epoch_first) % PERIOD == 0 \
                and model.sec_index_of(model.period_count + 1) == 0

        wrap_at = await self.push_in_period(
            GRID, [settings(GRID, 400.0, 0.0, fll_bw=100.0, window=3),
                   commands.chan_update(GRID, loop=True),
                   commands.chan_update(GRID, carrier_rate=grid_carrier, code_rate=CODE_RATE)],
            accept=at_wrap, after=second_at)
        self.progress("pilot bind at %d, reseed at %d and rebind at %d; steered carrier at %d, "
                      "settings at %d, code at %d, binds at %d and %d; grid wrap at %d",
                      pilot_bind, pilot_reseed, pilot_rebind, carrier_at, wide_at, code_at,
                      replaced_at, second_at, wrap_at)

        # Run until the last settings have ended windows, and read every channel's status
        await self.wait_count(wrap_at + 4 * PERIOD)
        for channel in (STEERED, GRID, PILOT):
            await self.compare_status(channel)

        # Compare everything delivered with the model
        await self.compare_delivered()

        # Check that each case happened as planned
        self.check_held(STEERED, carrier_at, carrier_rate=steered_carrier)
        self.check_held(STEERED, code_at, code_rate=steered_code)
        self.check_held(STEERED, replaced_at, carrier_rate=merged_carrier, periods=3)
        self.check_held(STEERED, second_at, code_rate=merged_code)
        self.check_held(PILOT, pilot_reseed, carrier_rate=pilot_carrier, periods=3)
        self.check_replaced_bind(replaced_at, second_at)
        self.check_pilot_bind(pilot_bind, pilot_reseed, pilot_rebind)
        self.check_coincidence(wrap_at, grid_carrier)
        self.check_quiet()
        for channel in (STEERED, GRID, PILOT):
            loss = await self.axil.read(regs.chan_loss(channel))
            assert loss == 0, f"channel {channel}: CHAN_LOSS 0x{loss:08x}"

    async def bring_up_signals(self):
        """Replay both bands' signals and load the grid channel's secondary code."""
        rng = np.random.default_rng(self.seed)
        band0 = frontend.signal(rng, PLAY_LENGTH, codes.code_chips(GRID_CODE),
                                chip_rate=0.25 * FS, doppler_hz=DOPPLER[0], cn0_dbhz=CN0_DBHZ,
                                secondary=SECONDARY)
        band1 = frontend.signal(rng, PLAY_LENGTH, codes.code_chips(SHARED_CODE),
                                chip_rate=0.25 * FS, doppler_hz=DOPPLER[1], cn0_dbhz=CN0_DBHZ,
                                code_phase_chips=BAND1_CHIP_OFFSET)
        await self.bring_up(samples=frontend.sample_words(*band0, *band1))
        config = await self.axil.read(regs.CONFIG)
        assert self.num_bands >= 2 and config >> 3 & 1, \
            f"CONFIG 0x{config:08x}: the test needs bands 0 and 1 and az_loop"
        await self.load_secondary(SECONDARY_SLOT, SECONDARY)

    async def start_channels(self):
        """Start the three channels on their signals, bind the first settings of two, and
        start an epoch on every boundary of the grid channel."""
        start = await self.sample_count() + 2_500
        start += -self.player_index(start) % PERIOD
        index = self.player_index(start)
        shared_chip = (index // 4 + BAND1_CHIP_OFFSET) % SHARED_CODE.length
        phases = [rate_word(d * index / FS % 1.0) for d in DOPPLER]
        await self.start_code(GRID, GRID_CODE, start, band=0, code_rate=CODE_RATE,
                              carrier_rate=hz(0.0, 0), carrier_phase=phases[0], spacing=7,
                              sec_index=index // PERIOD % len(SECONDARY), loop_enable=True)
        await self.start_code(STEERED, SHARED_CODE, start, band=1, chip=shared_chip,
                              code_rate=CODE_RATE, carrier_rate=hz(0.0, 1),
                              carrier_phase=phases[1], spacing=7, loop_enable=True)
        await self.start_code(PILOT, SHARED_CODE, start, band=1, chip=shared_chip,
                              code_rate=CODE_RATE, carrier_rate=hz(0.0, 1),
                              carrier_phase=phases[1], spacing=3, dump_periods=2,
                              loop_enable=True)
        for channel, length in ((GRID, GRID_CODE.length), (STEERED, SHARED_CODE.length),
                                (PILOT, SHARED_CODE.length)):
            self.loop_channels[channel] = length
        first = [settings(STEERED, 15.0, 1.0, aiding=0.01),
                 commands.chan_update(STEERED, loop=True),
                 settings(GRID, 100.0, 0.0),
                 commands.chan_update(GRID, loop=True)]
        for command in first:
            self.numbers.append(await self.push_numbered(command))
        self.epoch_first = start + PERIOD
        self.numbers.append(await self.push_numbered(commands.epoch(PERIOD, self.epoch_first)))
        await self.expect_taken()
        ready = await self.sample_count()
        assert ready < start, f"dispatcher busy until sample {ready}, channels start at {start}"
        self.start_loop_model(ready)

        # The model takes the secondary code as loaded, since its load is not replayed
        self.loop_model.secondary[SECONDARY_SLOT] = self.secondaries[SECONDARY_SLOT]
        self.progress("channels %d, %d and %d start at sample %d, player word %d", GRID,
                      STEERED, PILOT, start, index)
        return start

    # Commands timed against the model's boundaries

    def boundary_after(self, channel):
        """First boundary of a model channel from the sample it processes next."""
        model = self.loop_model.channels[channel]
        if model.boundary_due:
            return model.next_count
        phase = model.chip_count * (1 << 32) + model.fraction
        target = (model.chip_count // model.length + 1) * model.length * (1 << 32)
        return model.next_count + -(-(target - phase) // model.code_rate)

    async def inside_period(self, channel, accept=None, after=None):
        """Wait until the channel runs at least 2 x MARGIN samples into a period that leaves
        room for a push, ends after sample after and ends on a boundary that accept takes.
        Return the boundary that ends it."""
        model = self.loop_model.channels[channel]
        for _ in range(64):
            now = await self.sample_count()
            self.run_loop_model(now)
            boundary = self.boundary_after(channel)
            if now >= boundary - PERIOD + 2 * MARGIN and boundary - now > PUSH_SAMPLES \
                    and (after is None or boundary > after) \
                    and (accept is None or accept(model, boundary)):
                return boundary
            await self.wait_count(boundary + 2 * MARGIN)
        raise AssertionError(f"channel {channel}: no period fits the push")

    async def push_in_period(self, channel, batch, accept=None, after=None):
        """Push a batch inside one period of the channel and replay it into the model at the
        sample where the block finished it. Return the boundary where its update applies."""
        boundary = await self.inside_period(channel, accept, after)
        for command in batch:
            self.numbers.append(await self.push_numbered(command))
        await self.expect_taken()
        executed = await self.sample_count()
        assert executed + MARGIN < boundary, \
            f"channel {channel}: commands done at sample {executed}, boundary at {boundary}"
        for command in batch:
            self.loop_model.command(executed, command)
        return boundary

    async def compare_delivered(self):
        """Drain the rings, compare everything delivered with the model and return the sample
        count at which the drain began."""
        now = await self.sample_count()
        for ring in (self.dumps, self.rings[regs.RING_MEAS], self.events):
            await ring.drain()
        drained = await self.sample_count()
        self.compare_loop_channels(now, drained)
        rejected = self.loop_model.event_records({records.EV_CMD_REJECTED})
        assert not rejected, f"the model rejected {[r.fields() for r in rejected]}"
        return now

    async def compare_status(self, channel):
        """CHAN_STATUS read inside a period, after the loop engine has taken the dump of its
        last boundary, against the model's word."""
        boundary = await self.inside_period(channel)
        word = await self.axil.read(regs.chan_status(channel))
        after = await self.sample_count()
        assert after + 4 < boundary, \
            f"channel {channel}: status read at {after}, boundary {boundary}"
        self.run_loop_model(after)
        want = self.loop_model.chan_status(channel)
        assert word == want, \
            f"channel {channel}: CHAN_STATUS 0x{word:08x}, model 0x{want:08x} at sample {after}"
        assert want >> 16, f"channel {channel}: no C/N0 window has ended by sample {after}"
        self.progress("channel %d CHAN_STATUS 0x%08x as the model at sample %d (C/N0 %.2f dB-Hz, "
                      "locks %d%d)", channel, word, after, (word >> 16) / 256, word >> 5 & 1,
                      word >> 6 & 1)
        return word

    # Checks that the planned cases happened, beside the bit-exact comparison

    def measurements_between(self, channel, low, high):
        gen = self.loop_model.gen[channel]
        return [m for m in self.rings[regs.RING_MEAS].records
                if m.channel == channel and m.gen == gen
                and low < self.epoch_first + m.epoch_number * PERIOD < high]

    def check_held(self, channel, boundary, carrier_rate=None, code_rate=None, periods=2):
        """A commanded rate holds from its boundary until the first rate write of its tag. That
        write comes from the first dump with the tag and applies at the boundary after it, so
        two periods later for one-period dumps."""
        held = self.measurements_between(channel, boundary, boundary + periods * PERIOD)
        assert held, f"channel {channel}: no measurement while the rates commanded at " \
            f"{boundary} hold"
        for m in held:
            assert carrier_rate is None or m.carrier_rate == carrier_rate, \
                f"channel {channel}: carrier rate 0x{m.carrier_rate:08x} after {boundary}, " \
                f"commanded 0x{carrier_rate:08x}"
            assert code_rate is None or m.code_rate == code_rate, \
                f"channel {channel}: code rate 0x{m.code_rate:08x} after {boundary}, " \
                f"commanded 0x{code_rate:08x}"
        self.progress("channel %d: %d measurements hold the rates commanded at %d", channel,
                      len(held), boundary)

    def applied_tag(self, channel, boundary):
        applied = dict(self.loop_model.channels[channel].applied)
        tags = [p.tag for p in applied.get(boundary, []) if p.source == "command"]
        assert tags, f"channel {channel}: the model applied no update at {boundary}"
        return tags[-1]

    def model_dump(self, channel, boundary):
        """The model's dump that starts at a boundary."""
        dumps = [d for d in self.loop_model.dumps[channel] if d.start_count == boundary]
        assert dumps, f"channel {channel}: no model dump starts at {boundary}"
        return dumps[0]

    def check_replaced_bind(self, replaced_at, second_at):
        first = self.model_dump(STEERED, replaced_at)
        assert first.tag == self.applied_tag(STEERED, replaced_at) and not first.short, \
            f"dump from {replaced_at}: tag {first.tag}, short {first.short}"
        second = self.model_dump(STEERED, second_at)
        assert second.tag == self.applied_tag(STEERED, second_at)
        self.progress("steered channel: tag %d from %d, replaced by tag %d from %d", first.tag,
                      replaced_at, second.tag, second_at)

    def check_pilot_bind(self, bind_at, reseed_at, rebind_at):
        """The first set applies on the short dump that the reseed closes, so the reseeded dump
        that closes at the rebind runs the loop and writes the first rates."""
        dump = self.model_dump(PILOT, bind_at)
        assert dump.short and dump.boundary_count == reseed_at \
            and dump.tag == self.applied_tag(PILOT, bind_at), \
            f"pilot dump from {bind_at}: short {dump.short}, closes at {dump.boundary_count}, " \
            f"tag {dump.tag}"
        reseeded = self.model_dump(PILOT, reseed_at)
        assert not reseeded.short and reseeded.boundary_count == rebind_at, \
            f"pilot dump from {reseed_at}: short {reseeded.short}, closes at " \
            f"{reseeded.boundary_count}"
        writes = [n for n, applying in self.loop_model.channels[PILOT].applied
                  if any(p.source == "loop" for p in applying)]
        assert writes and writes[0] == rebind_at + PERIOD, \
            f"pilot loop writes at {writes[:3]}, the first expected at {rebind_at + PERIOD}"
        self.progress("pilot channel: settings bound on the short dump to %d, first rate write "
                      "at %d", reseed_at, writes[0])

    def check_coincidence(self, wrap_at, grid_carrier):
        """On the update sample the epoch latches the rates before the update, one period later
        the commanded carrier rate, and the secondary index restarts at 0."""
        model = self.loop_model.channels[GRID]
        updates = [p for n, applying in model.applied if n == wrap_at for p in applying
                   if p.source == "command"]
        assert len(updates) == 2, f"grid channel: {len(updates)} updates applied at {wrap_at}"
        closing = [d for d in self.loop_model.dumps[GRID] if d.boundary_count == wrap_at]
        assert closing and closing[0].periods == 1 and not closing[0].short, \
            f"grid dump closing at {wrap_at}: {closing}"
        period = self.model_dump(GRID, wrap_at).first_period
        assert model.sec_index_of(period) == 0 and (wrap_at - self.epoch_first) % PERIOD == 0, \
            f"grid boundary {wrap_at}: secondary index {model.sec_index_of(period)}"
        number = (wrap_at - self.epoch_first) // PERIOD
        rates = {m.epoch_number: m.carrier_rate for m in self.rings[regs.RING_MEAS].records
                 if m.channel == GRID}
        assert rates.get(number) not in (None, grid_carrier) and \
            rates.get(number + 1) == grid_carrier, \
            f"grid carrier rates at the wrap and after: {rates.get(number)}, " \
            f"{rates.get(number + 1)}, commanded 0x{grid_carrier:08x}"
        self.progress("grid channel: update, short-cycle restart, secondary wrap and epoch %d "
                      "on sample %d", number, wrap_at)


@pyuvm.test(timeout_time=1_000, timeout_unit="us")
class LoopDisabledWhileTracking(UpdatesWhileTracking):
    """A bind whose set has the loop enable clear stops the steered channel's running loop
    inside a C/N0 window, and a later bind enables it again with a code-lock threshold that no
    window reaches. While the loop is off, the channel keeps the rates of the last write, raises
    no LOCK event and keeps its C/N0 and lock bits. The enabled set resumes from the kept filter
    and completes the open window, whose end clears code lock. The grid channel's loop is
    disabled by an update that also commands a carrier rate, which the loop's last write must
    not overwrite. Every dump, measurement, LOCK event and CHAN_STATUS word must equal the block
    model's."""

    async def body(self):
        await self.bring_up_signals()
        start = await self.start_channels()
        await self.wait_count(start + 5 * PERIOD)
        await self.compare_status(STEERED)

        # Disable the loop at a boundary whose closing dump leaves the window part full
        state = self.loop_model.loops[STEERED]["state"]
        window = state.settings.cn0_window
        off_at = await self.push_in_period(
            STEERED, [settings(STEERED, 15.0, 1.0, aiding=0.01, enable=False),
                      commands.chan_update(STEERED, loop=True)],
            accept=lambda model, boundary: (state.count + 1) % window != 0)
        open_count = (state.count + 1) % window

        # Disable the grid channel's loop with a carrier rate, which must hold from then on
        grid_carrier = hz(GRID_STEP_HZ, 0)
        grid_off = await self.push_in_period(
            GRID, [settings(GRID, 100.0, 0.0, enable=False),
                   commands.chan_update(GRID, carrier_rate=grid_carrier, loop=True)],
            after=off_at)

        # Read the held status, then enable the steered loop again
        await self.wait_count(off_at + PERIOD)
        await self.compare_status(STEERED)
        on_at = await self.push_in_period(
            STEERED, [settings(STEERED, 30.0, 2.0, fll_bw=50.0, window=window, lock=0xFF,
                               aiding=0.01),
                      commands.chan_update(STEERED, loop=True)],
            after=off_at + 2 * PERIOD)
        self.progress("steered loop off at %d with %d of %d window dumps, on again at %d; "
                      "grid loop off with a carrier rate at %d", off_at, open_count, window,
                      on_at, grid_off)

        # Run until the window that the enabled set completes has ended
        await self.wait_count(on_at + (window - open_count + 2) * PERIOD)
        for channel in (STEERED, GRID):
            await self.compare_status(channel)
        now = await self.compare_delivered()
        self.check_quiet()
        self.check_disabled(off_at, on_at, open_count, window)

        # The grid channel keeps the commanded carrier rate and its code rate, with no window end
        self.check_held(GRID, grid_off, carrier_rate=grid_carrier, code_rate=CODE_RATE,
                        periods=(now - grid_off) // PERIOD)
        locks = [e.sample_count for e in self.events_of(records.EV_LOCK)
                 if e.channel == GRID and e.sample_count > grid_off]
        assert not locks, f"grid channel: LOCK events at {locks} after its loop was disabled"

    def check_disabled(self, off_at, on_at, open_count, window):
        """The last rate write applies at the boundary after the disable, and the next one at the
        boundary after the first dump of the enabled set closes. No window ends in between, and
        the first one after ends on the dump that fills the open window."""
        model = self.loop_model.channels[STEERED]
        writes = [n for n, applying in model.applied if any(p.source == "loop" for p in applying)]
        first_off = self.model_dump(STEERED, off_at).boundary_count
        first_on = self.model_dump(STEERED, on_at).boundary_count
        last = max(n for n in writes if n <= first_off)
        resumed = min(n for n in writes if n > first_off)
        expected = (first_off, self.model_dump(STEERED, first_on).boundary_count)
        assert (last, resumed) == expected, \
            f"loop writes at {last} and {resumed}, expected at {expected}"
        held = {(m.carrier_rate, m.code_rate)
                for m in self.measurements_between(STEERED, last, resumed)}
        assert len(held) == 1, f"rates while the loop is off: {held}"
        ends = [d.boundary_count for d in self.loop_model.dumps[STEERED]
                if d.start_count >= on_at][window - open_count - 1]
        locks = [(e.sample_count, e.word1) for e in self.events_of(records.EV_LOCK)
                 if e.channel == STEERED and e.sample_count > off_at]
        assert locks and locks[0][0] == ends and not locks[0][1] >> 1 & 1, \
            f"LOCK events after the disable {locks}, expected code lock to clear at {ends}"
        self.progress("steered channel held rates 0x%08x and 0x%08x from %d to %d, and its "
                      "window ended at %d", *held.pop(), last, resumed, ends)
