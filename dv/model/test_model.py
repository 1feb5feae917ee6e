#!/usr/bin/env python3
# Model self-tests

import math
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from snf_model import code, fine, fixed, floating  # noqa: E402

checks = 0


def check(condition, text):
    global checks
    checks += 1
    if not condition:
        print(f"TEST FAILED: {text}")
        sys.exit(1)


def test_codes():
    # Check the m-sequences and the Gold cross-correlation of the reset code
    a = code.lfsr_bits(10, code.RESET_POLY_A, code.RESET_FILL_A, 2046)
    b = code.lfsr_bits(10, code.RESET_POLY_B, code.RESET_FILL_B, 2046)
    check(np.array_equal(a[:1023], a[1023:]) and a[:1023].sum() == 512, "LFSR a is not an m-sequence")
    check(np.array_equal(b[:1023], b[1023:]) and b[:1023].sum() == 512, "LFSR b is not an m-sequence")
    check(a[:10].tolist() == [1] * 10, "fill is not a[0..d-1]")
    check(all(a[n + 10] == a[n] ^ a[n + 3] for n in range(100)), "recurrence of LFSR a")
    sa = code.to_signs(a[:1023])
    sb = code.to_signs(b[:1023])
    values = {int(np.dot(sa, np.roll(sb, k))) for k in range(1023)}
    check(values <= {-1, -65, 63}, f"Gold cross-correlation takes {sorted(values)}")
    gold = code.reset_code()
    check(np.array_equal(gold, a[:1023] ^ b[:1023]), "Gold code is not a xor b")

    # Round-trip the stored-code words
    rng = np.random.default_rng(5)
    chips = rng.integers(0, 2, 100).astype(np.uint8)
    words = code.stored_code_to_words(chips)
    check(words.size == 4 and int(words[0]) & 1 == chips[0], "stored code word layout")
    check(np.array_equal(code.stored_code_from_words(words, 100), chips), "stored code round trip")
    print("codes: m-sequences, Gold cross-correlation and stored words pass")


def test_requantize():
    x = np.array([-2048, -100, -9, -8, -7, -1, 0, 1, 7, 8, 9, 2047])
    check(fixed.requantize(x, 0).tolist() == [-7, -7, -7, -7, -7, -1, 0, 1, 7, 7, 7, 7], "shift 0")
    got = fixed.requantize(np.array([-3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 100]), 2).tolist()
    check(got == [-1, 0, 0, 0, 0, 1, 1, 1, 1, 2, 7], f"shift 2 gives {got}")
    print("requantize: hand cases pass")


def test_segment_sums():
    rng = np.random.default_rng(11)
    length = 192
    weights = 1 - 2 * rng.integers(0, 2, length)
    weights[5] = 0
    raw_re = rng.integers(-2048, 2048, 1000)
    raw_im = rng.integers(-2048, 2048, 1000)
    buffer = fixed.SampleBuffer.from_samples(np.arange(50, 1050), raw_re, raw_im, 6)
    newest = np.array([50 + 2 * (length - 1), 600, 1049])
    p_re, p_im = fixed.segment_sums(buffer, newest, weights)
    for row, n in enumerate(newest):
        for s in range(16):
            want_re = want_im = 0
            for j in range(64 * s, min(64 * s + 64, length)):
                k = n - 2 * (length - 1 - j) - 50
                want_re += weights[j] * buffer.re[k]
                want_im += weights[j] * buffer.im[k]
            check(p_re[row, s] == want_re and p_im[row, s] == want_im, f"segment {s} at {n}")
    check(not buffer.covered(np.array([50 + 2 * (length - 1) - 1]), length)[0], "coverage before the first sample")
    print("segment sums: direct sums match")


