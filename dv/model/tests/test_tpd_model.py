import math

import numpy as np
import pytest

import cm_channel as chan
import cm_float as flt
import cm_int as ci
import cm_layout as lay
import cm_tpd_model as tpd
import gen_case

LENGTHS = tpd.lengths()


# ERROR BOUND OF THE DEPRECODING NUMERICS
def bounds(m, x_max, mu_avg):
    """Worst-case error E_x as (absolute, relative) and the RMS sigma_x, in Q4.11 LSBs."""
    pl = tpd.plan(m)
    c = pl.exponent
    error_z = variance = 0.0
    product = 1
    for p, radix in enumerate(pl.radices):
        product *= radix
        c_p = pl.cumulative[p + 1]
        error_z += (0.9 + 4.6 * 2.0 ** -16 * x_max * product * 2.0 ** -c_p) * (m / product) * 2.0 ** -(c - c_p) * 1.0005
        variance += (1 / 12 + 1 / 192) * (m / product) * 4.0 ** -(c - c_p)
    scale = 2.0 ** c / math.sqrt(m) / (mu_avg / 65536)
    sigma = math.sqrt(variance * scale * scale + 1 / 12)
    return error_z * scale + 0.5, 2.0 ** -14 + 0.5 / mu_avg, sigma


def check_against_ifft(xi, xq, mu_sum, nprb):
    """Largest error as a share of the bound and RMS error as a share of its limit."""
    m = len(xi)
    sc = tpd.scalars(mu_sum, mu_sum * 65536, nprb, lay.MOD_QPSK)
    zi, zq, _ = tpd.transform(xi, xq)
    yi, yq = tpd.scale_output(zi, zq, sc)
    x = xi + 1j * xq
    ref = np.fft.ifft(x) * math.sqrt(m) / (mu_sum / 65536 / nprb)
    absolute, relative, sigma = bounds(m, float(np.abs(x).max()), sc.mu_avg)
    worst = 0.0
    errors = []
    for got, want in ((yi, ref.real), (yq, ref.imag)):
        free = np.abs(got) < tpd.X_LIMIT
        assert np.all(np.sign(got[~free]) == np.sign(want[~free]))
        assert np.all(np.abs(want[~free]) >= tpd.X_LIMIT - absolute - relative * np.abs(want[~free]))
        error = np.abs(got[free] - want[free])
        limit = absolute + relative * np.abs(want[free])
        worst = max(worst, float((error / limit).max(initial=0.0)))
        errors.append(error)
    errors = np.concatenate(errors)
    rms = float(np.sqrt(np.mean(errors ** 2))) if errors.size else 0.0
    return worst, rms / (2 * sigma + 1)


@pytest.mark.parametrize("m", LENGTHS)
def test_transform_against_numpy_ifft(m):
    assert len(LENGTHS) == 53 and LENGTHS[-1] == 3240
    rng = np.random.default_rng(m)
    nprb = m // 12
    mu = rng.integers(20000, 65000, nprb)
    gain = np.repeat(mu / 65536.0, 12)
    x = chan.modulate(rng.integers(0, 2, 2 * m), lay.MOD_QPSK) * gain
    x += 0.1 * (rng.standard_normal(m) + 1j * rng.standard_normal(m))
    xi = np.clip(np.round(x.real * 2048), -32767, 32767).astype(np.int64)
    xq = np.clip(np.round(x.imag * 2048), -32767, 32767).astype(np.int64)
    worst, rms = check_against_ifft(xi, xq, int(mu.sum()), nprb)
    assert worst <= 1.0 and rms <= 1.0, (worst, rms)


@pytest.mark.parametrize("m", [12, 60, 1080, 3240])
def test_full_scale_and_impulse_inputs(m):
    rng = np.random.default_rng(m + 1)
    nprb = m // 12
    full = rng.choice([-32767, 32767], (2, m))
    impulse = np.zeros((2, m), np.int64)
    impulse[:, int(rng.integers(0, m))] = (32767, -32767)
    constant = np.full((2, m), 32767)
    for xi, xq in (full, impulse, constant):
        zi, zq, _ = tpd.transform(xi, xq)
        # the store keeps below 2^22 even at full scale, so sat24 never clips
        assert np.abs(zi).max() < 1 << 22 and np.abs(zq).max() < 1 << 22
        for mu_sum in (65535 * nprb, 3000 * nprb):
            worst, _ = check_against_ifft(xi, xq, mu_sum, nprb)
            assert worst <= 1.0


