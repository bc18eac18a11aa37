# Top-level tests of short resets at each phase of the slot and of the front-end clock

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from env import regs
from azmodel import acq, codes, commands, frontend, records
from env.env import AzTest

SHORT_CODE = codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0x1F)
SEARCHED_CODE = codes.gps_ca(5)
FAST_RATE = int(0.4 * 2**32)
CARRIER_RATE = 0x0123_4567
CHANNEL = 7
CHANNEL_LEAD = 64

# Front-end resets, one in each core cycle of the slot
SLOT_CYCLES = regs.FE_RATIO
FE_RESET_CYCLES = (40, 80)
PLAYER_STOP_CYCLES = 8
CAPTURE_LEAD = 48
CAPTURE_TAKEN = 8
RECORD_TIMEOUT_CYCLES = 20_000

# Core resets shorter than one front-end period, each checked by a few dumps of a new run
CORE_RESET_OFFSETS = (1, 5, 9, 12)
CORE_RESET_CYCLES = (1, 12)
CHECKED_DUMPS = 3
SAMPLES_PER_DUMP = 78

# Interface specification, Clocks and resets: first handshake at the fifth edge after release
FIRST_ACCEPT_EDGE = 5

# The sequencer starts once the FIFO, empty at the release, holds 4 entries, so the count reads 0
# until at least four front-end periods after the release
FIRST_COUNT_CYCLES = 4 * regs.FE_RATIO


