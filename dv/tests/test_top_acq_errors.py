# Acquisition error cases at the top level without a capture

import pyuvm

from azmodel import codes, commands
from test_top_acq import ACQ_CHANNEL, RESET_TIMEOUT, AcqTopTest, mseq


@pyuvm.test(timeout_time=4_000, timeout_unit="us")
class AcqFrontEndHeldInReset(AcqTopTest):
    """Jobs that wait for a capture while the front end is held in reset end with status 2."""

    async def body(self):
        code = mseq(5, [2])
        chips = codes.code_chips(code)
        await self.bring_up()

        # A job waits for a start count far ahead when the reset comes
        far = await self.sample_count() + 200_000
        await self.acq(0, code, 1023, -1000, 500, 4, job_id=50, capture_count=far)
        assert await self.acq_status() == 1, "job 50 is not running"
        frozen = await self.hold_fe_reset()
        got, _ = await self.wait_acq_record(50, RESET_TIMEOUT, poll=256)
        want = [self.model.front_end_reset(50, 4, 1, 1, -1000, ring_seq=0)]
        self.compare(got, want[0])

        # Jobs that start with the reset held end as soon as they ask for their capture
        await self.acq(0, code, 1023, 0, 500, 1, job_id=51, stage=False)
        await self.acq(0, code, 1023, 0, 250, 2, coh=2, noncoh=3, job_id=52,
                       capture_count=frozen + 10, stage=False)
        await self.acq(0, code, 1023, 0, 500, 1, job_id=53, capture=False, stage=False)
        for job_id, bins, coh, noncoh, first in ((51, 1, 1, 1, 0), (52, 2, 2, 3, 0)):
            got, _ = await self.wait_acq_record(job_id, RESET_TIMEOUT, poll=256)
            want.append(self.model.front_end_reset(job_id, bins, coh, noncoh, first,
                                                   ring_seq=len(want)))
            self.compare(got, want[-1])
        got, _ = await self.wait_acq_record(53, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(53, 0, 1, 1, 0, 500, 1, chips, 1023, 3))
        self.compare(got, want[-1])
        busy = await self.acq_status()
        still = await self.sample_count()
        await self.release_fe_reset(frozen)
        assert still == frozen, f"sample count moved from {frozen} to {still} in front-end reset"
        assert busy == 0, "STATUS[12] set with the front end held in reset and no job left"
        await self.check_acq_done(want)
        self.progress("four jobs ended in front-end reset: statuses %s",
                      [r.status for r in want])

        # The block takes a job again once the front end runs
        await self.acq(0, code, 1023, 0, 500, 1, job_id=54, capture=False, stage=False)
        got, _ = await self.wait_acq_record(54, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(54, 0, 1, 1, 0, 500, 1, chips, 1023, 4))
        self.compare(got, want[-1])
        await self.check_acq_done(want)


@pyuvm.test(timeout_time=3_000, timeout_unit="us")
class AcqChipRateLimit(AcqTopTest):
    """ACQ takes chip rates from 256 per millisecond; 255 is a bad argument before NO_CODE."""

    async def body(self):
        await self.bring_up()
        for rate in (255, 0):
            cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, rate))
            assert cause == commands.REJ_BAD_ARGUMENT, f"{rate} chips per ms, no code: cause {cause}"
        cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, 256, capture=False))
        assert cause == commands.REJ_NO_CODE, f"256 chips per ms, no code: cause {cause}"

        # With a 255-chip code staged, 255 is refused and 510 is taken
        m255 = mseq(8, [6, 5, 4])
        cause = await self.command_outcome(commands.chan_code(ACQ_CHANNEL, m255))
        assert cause == 0, f"CHAN_CODE of the 255-chip code rejected with cause {cause}"
        cause = await self.command_outcome(commands.acq(0, 1, 1, 0, 500, 1, 255, job_id=70,
                                                        capture=False))
        assert cause == commands.REJ_BAD_ARGUMENT, f"255 chips per ms: cause {cause}"
        await self.acq(0, m255, 510, 0, 500, 1, job_id=71, capture=False, stage=False)
        got, _ = await self.wait_acq_record(71, RESET_TIMEOUT, poll=256)
        want = [self.model.run(71, 0, 1, 1, 0, 500, 1, codes.code_chips(m255), 510, 0)]
        self.compare(got, want[0])
        await self.check_acq_done(want)

        # A 128-chip code at exactly 256 chips per ms is taken
        short = codes.lfsr(9, codes.taps_from_exponents(9, [5]), 0x1FF, length=128)
        await self.acq(0, short, 256, 0, 500, 1, job_id=72, capture=False)
        got, _ = await self.wait_acq_record(72, RESET_TIMEOUT, poll=256)
        want.append(self.model.run(72, 0, 1, 1, 0, 500, 1, codes.code_chips(short), 256, 1))
        self.compare(got, want[1])
        await self.check_acq_done(want)
        self.progress("255 chips per ms refused with BAD_ARGUMENT, 256 and 510 taken")