def test_plan_of_the_longest_transform():
    pl = tpd.plan(3240)
    assert pl.radices == (4, 2, 3, 3, 3, 3, 5)
    assert all(4 ** c <= 2 * r < 4 ** (c + 1) for c, r in zip(pl.cumulative[1:], np.cumprod(pl.radices)))
    assert all(pl.shift(p) == 1 for p, radix in enumerate(pl.radices) if radix == 4)
    assert max(len(tpd.plan(m).radices) for m in LENGTHS) == 7
    for m in LENGTHS:
        assert 23170 <= tpd.output_constant(m) <= 46341


def test_constants_and_tables():
    assert tpd.K3 == round(math.sin(2 * math.pi / 3) * 65536)
    assert (tpd.KC1, tpd.KC2) == (round(math.cos(2 * math.pi / 5) * 65536), round(math.cos(4 * math.pi / 5) * 65536))
    assert (tpd.KS1, tpd.KS2) == (round(math.sin(2 * math.pi / 5) * 65536), round(math.sin(4 * math.pi / 5) * 65536))
    for size, table in tpd.TABLES.items():
        assert table.shape == (size, 2) and np.abs(table).max() == 65536
        assert np.abs(np.hypot(table[:, 0], table[:, 1]) - 65536).max() < 1
    assert [tpd.reciprocal_n(n) for n in (1, 3, 270)] == [1 << 24, 5592405, 62138]


@pytest.mark.parametrize("m", [12, 36, 240, 1620, 3240])
def test_twiddles(m):
    pl = tpd.plan(m)
    blocks = 1
    for p, radix in enumerate(pl.radices):
        leg = m // blocks // radix
        i0 = np.arange(leg)
        for q in range(radix):
            direct = tpd.table_indices(i0 * q * blocks, pl)
            stepped = tpd.stepped_indices(pl, p, i0, q)
            assert all(np.array_equal(a, b) for a, b in zip(direct, stepped))
            wi, wq = tpd.twiddle(i0 * q * blocks, pl)
            exact = np.exp(2j * np.pi * i0 * q * blocks / m) * 65536
            assert np.abs(wi - exact.real).max() <= 3.6 and np.abs(wq - exact.imag).max() <= 3.6
            if q == 0:
                assert np.all(wi == 65536) and np.all(wq == 0)
        assert tpd.twiddle(np.array([0]), pl)[0][0] == 65536
        blocks *= radix


# SCALARS
def test_equal_loading_gives_mu_over_one_minus_mu():
    for nprb in (1, 2, 9, 270):
        for mu in (1000, 30000, 60000):
            var = mu * (65536 - mu) >> 8  # UQ0.24
            sc = tpd.scalars(mu * nprb, ((var << 8) + mu * mu) * nprb, nprb, lay.MOD_QAM16)
            assert sc.mu_avg == mu
            # UQ20.12 keeps 12 fraction bits, so half an LSB bounds the error at low SINR
            target = mu / (65536 - mu)
            assert abs(ci.sinr_value(sc.sinr) - target) < 1e-3 * target + 2.0 ** -13
            assert (sc.llr_mult, sc.llr_shift) == ci.llr_scale(sc.sinr, lay.MOD_QAM16)
            exact = 2.0 ** (tpd.plan(12 * nprb).exponent + 16) / math.sqrt(12 * nprb) / mu
            assert abs(sc.factor * 2.0 ** -sc.shift / exact - 1) < 2 ** -13


