# Acquisition ring and events queue as the acquisition engine sees them

from env.fields import unpack

EV_ACQ_DONE = 0x13
SEQ_MASK = 0xFFFF
SLOT_CYCLES = 13
RECORD_STATUSES = (0, 1, 2, 3)
EVENT_FIELDS = (("event_type", 8), ("channel", 7), ("word1", 32), ("words23", 64))


class DoneEvents:
    """Numbers the records that enter the acquisition ring, drives the sample count and takes
    ACQ_DONE events at a random rate. Every port is driven and read in the benches' falling-edge
    loop, so that all handshakes of one cycle are seen together."""

    def __init__(self, dut, rng, first_seq=0):
        self.dut = dut
        self.rng = rng
        self.ready_rate = 0.5
        self.sample_base = rng.getrandbits(48)
        self.sample_count = self.sample_base
        self.restart(first_seq)

    def restart(self, first_seq=0):
        """Start over as the ring does after a core reset."""
        self.seq = first_seq & SEQ_MASK
        self.entries = []
        self.events = []
        self.held = None
        self.errors = []

    def idle(self):
        dut = self.dut
        dut.result_seq_i.value = 0
        dut.sample_count_i.value = 0
        dut.ev_ready_i.value = 0

    def drive(self, cycle):
        dut = self.dut
        self.sample_count = self.sample_base + int(cycle) // SLOT_CYCLES
        dut.sample_count_i.value = self.sample_count
        dut.result_seq_i.value = self.seq
        dut.ev_ready_i.value = int(self.rng.random() < self.ready_rate)

    def error(self, message):
        self.dut._log.error(message)
        self.errors.append(message)

    def record_entered(self, cycle, record):
        """Number a record taken into the ring queue in this cycle."""
        self.entries.append((cycle, record["job_id"], record["status"], self.seq,
                             self.sample_count))
        self.seq = (self.seq + 1) & SEQ_MASK

    def observe(self, cycle):
        dut = self.dut
        if int(dut.ev_valid_o.value):
            word = int(dut.ev_o.value)
            if self.held is not None and self.held != word:
                self.error(f"cycle {cycle}: ev_o changed while ev_valid_o waited")
            self.held = word
            if int(dut.ev_ready_i.value):
                self.events.append((cycle, unpack(EVENT_FIELDS, word)))
                self.held = None
        elif self.held is not None:
            self.error(f"cycle {cycle}: ev_valid_o dropped before ev_ready_i")
            self.held = None

        # A job leaves the queue only while no record and no ACQ_DONE is out
        if int(dut.job_pop.value) and (int(dut.result_valid_o.value) or int(dut.ev_valid_o.value)):
            self.error(f"cycle {cycle}: a job started before the last ACQ_DONE was accepted")

    def waiting(self):
        return self.held is not None or bool(int(self.dut.ev_valid_o.value))

    def check(self):
        """Each record in the ring queue has exactly one ACQ_DONE, in order, raised after it."""
        assert not self.errors, f"{len(self.errors)} event errors, first: {self.errors[0]}"
        assert len(self.events) == len(self.entries), \
            f"{len(self.events)} ACQ_DONE events for {len(self.entries)} records"
        for (entered, job_id, status, seq, count), (accepted, event) in zip(self.entries,
                                                                             self.events):
            assert status in RECORD_STATUSES, f"job {job_id}: record status {status}"
            want = dict(event_type=EV_ACQ_DONE, channel=0,
                        word1=job_id | status << 8 | seq << 16, words23=count)
            assert event == want, f"job {job_id}: ACQ_DONE {event}, expected {want}"
            assert accepted > entered, f"job {job_id}: ACQ_DONE before its record"
        for k in range(1, len(self.entries)):
            assert self.entries[k][0] > self.events[k - 1][0], \
                f"job {self.entries[k][1]} recorded before the previous ACQ_DONE was accepted"
        self.dut._log.info("%d records, each with one ACQ_DONE", len(self.entries))