def test_fft():
    rng = np.random.default_rng(3)
    p = rng.integers(-1024, 1024, (2000, 16)) + 1j * rng.integers(-1024, 1024, (2000, 16))
    p[0] = 1023 + 1023j
    p[1] = -1024 - 1024j
    x_re, x_im, inner = fixed.fft16(p.real.astype(np.int64), p.imag.astype(np.int64), stages=True)
    exact = np.fft.fft(p, axis=1)
    a_re, a_im = inner["a"]
    in_range = [-4096 <= v.min() and v.max() <= 4095 for v in (a_re, a_im)]
    check(all(in_range), "stage A exceeds 13 bits")
    in_range = [-32768 <= v.min() and v.max() <= 32767 for v in (x_re, x_im)]
    check(all(in_range), "output exceeds 16 bits")

    # Bound: per twiddle product 0.5 rounding per rail plus the table error, four terms per output
    a_max = max(np.abs(a_re).max(), np.abs(a_im).max())
    table_error = np.abs(fixed.TWIDDLE[:, 0] + 1j * fixed.TWIDDLE[:, 1]
                         - 16384 * np.exp(-2j * np.pi * np.arange(16) / 16)).max() / 16384
    bound = 4 * (0.5 * math.sqrt(2) + math.sqrt(2) * a_max * table_error)
    error = np.abs((x_re + 1j * x_im) - exact).max()
    check(error <= bound, f"FFT error {error:.3f} exceeds the rounding bound {bound:.3f}")

    # An impulse and a tone come out exactly
    impulse = np.zeros((1, 16), dtype=np.int64)
    impulse[0, 0] = 100
    r, i = fixed.fft16(impulse, np.zeros_like(impulse))
    check(np.all(r == 100) and np.all(i == 0), "impulse")
    tone = np.rint(1000 * np.exp(2j * np.pi * 3 * np.arange(16) / 16))
    r, i = fixed.fft16(tone.real.astype(np.int64)[None], tone.imag.astype(np.int64)[None])
    check(np.argmax(r * r + i * i) == 3, "tone bin")
    print(f"fft: 2000 vectors within {error:.3f} of numpy.fft (bound {bound:.3f})")


def test_energy():
    check(fixed.energy(3, 4, 0) == 25, "m 0")
    check(fixed.energy(3, 4, 1) == 13 and fixed.energy(3, 4, 2) == 6, "rounding")
    check(fixed.energy(32767, 32767, 0) == 65535, "saturation")
    cells = fixed.accumulate(None, np.array([60000, 5]), True)
    cells = fixed.accumulate(cells, np.array([60000, 5]), False)
    check(cells.tolist() == [65535, 10], "accumulation")
    print("energy: rounding, saturation and first-dwell rule pass")


def peak_cells(levels, bins=None):
    cells = np.zeros((len(levels), 16), dtype=np.int64)
    for o, level in enumerate(levels):
        cells[o, 0 if bins is None else bins[o]] = level
    return cells