def test_erased_prb_lowers_gain_and_sinr():
    mu, var = 60000, 5000 << 8
    clean = tpd.scalars(2 * mu, 2 * ((var << 8) + mu * mu), 2, lay.MOD_QAM16)
    erased = tpd.scalars(mu, (var << 8) + mu * mu, 2, lay.MOD_QAM16)
    assert erased.mu_avg == mu // 2
    assert abs(ci.sinr_value(erased.sinr) - mu * mu / (2 * var * 256 + mu * mu)) < 1e-3
    assert ci.sinr_value(erased.sinr) < 1 < ci.sinr_value(clean.sinr)


def test_scalar_edge_cases():
    none = tpd.scalars(0, 0, 4, lay.MOD_QPSK)
    assert (none.mu_avg, none.factor, none.shift, none.sinr) == (0, 0, 0, 0)
    assert (none.llr_mult, none.llr_shift) == (0, 31)
    flat = tpd.scalars(4 * 50000, 4 * 50000 ** 2, 4, lay.MOD_QPSK)
    assert flat.sinr == (1 << 32) - 1
    full = tpd.scalars(65535 * 270, 65535 ** 2 * 270, 270, lay.MOD_QPSK)
    assert full.mu_avg == 65535


def test_chunk_sinr_above_the_former_limit():
    # mu at full scale with v = 2^-24 x 160 per PRB gives about 50 dB, beyond a UQ16.16 field
    for nprb in (1, 2, 270):
        mu, var = 65535, 160
        sc = tpd.scalars(mu * nprb, ((var << 8) + mu * mu) * nprb, nprb, lay.MOD_QAM256)
        target = (mu / 65536) ** 2 / (var * 2.0 ** -24)
        assert ci.sinr_value(sc.sinr) > 65536
        assert abs(ci.sinr_value(sc.sinr) / target - 1) < 1e-3
        assert (sc.llr_mult, sc.llr_shift) == ci.llr_scale(sc.sinr, lay.MOD_QAM256)


def test_noise_sum_and_denominator_bounds():
    nprb = 270
    square_sum = ((ci.VAR_MAX << 8) + 65535 ** 2) * nprb
    assert square_sum < 1 << 42
    assert nprb * square_sum - (65535 * nprb) ** 2 < 1 << 50


# CHUNK DEMAPPER
def chunk_inputs(alloc, slot, data, mu, var, burst=(), erased=()):
    """PrbInput per (j, prb) from frequency-domain data [S, M, 2]."""
    out = {}
    for j in range(len(data)):
        for offset, prb in enumerate(range(alloc.p0, alloc.p0 + alloc.nprb)):
            gone = (j, prb) in erased
            x = np.zeros((12, 2), np.int64) if gone else data[j, 12 * offset:12 * offset + 12]
            out[(j, prb)] = tpd.PrbInput(x, 0 if gone else mu, 0 if gone else var, (j, prb) in burst, gone)
    return out


def time_symbols(rng, alloc, symbols, gain):
    m = 12 * alloc.nprb
    bits = rng.integers(0, 2, m * lay.QM[alloc.mod] * symbols)
    # M is even, so the pi/2-BPSK rotation of sample t of every chunk follows t mod 2
    time = chan.modulate(bits, alloc.mod).reshape(symbols, m)
    freq = np.fft.fft(time, axis=1) / math.sqrt(m) * gain
    data = np.stack([np.round(freq.real * 2048), np.round(freq.imag * 2048)], axis=-1).astype(np.int64)
    return bits, data


@pytest.mark.parametrize("mod", [lay.MOD_PI2BPSK, lay.MOD_QPSK, lay.MOD_QAM16, lay.MOD_QAM64, lay.MOD_QAM256])
def test_llrs_recover_the_bits_in_time_order(mod):
    rng = np.random.default_rng(50 + mod)
    slot = lay.Slot(slot_id=1, nupd=1, s0=2, allocs=[])
    alloc = gen_case.alloc_at(0, 0, 1, 5, [0], mod, gen_case.bitmap_of((3, 4)), tp=True)
    mu = 52000
    var = mu * (65536 - mu) // 256 // 400
    bits, data = time_symbols(rng, alloc, 2, mu / 65536)
    out = tpd.deprecode(alloc, slot, chunk_inputs(alloc, slot, data, mu, var))
    assert np.array_equal(out.llr < 0, bits == 1)
    soft = np.concatenate([flt.maxlog((c.x[:, 0] + 1j * c.x[:, 1]) / 2048, ci.sinr_value(c.scalars.sinr), mod).reshape(-1)
                           for c in out.chunks])
    assert np.abs(out.llr - flt.llr_bytes(soft)).max() <= 1
    assert out.forced_zero == 0 and not any(c.burst or c.erased for c in out.chunks)


