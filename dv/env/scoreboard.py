# Dump and measurement scoreboard against the channel model

from collections import defaultdict

from pyuvm import uvm_subscriber

from azmodel import channel as model_channel
from azmodel import records

from . import regs


def to_signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


class Scoreboard(uvm_subscriber):
    """Runs one model channel per started channel and compares every dump and measurement."""

    def build_phase(self):
        self.harness = None
        self.models = {}
        self.bands = {}
        self.dumps = defaultdict(list)
        self.measurements = defaultdict(list)
        self.epochs = []
        self.epoch_numbers = {}
        self.compared = defaultdict(int)
        self.meas_compared = defaultdict(int)
        self.errors = []
        self.excused = set()
        self.retired = []
        self.extra_records = []

    def write(self, record):
        if isinstance(record, records.DumpRecord):
            self.dumps[(record.channel, record.gen)].append(record)
        elif isinstance(record, records.MeasRecord):
            self.measurements[record.channel].append(record)
        else:
            self.extra_records.append(record)

    # Commands seen by the model

    def start(self, number, code, start_count, band=0, **kwargs):
        """A new run of a channel; earlier runs stay for comparison under their generation."""
        old = self.models.get(number)
        model = model_channel.Channel(number)
        if old is not None:
            model.gen = old.gen
            self.retired.append(old)
        model.start(code, start_count, band=band, **kwargs)
        self.models[number] = model
        self.bands[number] = band
        self.measurements[number] = []
        self.compared[number] = 0
        self.meas_compared[number] = 0
        return model

    def stop(self, number, at_count):
        self.models[number].stop(at_count)

    def update(self, number, at_count, **fields):
        return self.models[number].update(at_count, **fields)

    def epoch(self, first, period, count):
        """Epochs of one EPOCH command, numbered from 0."""
        self.epoch_numbers = {first + k * period: k for k in range(count)}
        self.epochs = sorted(self.epoch_numbers)

    # Model execution

    def advance(self, upto):
        """Run every model channel up to sample count upto (exclusive)."""
        for model in self.retired + list(self.models.values()):
            number = model.number
            if not model.active:
                continue
            first = max(model.next_count, model.start_count)
            if first >= upto:
                continue
            i, q = self.harness.samples(first, upto - first, model.band)
            model.run(i, q, first, epochs=self.epochs)

    # Comparison

    def _compare_dump(self, number, expected, seen):
        want = records.DumpRecord.from_dump(expected, seen.ring_seq)
        if want.key() != seen.key():
            names = ("channel", "gen", "short", "long", "lost_before", "tag", "periods", "seq",
                     "boundary", "sums")
            wrong = {n: (s, w) for n, s, w in zip(names, seen.key(), want.key()) if s != w}
            self.errors.append(f"channel {number} dump {expected.seq}: (seen, model) {wrong}")

    def missing(self, upto):
        """Model dumps whose boundary lies before upto that have not arrived."""
        count = 0
        for model in self.retired + list(self.models.values()):
            number = model.number
            seen = {r.seq for r in self.dumps[(number, model.gen)]}
            count += sum(1 for d in model.dumps if d.boundary_count < upto and d.seq not in seen
                         and (number, d.seq) not in self.excused)
        return count

    def compare(self, upto):
        """Every model dump whose boundary lies before upto must have arrived, equal and in order."""
        count = 0
        for model in self.retired + list(self.models.values()):
            number = model.number
            seen = {r.seq: r for r in self.dumps[(number, model.gen)]}
            expected = {d.seq: d for d in model.dumps}
            for seq, dump in expected.items():
                if seq in seen:
                    self._compare_dump(number, dump, seen[seq])
                    count += 1
                elif dump.boundary_count < upto and (number, seq) not in self.excused:
                    self.errors.append(f"channel {number}: dump {seq} (boundary "
                                       f"{dump.boundary_count}) never arrived")
            for seq in sorted(set(seen) - set(expected)):
                self.errors.append(f"channel {number}: unexpected dump {seq} "
                                   f"(boundary {seen[seq].boundary_count})")
            self.compared[number] = len(expected)
        return count

    def compare_measurements(self, upto):
        count = 0
        for number, model in self.models.items():
            seen = self.measurements[number]
            expected = [m for m in model.measurements if m.count < upto]
            if len(seen) < len(expected) or len(seen) > len(model.measurements):
                self.errors.append(f"channel {number}: {len(seen)} measurements, model {len(expected)}")
            for want, got in zip(expected, seen):
                want.epoch_number = self.epoch_numbers.get(want.count, -1)
                want_record = records.MeasRecord.from_measurement(want, got.ring_seq)
                if want_record.key() != got.key():
                    self.errors.append(f"channel {number} measurement at {want.count}: seen "
                                       f"{got.key()}, model {want_record.key()}")
                count += 1
        return count

    def check(self):
        assert not self.errors, f"{len(self.errors)} scoreboard errors: " + "; ".join(self.errors[:4])