def test_peaks():
    # Suppression keeps the larger of two offsets within one chip
    peaks = fixed.peak_list(peak_cells([0, 0, 10, 0, 12, 0, 0, 0, 9]))
    check([p[1] for p in peaks][:3] == [4, 8, 0] or [p[1] for p in peaks][:2] == [4, 8], f"suppression {peaks}")
    check(all(abs(p[1] - 4) > 2 for p in peaks[1:]), f"offset 2 survived {peaks}")

    # Ties: the earlier offset ranks higher and wins a suppression
    peaks = fixed.peak_list(peak_cells([5, 0, 0, 7, 0, 7, 0, 0, 7]))
    check([p[1] for p in peaks[:2]] == [3, 8], f"tie order {peaks}")
    peaks = fixed.peak_list(peak_cells([0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 7, 0, 0, 0, 0, 0, 0, 0, 0, 0, 7]))
    check([p[1] for p in peaks[:2]] == [12, 22], f"equal peaks far apart {peaks}")

    # A run of equal cells is named by its centre, the lower middle of an even run
    peaks = fixed.peak_list(peak_cells([0, 3, 9, 9, 9, 4, 0, 0, 0, 8, 8, 8, 8, 1]))
    check([p[1] for p in peaks[:2]] == [3, 10], f"equal runs {peaks}")
    peaks = fixed.peak_list(peak_cells([0, 0, 0, 0, 9, 9, 7, 0, 0, 0, 9]))
    check([p[1] for p in peaks[:2]] == [4, 10], f"even run and a later equal peak {peaks}")

    # Streaming chain 10, 11, 12 two offsets apart keeps only the last
    peaks = fixed.peak_list(peak_cells([10, 0, 11, 0, 12]))
    check([p[1] for p in peaks if p[0] > 0] == [4], f"chain {peaks}")
    greedy = fixed.peak_list_greedy(peak_cells([10, 0, 11, 0, 12]))
    check([p[1] for p in greedy if p[0] > 0] == [4, 0], f"greedy chain {greedy}")

    # Bins: largest bin per offset, ties to the lower bin, bin 0 only in path mode
    cells = np.zeros((4, 16), dtype=np.int64)
    cells[1, 5] = 9
    cells[1, 7] = 9
    cells[1, 0] = 3
    peaks = fixed.peak_list(cells)
    check(peaks[0] == (9, 1, 5), f"bin tie {peaks[0]}")
    check(fixed.peak_list(cells, path_mode=True)[0] == (3, 1, 0), "path mode")

    # Only eight entries, best first
    levels = [0] * 60
    for k in range(10):
        levels[5 * k] = 100 + k
    peaks = fixed.peak_list(peak_cells(levels))
    check(len(peaks) == 8 and [p[1] for p in peaks] == [45, 40, 35, 30, 25, 20, 15, 10], f"eight {peaks}")

    # Verify capture wraps the bins
    cells = np.zeros((5, 16), dtype=np.int64)
    cells[2, 15] = 50
    cells[3, 1] = 40
    level, holders = fixed.verify_capture(cells, 2, 0)
    check(level == 50 and holders == [(2, 15)], f"capture {level} {holders}")
    check(fixed.noise_sum(cells) == 90, "noise sum")
    print("peaks: suppression, ties, equal runs, bins, path mode, size and capture pass")


def test_cordic():
    rng = np.random.default_rng(7)
    re = rng.integers(-32768, 32768, 20000)
    im = rng.integers(-32768, 32768, 20000)
    re[:8] = [32767, -32768, 0, 0, -32768, 1, -1, 0]
    im[:8] = [0, -32768, 32767, -32768, 32767, 0, 0, 0]
    mag, phase, trace = fixed.cordic(re, im, trace=True)
    check(trace["peak"].max() < (1 << 17), "CORDIC overflows 18 bits")
    # Truncation in the stages grows as the vector shrinks, so the bound holds from |D| = 1024 up
    big = np.hypot(re, im) >= 1024
    want = np.mod(np.arctan2(im, re) / (2 * np.pi) * 4096, 4096)
    miss = np.abs(((phase - want + 2048) % 4096) - 2048)
    check(miss[big].max() <= 2, f"phase misses atan2 by {miss[big].max()} LSB")
    gain = np.prod([math.sqrt(1 + 4.0 ** -i) for i in range(12)])
    expect = np.minimum(65535, gain * np.hypot(re, im) / 2)
    check(np.abs(mag - expect)[big].max() <= 4 + 1e-3 * expect.max(), "magnitude")
    check(fixed.CORDIC_ATAN[0] == 8192 and fixed.CORDIC_ATAN[11] == 5, "arctangent table")
    print(f"cordic: {big.sum()} vectors within {miss[big].max():.2f} LSB of atan2")


def test_soft():
    # The Gray map read back through the decision rule
    for (first, second), quarter in floating.GRAY_PHASE.items():
        soft = fixed.soft_values(np.array([20000]), np.array([quarter * 1024]), 0, True, 4)
        check(fixed.hard_bits(soft)[0].tolist() == [first, second], f"DQPSK dibit {first}{second}")
    soft = fixed.soft_values(np.array([20000, 20000]), np.array([0, 2048]), 0, False, 4)
    check(fixed.hard_bits(soft).tolist() == [0, 1], "DBPSK")
    check(abs(int(fixed.soft_values(np.array([65535]), np.array([0]), 0, False, 0)[0])) == 31, "clamp")
    print("soft decisions: Gray map and clamp pass")