class PhaseTest(AzTest):
    async def front_end_edge(self, offset):
        """Wait for the core rising edge offset core cycles after the next front-end edge."""
        await RisingEdge(self.dut.fe_clk)
        if offset:
            await ClockCycles(self.dut.core_clk, offset)

    def slot_position(self):
        """Slot phase and slot start that az_fe presents in the current core cycle."""
        unit = self.dut.u_dut.u_fe
        return int(unit.slot_phase_o.value), int(unit.slot_start_o.value)

    async def acq_record(self, job_id):
        ring = self.rings[regs.RING_ACQ]
        for _ in range(RECORD_TIMEOUT_CYCLES // 128):
            await ring.poll_once()
            for record in ring.records:
                if record.job_id == job_id:
                    return record
            await ClockCycles(self.dut.core_clk, 128)
        raise AssertionError(f"no acquisition record of job {job_id} after "
                             f"{RECORD_TIMEOUT_CYCLES} cycles")

    def discontinuities(self, first=0):
        return [(r.word1, r.sample_count) for r in self.events.records[first:]
                if r.event_type == records.EV_SAMPLE_DISCONTINUITY]


@pyuvm.test(timeout_time=6000, timeout_unit="us")
class FrontEndResetEachSlotPhase(PhaseTest):
    """A front-end reset of 40 to 80 core cycles falls in each of the 13 core cycles of the slot,
    with valid samples flowing, a channel tracking and an ACQ capture running. Each reset must
    raise exactly one SAMPLE_DISCONTINUITY event, with word 1 0x1, and end its capture with the
    model's record of status 2 and its ACQ_DONE event. DISCONTINUITY_COUNT must read 13, the
    count must resume from the frozen value, and the channel's dumps across every reset must
    equal the model's. az_fe's slot phase at each fall must cover all 13."""

    async def body(self):
        dut = self.dut
        await self.bring_up()
        await self.events.drain()
        assert not self.discontinuities(), \
            f"SAMPLE_DISCONTINUITY events {self.discontinuities()} at bring-up"

        # Stage the searched code and start a channel that runs through every reset
        await self.command(commands.chan_code(regs.ACQ_CHANNEL, SEARCHED_CODE))
        start = await self.sample_count() + CHANNEL_LEAD
        await self.start_channel(CHANNEL, SHORT_CODE, start, code_rate=FAST_RATE,
                                 carrier_rate=CARRIER_RATE)
        await self.wait_count(start)

        # Clear the counter and status bits that the end checks read
        await self.axil.read(regs.DISCONTINUITY_COUNT)
        await self.axil.read(regs.EVENTS_LOST_COUNT)
        await self.axil.write_ok(regs.ERR_STATUS, 0xFFFF_FFFF)

        model = acq.AcqEngine()
        expected = []
        phases = {}
        wrong = []
        for offset in range(SLOT_CYCLES):
            job_id = offset + 1
            hold = self.rng.randint(*FE_RESET_CYCLES)

            # Queue a capture and let it take a few samples
            await self.axil.read(regs.SAMPLE_GAP_COUNT)
            await self.events.poll_once()
            seen = len(self.events.records)
            first = await self.sample_count() + CAPTURE_LEAD
            await self.command(commands.acq(0, 1, 1, 0, 500, 1, 1023, job_id=job_id,
                                            capture_count=first))
            await self.wait_count(first + CAPTURE_TAKEN)
            await self.rings[regs.RING_ACQ].poll_once()
            busy = (await self.axil.read(regs.STATUS)) >> 12 & 1
            ended = [r for r in self.rings[regs.RING_ACQ].records if r.job_id == job_id]
            assert busy and not ended, \
                f"job {job_id} is not capturing past its start count {first}: STATUS[12] " \
                f"{busy}, records {ended}"

            # Assert the reset offset core cycles after a front-end edge
            await self.front_end_edge(offset)
            await FallingEdge(dut.core_clk)
            dut.fe_rst_n.value = 0
            phase, slot_start = self.slot_position()
            phases.setdefault(phase, []).append(offset)

            async def release():
                await ClockCycles(dut.core_clk, hold)
                await FallingEdge(dut.core_clk)
                dut.fe_rst_n.value = 1

            # Stop the player inside the reset, so that the samples after it are numbered
            # from the gap counter
            released = cocotb.start_soon(release())
            await ClockCycles(dut.core_clk, PLAYER_STOP_CYCLES)
            dut.player_enable.value = 0
            frozen = await self.sample_count()
            read_in_reset = not int(dut.fe_rst_n.value)
            await released
            assert read_in_reset, f"the read of the frozen count outlasted a reset of {hold} cycles"

            # Compare the capture's record with the model and wait for the event
            got = await self.acq_record(job_id)
            want = model.front_end_reset(job_id, 1, 1, 1, 0, ring_seq=len(expected))
            expected.append(want)
            if got != want:
                wrong.append(f"job {job_id}: record {got}, model {want}")
            await self.wait_event(lambda r: r.event_type == records.EV_SAMPLE_DISCONTINUITY
                                  and r.index >= seen)

            # Number the new samples from the frozen count, then collect this reset's events
            await self.calibrate(base=frozen + 1)
            await self.events.poll_once()
            cuts = self.discontinuities(seen)
            self.progress("reset %d cycles after a front-end edge, in slot phase %d (slot start "
                          "%d), held %d cycles, count frozen at %d: SAMPLE_DISCONTINUITY (word 1, "
                          "count) %s, job %d status %d", offset, phase, slot_start, hold, frozen,
                          [(hex(w), c) for w, c in cuts], job_id, got.status)
            if len(cuts) != 1 or cuts[0][0] != 0x1 or not frozen <= cuts[0][1] <= frozen + 1:
                wrong.append(f"reset at offset {offset}, slot phase {phase}, frozen count "
                             f"{frozen}: SAMPLE_DISCONTINUITY (word 1, count) "
                             f"{[(hex(w), c) for w, c in cuts]}, expected one (0x1, {frozen} or "
                             f"{frozen + 1})")

        # Check that no event came after the last reset's
        await self.events.drain()
        late = self.discontinuities(seen)[len(cuts):]
        if late:
            wrong.append(f"SAMPLE_DISCONTINUITY events {late} after the last reset's")

        # Check the counters, which a read clears
        count = await self.axil.read(regs.DISCONTINUITY_COUNT)
        again = await self.axil.read(regs.DISCONTINUITY_COUNT)
        lost = await self.axil.read(regs.EVENTS_LOST_COUNT)
        err = await self.axil.read(regs.ERR_STATUS)
        status = await self.axil.read(regs.STATUS)
        self.progress("DISCONTINUITY_COUNT %d then %d, EVENTS_LOST_COUNT %d, ERR_STATUS 0x%x, "
                      "STATUS 0x%x", count, again, lost, err, status)
        if (count, again) != (SLOT_CYCLES, 0):
            wrong.append(f"DISCONTINUITY_COUNT read {count} then {again}, expected "
                         f"{SLOT_CYCLES} then 0")
        if lost or not err >> regs.ERR_DISCONTINUITY & 1 or err >> regs.ERR_EVENTS_LOST & 1:
            wrong.append(f"EVENTS_LOST_COUNT {lost}, ERR_STATUS 0x{err:x}")
        if status >> 12 & 1 or not status & 1:
            wrong.append(f"STATUS 0x{status:x} after the last capture ended")

        # Check one ACQ_DONE a record in ring order, and no command refused
        done = [r.word1 for r in self.events.records if r.event_type == records.EV_ACQ_DONE]
        if done != [r.done_event().word1 for r in expected]:
            wrong.append(f"ACQ_DONE word 1 {[hex(w) for w in done]}, model "
                         f"{[hex(r.done_event().word1) for r in expected]}")
        refused = [r.fields() for r in self.events.records
                   if r.event_type == records.EV_CMD_REJECTED]
        if refused:
            wrong.append(f"commands rejected: {refused}")

        # Check that the falls covered every slot phase that az_fe presents
        self.progress("core cycles after a front-end edge by slot phase at the fall: %s",
                      dict(sorted(phases.items())))
        spec_phases = [(offset - frontend.slot_start_edges(self.harness.phase_ps)) % SLOT_CYCLES
                       for offset in range(SLOT_CYCLES)]
        self.progress("slot phases that FE_TO_SLOT gives for those offsets: %s", spec_phases)
        missing = sorted(set(range(SLOT_CYCLES)) - set(phases))
        assert not missing, f"no reset fell in slot phases {missing}: {phases}"

        # Compare the dumps across every reset with the model on the samples so numbered
        compared = await self.check_dumps()
        assert compared >= SLOT_CYCLES, f"only {compared} dumps compared across the resets"
        assert not wrong, " | ".join(wrong)


@pyuvm.test(timeout_time=6000, timeout_unit="us")
class ShortCoreResets(PhaseTest):
    """Core resets of 1 to 12 core cycles, shorter than one front-end period, fall at several
    core cycles after a front-end edge while samples flow. After each, the first AXI4-Lite read
    must complete at the fifth core clock edge with no ready before it, SAMPLE_COUNT must read
    0, the first alignment must raise no discontinuity, and a channel started after the reset
    must dump bit-exact against the model from the sample count 0 of the first sample after the
    release."""

    async def body(self):
        dut = self.dut
        await self.bring_up()
        holds = list(CORE_RESET_CYCLES) + [self.rng.randint(*CORE_RESET_CYCLES)
                                           for _ in CORE_RESET_OFFSETS[len(CORE_RESET_CYCLES):]]
        for offset, hold in zip(CORE_RESET_OFFSETS, holds):
            # Let the ring monitors finish their polls, because the reset drops a transfer
            for ring in self.rings:
                ring.enabled = False
            await ClockCycles(dut.core_clk, 2 * self.events.poll_cycles)

            # Stop the player one front-end period ahead, so that every sample presented after
            # the fall is invalid while the last one before it is valid
            await RisingEdge(dut.fe_clk)
            await Timer(100, unit="ps")
            dut.player_enable.value = 0
            await self.front_end_edge(offset)

            # Reset with a read queued for the release
            early = []
            watch = cocotb.start_soon(self.ready_before_first_access(early))
            release, accept, value = await self.env.reset.first_access_after_core_reset(
                self.axil, hold_cycles=hold)
            offered = int(dut.axil_first_valid_cycle.value)
            count = await self.sample_count()
            read_after = int(dut.core_cycles.value) - release
            await watch
            assert read_after < FIRST_COUNT_CYCLES, \
                f"SAMPLE_COUNT read only {read_after} cycles after the release"
            self.progress("core reset %d cycles after a front-end edge, held %d cycles: read "
                          "offered at edge %d and taken at edge %d after the release, "
                          "SAMPLE_COUNT %d", offset, hold, offered - release, accept - release,
                          count)
            assert offered - release <= FIRST_ACCEPT_EDGE, \
                f"testbench offered the first access only at edge {offered - release}"
            assert accept - release == FIRST_ACCEPT_EDGE and value == regs.ID_VALUE, \
                f"first read taken at edge {accept - release} after the release, ID 0x{value:x}"
            assert not early, f"AXI4-Lite ready high {', '.join(early)}"
            assert count == 0, f"SAMPLE_COUNT {count} right after the release"

            await self.check_new_run()

    async def ready_before_first_access(self, early):
        """Note every core edge in the reset or before the fifth after it with a ready high."""
        dut = self.dut
        edges = None
        while edges is None or edges < FIRST_ACCEPT_EDGE - 1:
            await RisingEdge(dut.core_clk)
            if not int(dut.core_rst_n.value):
                edges, where = 0, "in reset"
            elif edges is None:
                continue
            else:
                edges += 1
                where = f"at edge {edges} after the release"
            if int(dut.s_axil_awready.value) or int(dut.s_axil_wready.value) \
                    or int(dut.s_axil_arready.value):
                early.append(where)

    async def check_new_run(self):
        """Number the samples from 0, check the first alignment and dump a new channel."""
        self.harness.clear_segments()
        self.scoreboard.build_phase()
        self.scoreboard.harness = self.harness
        await self.calibrate(base=0)
        count = await self.axil.read(regs.DISCONTINUITY_COUNT)
        err = await self.axil.read(regs.ERR_STATUS)
        dropped = await self.axil.read(regs.ring_drop_count(regs.RING_EVENT))
        self.progress("first alignment: DISCONTINUITY_COUNT %d, ERR_STATUS 0x%x, events dropped "
                      "%d", count, err, dropped)
        assert count == 0 and not err >> regs.ERR_DISCONTINUITY & 1 and dropped == 0, \
            f"after the first alignment: DISCONTINUITY_COUNT {count}, ERR_STATUS 0x{err:x}, " \
            f"events dropped {dropped}"

        # Start a channel on the rings enabled again
        await self.setup_rings()
        start = await self.sample_count() + CHANNEL_LEAD
        await self.start_channel(CHANNEL, SHORT_CODE, start, code_rate=FAST_RATE,
                                 carrier_rate=CARRIER_RATE)
        await self.wait_count(start + (CHECKED_DUMPS + 1) * SAMPLES_PER_DUMP)
        compared = await self.check_dumps()
        assert compared >= CHECKED_DUMPS, f"only {compared} dumps after the core reset"
        await self.events.poll_once()
        cuts = self.discontinuities()
        assert not cuts, f"SAMPLE_DISCONTINUITY events {cuts} after a core reset"
