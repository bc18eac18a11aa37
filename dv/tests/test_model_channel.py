# Channel model against a per-sample reference

import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes
from azmodel.channel import Channel

M32 = (1 << 32) - 1
COS = (14, 6, -6, -14, -14, -6, 6, 14)
SIN = (6, 14, 14, 6, -6, -14, -14, -6)


def signed28(x):
    x &= (1 << 28) - 1
    return x - (1 << 28) if x >> 27 else x


# Follow the specification one sample at a time
def reference(chips, i, q, first, start, events, epochs, stop=None):
    L = len(chips)
    k = start["chip"]
    f = start["fraction"]
    kr = start["code_rate"]
    cr = start["carrier_rate"]
    cp = start["carrier_phase"]
    cycles = 0
    period = 0
    spacing = start["spacing"]
    dump_periods = start["dump_periods"]
    boc = start.get("boc", 0)
    sec = start.get("secondary")
    sec_on = sec is not None and start.get("sec_enable", True)
    s = start.get("sec_index", 0)
    tag = 0
    next_tag = 0
    seq = 0
    pending = []
    dumps, meas = [], []
    acc = [0] * 10
    dump_start = start["count"]
    partial = k != 0
    counted = 0
    wrapped = k == 0
    events = sorted(events, key=lambda e: e[0])
    for n in range(start["count"], first + len(i)):
        if stop is not None and n >= stop:
            break
        while events and events[0][0] <= n:
            ev = events.pop(0)
            kind = ev[1]
            if kind == "update":
                next_tag = (next_tag + 1) & 0xFF
                pending.append(("command", dict(ev[2], tag=next_tag)))
            else:
                pending.append((kind, ev[2]))
        if n in epochs:
            meas.append((n, period, k, f, cp, cycles, cr & M32, kr))
        if wrapped:
            first_sample = n == start["count"]
            if not first_sample and sec is not None:
                s = (s + 1) % len(sec)
            has_command = any(src != "loop" for src, _ in pending)
            close = None
            if not first_sample:
                if partial:
                    close = (0, True)
                elif counted + 1 >= dump_periods:
                    close = (counted + 1, False)
                elif has_command:
                    close = (counted + 1, True)
                else:
                    counted += 1
            if close:
                samples = n - dump_start
                dumps.append((seq, tag, close[0], close[1], samples > 818400, n, dump_start,
                              tuple(signed28(a) for a in acc)))
                seq += 1
                acc = [0] * 10
                dump_start = n
                partial = False
                counted = 0
            for src, fields in pending:
                if src == "loop" and has_command:
                    continue
                if fields.get("carrier_rate") is not None:
                    cr = fields["carrier_rate"]
                if fields.get("code_rate") is not None:
                    kr = fields["code_rate"]
                if fields.get("spacing") is not None:
                    spacing = fields["spacing"]
                if fields.get("dump_periods") is not None:
                    dump_periods = fields["dump_periods"]
                if fields.get("secondary") is not None:
                    sec = fields["secondary"]
                if src == "secondary":
                    sec_on = True
                if fields.get("sec_index") is not None:
                    s = fields["sec_index"]
                if fields.get("tag") is not None:
                    tag = fields["tag"]
            pending = []

        # Wipe off the carrier
        x, y = int(i[n - first]), int(q[n - first])
        c, sn = COS[cp >> 29], SIN[cp >> 29]
        wi, wq = x * c + y * sn, y * c - x * sn

        # Correlate the taps
        prompt = 16 * k + (f >> 28)
        for t, j in enumerate((2, 1, 0, -1, -2)):
            pos = prompt + j * (spacing + 1)
            bit = int(chips[(pos // 16) % L])
            if sec_on:
                nb = -1 if pos < 0 else (1 if pos >= 16 * L else 0)
                bit ^= int(sec[(s + nb) % len(sec)])
            if boc:
                bit ^= ((pos % 16) >> (4 - boc)) & 1
            sign = -1 if bit else 1
            acc[2 * t] += sign * wi
            acc[2 * t + 1] += sign * wq

        # Advance the NCOs
        raw = cp + (cr & M32)
        if cr >= 0 and raw > M32:
            cycles += 1
        if cr < 0 and raw <= M32:
            cycles -= 1
        cp = raw & M32
        f += kr
        wrapped = False
        if f > M32:
            f &= M32
            k += 1
            if k == L:
                k = 0
                period += 1
                wrapped = True
    return dumps, meas


def model_run(chips, i, q, first, start, events, epochs, stop=None, chunks=None, on_dump=False):
    ch = Channel(5)
    ch.start(chips, start["count"], chip=start["chip"], fraction=start["fraction"],
             code_rate=start["code_rate"], carrier_rate=start["carrier_rate"] & M32,
             carrier_phase=start["carrier_phase"], spacing=start["spacing"],
             dump_periods=start["dump_periods"], secondary=start.get("secondary"),
             sec_index=start.get("sec_index", 0), boc=start.get("boc", 0),
             sec_enable=start.get("sec_enable", True))
    for at, kind, fields in events:
        if kind == "update":
            ch.update(at, **fields)
        elif kind == "loop":
            ch.rate_write(at, fields["carrier_rate"], fields["code_rate"])
        else:
            ch.secondary_phase(at, fields["sec_index"], secondary=fields.get("secondary"))
    if stop is not None:
        ch.stop(stop)
    collected = []
    cuts = [0] + (chunks or []) + [len(i)]
    for a, b in zip(cuts[:-1], cuts[1:]):
        ch.run(i[a:b], q[a:b], first + a, epochs=epochs,
               on_dump=collected.append if on_dump else None)
    dumps = [(d.seq, d.tag, d.periods, d.short, d.long, d.boundary_count, d.start_count,
              tuple(int(v) for v in d.sums.reshape(-1))) for d in ch.dumps]
    meas = [(m.count, m.period_count, m.chip, m.fraction, m.carrier_phase,
             m.carrier_cycles, m.carrier_rate, m.code_rate) for m in ch.measurements]
    if on_dump:
        assert len(collected) == len(ch.dumps)
    return dumps, meas


def random_samples(rng, n):
    return rng.integers(-8, 8, n).astype(np.int8), rng.integers(-8, 8, n).astype(np.int8)


def compare(chips, i, q, first, start, events, epochs, **kw):
    ref = reference(chips, i, q, first, start, list(events), set(epochs), kw.get("stop"))
    got = model_run(chips, i, q, first, start, events, epochs, **kw)
    assert len(got[0]) == len(ref[0]), f"dump count {len(got[0])} != {len(ref[0])}"
    for a, b in zip(got[0], ref[0]):
        assert a == b, f"dump differs\n model {a}\n ref   {b}"
    assert got[1] == ref[1]
    return ref


def base_start(**kw):
    start = dict(count=100, chip=7, fraction=0x3000_0000, code_rate=int(2**32 / 4.3),
                 carrier_rate=int(2**32 * 0.0123), carrier_phase=0x1234_5678, spacing=7,
                 dump_periods=2)
    start.update(kw)
    return start


def test_gold_31_with_updates_and_epochs():
    rng = np.random.default_rng(1)
    chips = codes.code_chips(codes.gold(0b10010, 0b11110, 1, 0b10101, len=31, stages_a=5,
                                        stages_b=5))
    n = 6000
    i, q = random_samples(rng, n)
    events = [(700, "update", dict(spacing=3, dump_periods=3, carrier_rate=-40_000_000)),
              (1500, "loop", dict(carrier_rate=30_000_000, code_rate=int(2**32 / 4.1))),
              (2500, "loop", dict(carrier_rate=31_000_000, code_rate=int(2**32 / 4.2))),
              (2600, "update", dict(code_rate=int(2**32 / 3.9))),
              (4000, "update", dict(spacing=15, dump_periods=1))]
    epochs = [100, 101, 555, 2000, 4321, 5999]
    ref = compare(chips, i, q, 0, base_start(), events, epochs)
    print(f"gold 31: {len(ref[0])} dumps, {len(ref[1])} measurements agree")
    assert any(d[3] for d in ref[0][1:]), "no short dump from an update"


def test_secondary_boc_negative_rate_and_chunks():
    rng = np.random.default_rng(2)
    chips = codes.code_chips(codes.lfsr(6, codes.taps_from_exponents(6, [5]), 0b100101,
                                        length=50, short=21))
    sec = np.array([0, 0, 1, 1, 0, 1, 0], dtype=np.uint8)
    n = 9000
    i, q = random_samples(rng, n)
    start = base_start(count=40, chip=0, fraction=0xF000_0000, carrier_rate=-55_555_555,
                       secondary=sec, sec_index=5, boc=2, spacing=15, dump_periods=3)
    events = [(3000, "secondary", dict(sec_index=1)),
              (6000, "update", dict(sec_index=6, spacing=0))]
    epochs = [40, 3333, 8000]
    for chunks, on_dump in (([], False), ([1, 999, 4000, 4001], False), ([2500], True)):
        ref = compare(chips, i, q, 0, start, events, epochs, chunks=chunks, on_dump=on_dump)
    print(f"secondary and BOC: {len(ref[0])} dumps agree in three feeding patterns")


def test_secondary_applied_by_a_search():
    rng = np.random.default_rng(7)
    chips = codes.code_chips(codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0b10011,
                                        length=31))
    sec = np.array([0, 1, 1, 0, 1, 0, 0, 0, 1], dtype=np.uint8)
    n = 8000
    i, q = random_samples(rng, n)
    events = [(2345, "secondary", dict(sec_index=4)),
              (5000, "update", dict(sec_index=2, spacing=3))]

    # Slot chips known at the start with the enable clear, or handed over with the phase
    known = base_start(count=60, chip=3, secondary=sec, sec_enable=False, sec_index=0,
                       dump_periods=1)
    ref = compare(chips, i, q, 0, known, events, [61, 2400, 7000])
    late = base_start(count=60, chip=3, dump_periods=1)
    handed = [(events[0][0], "secondary", dict(sec_index=4, secondary=sec))] + events[1:]
    assert compare(chips, i, q, 0, late, handed, [61, 2400, 7000]) == ref
    plain = compare(chips, i, q, 0, late, events[1:], [])

    # Before the apply boundary the prompts carry no secondary chip
    applied = min(d[5] for d in ref[0] if d[5] >= events[0][0])
    before = [d for d in ref[0] if d[5] < applied]
    assert before and before == [d for d in plain[0] if d[5] < applied]
    assert any(d[5] == applied for d in ref[0]), "the applied phase closed no dump"

    # From it on the dumps equal a run that started with the secondary enabled and whose
    # index reaches 4 at the apply boundary
    period = int(len(chips) * 2**32 // known["code_rate"])
    probe = Channel(0)
    probe.start(chips, 60, chip=3, fraction=known["fraction"], code_rate=known["code_rate"])
    probe.run(i[:applied + 1], q[:applied + 1], 0)
    s0 = (4 - probe.period_count) % len(sec)
    as_if = compare(chips, i, q, 0, base_start(count=60, chip=3, secondary=sec, sec_index=s0,
                                               dump_periods=1), events[1:], [])
    after = [d[5:] for d in ref[0] if d[6] >= applied]
    assert after and after == [d[5:] for d in as_if[0] if d[6] >= applied]
    print(f"secondary applied at sample {applied} (periods of about {period} samples): "
          f"{len(before)} dumps without it, {len(after)} with it, as if started with index {s0}")


def test_update_on_coinciding_boundary():
    rng = np.random.default_rng(3)
    chips = codes.code_chips(codes.lfsr(5, codes.taps_from_exponents(5, [3]), 0b11111,
                                        length=31, short=10))
    sec = np.array([1, 0, 0, 1], dtype=np.uint8)
    start = base_start(count=0, chip=30, fraction=0, code_rate=1 << 30, secondary=sec,
                       sec_index=1, spacing=4, dump_periods=5)
    # With four samples a chip, period q starts at 4 + 124 (q - 1) and its secondary
    # index (1 + q) mod 4 wraps to 0 on period 7, which starts at 4 + 124 x 6
    boundary = 4 + 124 * 6
    n = 2000
    i, q = random_samples(rng, n)
    events = [(boundary - 3, "update", dict(carrier_rate=12_345_678, dump_periods=2)),
              (boundary, "loop", dict(carrier_rate=1, code_rate=1 << 29))]
    ref = compare(chips, i, q, 0, start, events, [boundary])
    meas = ref[1][0]
    assert meas[1] == 7 and meas[2] == 0 and meas[6] == start["carrier_rate"]
    closed = [d for d in ref[0] if d[5] == boundary]
    assert closed and closed[0][3], "the update did not close the dump short"
    print(f"coinciding boundary at sample {boundary}: short dump and old-rate measurement")


def test_stop_discards_running_dump():
    rng = np.random.default_rng(4)
    chips = codes.code_chips(codes.gps_ca(3))[:127]
    i, q = random_samples(rng, 5000)
    ref = compare(chips, i, q, 0, base_start(dump_periods=1), [], [4000], stop=3100)
    assert ref[0][-1][5] <= 3100 and not ref[1]
    print(f"stop: {len(ref[0])} dumps before the stop, none after")


def test_long_flag_and_wrap():
    chips = np.zeros(2, dtype=np.uint8)
    n = (1 << 20) + 10
    i = np.full(n, 7, dtype=np.int8)
    q = np.full(n, 7, dtype=np.int8)
    ch = Channel(0)
    ch.start(chips, 0, chip=0, code_rate=1 << 13, carrier_rate=0, dump_periods=1)
    dumps, _ = ch.run(i, q, 0)
    assert dumps and dumps[0].long and dumps[0].samples == 1 << 20
    expected = ((140 * (1 << 20) + (1 << 27)) % (1 << 28)) - (1 << 27)
    assert dumps[0].sums[2][0] == expected
    print("long dump flagged and its sum wrapped to 28 bits")


def test_speed_10230_chips_20ms():
    rng = np.random.default_rng(5)
    chips = codes.code_chips(codes.weil(10223, 17, 400))
    n = 818_400
    i, q = random_samples(rng, n)
    ch = Channel(0)
    ch.start(chips, 0, chip=123, code_rate=int(10.23e6 / 40.92e6 * 2**32),
             carrier_rate=int(1234.5 / 40.92e6 * 2**32), dump_periods=1)
    t0 = time.perf_counter()
    dumps, _ = ch.run(i, q, 0)
    elapsed = time.perf_counter() - t0
    print(f"10.23 Mcps over 20 ms: {elapsed:.3f} s, {len(dumps)} dumps")
    assert len(dumps) == 20
    assert sum(d.samples for d in dumps) + (n - dumps[-1].boundary_count) == n
    assert elapsed < 3.0


def test_tracks_a_signal():
    from azmodel import frontend
    rng = np.random.default_rng(6)
    code = codes.gps_ca(7)
    chips = codes.code_chips(code)
    fs = 40.92e6
    i, q = frontend.signal(rng, 40920 * 4, chips, fs=fs, chip_rate=1.023e6, doppler_hz=1500.0,
                           code_phase_chips=200.25, cn0_dbhz=48.0)
    ch = Channel(1)
    ch.start(chips, 0, chip=200, fraction=1 << 30, code_rate=int(1.023e6 / fs * 2**32),
             carrier_rate=int(1500.0 / fs * 2**32), spacing=15, dump_periods=1)
    dumps, _ = ch.run(i, q, 0)
    prompt = [abs(d.tap("prompt")) for d in dumps if not d.short]
    late = [abs(d.tap("very_late")) for d in dumps if not d.short]
    assert min(prompt) > 4 * max(late)
    print(f"prompt {np.mean(prompt):.0f}, very late {np.mean(late):.0f}")


if __name__ == "__main__":
    pytest.main([__file__, "-v", "-s"])


def test_closed_loop_pulls_in_doppler():
    from azmodel import frontend, loop
    rng = np.random.default_rng(7)
    fs = 40.92e6
    code = codes.gps_ca(11)
    chips = codes.code_chips(code)
    doppler = 1503.0
    n = 40_920 * 200
    i, q = frontend.signal(rng, n, chips, fs=fs, chip_rate=1.023e6 * (1 + doppler / 1575.42e6),
                           doppler_hz=doppler, code_phase_chips=500.3, cn0_dbhz=45.0)
    start_rate = round((doppler - 12.0) / fs * 2**32)
    ch = Channel(2)
    ch.start(chips, 0, chip=500, fraction=round(0.3 * 2**32), code_rate=round(1.023e6 / fs * 2**32),
             carrier_rate=start_rate, spacing=7, dump_periods=1)
    words = loop.loop_coefficients(15.0, 1.0, 1, spacing=7)
    state = loop.LoopChannel(loop.LoopSettings(words, fll=False), start_rate, ch.code_rate)

    def on_dump(dump):
        rates = state.step(dump)
        if rates is not None:
            ch.rate_write(dump.boundary_count + 1, *rates)

    dumps, _ = ch.run(i, q, 0, on_dump=on_dump)
    tail = dumps[-50:]
    prompt = np.array([d.tap("prompt") for d in tail])
    final_hz = loop._signed(ch.carrier_rate) / 2**32 * fs
    applied = [at for at, pending in ch.applied if any(p.source == "loop" for p in pending)]
    print(f"closed loop: carrier {final_hz:.2f} Hz for {doppler} Hz, "
          f"|Q|/|I| {np.mean(np.abs(prompt.imag)) / np.mean(np.abs(prompt.real)):.3f}, "
          f"{len(applied)} rate writes applied at boundaries")
    assert abs(final_hz - doppler) < 2.0
    assert np.mean(np.abs(prompt.imag)) < 0.25 * np.mean(np.abs(prompt.real))
    assert dumps[0].short and len(applied) == len(dumps) - 2
    assert all(at == d.boundary_count for at, d in zip(applied, dumps[2:]))