def test_ber():
    rng = np.random.default_rng(21)
    for dqpsk in (False, True):
        for ebn0 in (4.0, 7.0):
            bits = 400000
            measured = floating.monte_carlo_ber(ebn0, dqpsk, bits, rng)
            low, high = floating.ber_interval(measured * bits, bits)
            theory = float(floating.ber(ebn0, dqpsk))
            name = "DQPSK" if dqpsk else "DBPSK"
            check(low <= theory <= high, f"{name} at {ebn0} dB: theory {theory:.3e}, measured {measured:.3e}")
            print(f"ber: {name} Eb/N0 {ebn0} dB theory {theory:.3e} Monte-Carlo {measured:.3e}")
    check(abs(floating.ebn0_from_chip_snr(-3.0, 16, True) - (-3.0 + 10 * math.log10(8))) < 1e-12, "chip SNR")


def test_acquisition():
    rng = np.random.default_rng(4)
    threshold = floating.acq_threshold(2)
    check(abs(floating.acq_pfa(2, threshold) - 1e-4) < 1e-9, "threshold")
    snr = floating.acq_snr_for_pd(0.5, 2, 2, freq_bins=0.5, bin_=0, pulse="rect")
    trials = 4000
    statistic = floating.acq_monte_carlo(snr, 2, 2, trials, rng, freq_bins=0.5, bin_=0)
    measured = np.mean(statistic > threshold)
    low, high = floating.ber_interval(measured * trials, trials)
    check(low <= 0.5 <= high, f"Pd Monte-Carlo {measured:.3f} against 0.5")
    noise = floating.acq_monte_carlo(-100.0, 2, 2, trials, rng)
    check(abs(np.mean(noise) - 1.0) < 0.05, f"noise cell mean {np.mean(noise):.3f}")
    check(floating.acq_pd(snr + 1.0, 2, 2, freq_bins=0.5, pulse="rect") > 0.5, "Pd rises with SNR")
    print(f"acquisition: Pd at {snr:.2f} dB chip SNR, Monte-Carlo {measured:.3f} against 0.5")