def test_burst_deweights_the_whole_chunk_and_erasure_zeroes_it():
    rng = np.random.default_rng(60)
    slot = lay.Slot(slot_id=1, nupd=1, s0=2, allocs=[])
    alloc = gen_case.alloc_at(0, 0, 0, 3, [0], lay.MOD_QAM16, gen_case.bitmap_of((0, 1, 3)), tp=True)
    mu, var = 50000, 400 << 8
    _, data = time_symbols(rng, alloc, 3, mu / 65536)
    clean = tpd.deprecode(alloc, slot, chunk_inputs(alloc, slot, data, mu, var))
    erased = [(2, p) for p in range(3)]
    hit = tpd.deprecode(alloc, slot, chunk_inputs(alloc, slot, data, mu, var, burst={(1, 2)}, erased=erased))
    first, second, third = hit.chunks
    assert not first.burst and second.burst and third.erased and not third.burst
    assert np.array_equal(first.llr, clean.chunks[0].llr)
    d = ci.distances(clean.chunks[1].x, alloc.mod, np.arange(36))
    deweighted, _ = ci.requantize(d, first.scalars.llr_mult, first.scalars.llr_shift, True)
    assert np.array_equal(second.llr, deweighted.reshape(-1))
    assert not np.array_equal(second.llr, clean.chunks[1].llr)
    assert not third.llr.any() and third.forced_zero == 36 * 4 and hit.forced_zero == 36 * 4
    # the gain and noise sums come from the first data symbol of the update, so the
    # erasure of a later symbol leaves the other chunks' scale alone
    assert first.scalars == clean.chunks[0].scalars


