# Top-level tests of the secondary search with apply

import pyuvm

from env.env import SECONDARY_BASE
from azmodel import bsync, codes, commands, records
from test_top_codes import TAKEN, CodesTest, rate

CHANNEL = 31
SLOT = 1
SECONDARY = [0, 0, 1, 1, 0]
PERIODS = 4

# A 15-chip code at 1/16 chip per sample has 240-sample periods, so the window from the
# SECONDARY event to the apply boundary is about 3,000 core cycles
PERIOD = 240
CODE_RATE = rate(1 / 16)
TAPS4 = codes.taps_from_exponents(4, [1])
NAMED = codes.CodeDef(codes.CODE_LFSR, 15, a_stages=4, a_taps=TAPS4, a_init=0x9,
                      sec_enable=False, sec_slot=SLOT)


@pyuvm.test(timeout_time=1_500, timeout_unit="us")
class ApplyCountsFromTheSearch(CodesTest):
    """From an accepted SECONDARY_SEARCH with apply, the dispatcher treats the channel as
    applying its secondary code: a second search, a load of its slot and an index past the
    slot's length are refused while the search runs and after its event, before the phase
    applies. The dumps match the model before and after the apply, and a stop ends it."""

    async def window_commands(self, name):
        """A second search, a load of the slot and an out-of-range index, all refused."""
        plan = [(commands.secondary_search(CHANNEL, PERIODS), "BAD_ARGUMENT"),
                (commands.secondary_load(SLOT, SECONDARY_BASE + 0x1000 * SLOT, len(SECONDARY)), "SLOT_IN_USE"),
                (commands.chan_update(CHANNEL, sec_index=len(SECONDARY)), "BAD_ARGUMENT")]
        numbers = [await self.push_numbered(command) for command, _ in plan]
        await self.axil.wait_dispatcher_idle()
        executed = await self.sample_count()
        found = await self.outcomes(numbers)
        wrong = {command.name: (found[n], want) for n, (command, want) in zip(numbers, plan)
                 if found[n] != want}
        self.progress("%s: %s by sample %d", name, [found[n] for n in numbers], executed)
        assert not wrong, f"{name}: (got, specified) {wrong}"
        return executed

    async def body(self):
        await self.bring_up()
        await self.load_secondary(SLOT, SECONDARY)

        # Track without the secondary code on the slot that the code names
        start = await self.sample_count() + 256
        self.numbers.append(await self.push_numbered(commands.chan_code(CHANNEL, NAMED)))
        self.numbers.append(await self.push_numbered(commands.chan_start(
            CHANNEL, 0, rate(0.001), CODE_RATE, 0, 0, start, spacing=15)))
        await self.expect_taken()
        model = self.scoreboard.start(CHANNEL, NAMED, start, code_rate=CODE_RATE,
                                      carrier_rate=rate(0.001), spacing=15,
                                      secondary=SECONDARY, sec_enable=False)
        await self.wait_count(start + 2 * PERIOD + 20)

        # The search with apply is taken and the channel counts as applying at once
        search = await self.push_numbered(commands.secondary_search(CHANNEL, PERIODS, apply=True))
        during = await self.window_commands("while the search runs")
        assert (await self.outcomes([search]))[search] == TAKEN

        # Right after the event the phase has not applied yet, and the commands are refused
        event = await self.wait_event(lambda r: r.event_type == records.EV_SECONDARY
                                      and r.channel == CHANNEL, timeout_cycles=200_000, poll=16)
        fields = event.fields()
        last = event.words23
        self.progress("SECONDARY %s, last correlated boundary %d", fields, last)
        after_event = await self.window_commands("after the event")
        assert during < last and after_event < last + PERIOD, \
            f"commands executed at {during} and {after_event}, window ends at {last + PERIOD}"

        # The event follows the model's prompts of the correlated dumps
        self.scoreboard.advance(last + 1)
        prompts = [int(d.sums[2][0]) for d in model.dumps
                   if last - (PERIODS - 1) * PERIOD <= d.boundary_count <= last]
        phase, magnitude = bsync.secondary_search(prompts, SECONDARY)
        want = dict(phase=phase, applied=1, status=1, magnitude=magnitude)
        assert len(prompts) == PERIODS and fields == want, \
            f"SECONDARY {fields}, model {want} from {len(prompts)} prompts"

        # The phase applies at the next boundary, and the channel keeps applying
        model.secondary_phase(last + 1, (phase + PERIODS + 1) % len(SECONDARY))
        await self.wait_count(last + 4 * PERIOD)
        await self.window_commands("after the apply")
        await self.check_dumps(margin_samples=PERIOD)

        # A stop ends the channel's secondary code, so a new run can search again
        await self.command(commands.chan_stop(CHANNEL))
        await self.axil.wait_dispatcher_idle()
        restart = await self.sample_count() + 600
        numbers = [await self.push_numbered(commands.chan_start(
            CHANNEL, 0, rate(0.001), CODE_RATE, 0, 0, restart, spacing=15))]
        numbers.append(await self.push_numbered(commands.secondary_search(CHANNEL, PERIODS)))
        found = await self.outcomes(numbers)
        assert list(found.values()) == [TAKEN, TAKEN], f"after a restart: {found}"
        await self.command(commands.chan_stop(CHANNEL))
        aborted = await self.wait_event(lambda r: r.event_type == records.EV_SECONDARY
                                        and r.channel == CHANNEL
                                        and r.fields()["status"] == bsync.ABORTED)
        self.progress("after a stop and restart the search is taken, and a stop aborts it: %s",
                      aborted.fields())
