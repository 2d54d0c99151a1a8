#!/usr/bin/env python3
# Fixed-point accuracy sweep

import os

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse
import concurrent.futures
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
MODELS = ("float", "fixed")

U64 = np.uint64


# Builder random stream, one lane a frame
#
# These follow rng_seed, rng_next and rng_gauss of dv/model/srg_frames.c step
# for step, so frame i of a seed gets the same bits and noise draws here as in
# the builder. check_stream compares the two before the sweep starts.
def rotl(v, k):
    return (v << U64(k)) | (v >> U64(64 - k))


class Stream:
    def __init__(self, seed, frames):
        x = np.full(frames, seed, dtype=U64) * U64(0x100000001B3) + np.arange(frames, dtype=U64)
        self.s = []
        for _ in range(4):
            x = x + U64(0x9E3779B97F4A7C15)
            z = (x ^ (x >> U64(30))) * U64(0xBF58476D1CE4E5B9)
            z = (z ^ (z >> U64(27))) * U64(0x94D049BB133111EB)
            self.s.append(z ^ (z >> U64(31)))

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


# Draw the information bits, symbols before the frame and noise of a batch
def draw_batch(rx, seed, frames):
    stream = Stream(seed, frames)
    with np.errstate(over="ignore"):
        info = stream.bits(rx.code.k)
        pre_bits = stream.bits(6).astype(float)
        noise = stream.gauss(rx.code.n)
    parity = (info.astype(np.float32) @ rx.gen.T).astype(np.int64) & 1
    cw = np.concatenate([info, parity.astype(np.uint8)], axis=1)
    tx = np.empty_like(cw)
    tx[:, rx.perm] = cw
    x = (1 - 2 * tx[:, 0::2].astype(float)) + 1j * (1 - 2 * tx[:, 1::2].astype(float))
    pre = (1 - 2 * pre_bits[:, 0::2]) + 1j * (1 - 2 * pre_bits[:, 1::2])
    return info, x, pre, noise[:, 0::2] + 1j * noise[:, 1::2]


# Pass symbols through the taps as 2y = sum h_k x_(n-k)
def channel(taps, x, pre):
    mem = len(taps) - 1
    full = np.concatenate([pre[:, mem - 1::-1], x], axis=1)
    s = x.shape[1]
    return sum(taps[k] * full[:, mem - k:mem - k + s] for k in range(mem + 1)) / 2


def variance(taps, code, ebn0):
    rate = code.k / code.n
    return np.sum(np.abs(taps) ** 2) / (8 * rate * 10 ** (ebn0 / 10))


_receivers = {}


def receiver(opts, float_taps):
    key = float_taps
    if key not in _receivers:
        _receivers[key] = float_model.Receiver(opts.code, opts.isi, 3, float_taps)
    return _receivers[key]


def batch_seed(opts, ebn0, batch):
    return opts.seed * 1000000 + int(round(ebn0 * 100)) * 1000 + batch


# Decode a batch in floating point on the unquantized channel
def run_float(opts, ebn0, batch):
    rx = receiver(opts, True)
    info, x, pre, noise = draw_batch(rx, batch_seed(opts, ebn0, batch), opts.batch)
    var = variance(rx.taps, rx.code, ebn0)
    y = channel(rx.taps, x, pre) + np.sqrt(var) * noise
    bits, done, _, _ = rx.decode(y, var, opts.outer, opts.inner)
    return int((bits != info).any(axis=1).sum()), int(done.sum())


def build_frames(opts, ebn0, seed, out):
    cmd = [opts.builder, "--code", case(opts.code, ".code"), "--gen", case(opts.code, ".gen"),
           "--isi", case(opts.isi, ".isi"), "--ebn0", "%.2f" % ebn0, "--seed", str(seed),
           "--frames", str(opts.batch), "--out", out]
    subprocess.run(cmd, check=True, stdout=subprocess.DEVNULL)
    with open(out + ".sigma") as f:
        return int([line for line in f if not line.startswith("//")][0], 16)


# Decode a batch of builder frames with the bit-exact model
def run_fixed(opts, ebn0, batch):
    seed = batch_seed(opts, ebn0, batch)
    work = os.path.join(opts.work, "fixed_%d" % seed)
    os.makedirs(work, exist_ok=True)
    out = os.path.join(work, "f")
    sigma = build_frames(opts, ebn0, seed, out)
    desc = ((opts.inner - 1) << 36) | ((opts.outer - 1) << 32) | (sigma << 24)
    errors = converged = 0
    for frame in range(opts.batch):
        prefix = "%s_%d" % (out, frame)
        subprocess.run([opts.cli, "--code", case(opts.code, ".code"), "--isi",
                        case(opts.isi, ".isi"), "--sym", prefix + ".sym", "--desc",
                        "%016x" % desc, "--out", prefix], check=True)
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
    return (run_float if model == "float" else run_fixed)(opts, ebn0, batch)


