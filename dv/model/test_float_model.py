#!/usr/bin/env python3
# Floating-point model tap estimation test

import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import float_model  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
FRANK_PREAMBLE = [0, 3, 0, 3, 0, 2, 3, 1, 0, 0, 0, 0, 0, 1, 3, 2]


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("  FAIL %s" % what)
        sys.stdout.flush()


def symbol(u):
    return (1 - 2 * (u & 1)) + 1j * (1 - 2 * (u >> 1))


# Noise-free samples of a symbol stream through taps, 2y = sum h_k x_(n-k)
def through(taps, stream, first, count):
    return np.array([sum(taps[k] * stream[first + i - k] for k in range(len(taps))) / 2
                     for i in range(count)])


def test_symbols(tally):
    print("test pilot_symbols")
    for periods in (1, 2, 4, 8):
        got = float_model.pilot_symbols(float_model.PILOT_SEQ, periods)
        want = [symbol(FRANK_PREAMBLE[i % 16]) for i in range(8 + 16 * periods)]
        tally.check(np.array_equal(got, want), "Frank preamble of %d periods" % periods)


def test_exact(tally):
    print("test estimate_exact")
    rng = np.random.default_rng(5)
    for mem in (3, 2):
        for periods in (1, 2, 4, 8):
            taps = rng.normal(0, 8, mem + 5) + 1j * rng.normal(0, 8, mem + 5)
            pilots = float_model.pilot_symbols(float_model.PILOT_SEQ, periods)
            stream = np.concatenate([symbol(rng.integers(0, 4, 7)), pilots])
            y = through(taps, stream, 7, len(pilots))[None, :]
            got = float_model.estimate_taps(y, float_model.PILOT_SEQ, periods, mem)[0]
            error = np.max(np.abs(got - taps))
            print("    L %d M %d: largest error %.2e" % (mem, periods, error))
            tally.check(got.shape == (mem + 5,) and error < 1e-9,
                        "L %d M %d: noise-free estimate" % (mem, periods))


def test_other_sequence(tally):
    print("test estimate_constant_sequence")
    taps = np.array([30 - 4j, 6 + 2j, -3 + 1j, 2, -1j, 1.5, -2, 0.5 + 0.5j])
    for periods in (1, 8):
        pilots = float_model.pilot_symbols(0, periods)
        stream = np.concatenate([symbol(np.zeros(7, dtype=int)), pilots])
        y = through(taps, stream, 7, len(pilots))[None, :]
        got = float_model.estimate_taps(y, 0, periods, 3)[0]
        tally.check(np.max(np.abs(got - taps.sum())) < 1e-9,
                    "M %d: a constant sequence gives the sum of the taps" % periods)


def read_words(path):
    with open(path) as f:
        return [int(w, 16) for w in f.read().split()]


def pack(values, mem):
    def half(h):
        return (int(h.real) & 0xFF) | ((int(h.imag) & 0xFF) << 8)
    words = [half(values[0]) | half(values[1]) << 16,
             half(values[2]) | (half(values[3]) << 16 if mem == 3 else 0),
             half(values[mem + 1]) | half(values[mem + 2]) << 16,
             half(values[mem + 3]) | half(values[mem + 4]) << 16]
    return words


# Rounded and limited, the estimate from the builder's samples is the bit-exact one
def test_against_c(tally, bin_dir, work):
    print("test estimate_against_c")
    builder = os.path.join(bin_dir, "srg_frames")
    cli = os.path.join(bin_dir, "srg_model_cli")
    os.makedirs(work, exist_ok=True)
    for mem, isi, periods in ((3, "xtaps_m3", 1), (3, "ftn080_m3", 8), (2, "xtaps_m2", 2),
                              (2, "ftn050_m2", 4)):
        out = os.path.join(work, "%s_p%d" % (isi, periods))
        subprocess.run([builder, "--code", os.path.join(CASES, "c576_z96.code"), "--gen",
                        os.path.join(CASES, "c576_z96.gen"), "--isi",
                        os.path.join(CASES, isi + ".isi"), "--ebn0", "2", "--seed", "6",
                        "--frames", "3", "--mem", str(mem), "--preamble", str(periods),
                        "--out", out], check=True, stdout=subprocess.DEVNULL)
        est = (periods.bit_length() - 1) << 4 | 1
        for frame in range(3):
            prefix = "%s_%d" % (out, frame)
            subprocess.run([cli, "--code", os.path.join(CASES, "c576_z96.code"), "--isi",
                            os.path.join(CASES, isi + ".isi"), "--sym", prefix + ".sym",
                            "--desc", "0000001120000000", "--mem", str(mem), "--est",
                            "%x" % est, "--out", prefix], check=True)
            words = np.array(read_words(prefix + ".sym"))
            y = ((((words & 0xFF) ^ 0x80) - 0x80) + 1j * ((((words >> 8) & 0xFF) ^ 0x80) - 0x80))
            count = 8 + 16 * periods
            h = float_model.estimate_taps(y[None, :count], float_model.PILOT_SEQ, periods, mem)[0]
            rounded = (np.clip(np.floor(h.real + 0.5), -128, 127)
                       + 1j * np.clip(np.floor(h.imag + 0.5), -128, 127))
            sat = int((np.abs(np.floor(h.real + 0.5) - rounded.real)
                       + np.abs(np.floor(h.imag + 0.5) - rounded.imag)).max() > 0)
            got = read_words(prefix + ".est")
            want = pack(rounded, mem) + [sat << 16]
            if frame == 0:
                print("    %s L %d M %d: tap 0 %.3f%+.3fj, words %s" % (
                    isi, mem, periods, h[0].real, h[0].imag, " ".join("%08x" % w for w in got)))
            tally.check(got == want, "%s L %d M %d frame %d: rounded estimate %s, C model %s" % (
                isi, mem, periods, frame, " ".join("%08x" % w for w in want),
                " ".join("%08x" % w for w in got)))