def test_erased_prb_enters_as_zero():
    rng = np.random.default_rng(61)
    slot = lay.Slot(slot_id=1, nupd=1, s0=2, allocs=[])
    alloc = gen_case.alloc_at(0, 0, 2, 2, [0], lay.MOD_QAM16, gen_case.bitmap_of((5,)), tp=True)
    mu = 60000
    var = mu * (65536 - mu) // 256
    _, data = time_symbols(rng, alloc, 1, mu / 65536)
    out = tpd.deprecode(alloc, slot, chunk_inputs(alloc, slot, data, mu, var, erased={(0, 3)}))
    chunk = out.chunks[0]
    assert not chunk.erased and chunk.forced_zero == 0
    assert chunk.scalars.mu_avg == mu // 2
    zeroed = data[0].copy()
    zeroed[12:] = 0
    ref = np.fft.ifft(zeroed[:, 0] + 1j * zeroed[:, 1]) * math.sqrt(24) / (mu / 65536 / 2)
    absolute, relative, _ = bounds(24, float(np.abs(zeroed[:, 0] + 1j * zeroed[:, 1]).max()), mu // 2)
    assert np.all(np.abs(chunk.x[:, 0] - ref.real) <= absolute + relative * np.abs(ref.real))
    assert np.all(np.abs(chunk.x[:, 1] - ref.imag) <= absolute + relative * np.abs(ref.imag))


def test_two_updates_use_their_own_scalars():
    rng = np.random.default_rng(62)
    slot = lay.Slot(slot_id=1, nupd=2, s0=2, s1=11, allocs=[])
    alloc = gen_case.alloc_at(0, 0, 0, 1, [0], lay.MOD_QPSK, gen_case.bitmap_of((3, 12)), tp=True)
    _, data = time_symbols(rng, alloc, 2, 0.8)
    inputs = chunk_inputs(alloc, slot, data, 52000, 300 << 8)
    inputs[(1, 0)] = tpd.PrbInput(inputs[(1, 0)].x, 40000, 9000 << 8, False, False)
    out = tpd.deprecode(alloc, slot, inputs)
    assert [c.update for c in out.chunks] == [0, 1]
    assert out.chunks[0].scalars.mu_avg == 52000 and out.chunks[1].scalars.mu_avg == 40000


def test_slot_model_fills_every_transform_precoded_chunk():
    case = gen_case.Case(lay.SMALL, 2)
    slot = lay.Slot(slot_id=7, nupd=1, s0=2, allocs=[
        gen_case.alloc_at(0, 0, 0, 3, [0], lay.MOD_QAM16, gen_case.DATA13, tp=True),
        gen_case.alloc_at(0, 1, 3, 1, [0], lay.MOD_PI2BPSK, gen_case.bitmap_of(range(7)), tp=True),
        gen_case.alloc_at(0, 2, 0, 6, [1, 2], lay.MOD_QPSK, gen_case.DATA13)])
    plan = gen_case.SlotPlan(slot, 0, chan.SlotConfig(snr_db=6.0))
    rng = np.random.default_rng(2)
    gen_case.place_slot(slot, 0)
    result = lay.validate(slot, case.params)
    front, estimates, signal = chan.synthesize(case.params, slot, result, plan.cfg, rng)
    inputs = flt.SlotInputs(case.params, slot, front, estimates)
    chunks = {}
    llrs, stats, store, _ = ci.run_slot(inputs, result, tp_keep=chunks)
    for index in (0, 1):
        alloc = slot.allocs[index]
        assert len(store[index]) == alloc.nprb * lay.popcount(alloc.bitmap)
        assert np.array_equal(llrs[index], chunks[index].llr)
        assert stats[index].sat[0] == chunks[index].saturated
        errors = np.mean((llrs[index] < 0) != (signal.bits[index] == 1))
        assert errors < 0.1


def exact_bytes(case):
    covered = set()
    for line in case.text().splitlines():
        fields = line.split()
        if fields[:2] == ["E", "B"]:
            start = int(fields[2], 16)
            covered.update(range(start, start + len(fields[3]) // 2))
    return covered


@pytest.mark.parametrize("name", ["mu_mix", "exp_spread", "hdr_fault", "tp_read_error", "tp_two_allocs",
                                  "dfts_colocated"])
def test_generated_cases_check_transform_precoded_allocations_exactly(name):
    case = gen_case.generate(name, 1)
    covered = exact_bytes(case)
    memory = {}
    for line in case.lines:
        if line.startswith("M "):
            _, start, data = line.split()
            memory.update((int(start, 16) + i, b) for i, b in enumerate(bytes.fromhex(data)))
    found = 0
    for number in range(8):
        address = lay.ring_entry_address(gen_case.RING_BASE, number, 16, lay.DESC_BYTES)
        if address not in memory:
            continue
        data = bytes(memory.get(address + i, 0) for i in range(lay.DESC_BYTES))
        slot = lay.decode_descriptor(data, case.params)
        result = lay.validate(slot, case.params)
        for alloc, res in zip(slot.allocs, result.results):
            if alloc.tp and res.cls == lay.ACTIVE:
                found += 1
                assert set(range(alloc.llr_base, alloc.llr_base + res.count)) <= covered
                assert set(range(alloc.report_addr, alloc.report_addr + lay.REPORT_BYTES)) <= covered
    assert found >= 1


def test_read_error_case_erases_one_prb_and_deweights_one_chunk():
    text = gen_case.generate("tp_read_error", 1).text()
    assert "burst chunk 4" in text
    assert text.count("F SLVERR ") == 2
    report = gen_case.DATA_BASE + gen_case.REPORT_OFFSET
    line = next(line for line in text.splitlines() if line.startswith(f"E B {report:x} "))
    words = bytes.fromhex(line.split()[3])
    flags = int.from_bytes(words[4:8], "little")
    assert flags & lay.RF_ERASED and flags & lay.RF_POWER_BURST
    assert int.from_bytes(words[20:24], "little") == 1


def test_colocated_case_raises_the_other_layers_loading():
    text = gen_case.generate("dfts_colocated", 1).text()
    assert "loading of layer 1 raised" in text and text.startswith("P 16 64 273 24\n")