def case(name, ext):
    return os.path.join(CASES, name + ext)


# Compare the stream above with the builder on one batch
def check_stream(opts, ebn0):
    rx = receiver(opts, False)
    seed = batch_seed(opts, ebn0, 0)
    info, x, pre, noise = draw_batch(rx, seed, opts.batch)
    var = variance(rx.taps, rx.code, ebn0)
    y = channel(rx.taps, x, pre) + np.sqrt(var) * noise
    qi = np.clip(np.floor(y.real + 0.5), -128, 127).astype(int)
    qq = np.clip(np.floor(y.imag + 0.5), -128, 127).astype(int)
    out = os.path.join(opts.work, "check")
    os.makedirs(opts.work, exist_ok=True)
    build_frames(opts, ebn0, seed, out)
    bad_info = bad_samples = 0
    for frame in range(opts.batch):
        with open("%s_%d.info" % (out, frame)) as f:
            words = [int(w, 16) for w in f.read().split()]
        want = np.array([(w >> r) & 1 for w in words for r in range(32)], dtype=np.uint8)
        bad_info += int((want != info[frame]).any())
        with open("%s_%d.sym" % (out, frame)) as f:
            words = np.array([int(w, 16) for w in f.read().split()])
        si = ((words & 0xFF) ^ 0x80) - 0x80
        sq = (((words >> 8) & 0xFF) ^ 0x80) - 0x80
        bad_samples += int((si != qi[frame]).sum() + (sq != qq[frame]).sum())
    print("stream check at %.2f dB, seed %d: %d of %d frames differ in information bits, "
          "%d samples differ" % (ebn0, seed, bad_info, opts.batch, bad_samples))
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
    def __init__(self, model, ebn0):
        self.model = model
        self.ebn0 = ebn0
        self.results = {}
        self.submitted = 0
        self.frames = self.errors = self.converged = 0
        self.finished = False
        self.dropped = False
        self.start = None

    # Count batches in order so the result does not depend on timing
    def update(self, opts):
        frames = errors = converged = 0
        batch = 0
        while batch in self.results:
            e, c = self.results[batch]
            frames += opts.batch
            errors += e
            converged += c
            batch += 1
            if errors >= opts.errors or batch >= opts.max_batches:
                self.finished = True
                break
        self.frames, self.errors, self.converged = frames, errors, converged

    @property
    def fer(self):
        return self.errors / self.frames if self.frames else float("nan")


def sweep(opts):
    points = {m: [Point(m, e) for e in opts.ebn0] for m in MODELS}
    pending = {}
    started = time.time()
    turn = 0

    def next_point():
        nonlocal turn
        for i in range(len(MODELS)):
            model = MODELS[(turn + i) % len(MODELS)]
            for p in points[model]:
                if p.finished or p.dropped:
                    continue
                if p.submitted < opts.max_batches:
                    turn = (turn + i + 1) % len(MODELS)
                    return p
        return None

    with concurrent.futures.ProcessPoolExecutor(opts.jobs) as pool:
        while True:
            while len(pending) < opts.jobs + 2:
                p = next_point()
                if p is None:
                    break
                if p.start is None:
                    p.start = time.time()
                    print("%6.0f s  %-5s %.2f dB started" % (time.time() - started, p.model, p.ebn0))
                future = pool.submit(run_batch, p.model, opts, p.ebn0, p.submitted)
                pending[future] = (p, p.submitted)
                p.submitted += 1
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
                p.update(opts)
                if p.finished:
                    print("%6.0f s  %-5s %.2f dB: %d errors in %d frames, FER %.2e (%.0f s)"
                          % (time.time() - started, p.model, p.ebn0, p.errors, p.frames, p.fer,
                             time.time() - p.start))
                    # Skip the higher points once one is below the target with errors
                    if 0 < p.fer < TARGET_FER:
                        for q in points[p.model]:
                            if q.ebn0 > p.ebn0 and not q.finished:
                                q.dropped = True
                        for f in list(pending):
                            if pending[f][0].dropped:
                                f.cancel()
                elif batch % 10 == 9:
                    print("%6.0f s  %-5s %.2f dB: %d errors in %d frames so far"
                          % (time.time() - started, p.model, p.ebn0, p.errors, p.frames))
                sys.stdout.flush()
    return points


