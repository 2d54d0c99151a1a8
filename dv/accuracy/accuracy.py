#!/usr/bin/env python3
# Fixed-point accuracy sweep

import os

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse
import concurrent.futures
import copy
import hashlib
import inspect
import math
import shutil
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import float_model  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
TARGET_FER = 1e-2
LOSS_LIMIT_DB = 0.2
MODELS = ("float", "fixed", "float-noextra", "fixed-noextra", "fixed-profile", "fixed-m2",
          "fixed-6bit", "float-full")
REQUIRED = ("float", "fixed")
ESTIMATION_ONLY = ("fixed-profile", "fixed-m2")
PSK8_ONLY = ("float-full",)
REPORTED_ONLY = ESTIMATION_ONLY + ("fixed-6bit",) + PSK8_ONLY
SHORT_PERIODS = 2
NUMBERS = {3: "three", 6: "six", 7: "seven"}
HEADINGS = {"float": "Floating-point model", "fixed": "Bit-exact model",
            "float-noextra": "Floating-point model without extra taps",
            "fixed-noextra": "Bit-exact model without extra taps",
            "fixed-profile": "Bit-exact model with the profile's taps",
            "fixed-m2": "Bit-exact model with a preamble of M = 2",
            "fixed-6bit": "Bit-exact model with 6-bit exchange storage",
            "float-full": "Floating-point full-state model"}
LABELS = {"float": "Floating-point crossing", "fixed": "Bit-exact crossing",
          "float-noextra": "Floating-point crossing without extra taps",
          "fixed-noextra": "Bit-exact crossing without extra taps",
          "fixed-profile": "Bit-exact crossing with the profile's taps",
          "fixed-m2": "Bit-exact crossing at M = 2",
          "fixed-6bit": "Bit-exact crossing with 6-bit storage",
          "float-full": "Floating-point full-state crossing"}
BOOTSTRAP_SEED = 1
BOOTSTRAP_DRAWS = 20000

U64 = np.uint64


# Builder random stream, one lane a frame
#
# These follow rng_seed, rng_next and rng_gauss of dv/model/srg_frames.c step
# for step, so frame i of a seed gets the same bits and noise draws here as in
# the builder. check_stream compares the two before the sweep starts.
def rotl(v, k):
    return (v << U64(k)) | (v >> U64(64 - k))


FRAME, OLDER, PILOT = 0, 1, 2


class Stream:
    # The frame's stream takes the first four seed words, the stream of the
    # symbols that only extra taps reach the next four, and the preamble's
    # noise the four after those
    def __init__(self, seed, frames, which=FRAME):
        x = np.full(frames, seed, dtype=U64) * U64(0x100000001B3) + np.arange(frames, dtype=U64)
        self.s = []
        for _ in range(4 * (which + 1)):
            x = x + U64(0x9E3779B97F4A7C15)
            z = (x ^ (x >> U64(30))) * U64(0xBF58476D1CE4E5B9)
            z = (z ^ (z >> U64(27))) * U64(0x94D049BB133111EB)
            self.s.append(z ^ (z >> U64(31)))
        self.s = self.s[-4:]

    def next(self):
        s0, s1, s2, s3 = self.s
        result = rotl(s1 * U64(5), 7) * U64(9)
        t = s1 << U64(17)
        s2 = s2 ^ s0
        s3 = s3 ^ s1
        s1 = s1 ^ s2
        s0 = s0 ^ s3
        s2 = s2 ^ t
        s3 = rotl(s3, 45)
        self.s = [s0, s1, s2, s3]
        return result

    def bits(self, count):
        out = np.empty((len(self.s[0]), count), dtype=np.uint8)
        for i in range(count):
            out[:, i] = (self.next() >> U64(63)).astype(np.uint8)
        return out

    def uniform(self):
        return (self.next() >> U64(11)).astype(np.float64) * (1.0 / 9007199254740992.0)

    # Draw by the polar method, each lane at its own pace
    def gauss(self, count):
        lanes = len(self.s[0])
        out = np.empty((lanes, count))
        filled = np.zeros(lanes, dtype=np.int64)
        while (filled < count).any():
            u = 2.0 * self.uniform() - 1.0
            v = 2.0 * self.uniform() - 1.0
            s = u * u + v * v
            ok = (s < 1.0) & (s != 0.0) & (filled < count)
            lane = np.nonzero(ok)[0]
            out[lane, filled[lane]] = u[lane] * np.sqrt(-2.0 * np.log(s[lane]) / s[lane])
            filled[lane] += 1
        return out


# Symbols that the builder draws before the frame: three from the frame's
# stream and, for a set with extra taps, four more from their own stream
def pre_symbols(taps):
    return 3 if len(taps) <= 4 else 7


# Bits a symbol, and the symbols that carry the coded bits of a frame
def symbol_bits(rx):
    return 3 if isinstance(rx, float_model.Psk8Receiver) else 2