def test_round_threshold():
    # Check the threshold of overlapping dwells against cells of back-to-back dwells
    rng = np.random.default_rng(5)
    segments, dwells, window, pfa = 4, 3, 64, 1e-2
    threshold = floating.acq_round_threshold(dwells, pfa, segments, window)
    check(abs(floating.acq_round_pfa(dwells, threshold, segments, window) - pfa) < 1e-9, "round threshold")
    trials = 40000
    cells = np.concatenate([floating.acq_round_monte_carlo(segments, dwells, window, trials // 4, rng)
                            for _ in range(4)])
    check(abs(np.mean(cells) - 1.0) < 0.03, f"round noise cell mean {np.mean(cells):.3f}")
    hits = int(np.sum(cells >= threshold))
    low, high = floating.ber_interval(hits, trials)
    check(low <= pfa <= high, f"round Pfa Monte-Carlo {hits / trials:.4f} against {pfa}")

    # Show that the gamma rule of independent dwells misses the measured rate
    independent = float(floating.acq_pfa(dwells, threshold))
    check(not low <= independent <= high,
          f"gamma rule {independent:.2e} inside the measured interval {low:.4f} to {high:.4f}")

    # Dwells that share no sample keep the gamma rule
    check(abs(floating.acq_round_threshold(2, 1e-10, 16, 2048) - floating.acq_threshold(2, 1e-10)) < 1e-9,
          "round threshold without overlap")
    print(f"round threshold: K {dwells} M {64 * segments} N {window}, T {threshold:.3f} for {pfa}, "
          f"Monte-Carlo {hits / trials:.4f} ({low:.4f} to {high:.4f}), gamma rule {independent:.2e}")


def test_s_curve():
    for discriminator in ("power", "dot"):
        for pulse in ("rect", "rrc"):
            zero = floating.s_curve_zero(0.5, discriminator, pulse)
            check(abs(zero) < 1e-6, f"{discriminator} {pulse} zero at {zero}")
            value = floating.s_curve(0.1, 0.5, discriminator, pulse)
            check(value > 0, f"{discriminator} {pulse} sign")
    check(abs(floating.s_curve(0.1, 0.5, "power", "rect") - (0.6 ** 2 - 0.4 ** 2) / (0.6 ** 2 + 0.4 ** 2)) < 1e-12,
          "power S-curve of rectangular chips")
    print("dll: S-curves cross zero at zero error with the right sign")

    # Check the receive chain model against the raised cosine and the sample grid
    centre = floating.chain_pulse(0.0)
    for t in (0.25, 0.5, 1.5):
        check(abs(floating.chain_pulse(t) / centre - floating.raised_cosine(t)) < 1e-3,
              f"chain pulse at {t} chip against the raised cosine")
    samples = np.arange(-6, 7) / 2.0
    check(np.allclose(floating.cubic_interpolate(floating.chain_pulse, samples, 0.0), floating.chain_pulse(samples)),
          "cubic interpolation passes through the samples")
    middle = floating.cubic_interpolate(floating.chain_pulse, 0.25, 0.0)
    check(abs(middle / floating.chain_pulse(0.25) - 1.0) > 0.01, "cubic interpolation error between samples")
    chips = code.reset_code()
    for discriminator in ("power", "dot"):
        for phase in (0.0, 0.5):
            value = floating.s_curve_chain(0.0, 0.25, discriminator, sample_phase=phase, chips=chips)
            check(abs(value) < 1e-9, f"chain {discriminator} S-curve zero at phase {phase}: {value}")
        check(floating.s_curve_chain(0.1, 0.5, discriminator, chips=chips) > 0, f"chain {discriminator} sign")
        offset = floating.s_curve_chain(0.0, 0.5, discriminator, sample_phase=0.3, chips=chips)
        check(abs(offset) > 1e-4, f"chain {discriminator} zero moves with the chip phase")
    print("dll: chain S-curves match the raised cosine at the samples and are odd at phases 0 and 0.5")


def write_acq_case(folder, rng, mode, segments, window, dwells, in_shift, mag_shift, rounds=1, sf=None):
    """A model-made test folder: rounds back to back as a stream (the next round keeps the reference)."""
    period = 127
    chips = code.gold_code(7, 0x09, 0x7F, 0x0F, 0x55, period)
    length = 64 * segments
    sf = length if sf is None else sf
    start = 2 * (length - 1) + 40
    total = start + window * dwells * rounds + 10
    chip_time = np.arange(total) / 2.0
    signs = code.to_signs(chips[np.floor(chip_time).astype(int) % period])
    signal = 300 * signs * np.exp(2j * np.pi * 0.001 * np.arange(total))
    noise = 200 * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    x = np.clip(np.rint(signal + noise), -2048, 2047)
    indices = np.arange(1000, 1000 + total)
    with open(folder / "acq_stim.txt", "w") as out:
        out.write(f"cfg segments {segments} window {window} in_shift {in_shift} mag_shift {mag_shift} "
                  f"mode {mode} period {period} dwells {dwells} slip 0 sf {sf}\n")
        out.write("code " + "".join(str(c) for c in chips) + "\n")
        for n, v in zip(indices, x):
            out.write(f"sample {n} {int(v.real)} {int(v.imag)}\n")
        out.write("verify 0 0 20 1\n")

    buffer = fixed.SampleBuffer.from_samples(indices, x.real.astype(int), x.imag.astype(int), in_shift)
    run = fixed.AcqRun(chips, segments, window, mag_shift, mode == "path", sf)
    ref = 5
    with open(folder / "acq_rtl.txt", "w") as out:
        for r in range(rounds):
            out.write(f"run {r} mode ACQ_RUN_SEARCH how {0 if r == 0 else 1} dwells {dwells}\n")
            dwell_list = []
            for d in range(dwells):
                if mode == "triggered":
                    ref = 0
                elif d > 0:
                    ref = (ref + window // 2) % period
                dwell_list.append((1000 + start + (r * dwells + d) * window, ref))
            cells = run.run(buffer, dwell_list)
            for d, (s, ref_d) in enumerate(dwell_list):
                out.write(f"dwell {r} {d} start {s} ref {ref_d}\n")
                x_re, x_im = run.dwell_fft(buffer, s + np.arange(window), ref_d)
                for o in range(window):
                    values = " ".join(f"{a} {b}" for a, b in zip(x_re[o], x_im[o]))
                    out.write(f"fft {s + o} {values}\n")
            out.write(f"result {r} run {r}\n")
            for o in range(window):
                out.write(f"cell {r} {o} " + " ".join(str(v) for v in cells[o]) + "\n")
            peaks = fixed.peak_list(cells, mode == "path")
            for i in range(8):
                if i < len(peaks):
                    out.write(f"peak {r} {i} 1 {peaks[i][0]} {peaks[i][1]} {peaks[i][2]}\n")
                else:
                    out.write(f"peak {r} {i} 0 0 0 0\n")
            out.write(f"noise {r} {fixed.noise_sum(cells)}\n")
            if r == 0:
                level, holders = fixed.verify_capture(cells, 20, 1)
                out.write(f"capture 0 0 1 {level} {holders[0][0]} {holders[0][1]}\n")


def run_checker(script, folder):
    result = subprocess.run([sys.executable, str(HERE / script), str(folder)], capture_output=True, text=True)
    return result.returncode, result.stdout


def edit_line(path, prefix, change):
    lines = path.read_text().splitlines()
    for k, line in enumerate(lines):
        if line.startswith(prefix):
            lines[k] = change(line)
            break
    path.write_text("\n".join(lines) + "\n")


def test_checkers():
    rng = np.random.default_rng(9)
    with tempfile.TemporaryDirectory() as name:
        folder = Path(name)
        for mode, segments, dwells, rounds, sf in (("periodic", 2, 3, 1, None), ("triggered", 1, 2, 1, None),
                                                   ("path", 1, 1, 1, None), ("path", 2, 1, 1, 40),
                                                   ("periodic", 2, 2, 3, None)):
            write_acq_case(folder, rng, mode, segments, 64, dwells, 7, 4, rounds, sf)
            rc, text = run_checker("check_acq.py", folder)
            check(rc == 0 and "compared" in text, f"check_acq rejects a model-made {mode} case:\n{text}")

        # Every planted difference must be caught
        write_acq_case(folder, rng, "periodic", 2, 64, 3, 7, 4, 2)
        stim = folder / "acq_stim.txt"
        result = folder / "acq_rtl.txt"
        good = result.read_text()
        edits = [
            ("cell 0 7 ", lambda l: l.rsplit(" ", 1)[0] + " " + str(int(l.rsplit(" ", 1)[1]) + 1)),
            ("fft ", lambda l: l.rsplit(" ", 1)[0] + " " + str(int(l.rsplit(" ", 1)[1]) - 1)),
            ("noise 1 ", lambda l: "noise 1 1"),
            ("peak 0 0 ", lambda l: "peak 0 0 0 0 0 0"),
            ("dwell 0 1 ", lambda l: l.replace("ref", "ref 1 x")),
            ("dwell 1 0 ", lambda l: l.rsplit(" ", 1)[0] + " " + str(int(l.rsplit(" ", 1)[1]) + 32)),
            ("capture ", lambda l: "capture 0 0 1 0 0 0"),
        ]
        for prefix, change in edits:
            result.write_text(good)
            edit_line(result, prefix, change)
            rc, text = run_checker("check_acq.py", folder)
            check(rc != 0, f"check_acq misses an edit of '{prefix}'")
        result.write_text(good.replace("dwell 0 2 start", "dwell 0 2 start 1 +"))
        check(run_checker("check_acq.py", folder)[0] != 0, "check_acq accepts a bad dwell line")
        result.write_text("")
        check(run_checker("check_acq.py", folder)[0] != 0, "check_acq passes an empty result")
        stim.unlink()
        check(run_checker("check_acq.py", folder)[0] != 0, "check_acq passes without stimulus")

        # CORDIC checker: model-made lines pass, one changed phase fails
        re = rng.integers(-32768, 32768, 200)
        im = rng.integers(-32768, 32768, 200)
        mag, phase = fixed.cordic(re, im)
        lines = [f"cordic {a} {b} {m} {p}" for a, b, m, p in zip(re, im, mag, phase)]
        (folder / "cordic.txt").write_text("\n".join(lines) + "\n")
        rc, text = run_checker("check_cordic.py", folder)
        check(rc == 0 and "compared 200" in text, f"check_cordic rejects model output:\n{text}")
        lines[17] = f"cordic {re[17]} {im[17]} {mag[17]} {(phase[17] + 1) % 4096}"
        (folder / "cordic.txt").write_text("\n".join(lines) + "\n")
        check(run_checker("check_cordic.py", folder)[0] != 0, "check_cordic misses a wrong phase")
        (folder / "cordic.txt").write_text("")
        check(run_checker("check_cordic.py", folder)[0] != 0, "check_cordic passes an empty file")

        # S-curve checker: the chain model passes, the ideal curve, a shift and short dumps fail
        truth = ("channel ppm 0.000 carrier 0.0 phase 0.3 snr 6.0 amplitude 600.0 sigma 0.000000 rolloff 0.350 span 8\n"
                 "path 0 delay 0.000000 gain 1.000000 0.000000 drift 0.000\n"
                 "code gold 10 9 3ff 34d 3ff 1023\n"
                 "burst 0 start 1024.000000 dqpsk 1 sf 1023 lead 0 preamble 300 uw 16 data 16 chips 327360\n")
        offsets = np.arange(-48, 49, 4)
        chain = 65536 * floating.s_curve_chain(-offsets / 64.0, 0.5, "power", chips=code.reset_code())
        ideal = 65536 * floating.s_curve(-offsets / 64.0, 0.5, "power")
        shifted = 65536 * floating.s_curve_chain(-(offsets + 2) / 64.0, 0.5, "power", chips=code.reset_code())
        cases = [("chain", chain, truth, True), ("ideal", ideal, truth, False),
                 ("shifted", shifted, truth, False), ("sf16", chain, truth.replace("sf 1023", "sf 16"), False)]
        for label, curve, text, good in cases:
            (folder / "chan_truth.txt").write_text(text)
            (folder / "scurve.txt").write_text("".join(f"scurve {o} {round(v)}\n" for o, v in zip(offsets, curve)))
            rc, out = run_checker("check_scurve.py", folder)
            check((rc == 0) == good, f"check_scurve on the {label} curve returned {rc}:\n{out}")
        (folder / "chan_truth.txt").unlink()
        check(run_checker("check_scurve.py", folder)[0] != 0, "check_scurve passes without the truth")
    print("checkers: model-made cases pass and planted differences fail")


def test_bank():
    # Check the bank's range, window count and frame lead across the SF range
    for sf, width, slots, lead in ((4, 2, 16, 63), (16, 8, 16, 15), (37, 18, 4, 7), (200, 24, 4, 1),
                                   (256, 24, 4, 0), (1000, 24, 4, 0)):
        bank = fine.BoundaryBank(sf, True, 400)
        check((bank.width, bank.slots) == (width, slots),
              f"SF {sf}: bank width and slots {bank.width}, {bank.slots}")
        check(bank.frame_symbol == 398 - lead, f"SF {sf}: frame symbol {bank.frame_symbol}")
    check(not fine.BoundaryBank(4, True, 65).enabled, "SF 4 bank on with its frame before symbol 1")
    check(fine.BoundaryBank(4, True, 66).enabled, "SF 4 bank off with its frame at symbol 1")

    # Feed SF 8 symbols +1, +j, -1 and skip the start chip of the -1 symbol with a
    # step one chip earlier. The next direction must come from the -1 symbol alone.
    sf = 8
    bank = fine.BoundaryBank(sf, True, 40)
    bank.uw_found()
    bank.previous = (5, 100)
    values = {0: (100, 0), 1: (100, 0), 2: (0, 100), 3: (-100, 0), 4: (-100, 0)}
    for index in range(5):
        for cis in range(sf):
            if index == 3 and cis == 0:
                continue
            bank.chip(cis, index, *values[index], 0)
    window = bank.windows[4 % bank.slots]
    check(window is not None and window.tag == 4 and window.direction is not None,
          "no direction for the boundary after a skipped start")
    check(window.direction[0] < 0 and window.direction[1] == 0,
          f"direction {window.direction} after a skipped start spans two symbols")
    check(bank.steps_seen == -1, f"{bank.steps_seen} steps seen, expected -1")

    # A window captured after an earlier step adds its curve from entry 0, so
    # every entry it reaches gets the same offset and the winner stays the same
    bank = fine.BoundaryBank(1000, True, 40)
    rng = np.random.default_rng(5)
    chips = [(int(x), int(y)) for x, y in rng.integers(-300, 300, size=(48, 2))]
    plain = fine.BankWindow(tag=5, steps=0, chips=chips, count=48, direction=(100, 20))
    early = fine.BankWindow(tag=6, steps=-3, chips=chips, count=48, direction=(100, 20))
    bank._pass(plain, 1)
    first = list(bank.sums)
    bank._pass(early, 1)
    offsets = {bank.sums[k] - first[k] - first[k + 3] for k in range(46)}
    check(offsets == {-first[3]}, f"curve of an earlier window offset by {sorted(offsets)[:3]}")
    check(bank.missed[46:] == [True] * 3, "entries beyond an earlier window's curve not missed")

    # A finger two octaves below the reference's shift adds a quarter of its
    # curve, one eight octaves below adds nothing, and one above keeps its own
    for scale, own, factor in ((4, 2, 4), (9, 1, None), (1, 3, 1)):
        scaled = fine.BoundaryBank(1000, True, 40)
        scaled._pass(fine.BankWindow(5, 0, chips, 48, direction=(-100, 20), shift=own), 1, 1, scale)
        if factor is None:
            check(scaled.sums == [0] * 49, "a finger far below the reference adds to the bank")
            continue
        want = fine.BoundaryBank(1000, True, 40)
        want._pass(fine.BankWindow(5, 0, chips, 48, direction=(-100 // factor, 20 // factor)), 1)
        check(scaled.sums == want.sums and any(want.sums),
              f"finger at shift {own} under reference shift {scale} not scaled by 1/{factor}")
    check(fine.toward_zero(-100, 2) == -25 and fine.toward_zero(-3, 2) == 0 and
          fine.toward_zero(-128, 8) == 0, "direction drop does not round toward zero")

    # A change takes no pass while the reference has no direction for its
    # boundary, and then finger 1's whole window alone on the reference's scale
    bank = fine.BoundaryBank(1000, True, 40)
    bank.uw_found(0)
    bank.uw_found(1, reference=False)
    bank.finger(0).armed = True
    bank.finger(1).windows[5 % bank.slots] = fine.BankWindow(5, 0, chips, 48, direction=(100, 20),
                                                             shift=2)
    check(not bank.decide(5, 2048, 0), "a pass without the reference's direction")
    bank.finger(0).windows[5 % bank.slots] = fine.BankWindow(5, 0, chips, 10, direction=(90, 0),
                                                             shift=4)
    want = fine.BoundaryBank(1000, True, 40)
    want._pass(fine.BankWindow(5, 0, chips, 48, direction=(25, 5)), 0)
    check(bank.decide(5, 2048, 0) and [p[3] for p in bank.passes] == [1] and
          bank.sums == want.sums, "finger 1 not summed alone on the reference's scale")


def main():
    for test in (test_codes, test_requantize, test_segment_sums, test_fft, test_energy, test_peaks,
                 test_cordic, test_soft, test_ber, test_acquisition, test_round_threshold, test_s_curve, test_bank,
                 test_checkers):
        test()
    check(checks > 0, "no checks")
    print(f"{checks} checks")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
