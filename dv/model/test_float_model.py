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
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