# Find the bracketing pair, the crossing and its rough range
def analyse(points):
    measured = [p for p in points if p.finished]
    for a, b in zip(measured, measured[1:]):
        if a.fer >= TARGET_FER > b.fer:
            cross = crossing(a.ebn0, a.fer, b.ebn0, b.fer)
            lo_a, hi_a = interval(a.errors, a.frames)
            lo_b, hi_b = interval(b.errors, b.frames)
            early = crossing(a.ebn0, lo_a, b.ebn0, lo_b)
            late = crossing(a.ebn0, hi_a, b.ebn0, hi_b)
            return {"pair": (a, b), "cross": cross, "early": early, "late": late}
    return {"pair": None, "cross": None, "early": None, "late": None}


def fmt_db(value, missing):
    return "%.3f" % value if value is not None else missing


def write_results(opts, points, found, loss, loss_range, verdict, elapsed):
    lines = []
    lines.append(".. Generated by dv/accuracy/accuracy.py through `make accuracy ACCURACY_POINTS='%s' "
                 "ACCURACY_BATCHES=%d ACCURACY_ERRORS=%d ACCURACY_SEED=%d ACCURACY_JOBS=%d`, "
                 "do not edit." % (" ".join("%.2f" % e for e in opts.ebn0), opts.max_batches,
                                   opts.errors, opts.seed, opts.jobs))
    lines.append(".. Base seed %d, batch seed = %d * 1000000 + 100 * Eb/N0 * 1000 + batch index, "
                 "%d frames a batch." % (opts.seed, opts.seed, opts.batch))
    lines.append("")
    lines.append("Fixed-point accuracy")
    lines.append("====================")
    lines.append("")
    lines.append("Code ``%s`` with taps ``%s`` runs at %d outer by %d inner iterations. Each point "
                 "stops after %d frame errors or %d frames, counted in batch order, so the tables "
                 "do not depend on the number of jobs (%d here). The sweep took %.0f minutes."
                 % (opts.code, opts.isi, opts.outer, opts.inner, opts.errors,
                    opts.max_batches * opts.batch, opts.jobs, elapsed / 60))
    lines.append("")
    lines.append("Both models see the same frames. Frame ``i`` of a batch seed draws its "
                 "information bits, the three symbols before the frame and its Gaussian noise "
                 "draws from the random stream of ``srg_frames``, which ``accuracy.py`` "
                 "reproduces in NumPy and compares with the builder before the sweep.")
    lines.append("")
    lines.append("- The floating-point model (``float_model.py``, full-frame max-log BCJR and "
                 "min-sum) receives ``y = (1/2) sum_k h_k x_(n-k) + sqrt(var) w`` with the "
                 "unquantized taps of the tap file, ``var`` from those taps and the same noise "
                 "draws ``w``, unrounded and unlimited. It is given ``var`` exactly.")
    lines.append("- The bit-exact model (``srg_model_cli``) receives the builder's ``.sym`` "
                 "samples, which use the 8-bit taps and ``var`` from them, rounded and limited "
                 "to 8 bits, and the builder's recommended ``sigma``.")
    lines.append("")
    lines.append("Eb/N0 is counted at each model's own taps, as in the test case guide. Error "
                 "ranges are Clopper-Pearson 95 % intervals.")
    lines.append("")
    for model in MODELS:
        title = "Floating-point model" if model == "float" else "Bit-exact model"
        lines.append(title)
        lines.append("-" * len(title))
        lines.append("")
        lines.append("======  ======  ======  ========  ====================  =========")
        lines.append("Eb/N0   Frames  Errors  FER       95 % interval         Converged")
        lines.append("======  ======  ======  ========  ====================  =========")
        for p in points[model]:
            if p.finished:
                lo, hi = interval(p.errors, p.frames)
                lines.append("%-6.2f  %-6d  %-6d  %-8.2e  %.2e to %.2e  %.4f"
                             % (p.ebn0, p.frames, p.errors, p.fer, lo, hi,
                                p.converged / p.frames))
            else:
                lines.append("%-6.2f  %-6s  %-6s  %-8s  %-20s  %s"
                             % (p.ebn0, "--", "--", "--", "not run", "--"))
        lines.append("======  ======  ======  ========  ====================  =========")
        lines.append("")
        if not all(p.finished for p in points[model]):
            lines.append("Points above the first one that falls below FER %.0e with errors are "
                         "not run." % TARGET_FER)
            lines.append("")
    lines.append("Result")
    lines.append("------")
    lines.append("")
    lines.append("=======================  ===========  ==================")
    lines.append("Value                    Eb/N0 (dB)   Rough range (dB)")
    lines.append("=======================  ===========  ==================")
    for model in MODELS:
        f = found[model]
        name = "Floating-point crossing" if model == "float" else "Bit-exact crossing"
        lines.append("%-23s  %-11s  %s to %s" % (name, fmt_db(f["cross"], "unbracketed"),
                                                 fmt_db(f["early"], "open"),
                                                 fmt_db(f["late"], "open")))
    lines.append("%-23s  %-11s  %s to %s" % ("Loss", fmt_db(loss, "none"),
                                            fmt_db(loss_range[0], "open"),
                                            fmt_db(loss_range[1], "open")))
    lines.append("=======================  ===========  ==================")
    lines.append("")
    lines.append("A crossing is log FER interpolated linearly in dB between the two measured "
                 "points that bracket FER %.0e. Its range interpolates the lower and then the "
                 "upper interval bounds of those points, and the loss range pairs the extremes "
                 "of the two crossings (open where a bound does not bracket the target)."
                 % TARGET_FER)
    lines.append("")
    lines.append("The specification's limit is a loss of at most %.1f dB. %s" % (LOSS_LIMIT_DB, verdict))
    lines.append("")
    with open(opts.results, "w") as f:
        f.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description="fixed-point against floating-point FER")
    parser.add_argument("--code", default="t10240")
    parser.add_argument("--isi", default="ftn080_m3")
    parser.add_argument("--outer", type=int, default=4)
    parser.add_argument("--inner", type=int, default=2)
    parser.add_argument("--ebn0", type=float, nargs="+", required=True)
    parser.add_argument("--batch", type=int, default=30)
    parser.add_argument("--max-batches", type=int, default=100)
    parser.add_argument("--errors", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--builder", required=True)
    parser.add_argument("--cli", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--results", required=True)
    opts = parser.parse_args()
    opts.ebn0 = sorted(opts.ebn0)
    opts.k = float_model.Code(case(opts.code, ".code")).k
    started = time.time()

    print("accuracy: %s, %s, %d x %d iterations, points %s, %d jobs"
          % (opts.code, opts.isi, opts.outer, opts.inner,
             " ".join("%.2f" % e for e in opts.ebn0), opts.jobs))
    sys.stdout.flush()
    if not check_stream(opts, opts.ebn0[0]):
        print("FAIL accuracy: the NumPy stream does not reproduce the frame builder")
        return 1

    points = sweep(opts)
    found = {m: analyse(points[m]) for m in MODELS}
    failures = []
    for model in MODELS:
        if found[model]["cross"] is None:
            failures.append("the %s crossing is not bracketed by measured points" % model)
    loss = None
    loss_range = (None, None)
    if not failures:
        fl, fx = found["float"], found["fixed"]
        loss = fx["cross"] - fl["cross"]
        low = fx["early"] - fl["late"] if fx["early"] is not None and fl["late"] is not None else None
        high = fx["late"] - fl["early"] if fx["late"] is not None and fl["early"] is not None else None
        loss_range = (low, high)
        if loss > LOSS_LIMIT_DB:
            failures.append("loss %.3f dB exceeds %.1f dB" % (loss, LOSS_LIMIT_DB))
    if failures:
        verdict = "The check fails: %s." % "; ".join(failures)
    else:
        verdict = "The measured loss of %.3f dB meets it." % loss
    write_results(opts, points, found, loss, loss_range, verdict, time.time() - started)

    for model in MODELS:
        f = found[model]
        print("accuracy: %s crossing %s dB (range %s to %s)"
              % (model, fmt_db(f["cross"], "unbracketed"), fmt_db(f["early"], "open"),
                 fmt_db(f["late"], "open")))
    print("accuracy: results in %s" % opts.results)
    if failures:
        print("FAIL accuracy: %s" % "; ".join(failures))
        return 1
    print("accuracy: passed, loss %.3f dB (range %s to %s)"
          % (loss, fmt_db(loss_range[0], "open"), fmt_db(loss_range[1], "open")))
    return 0


if __name__ == "__main__":
    sys.exit(main())