def frame_symbols(rx):
    return -(-rx.code.n // symbol_bits(rx))


# Points of bits drawn in symbol order, two or three a symbol
def points(rx, bits):
    if symbol_bits(rx) == 3:
        return float_model.psk8_map(bits.astype(np.int64))
    return (1 - 2 * bits[:, 0::2]) + 1j * (1 - 2 * bits[:, 1::2])


# Draw the information bits, symbols before the frame and noise of a batch.
# With a preamble of that many samples, its noise goes ahead of the data's.
def draw_batch(rx, seed, frames, pilots=0):
    stream = Stream(seed, frames)
    bits = symbol_bits(rx)
    with np.errstate(over="ignore"):
        info = stream.bits(rx.code.k)
        pre_bits = stream.bits(3 * bits)
        noise = stream.gauss(2 * frame_symbols(rx))
        if pre_symbols(rx.channel_taps) > 3:
            older = Stream(seed, frames, OLDER).bits(4 * bits)
            pre_bits = np.concatenate([pre_bits, older], axis=1)
        if pilots:
            noise = np.concatenate([Stream(seed, frames, PILOT).gauss(2 * pilots), noise], axis=1)
    parity = (info.astype(np.float32) @ rx.gen.T).astype(np.int64) & 1
    cw = np.concatenate([info, parity.astype(np.uint8)], axis=1)
    tx = np.empty_like(cw)
    tx[:, rx.perm] = cw
    x = points(rx, tx.astype(float))
    pre = points(rx, pre_bits.astype(float))
    return info, x, pre, noise[:, 0::2] + 1j * noise[:, 1::2]


# Pass symbols through the taps as 2y = sum h_k x_(n-k)
def channel(taps, x, pre):
    mem = len(taps) - 1
    full = np.concatenate([pre[:, mem - 1::-1], x], axis=1)
    s = x.shape[1]
    return sum(taps[k] * full[:, mem - k:mem - k + s] for k in range(mem + 1)) / 2


# Eb = Es / (2 R) for QPSK and Es / (3 R) for 8PSK, both with |x|^2 = 2
def variance(taps, code, ebn0, bits=2):
    rate = code.k / code.n
    return np.sum(np.abs(taps) ** 2) / (4 * bits * rate * 10 ** (ebn0 / 10))


def pilot_count(periods):
    return float_model.PILOT_PREFIX + float_model.PILOT_PERIOD * periods if periods else 0


# Send the preamble of that many periods, if any, and the data of a batch as
# one stream, and return the samples of both with the noise variance
def transmit(rx, seed, frames, ebn0, periods=0):
    count = pilot_count(periods)
    info, x, pre, noise = draw_batch(rx, seed, frames, count)
    if count:
        pilots = float_model.pilot_symbols(float_model.PILOT_SEQ, periods)
        x = np.concatenate([np.broadcast_to(pilots, (frames, count)), x], axis=1)
    var = variance(rx.channel_taps, rx.code, ebn0, symbol_bits(rx))
    return info, channel(rx.channel_taps, x, pre) + np.sqrt(var) * noise, var


# Preamble periods of a model: none without estimation, and the short
# preamble for the models named -m2
def model_periods(opts, model):
    if not opts.estimate:
        return 0
    return SHORT_PERIODS if model.endswith("-m2") else opts.periods


# ISI_EST value of the run's mode with that many periods
def est_word(opts, periods):
    return opts.estimate | (int(math.log2(periods)) << 4)


_receivers = {}


# The 8PSK receivers hold taps 0 to L-1 in their trellis, or taps 0 to L in
# the full-state one, and cancel the rest of taps 0 to L+4
def receiver(opts, float_taps, use_extra=True, full_state=False):
    key = (opts.code, opts.isi, float_taps, use_extra, full_state, opts.psk8)
    if key not in _receivers:
        if opts.psk8:
            _receivers[key] = float_model.Psk8Receiver(opts.code, opts.isi, 3, 3 if full_state else 2,
                                                       float_taps)
        else:
            _receivers[key] = float_model.Receiver(opts.code, opts.isi, 3, float_taps,
                                                   use_extra=use_extra)
    return _receivers[key]


def batch_seed(opts, ebn0, batch):
    return opts.seed * 1000000 + int(round(ebn0 * 100)) * 1000 + batch


# Decode a batch in floating point on the unquantized channel. With
# estimation the taps come from the unquantized preamble samples.
def run_float(opts, ebn0, batch, model):
    rx = receiver(opts, True, not model.endswith("-noextra"), model == "float-full")
    periods = model_periods(opts, model)
    count = pilot_count(periods)
    info, y, var = transmit(rx, batch_seed(opts, ebn0, batch), opts.batch, ebn0, periods)
    taps = None
    if count:
        estimate = float_model.estimate_taps(y[:, :count], float_model.PILOT_SEQ, periods, rx.mem)
        taps = rx.mode_taps(estimate, opts.estimate)
        y = y[:, count:]
    bits, done, _, _ = rx.decode(y, var, opts.outer, opts.inner, taps)
    return int((bits != info).any(axis=1).sum()), int(done.sum())


def build_frames(opts, ebn0, seed, out, periods=0):
    cmd = [opts.builder, "--code", case(opts.code, ".code"), "--gen", case(opts.code, ".gen"),
           "--isi", case(opts.isi, ".isi"), "--ebn0", "%.2f" % ebn0, "--seed", str(seed),
           "--frames", str(opts.batch), "--out", out]
    if periods:
        cmd += ["--preamble", str(periods)]
    if opts.psk8:
        cmd.append("--8psk")
    subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL)
    with open(out + ".sigma") as f:
        return int([line for line in f if not line.startswith("//")][0], 16)