# The profile's taps given frame by frame decode exactly as the profile
def test_frame_taps(tally):
    print("test decode_frame_taps")
    for mem, isi, ebn0 in ((3, "xtaps_m3", 5.0), (2, "xtaps_m2", 4.0), (3, "ftn080_m3", 2.0)):
        rx = float_model.Receiver("c576_z96", isi, mem)
        rng = np.random.default_rng([11, mem])
        var = rx.variance(ebn0)
        info, y = rx.frames(rng, 8, var)
        shared = rx.decode(y, var, 4, 2)
        taps = rx.mode_taps(np.zeros((8, mem + 5), dtype=complex), 1)
        framewise = rx.decode(y, var, 4, 2, taps)
        same = all(np.array_equal(a, b) for a, b in zip(shared, framewise))
        print("    %s L %d: outer counts %s" % (isi, mem, " ".join(map(str, shared[2]))))
        tally.check(same, "%s L %d: frame taps decode differently" % (isi, mem))


# A preamble leaves the information bits alone, and on a channel without
# memory the data samples too
def test_frames(tally):
    print("test frames_with_preamble")
    rx = float_model.Receiver("c576_z96", "noisi", 3)
    var = rx.variance(3.0)
    info, y = rx.frames(np.random.default_rng(4), 5, var)
    pilots = float_model.pilot_symbols(float_model.PILOT_SEQ, 2)
    info_p, y_p, y_pilot = rx.frames(np.random.default_rng(4), 5, var, pilots)
    tally.check(np.array_equal(info, info_p), "preamble changes the information bits")
    tally.check(np.array_equal(y, y_p), "preamble changes the data samples")
    tally.check(y_pilot.shape == (5, 40), "preamble samples of shape %s" % (y_pilot.shape,))


# Estimated taps decode noisy frames at 8 dB in every mode
def test_modes(tally):
    print("test decode_modes")
    for mem, isi in ((3, "xtaps_m3"), (2, "xtaps_m2")):
        rx = float_model.Receiver("c576_z96", isi, mem)
        var = rx.variance(8.0)
        pilots = float_model.pilot_symbols(float_model.PILOT_SEQ, 4)
        info, y, y_pilot = rx.frames(np.random.default_rng([12, mem]), 8, var, pilots)
        estimate = float_model.estimate_taps(y_pilot, float_model.PILOT_SEQ, 4, mem)

        # Each component's error has variance var / 8M
        error = estimate - rx.channel_taps[None, :]
        largest = max(np.abs(error.real).max(), np.abs(error.imag).max())
        limit = 6 * np.sqrt(var / (8 * 4))
        print("    %s L %d: largest component error %.2f half steps, limit %.2f" % (
            isi, mem, largest, limit))
        tally.check(largest < limit, "%s L %d: estimate error beyond six deviations" % (isi, mem))
        for mode in (1, 2, 3):
            bits, done, outer, _ = rx.decode(y, var, 4, 2, rx.mode_taps(estimate, mode))
            errors = int((bits != info).any(axis=1).sum())
            print("    %s L %d mode %d: %d of 8 frames in error, outer counts %s" % (
                isi, mem, mode, errors, " ".join(map(str, outer))))
            tally.check(errors == 0 and done.all(), "%s L %d mode %d: frames in error" % (
                isi, mem, mode))