# Decode a batch of builder frames with the bit-exact model
def run_fixed(opts, ebn0, batch, model):
    seed = batch_seed(opts, ebn0, batch)
    work = os.path.join(opts.work, "tmp", "%s_%s_%d_%s" % (opts.code, opts.isi, seed, model))
    os.makedirs(work, exist_ok=True)
    out = os.path.join(work, "f")
    periods = model_periods(opts, model)
    sigma = build_frames(opts, ebn0, seed, out, periods)
    desc = ((opts.inner - 1) << 36) | ((opts.outer - 1) << 32) | (sigma << 24)
    flags = ["--no-extra"] if model.endswith("-noextra") else []
    if opts.psk8:
        flags.append("--8psk")
    if periods:
        flags += ["--est", "%x" % est_word(opts, periods)]
    if model == "fixed-profile":
        flags.append("--profile-taps")
    if model == "fixed-6bit":
        flags.append("--store-6bit")
    elif opts.tables:
        flags += ["--tables", opts.tables]
    errors = converged = 0
    for frame in range(opts.batch):
        prefix = "%s_%d" % (out, frame)
        subprocess.run([opts.cli, "--code", case(opts.code, ".code"), "--isi",
                        case(opts.isi, ".isi"), "--sym", prefix + ".sym", "--desc",
                        "%016x" % desc, "--out", prefix] + flags, check=True)
        with open(prefix + ".bits") as f:
            got = f.read().split()
        with open(prefix + ".info") as f:
            want = f.read().split()
        with open(prefix + ".stat") as f:
            status = int(f.read().strip(), 16)
        if len(got) != opts.k // 32 or len(want) != opts.k // 32:
            raise RuntimeError("%s: expected %d bits words" % (prefix, opts.k // 32))
        errors += got != want
        converged += (status >> 19) & 1
    shutil.rmtree(work)
    return errors, converged


def run_batch(model, opts, ebn0, batch):
    run = run_float if model.startswith("float") else run_fixed
    return run(opts, ebn0, batch, model)


def case(name, ext):
    return os.path.join(CASES, name + ext)


# Compare the stream above with the builder on one batch, preamble included
def check_stream(opts, ebn0, periods=0):
    rx = receiver(opts, False)
    seed = batch_seed(opts, ebn0, 0)
    info, y, _ = transmit(rx, seed, opts.batch, ebn0, periods)
    qi = np.clip(np.floor(y.real + 0.5), -128, 127).astype(int)
    qq = np.clip(np.floor(y.imag + 0.5), -128, 127).astype(int)
    out = os.path.join(opts.work, "tmp", "check_%s_p%d" % (opts.code, periods))
    os.makedirs(os.path.dirname(out), exist_ok=True)
    build_frames(opts, ebn0, seed, out, periods)
    bad_info = bad_samples = 0
    for frame in range(opts.batch):
        with open("%s_%d.info" % (out, frame)) as f:
            words = [int(w, 16) for w in f.read().split()]
        want = np.array([(w >> r) & 1 for w in words for r in range(32)], dtype=np.uint8)
        bad_info += int((want != info[frame]).any())
        with open("%s_%d.sym" % (out, frame)) as f:
            words = np.array([int(w, 16) for w in f.read().split()])
        if len(words) != qi.shape[1]:
            raise RuntimeError("%s_%d.sym: expected %d samples" % (out, frame, qi.shape[1]))
        si = ((words & 0xFF) ^ 0x80) - 0x80
        sq = (((words >> 8) & 0xFF) ^ 0x80) - 0x80
        bad_samples += int((si != qi[frame]).sum() + (sq != qq[frame]).sum())
    print("stream check at %.2f dB, seed %d, %s: %d of %d frames differ in information bits, "
          "%d of %d samples differ"
          % (ebn0, seed, "preamble of %d periods" % periods if periods else "no preamble",
             bad_info, opts.batch, bad_samples, 2 * qi.size))
    sys.stdout.flush()
    return bad_info == 0 and bad_samples == 0


# Clopper-Pearson 95 % interval of a frame error rate
def binom_cdf(k, n, p):
    if p <= 0.0:
        return 1.0
    if p >= 1.0:
        return 1.0 if k >= n else 0.0
    total = 0.0
    for i in range(k + 1):
        total += math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                          + i * math.log(p) + (n - i) * math.log1p(-p))
    return min(total, 1.0)


def bisect(f, lo, hi):
    for _ in range(60):
        mid = (lo + hi) / 2
        if f(mid):
            lo = mid
        else:
            hi = mid
    return (lo + hi) / 2


def interval(k, n):
    lo = 0.0 if k == 0 else bisect(lambda p: 1.0 - binom_cdf(k - 1, n, p) < 0.025, 0.0, 1.0)
    hi = 1.0 if k == n else bisect(lambda p: binom_cdf(k, n, p) > 0.025, 0.0, 1.0)
    return lo, hi


# Interpolate log FER linearly in dB between two points
def crossing(e1, p1, e2, p2):
    if p1 <= 0.0 or p2 <= 0.0 or p1 < TARGET_FER or p2 >= TARGET_FER:
        return None
    l1, l2, lt = math.log(p1), math.log(p2), math.log(TARGET_FER)
    return e1 + (l1 - lt) / (l1 - l2) * (e2 - e1)


class Point:
    def __init__(self, opts, model, ebn0):
        self.opts = opts
        self.model = model
        self.ebn0 = ebn0
        self.results = {}
        self.submitted = 0
        self.frames = self.errors = self.converged = 0
        self.finished = False
        self.dropped = False
        self.start = None
        self.carried = None

    @property
    def name(self):
        return "%-8s %-5s %.2f dB" % (self.opts.code, self.model, self.ebn0)

    # Count batches in order so the result does not depend on timing
    def update(self):
        frames = errors = converged = 0
        batch = 0
        while batch in self.results:
            e, c = self.results[batch]
            frames += self.opts.batch
            errors += e
            converged += c
            batch += 1
            if errors >= self.opts.errors or batch >= self.opts.max_batches:
                self.finished = True
                break
        self.frames, self.errors, self.converged = frames, errors, converged

    @property
    def fer(self):
        return self.errors / self.frames if self.frames else float("nan")


# Batch results are kept under a hash of the code that computes them, so a
# stopped run resumes and a changed model starts afresh
def cache_dir(opts):
    digest = hashlib.sha1()
    model_dir = os.path.join(HERE, "..", "model")
    for name in sorted(os.listdir(model_dir)):
        if name.startswith("srg_model") or name in ("srg_frames.c", "float_model.py"):
            with open(os.path.join(model_dir, name), "rb") as f:
                digest.update(f.read())
    for item in (Stream, pre_symbols, symbol_bits, frame_symbols, points, draw_batch, channel,
                 variance, pilot_count, transmit, receiver,
                 model_periods, est_word, batch_seed, run_float, build_frames, run_fixed,
                 run_batch):
        digest.update(inspect.getsource(item).encode())
    return os.path.join(opts.work, "batches", digest.hexdigest()[:12])


def cache_file(p, batch):
    o = p.opts
    model = p.model + ("_e%dm%d" % (o.estimate, o.periods) if o.estimate else "")
    model += "_psk8" if o.psk8 else ""
    if o.tables and p.model.startswith("fixed") and p.model != "fixed-6bit":
        model += "_t" + o.tables.replace(",", "-").replace("/", "_")
    return os.path.join(o.cache, "%s_%s_%dx%d_%s_%.2f_s%d_b%d_%d.txt"
                        % (o.code, o.isi, o.outer, o.inner, model, p.ebn0, o.seed, o.batch, batch))


# Write through a file of this process's own, so that two runs that share the
# batch folder and decode the same batch cannot take each other's file away
def run_cached(model, opts, ebn0, batch, path):
    errors, converged = run_batch(model, opts, ebn0, batch)
    tmp = "%s.tmp%d" % (path, os.getpid())
    with open(tmp, "w") as f:
        f.write("%d %d\n" % (errors, converged))
    os.replace(tmp, path)
    return errors, converged


def sweep(opts, groups):
    pending = {}
    started = time.time()
    deadline = started + opts.minutes * 60 if opts.minutes is not None else None
    turn = 0

    # Serve the codes in the order given, the models of a code in turn, so
    # a run stopped by the time limit leaves the first codes complete
    def next_point():
        nonlocal turn
        for code in dict.fromkeys(g[0].opts.code for g in groups):
            mine = [g for g in groups if g[0].opts.code == code]
            for i in range(len(mine)):
                group = mine[(turn + i) % len(mine)]
                for p in group:
                    if p.finished or p.dropped:
                        continue
                    if p.submitted < p.opts.max_batches:
                        turn = (turn + i + 1) % len(mine)
                        return p
                    break
        return None

    def finish(p):
        print("%6.0f s  %s: %d errors in %d frames, FER %.2e"
              % (time.time() - started, p.name, p.errors, p.frames, p.fer))
        # Skip the higher points once one is below the target with errors
        if 0 < p.fer < TARGET_FER:
            for group in groups:
                for q in group:
                    if p in group and q.ebn0 > p.ebn0 and not q.finished:
                        q.dropped = True
            for f in list(pending):
                if pending[f][0].dropped:
                    f.cancel()

    def take_cached(p, batch):
        path = cache_file(p, batch)
        if not os.path.exists(path):
            return False
        with open(path) as f:
            p.results[batch] = tuple(int(v) for v in f.read().split())
        p.update()
        if p.finished:
            finish(p)
        return True

    # Take the kept batches of every point first, in order
    for group in groups:
        for p in group:
            while not (p.finished or p.dropped) and take_cached(p, p.submitted):
                p.submitted += 1

    with concurrent.futures.ProcessPoolExecutor(max(opts.jobs, 1)) as pool:
        while True:
            while len(pending) < opts.jobs + 2 and (deadline is None or time.time() < deadline):
                p = next_point()
                if p is None:
                    break
                if p.start is None:
                    p.start = time.time()
                    print("%6.0f s  %s started" % (time.time() - started, p.name))
                batch = p.submitted
                p.submitted += 1
                if take_cached(p, batch):
                    continue
                future = pool.submit(run_cached, p.model, p.opts, p.ebn0, batch, cache_file(p, batch))
                pending[future] = (p, batch)
            if not pending:
                break
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                p, batch = pending.pop(future)
                if future.cancelled():
                    continue
                p.results[batch] = future.result()
                if p.finished or p.dropped:
                    continue
                p.update()
                if p.finished:
                    finish(p)
                elif batch % 10 == 9:
                    print("%6.0f s  %s: %d errors in %d frames so far"
                          % (time.time() - started, p.name, p.errors, p.frames))
                sys.stdout.flush()
    return time.time() - started


# Interpolate or extend log FER linearly in dB through two points
def line_crossing(e1, p1, e2, p2):
    l1, l2, lt = np.log(p1), np.log(p2), math.log(TARGET_FER)
    return e1 + (l1 - lt) / (l1 - l2) * (e2 - e1)


# Find the bracketing pair and its crossing, with bootstrap draws of the crossing
def analyse(points, rng):
    measured = [p for p in points if p.frames > 0]
    for a, b in zip(measured, measured[1:]):
        if a.fer >= TARGET_FER > b.fer and b.errors > 0:
            cross = crossing(a.ebn0, a.fer, b.ebn0, b.fer)
            ka = rng.binomial(a.frames, a.fer, BOOTSTRAP_DRAWS)
            kb = rng.binomial(b.frames, b.fer, BOOTSTRAP_DRAWS)
            pa = np.maximum(ka, 0.5) / a.frames
            pb = np.maximum(kb, 0.5) / b.frames
            with np.errstate(divide="ignore", invalid="ignore"):
                draws = line_crossing(a.ebn0, pa, b.ebn0, pb)
            return {"pair": (a, b), "cross": cross, "draws": draws}
    return {"pair": None, "cross": None, "draws": None}


def percentiles(draws):
    lo, hi = np.nanpercentile(draws, [2.5, 97.5])
    return float(lo), float(hi)


def fmt_db(value, missing):
    return "%.3f" % value if value is not None else missing


def rst_table(header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    out += ["  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip() for r in rows]
    out.append(rule)
    return out


# Difference of two crossings with its bootstrap interval, or None
def difference(found, upper, lower):
    if upper not in found or lower not in found:
        return None
    if found[upper]["cross"] is None or found[lower]["cross"] is None:
        return None
    value = found[upper]["cross"] - found[lower]["cross"]
    return value, percentiles(found[upper]["draws"] - found[lower]["draws"])


# Judge one code: bracketing, error counts at the bracketing points, loss,
# and the gain of cancellation where the models without extra taps ran
def judge(opts, groups_of_code, rng):
    found = {p[0].model: analyse(p, rng) for p in groups_of_code}
    result = {"found": found, "loss": None, "range": (None, None), "failures": [], "short": [],
              "partial": [], "gain": difference(found, "fixed-noextra", "fixed"),
              "float_gain": difference(found, "float-noextra", "float"),
              "profile_loss": difference(found, "fixed", "fixed-profile"),
              "short_loss": difference(found, "fixed-m2", "float"),
              "storage_loss": difference(found, "fixed", "fixed-6bit"),
              "state_loss": difference(found, "float", "float-full")}
    for model in [m for m in MODELS if m in found]:
        f = found[model]

        # Keep the shortfalls of the reported estimation losses out of the verdict
        short = result["partial"] if model in REPORTED_ONLY else result["short"]
        if f["cross"] is None:
            text = "%s: the %s crossing is not bracketed by measured points" % (opts.code, model)
            (result["failures"] if model in REQUIRED else short).append(text)
            continue
        for p in f["pair"]:
            if p.errors < opts.errors:
                short.append("%s: %s %.2f dB holds %d frame errors, fewer than %d"
                             % (opts.code, model, p.ebn0, p.errors, opts.errors))
    result["verdict"] = "undecided"
    if not result["failures"]:
        loss = found["fixed"]["cross"] - found["float"]["cross"]
        result["loss"] = loss
        result["range"] = percentiles(found["fixed"]["draws"] - found["float"]["draws"])
        result["verdict"] = verdict(loss, result["range"][1], result["short"])
    return result


# Pass a loss only when the upper end of its interval is within the limit.
# An upper end that is not a number, or an incomplete run, leaves it undecided.
def verdict(loss, high, short):
    if loss > LOSS_LIMIT_DB:
        return "missed"
    if short or not high <= LOSS_LIMIT_DB:
        return "undecided"
    return "pass"


# Replace this run's section of the results file, or add it at the end, so
# that the runs of other targets stay as they are
def store_section(path, name, lines):
    begin, end = ".. accuracy section %s" % name, ".. end of accuracy section %s" % name
    text = open(path).read().split("\n") if os.path.exists(path) else []
    while text and text[-1] == "":
        text.pop()
    block = [begin] + lines + [end]
    if begin in text and end in text:
        first, last = text.index(begin), text.index(end)
        text = text[:first] + block + text[last + 1:]
    else:
        text = text + ([""] if text else []) + block
    with open(path, "w") as f:
        f.write("\n".join(text) + "\n")


def sentence(text):
    return text[:1].upper() + text[1:]


def write_results(opts, cases, groups, verdicts):
    cancel = receiver(cases[0], True).extra is not None
    lines = []
    lines.append(".. Generated by dv/accuracy/accuracy.py through `make %s %s`, do not edit."
                 % (opts.target, opts.make_vars))
    lines.append(".. Batch seed = %d * 1000000 + 100 * Eb/N0 * 1000 + batch index, %d frames a "
                 "batch, bootstrap seed %d." % (opts.seed, opts.batch, BOOTSTRAP_SEED))
    lines.append("")
    lines.append(opts.title)
    lines.append("=" * len(opts.title))
    lines.append("")
    lines.append("Each code runs with taps ``%s`` at %d outer by %d inner iterations with early "
                 "stop. Each point stops after %d frame errors or %d frames, counted in batch "
                 "order, so the tables depend neither on the number of jobs nor on how the run "
                 "was split into resumed parts. The points were placed around FER 1e-2 from a "
                 "short sweep of each model."
                 % (opts.isi, opts.outer, opts.inner, opts.errors, opts.max_batches * opts.batch))
    lines.append("")
    lines.append("Both models see frames from the same random stream. Frame ``i`` of a batch "
                 "seed draws its information bits, the %s symbols before the frame and its "
                 "Gaussian noise draws from the stream of ``srg_frames``, which ``accuracy.py`` "
                 "reproduces in NumPy and compares with the builder before the sweep. The two "
                 "models run at different Eb/N0 points, so their frames differ."
                 % NUMBERS.get(pre_symbols(receiver(cases[0], True).channel_taps), "several"))
    lines.append("")
    if opts.psk8:
        lines.append("Every frame is sent in 8PSK. Its ``N`` coded bits in transmitted order "
                     "fill ``S = ceil(N/3)`` symbols, three bits a symbol with the labels of the "
                     "algorithm specification, and the one or two pad bits of the last symbol are "
                     "sent as zeros. The symbols before the frame are random 8PSK points. Eb/N0 "
                     "counts three coded bits a symbol, so ``var = sum_k |h_k|^2 / (12 R Eb/N0)``. "
                     "The channel holds taps 0 to 7 of the set.")
        lines.append("")
        lines.append("The floating-point model runs the reduced-state trellis of the algorithm "
                     "specification over the whole frame: taps 0 to 2 in a trellis of 64 "
                     "states, and taps 3 to 7 cancelled from the second outer pass on with soft "
                     "symbols ``E[I] = T0 (c + d T2)`` and ``E[Q] = T1 (c - d T2)``, where "
                     "``Ti = tanh(A_i/2)`` of its own a-priori LLRs and ``c`` and ``d`` are the "
                     "cosine and sine of pi/8. Pad bits enter as known zeros. The bit-exact "
                     "model decodes with ``--8psk``. The floating-point full-state model is "
                     "reported and not checked: it holds taps 0 to 3 in a trellis of 512 states "
                     "and cancels taps 4 to 7 in the same way, on the same frames as the "
                     "floating-point model.")
        lines.append("")
    elif opts.estimate:
        lines.append("Every frame carries a preamble of ``P = 8 + 16 M`` pilot samples of the "
                     "sequence 0x78CCB400 ahead of its data, with M = %d. The preamble and the data "
                     "pass through every tap of the set, the extra taps included, as one symbol "
                     "stream. The preamble's noise comes from the builder's third stream, which "
                     "``accuracy.py`` reproduces too, so both models see the same preamble noise "
                     "draws. The information bits and the noise of the data samples do not "
                     "depend on the preamble, and the last symbols of a preamble are the same "
                     "for every M, so the data samples of a frame are the same at every M."
                     % opts.periods)
        lines.append("")
        lines.append("Both models estimate taps 0 to ``L+4`` from the preamble in mode %d and "
                     "decode with the estimate, taps 0 to ``L`` in the trellis and the extra "
                     "taps cancelled from the second outer pass on. The floating-point model "
                     "takes ``h_k = c_k / 16M`` from its unquantized preamble samples without "
                     "rounding or limits, and cancels with soft symbols ``tanh(A/2)``. The "
                     "bit-exact model (``--est %x``) rounds and limits the estimate to 8 bits "
                     "as the algorithm specification defines it."
                     % (opts.estimate, est_word(opts, opts.periods)))
        lines.append("")
        lines.append("Two more bit-exact models are reported and not checked. The model with "
                     "the profile's taps (``--profile-taps``) decodes the same frames, preamble "
                     "and all, with the 8-bit taps of the tap file, and the bit-exact crossing "
                     "minus its crossing is the loss against the profile's taps. The model at "
                     "M = %d (``--est %x``) decodes frames with the shorter preamble, whose data "
                     "samples are those above, and its crossing minus the floating-point "
                     "crossing at M = %d is the loss at M = %d."
                     % (SHORT_PERIODS, est_word(opts, SHORT_PERIODS), opts.periods,
                        SHORT_PERIODS))
        lines.append("")
    elif cancel:
        lines.append("The channel holds every tap of the set, the extra taps included. Both models "
                     "cancel the extra taps from the second outer pass on: the floating-point "
                     "model with soft symbols ``tanh(A/2)`` of its own a-priori LLRs and the "
                     "unquantized extra taps, the bit-exact model as the algorithm "
                     "specification defines it. The models without extra taps decode the same "
                     "frames with the extra taps left out of the receiver (``--no-extra``), "
                     "which then sees them as noise. A model and its counterpart without "
                     "extra taps decode exactly the same frames at the same Eb/N0.")
        lines.append("")
    lines.append("- The floating-point model (``float_model.py``, full-frame max-log BCJR and "
                 "min-sum) receives ``y = (1/2) sum_k h_k x_(n-k) + sqrt(var) w`` with the "
                 "unquantized taps of the tap file, ``var`` from those taps and the same noise "
                 "draws ``w``, unrounded and unlimited. It is given ``var`` exactly.")
    lines.append("- The bit-exact model (``srg_model_cli``) receives the builder's ``.sym`` "
                 "samples, which use the 8-bit taps and ``var`` from them, rounded and limited "
                 "to 8 bits, and the builder's recommended ``sigma``. It stores every LLR "
                 "passed between its equalizer and decoder as a code of the algorithm "
                 "specification's exchange tables%s."
                 % (" (``--tables %s``)" % opts.tables if opts.tables else ""))
    lines.append("")
    lines.append("Eb/N0 is counted at each model's own taps, as in the test case guide. The "
                 "ranges of single points are Clopper-Pearson 95 % intervals.")
    lines.append("")
    carried = sorted({(g[0].model, g[0].carried) for code_groups in groups for g in code_groups
                      if g[0].carried})
    if carried:
        lines.append("The tables of %s were not run again. They are carried as they stood in "
                     "section ``%s`` of this file, which an earlier run wrote with the same "
                     "seed, batch size, error count and points. The floating-point model and "
                     "the frame stream decode those frames as they did in that run, so a rerun "
                     "gives the same counts."
                     % (" and ".join("the %s" % HEADINGS[m].lower() for m, _ in carried),
                        "``, ``".join(sorted({c for _, c in carried}))))
        if opts.rechecked:
            lines[-1] += (" This run decoded %s again and got the same frames, errors and "
                          "converged count."
                          % " and ".join("the point at %.2f dB of the %s on ``%s``"
                                         % (p.ebn0, HEADINGS[p.model].lower(), p.opts.code)
                                         for p in opts.rechecked))
        lines.append("")
    for code_opts, code_groups in zip(cases, groups):
        title = "Code %s" % code_opts.code
        lines += [title, "-" * len(title), ""]
        for group in code_groups:
            name = HEADINGS[group[0].model]
            rows = []
            for p in group:
                if p.frames:
                    lo, hi = interval(p.errors, p.frames)
                    state = "" if p.finished else ", cut"
                    rows.append(["%.2f" % p.ebn0, p.frames, p.errors, "%.2e" % p.fer,
                                 "%.2e to %.2e" % (lo, hi), "%.4f%s" % (p.converged / p.frames, state)])
                else:
                    rows.append(["%.2f" % p.ebn0, "--", "--", "--",
                                 "skipped" if p.dropped else "not run", "--"])
            lines.append("%s:" % name)
            lines.append("")
            lines += rst_table(["Eb/N0", "Frames", "Errors", "FER", "95 % interval", "Converged"], rows)
            lines.append("")
        v = verdicts[code_opts.code]
        rows = []
        for model in [m for m in MODELS if m in v["found"]]:
            f = v["found"][model]
            label = LABELS[model]
            if f["cross"] is None:
                rows.append([label, "unbracketed", "--"])
            else:
                lo, hi = percentiles(f["draws"])
                rows.append([label, "%.3f" % f["cross"], "%.3f to %.3f" % (lo, hi)])
        rows.append(["Loss", fmt_db(v["loss"], "none"),
                     "%s to %s" % (fmt_db(v["range"][0], "open"), fmt_db(v["range"][1], "open"))])
        for key, label, model in (("gain", "Bit-exact gain of cancellation", "fixed-noextra"),
                                  ("float_gain", "Floating-point gain of cancellation",
                                   "float-noextra"),
                                  ("profile_loss", "Loss against the profile's taps",
                                   "fixed-profile"),
                                  ("short_loss", "Loss at M = %d" % SHORT_PERIODS, "fixed-m2"),
                                  ("storage_loss", "Cost of the exchange codes", "fixed-6bit"),
                                  ("state_loss", "Cost of the state reduction", "float-full")):
            if model not in v["found"]:
                continue
            if v[key] is None:
                rows.append([label, "none", "open to open"])
            else:
                rows.append([label, "%.3f" % v[key][0], "%.3f to %.3f" % v[key][1]])
        lines += rst_table(["Value", "Eb/N0 (dB)", "95 % interval (dB)"], rows)
        lines.append("")
        if v["short"] or v["partial"]:
            lines.append("The run stopped before every bracketing point held %d frame errors: %s."
                         % (opts.errors, "; ".join(s.split(": ", 1)[1]
                                                   for s in v["short"] + v["partial"])))
            lines.append("")
    lines.append("Result")
    lines.append("------")
    lines.append("")
    lines.append("A crossing is log FER interpolated linearly in dB between the two measured "
                 "points that bracket FER 1e-2. Its interval is the 2.5 and 97.5 percentiles of "
                 "the crossing over %d parametric bootstrap draws, each drawing the error count "
                 "of both points from a binomial at its measured FER, and the loss interval "
                 "takes the same percentiles of the fixed-point minus the floating-point draws. "
                 "The error of the straight-line interpolation itself is not included."
                 % BOOTSTRAP_DRAWS)
    if any("fixed-noextra" in v["found"] for v in verdicts.values()):
        lines.append("")
        lines.append("The gain of cancellation is the crossing without extra taps minus the "
                     "crossing with them, and its interval is formed in the same way. The "
                     "bootstrap draws the two models independently, although they decode the "
                     "same frames, so the interval is likely wider than a paired one would be.")
    if opts.estimate:
        lines.append("")
        lines.append("The loss against the profile's taps and the loss at M = %d are formed "
                     "in the same way. Their models are reported and not checked, and a "
                     "shortfall of theirs leaves the verdict below as it is." % SHORT_PERIODS)
    if any("float-full" in v["found"] for v in verdicts.values()):
        lines.append("")
        lines.append("The cost of the state reduction is the floating-point crossing minus the "
                     "full-state crossing, formed in the same way. The two receivers decode the "
                     "same frames at the same Eb/N0, and the bootstrap draws them independently, "
                     "so the interval is likely wider than a paired one would be. It is reported "
                     "and not checked.")
    if any("fixed-6bit" in v["found"] for v in verdicts.values()):
        lines.append("")
        lines.append("The bit-exact model with 6-bit exchange storage (``--store-6bit``) decodes "
                     "the same frames with every exchanged LLR kept at its 6-bit value. The "
                     "cost of the exchange codes is the bit-exact crossing minus its crossing, "
                     "formed in the same way. It is reported and not checked.")
    lines.append("")
    lines.append("The specification's limit is a loss of at most %.1f dB. A loss passes only "
                 "when the upper end of its 95 %% interval is at or under the limit. It is "
                 "undecided when the measured loss is within the limit but the upper end is "
                 "not, or when the run is incomplete, and missed when the measured loss is "
                 "above the limit." % LOSS_LIMIT_DB)
    lines.append("")
    for code_opts in cases:
        v = verdicts[code_opts.code]
        low, high = v["range"]
        if v["failures"]:
            text = ("Undecided. The loss is not measured, because %s."
                    % "; ".join(f.split(": ", 1)[1] for f in v["failures"]))
        elif v["verdict"] == "missed":
            text = ("Missed. The measured loss of %.3f dB (95 %% interval %.3f to %.3f dB) is "
                    "above the limit." % (v["loss"], low, high))
        elif v["verdict"] == "pass":
            text = ("Pass. The measured loss is %.3f dB, and the upper end of its 95 %% interval "
                    "(%.3f to %.3f dB) is within the limit." % (v["loss"], low, high))
        elif not high <= LOSS_LIMIT_DB:
            text = ("Undecided. The measured loss of %.3f dB is within the limit, but its 95 %% "
                    "interval (%.3f to %.3f dB) reaches past it." % (v["loss"], low, high))
        else:
            text = ("Undecided. The measured loss of %.3f dB and its 95 %% interval (%.3f to "
                    "%.3f dB) are within the limit." % (v["loss"], low, high))
        if v["short"]:
            text += " The run is incomplete."
        if v["gain"] is not None:
            gain, (low, high) = v["gain"]
            if gain > 0 and low > 0:
                text += (" Cancellation gains the bit-exact model %.3f dB (95 %% interval %.3f "
                         "to %.3f dB) on the same frames." % (gain, low, high))
            elif gain > 0:
                text += (" Cancellation gains the bit-exact model %.3f dB on the same frames, "
                         "but the 95 %% interval (%.3f to %.3f dB) reaches below zero."
                         % (gain, low, high))
            else:
                text += (" Cancellation gains the bit-exact model nothing: its crossing lies "
                         "%.3f dB above the one without extra taps (95 %% interval of the gain "
                         "%.3f to %.3f dB)." % (-gain, low, high))
        elif "fixed-noextra" in v["found"]:
            text += " The gain of cancellation is not measured, because a crossing is missing."
        for key, model, label in (("profile_loss", "fixed-profile",
                                   "the loss against the profile's taps"),
                                  ("short_loss", "fixed-m2", "the loss at M = %d" % SHORT_PERIODS),
                                  ("storage_loss", "fixed-6bit",
                                   "the cost of the exchange codes against 6-bit storage"),
                                  ("state_loss", "float-full",
                                   "the cost of the state reduction in floating point")):
            if model not in v["found"]:
                continue
            if v[key] is None:
                text += " %s is not measured, because a crossing is missing." % sentence(label)
                continue
            value, (low, high) = v[key]
            partial = [n for n in v["partial"] if " %s " % model in n]
            text += (" %s is %.3f dB (95 %% interval %.3f to %.3f dB)%s."
                     % (sentence(label), value, low, high,
                        ", from an incomplete run" if partial else ""))
        lines.append("- ``%s``: %s" % (code_opts.code, text))
    lines.append("")
    store_section(opts.results, opts.section, lines)


# Points of a model that an earlier run wrote into a section of the results
# file, read back as they were written, or None where the section has no table
# of that model for the code
def carried_points(opts, model, section):
    begin, end = ".. accuracy section %s" % section, ".. end of accuracy section %s" % section
    text = open(opts.results).read().split("\n") if os.path.exists(opts.results) else []
    if begin not in text or end not in text:
        raise SystemExit("cannot carry %s: %s has no section %r" % (model, opts.results, section))
    text = text[text.index(begin):text.index(end)]
    title = "Code %s" % opts.code
    if title not in text:
        return None
    text = text[text.index(title) + 1:]
    heading = "%s:" % HEADINGS[model]
    if heading not in text or (text.index(heading) > text.index("Result")
                               if "Result" in text else False):
        return None
    rows = text[text.index(heading) + 1:]
    rules = [i for i, line in enumerate(rows) if line.startswith("=====")]
    if len(rules) < 3:
        raise SystemExit("cannot carry %s of %s: the table under %r is cut" % (model, opts.code, heading))
    points = []
    for line in rows[rules[1] + 1:rules[2]]:
        cells = line.split()
        p = Point(opts, model, float(cells[0]))
        p.carried = section
        if cells[1] == "--":
            p.dropped = True
        else:
            p.frames, p.errors = int(cells[1]), int(cells[2])
            p.converged = int(round(float(cells[-1].rstrip(",")) * p.frames))
            p.finished = not line.endswith("cut")
            if not p.finished:
                raise SystemExit("cannot carry %s of %s: point %s was cut" % (model, opts.code, cells[0]))
        p.submitted = opts.max_batches
        points.append(p)
    return points


# Parse a case as CODE float=E,E,... fixed=E,E,...
def parse_case(opts, words):
    case_opts = copy.copy(opts)
    case_opts.code = words[0]
    case_opts.k = float_model.Code(case(words[0], ".code")).k
    points = {}
    for word in words[1:]:
        model, _, values = word.partition("=")
        if model not in MODELS or not values:
            raise SystemExit("bad point list %r, expected float=E,E or fixed=E,E" % word)
        points[model] = sorted(float(v) for v in values.split(","))
    if not opts.psk8 and set(PSK8_ONLY) & set(points):
        raise SystemExit("case %s: float-full needs --psk8" % words[0])
    if opts.psk8 and any(m.endswith("-noextra") for m in points):
        raise SystemExit("case %s: the 8PSK receivers always cancel, so they have no "
                         "models without extra taps" % words[0])
    if not opts.estimate and set(ESTIMATION_ONLY) & set(points):
        raise SystemExit("case %s: %s need --estimate"
                         % (words[0], " and ".join(sorted(set(ESTIMATION_ONLY) & set(points)))))
    if not opts.candidate and not set(REQUIRED) <= set(points):
        raise SystemExit("case %s needs points for the float and fixed models" % words[0])
    return case_opts, points


# Print the points and crossings of a candidate run
def report_candidate(opts, cases, groups, rng, elapsed):
    for case_opts, code_groups in zip(cases, groups):
        for points in code_groups:
            for p in points:
                if p.frames:
                    print("candidate: %s %s tables %s %.2f dB: %d errors in %d frames, FER %.2e"
                          % (case_opts.code, p.model, opts.tables or "of the specification",
                             p.ebn0, p.errors, p.frames, p.fer))
            f = analyse(points, rng)
            if f["cross"] is not None:
                lo, hi = percentiles(f["draws"])
                print("candidate: %s %s crossing %.3f dB (95 %% interval %.3f to %.3f)"
                      % (case_opts.code, points[0].model, f["cross"], lo, hi))
    print("candidate: this run took %.0f minutes on %d jobs" % (elapsed / 60, opts.jobs))
    return 0


def main():
    parser = argparse.ArgumentParser(description="fixed-point against floating-point FER")
    parser.add_argument("--case", nargs="+", action="append", required=True,
                        metavar="CODE float=E,E fixed=E,E")
    parser.add_argument("--isi", default="ftn080_m3")
    parser.add_argument("--outer", type=int, default=4)
    parser.add_argument("--inner", type=int, default=2)
    parser.add_argument("--batch", type=int, default=30)
    parser.add_argument("--max-batches", type=int, default=1000)
    parser.add_argument("--errors", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--minutes", type=float, help="stop taking new batches after this long")
    parser.add_argument("--make-vars", default="", help="make variables to name in the results")
    parser.add_argument("--target", default="accuracy", help="make target to name in the results")
    parser.add_argument("--section", default="release", help="section of the results file to write")
    parser.add_argument("--title", default="Fixed-point accuracy")
    parser.add_argument("--estimate", type=int, default=0, choices=(0, 1, 2, 3),
                        help="estimation mode of every frame, 0 for no preamble")
    parser.add_argument("--periods", type=int, default=8, choices=(1, 2, 4, 8),
                        help="pilot periods M of the preamble")
    parser.add_argument("--psk8", action="store_true",
                        help="send 8PSK frames and decode them with the 8PSK receivers")
    parser.add_argument("--tables", help="exchange tables E0,..,E15/D0,..,D15 of the bit-exact models "
                        "in place of the specification's, to compare candidates")
    parser.add_argument("--candidate", action="store_true",
                        help="run the bit-exact points alone and print their crossings, "
                        "writing no results")
    parser.add_argument("--carry", dest="carry_from", action="append", metavar="MODEL=SECTION",
                        help="take the points of a floating-point model from that section of "
                        "the results file instead of running them")
    parser.add_argument("--recheck", action="store_true",
                        help="run the smallest carried point of the first code again and fail "
                        "unless it gives the same counts")
    parser.add_argument("--builder", required=True)
    parser.add_argument("--cli", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--results", required=True)
    opts = parser.parse_args()
    opts.carry = {}
    for item in opts.carry_from or []:
        model, _, section = item.partition("=")
        if model not in MODELS or not model.startswith("float") or not section:
            parser.error("--carry takes FLOAT_MODEL=SECTION, not %r" % item)
        opts.carry[model] = section
    if opts.psk8 and opts.estimate:
        parser.error("the 8PSK run has no preamble")
    if opts.max_batches > 1000:
        parser.error("batch seeds of neighbouring points overlap past 1000 batches")
    opts.cache = cache_dir(opts)
    os.makedirs(opts.cache, exist_ok=True)
    cases, groups = [], []
    for words in opts.case:
        case_opts, points = parse_case(opts, words)
        cases.append(case_opts)
        code_groups = []
        for m in MODELS:
            carried = carried_points(case_opts, m, opts.carry[m]) if m in opts.carry else None
            if m in opts.carry and carried is None and m in REQUIRED:
                raise SystemExit("cannot carry %s of %s from section %r"
                                 % (m, case_opts.code, opts.carry[m]))
            if carried:
                code_groups.append(carried)
            elif m in points and m not in opts.carry:
                code_groups.append([Point(case_opts, m, e) for e in points[m]])
        groups.append(code_groups)

    for case_opts, code_groups in zip(cases, groups):
        print("accuracy: %s, %s%s, %d x %d iterations, %s, %d jobs, batches in %s"
              % (case_opts.code, opts.isi, ", 8PSK" if opts.psk8 else "", opts.outer, opts.inner,
                 ", ".join("%s %s" % (g[0].model, " ".join("%.2f" % p.ebn0 for p in g))
                           for g in code_groups), opts.jobs, opts.cache))
        sys.stdout.flush()
        periods = sorted({model_periods(opts, g[0].model) for g in code_groups} | {0})
        checks = [check_stream(case_opts, code_groups[0][0].ebn0, m) for m in periods]
        if not all(checks):
            print("FAIL accuracy: the NumPy stream does not reproduce the frame builder")
            return 1

    # Run the smallest carried point of each carried model of the first code again
    rechecks = []
    for g in groups[0] if opts.recheck else []:
        if g[0].carried:
            done = [p for p in g if p.finished]
            if done:
                old = min(done, key=lambda p: p.frames)
                rechecks.append((old, Point(cases[0], old.model, old.ebn0)))

    elapsed = sweep(opts, [g for code_groups in groups for g in code_groups]
                    + [[new] for _, new in rechecks])
    opts.rechecked = []
    for old, new in rechecks:
        same = (old.frames, old.errors, old.converged) == (new.frames, new.errors, new.converged)
        print("accuracy: carried %s %s %.2f dB: %d errors in %d frames, %d converged; "
              "rerun %d errors in %d frames, %d converged, %s"
              % (old.opts.code, old.model, old.ebn0, old.errors, old.frames, old.converged,
                 new.errors, new.frames, new.converged, "the same" if same else "DIFFERENT"))
        if not same:
            print("FAIL accuracy: a carried point does not reproduce, so nothing can be carried")
            return 1
        opts.rechecked.append(new)
    rng = np.random.default_rng(BOOTSTRAP_SEED)
    if opts.candidate:
        return report_candidate(opts, cases, groups, rng, elapsed)
    verdicts = {c.code: judge(c, g, rng) for c, g in zip(cases, groups)}
    write_results(opts, cases, groups, verdicts)
    print("accuracy: this run took %.0f minutes on %d jobs" % (elapsed / 60, opts.jobs))

    failed, notes = [], []
    for case_opts in cases:
        v = verdicts[case_opts.code]
        for model in [m for m in MODELS if m in v["found"]]:
            f = v["found"][model]
            if f["cross"] is not None:
                lo, hi = percentiles(f["draws"])
                print("accuracy: %s %s crossing %.3f dB (95 %% interval %.3f to %.3f)"
                      % (case_opts.code, model, f["cross"], lo, hi))
        if v["loss"] is not None:
            print("accuracy: %s loss %.3f dB (95 %% interval %.3f to %.3f), %s"
                  % (case_opts.code, v["loss"], v["range"][0], v["range"][1], v["verdict"]))
        for key, label in (("gain", "bit-exact"), ("float_gain", "floating-point")):
            if v[key] is not None:
                print("accuracy: %s %s gain of cancellation %.3f dB (95 %% interval %.3f to %.3f)"
                      % (case_opts.code, label, v[key][0], v[key][1][0], v[key][1][1]))
        for key, label in (("profile_loss", "against the profile's taps"),
                           ("short_loss", "at M = %d" % SHORT_PERIODS),
                           ("storage_loss", "of the exchange codes against 6-bit storage"),
                           ("state_loss", "of the state reduction in floating point")):
            if v[key] is not None:
                print("accuracy: %s loss %s %.3f dB (95 %% interval %.3f to %.3f), reported"
                      % (case_opts.code, label, v[key][0], v[key][1][0], v[key][1][1]))
        notes += v["failures"] + v["short"] + v["partial"]
        if v["verdict"] != "pass":
            failed.append("%s %s" % (case_opts.code, v["verdict"]))
    print("accuracy: results in %s" % opts.results)
    for note in notes:
        print("accuracy: %s" % note)
    if failed:
        print("FAIL accuracy: loss %s" % ", ".join(failed))
        return 1
    print("accuracy: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