# Label table of the 8PSK mode, angle index k to b0 + 2 b1 + 4 b2
PSK8_TABLE = [0, 4, 5, 1, 3, 7, 6, 2]


def test_psk8_labels(tally):
    print("test psk8_labels")
    points = float_model.PSK8_POINTS
    tally.check(list(float_model.PSK8_LABELS) == PSK8_TABLE, "label table")
    tally.check(np.allclose(np.abs(points) ** 2, 2), "points of energy 2")
    for k in range(8):
        x = points[k]
        b0, b1, b2 = float_model.PSK8_BITS[k]
        want = (int(x.real < 0), int(x.imag < 0), int(abs(x.real) < abs(x.imag)))
        tally.check((b0, b1, b2) == want, "k %d: bits %s, the point gives %s" % (k, (b0, b1, b2), want))
        gray = bin(PSK8_TABLE[k] ^ PSK8_TABLE[(k + 1) % 8]).count("1")
        tally.check(gray == 1, "k %d and %d differ in %d bits" % (k, (k + 1) % 8, gray))
        half = PSK8_TABLE[k] ^ PSK8_TABLE[(k + 4) % 8]
        tally.check(half == 3, "half-turn of k %d changes bits %d, not b0 and b1" % (k, half))
        tally.check(np.isclose(points[(k + 4) % 8], -x), "half-turn of k %d is not -x" % k)

    # Bits in transmitted order, pads of the last symbol sent as zeros
    rng = np.random.default_rng(21)
    for n in (96, 97, 98):
        tx = rng.integers(0, 2, (3, n))
        x = float_model.psk8_map(tx)
        tally.check(x.shape == (3, -(-n // 3)), "N %d: %d symbols" % (n, x.shape[1]))
        k = np.argmin(np.abs(x[..., None] - points), axis=2)
        got = float_model.PSK8_BITS[k].reshape(3, -1)
        tally.check(np.array_equal(got[:, :n], tx) and not got[:, n:].any(),
                    "N %d: bits of the symbols" % n)
    print("    labels %s, Gray and half-turn checked" % " ".join(map(str, PSK8_TABLE)))


# E[I] = T0 (c + d T2) and E[Q] = T1 (c - d T2) against the mean over the points
def test_psk8_soft(tally):
    print("test psk8_soft_symbols")
    rng = np.random.default_rng(22)
    a = rng.normal(0, 3, (200, 3))
    a[:5] = [[0, 0, 0], [40, -40, 40], [-40, 40, -40], [0, 5, -5], [3, 0, 30]]
    got = float_model.psk8_soft_symbols(a.reshape(1, -1))[0]
    p0 = 1 / (1 + np.exp(-a))
    bits = float_model.PSK8_BITS
    prob = np.prod(np.where(bits[None, :, :] == 1, 1 - p0[:, None, :], p0[:, None, :]), axis=2)
    want = prob @ float_model.PSK8_POINTS
    error = np.max(np.abs(got - want))
    print("    200 symbols, largest error %.2e" % error)
    tally.check(error < 1e-12, "soft symbols differ from the mean over the points by %.2e" % error)

    # The pads of N = 4 fix b1 and b2 of the last symbol at zero, so its mean is (0, beta)
    pad = float_model.psk8_soft_symbols(np.zeros((1, 4)))[0]
    want = [0, 1j * np.sqrt(2) * np.sin(np.pi / 8)]
    tally.check(np.allclose(pad, want), "a zero frame of four bits gives %s, not %s" % (pad, want))


# Max-log LLRs over every symbol sequence, the symbols before the frame free
def brute_force(taps, memory, y, var, apriori):
    s = y.shape[0]
    n = apriori.shape[0]
    a = float_model.psk8_pad(apriori[None, :])[0]
    total = s + memory
    seq = np.indices((8,) * total).reshape(total, -1)
    x = float_model.PSK8_POINTS[seq]
    cost = np.zeros(seq.shape[1])
    for i in range(s):
        ref = sum(taps[k] * x[memory + i - k] for k in range(memory + 1)) / 2
        cost += np.abs(y[i] - ref) ** 2 / (2 * var)
        for bit in range(3):
            value = float_model.PSK8_BITS[seq[memory + i], bit]
            cost += np.where(value == 1, max(0, a[3 * i + bit]), max(0, -a[3 * i + bit]))
    llr = np.empty(n)
    for j in range(n):
        value = float_model.PSK8_BITS[seq[memory + j // 3], j % 3]
        llr[j] = cost[value == 1].min() - cost[value == 0].min()
    return llr - apriori


def test_psk8_brute(tally):
    print("test psk8_equalize_brute_force")
    rng = np.random.default_rng(23)
    for memory, s, n in ((1, 4, 11), (1, 4, 10), (2, 3, 9), (2, 3, 8), (2, 3, 7),
                             (3, 2, 6)):
        taps = rng.normal(0, 10, memory + 1) + 1j * rng.normal(0, 10, memory + 1)
        trellis = float_model.Psk8Trellis(taps, memory)
        tally.check(trellis.states == 8 ** memory, "memory %d: %d states" % (memory, trellis.states))
        for trial in range(3):
            y = rng.normal(0, 12, (2, s)) + 1j * rng.normal(0, 12, (2, s))
            apriori = rng.normal(0, 2, (2, n)) * (trial > 0)
            got = float_model.psk8_equalize(trellis, y, 7.0, apriori)
            for f in range(2):
                want = brute_force(taps, memory, y[f], 7.0, apriori[f])
                error = np.max(np.abs(got[f] - want))
                tally.check(error < 1e-9, "memory %d S %d N %d trial %d frame %d: error %.2e"
                            % (memory, s, n, trial, f, error))
        print("    memory %d (%d states), S %d, N %d: six frames" % (memory, 8 ** memory, s, n))


# With certain a-priori values, cancellation leaves the response of the trellis taps
def test_psk8_cancel(tally):
    print("test psk8_cancel")
    rng = np.random.default_rng(25)
    taps = rng.normal(0, 10, 8) + 1j * rng.normal(0, 10, 8)
    for n in (60, 61, 62):
        tx = rng.integers(0, 2, (2, n))
        x = float_model.psk8_map(tx)
        none = np.zeros((2, 7), dtype=complex)
        y = float_model.psk8_channel(taps, x, none)
        for memory in (1, 2, 3):
            got = float_model.psk8_cancel(y, taps[memory + 1:], memory + 1, 60.0 * (1 - 2 * tx))
            want = float_model.psk8_channel(taps[:memory + 1], x, none[:, :memory])
            error = np.max(np.abs(got - want))
            tally.check(error < 1e-9, "N %d memory %d: residue %.2e" % (n, memory, error))
    print("    N 60 to 62, trellis memory 1 to 3")


# Noise-free frames decode in the first pass, and noisy ones at 9 dB
def test_psk8_decode(tally):
    print("test psk8_decode")
    for isi, mem in (("ftn080_psk8_m3", 3), ("ftn080_psk8_m2", 2)):
        for memory in (mem - 1, mem):
            rx = float_model.Psk8Receiver("c576_z96", isi, mem, memory)
            rng = np.random.default_rng([24, mem, memory])
            var = rx.variance(9.0)
            info, y = rx.frames(rng, 6, var)
            bits, done, outer, _ = rx.decode(y, var, 4, 2)
            errors = int((bits != info).any(axis=1).sum())
            print("    %s memory %d at 9 dB: %d of 6 frames in error, outer counts %s"
                  % (isi, memory, errors, " ".join(map(str, outer))))
            tally.check(errors == 0 and done.all(), "%s memory %d: frames in error at 9 dB"
                        % (isi, memory))
            clean = rx.frames(rng, 2, 0.0)
            bits, done, outer, _ = rx.decode(clean[1], var, 4, 2)
            tally.check(np.array_equal(bits, clean[0]) and done.all() and (outer == 1).all(),
                        "%s memory %d: noise-free frames, outer counts %s" % (isi, memory, outer))

    # The channel of the full-state receiver holds taps 0 to 7, four of them in its trellis
    rx = float_model.Psk8Receiver("c576_z96", "ftn080_psk8_m3", 3, 3)
    tally.check(len(rx.channel_taps) == 8 and len(rx.psk8_cancelled) == 4
                and rx.psk8_trellis.states == 512, "full-state receiver sizes")
    rx = float_model.Psk8Receiver("c576_z96", "ftn080_psk8_m3", 3)
    tally.check(len(rx.psk8_cancelled) == 5 and rx.psk8_trellis.states == 64,
                "reduced-state receiver sizes")


def main():
    bin_dir = sys.argv[1] if len(sys.argv) > 1 else "build/model"
    work = sys.argv[2] if len(sys.argv) > 2 else os.path.join(bin_dir, "float")
    tally = Tally()
    test_symbols(tally)
    test_exact(tally)
    test_other_sequence(tally)
    test_against_c(tally, bin_dir, work)
    test_frame_taps(tally)
    test_frames(tally)
    test_modes(tally)
    test_psk8_labels(tally)
    test_psk8_soft(tally)
    test_psk8_brute(tally)
    test_psk8_cancel(tally)
    test_psk8_decode(tally)
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
