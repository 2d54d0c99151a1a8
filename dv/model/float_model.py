#!/usr/bin/env python3
# Floating-point receiver model

import os

os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import argparse
import multiprocessing
import sys
import time

import numpy as np

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
ILV_M = {0: 1, 1: 2, 2: 4}
PILOT_SEQ = 0x78CCB400
PILOT_PREFIX = 8
PILOT_PERIOD = 16
EXTRA_TAPS = 4


def data_lines(path):
    with open(path) as f:
        return [line.strip() for line in f
                if line.strip() and not line.strip().startswith("//")]


def case_path(name, ext):
    if os.path.exists(name):
        return name
    return os.path.join(CASES, name + ext)


class Code:
    def __init__(self, path):
        words = [int(w, 16) for w in data_lines(path)]
        self.path = path
        self.hdr = words[0]
        self.ent = [w & 0x7FFF for w in words[1:]]
        self.zdiv = self.hdr & 0xF
        self.nb = (self.hdr >> 4) & 0x7F
        self.mb = (self.hdr >> 11) & 0x1F
        self.ilv = (self.hdr >> 16) & 0x3
        self.scale = (self.hdr >> 18) & 0x1F
        self.nent = (self.hdr >> 23) & 0x1FF
        self.z = 32 * self.zdiv
        self.n = self.nb * self.z
        self.k = (self.nb - self.mb) * self.z

    # CHECK_ERR mask of doc/interface.rst, section Profile validity
    def check(self, nmax):
        err = 0
        if self.zdiv == 0 or self.zdiv > 8:
            err |= 1 << 0
        if not 2 <= self.nb <= 64:
            err |= 1 << 1
        if self.mb == 0 or self.mb > 16 or self.mb >= self.nb:
            err |= 1 << 2
        if self.nb * self.zdiv * 32 > nmax:
            err |= 1 << 3
        if self.nent == 0 or self.nent > 256:
            err |= 1 << 4
        if self.ilv == 3 or self.nb % ILV_M[self.ilv] != 0:
            err |= 1 << 5
        if self.scale == 0 or self.scale > 16:
            err |= 1 << 6
        entries = self.ent[:min(self.nent, 256)]
        group, layers, used = [], 0, set()
        for word in entries:
            col, shift, last = word & 0x3F, (word >> 6) & 0xFF, (word >> 14) & 1
            if col >= self.nb:
                err |= 1 << 7
            if shift >= self.z:
                err |= 1 << 8
            if col in group:
                err |= 1 << 11
            group.append(col)
            used.add(col)
            if len(group) > 32:
                err |= 1 << 9
            if last:
                layers += 1
                group = []
        if layers != self.mb or not entries or not (entries[-1] >> 14) & 1:
            err |= 1 << 10
        if any(col not in used for col in range(self.nb)):
            err |= 1 << 12
        return err

    def layers(self):
        out, group = [], []
        for word in self.ent:
            group.append((word & 0x3F, (word >> 6) & 0xFF))
            if (word >> 14) & 1:
                out.append(group)
                group = []
        return out

    def interleaver(self):
        cols = ILV_M[self.ilv] * self.z // 32
        rows = self.n // cols
        i = np.arange(self.n)
        return (i % cols) * rows + i // cols


def load_generator(path, code):
    words = [int(w, 16) for w in data_lines(path)]
    if words[0] != code.hdr:
        raise SystemExit("%s does not belong to %s" % (path, code.path))
    z, mb, kb = code.z, code.mb, code.nb - code.mb
    per = z // 32
    if len(words) != 1 + mb * kb * per:
        raise SystemExit("%s: wrong length" % path)
    bits = np.array([(w >> r) & 1 for w in words[1:] for r in range(32)], dtype=np.uint8)
    first = bits.reshape(mb, kb, z)
    # Row a of a circulant is its first row rotated right by a
    a = np.arange(z)[:, None]
    b = np.arange(z)[None, :]
    m = first[:, :, (b - a) % z]
    return m.transpose(0, 2, 1, 3).reshape(mb * z, kb * z)


# Four taps from two tap words, or the unquantized taps of the comments
def tap_pairs(path, words, use_float, label):
    hi, hq = [], []
    for k in range(4):
        half = (words[k // 2] >> (16 * (k & 1))) & 0xFFFF
        hi.append(((half & 0xFF) ^ 0x80) - 0x80)
        hq.append((((half >> 8) & 0xFF) ^ 0x80) - 0x80)
    taps = np.array(hi, dtype=float) + 1j * np.array(hq, dtype=float)
    if use_float:
        lines = open(path).read().splitlines()
        fi = [line for line in lines if line.startswith("// %s I " % label)]
        fq = [line for line in lines if line.startswith("// %s Q " % label)]
        if fi and fq:
            taps = (np.array(fi[0].split()[len(label.split()) + 2:], dtype=float)
                    + 1j * np.array(fq[0].split()[len(label.split()) + 2:], dtype=float))
    return taps


def tap_words(path):
    words = [int(w, 16) for w in data_lines(path)]
    if len(words) not in (2, 4):
        raise SystemExit("%s: expected two or four tap words" % path)
    return words


def load_taps(path, use_float):
    return tap_pairs(path, tap_words(path)[:2], use_float, "float")


# Extra taps L+1 to L+4, or None for a file of two words
def load_extra_taps(path, use_float):
    words = tap_words(path)
    if len(words) == 2:
        return None
    return tap_pairs(path, words[2:], use_float, "float extra")


# Branch outputs of taps 0 to mem, one set for all frames (taps of shape
# (mem + 1,)) or one a frame (taps of shape (mem + 1, frames))
class Trellis:
    def __init__(self, taps, mem):
        self.mem = mem
        self.states = 4 ** mem
        self.branches = 4 ** (mem + 1)
        b = np.arange(self.branches)
        u = [(b >> (2 * k)) & 3 for k in range(mem + 1)]
        x = [(1 - 2 * (uk & 1)) + 1j * (1 - 2 * (uk >> 1)) for uk in u]
        self.s_half = sum(np.multiply.outer(x[k], taps[k]) for k in range(mem + 1)) / 2
        self.u0 = u[0]
        self.prev = b >> 2
        self.next = b % self.states


# Reuse large arrays between passes, because each new one costs a page fault per page
_workspace = {}


def workspace(name, shape):
    if name not in _workspace or _workspace[name].shape != shape:
        _workspace[name] = np.empty(shape)
    return _workspace[name]


# Full-frame max-log BCJR, costs in nats, LLRs positive for bit 0
#
# Frames run along the last axis. Branch b is viewed as (oldest symbol,
# middle symbols, newest symbol), so its start state (oldest, middle) and end
# state (middle, newest) are plain broadcasts of the state metrics.
def equalize(trellis, y, var, apriori):
    nf, s = y.shape
    nst = trellis.states
    mid = nst // 4
    yr = np.ascontiguousarray(y.real.T)
    yq = np.ascontiguousarray(y.imag.T)
    a_i, a_q = apriori[:, 0::2].T, apriori[:, 1::2].T
    pen = np.stack([np.maximum(0, -a_i) + np.maximum(0, -a_q),
                    np.maximum(0, a_i) + np.maximum(0, -a_q),
                    np.maximum(0, -a_i) + np.maximum(0, a_q),
                    np.maximum(0, a_i) + np.maximum(0, a_q)], axis=1)
    sr = trellis.s_half.real.reshape(1, trellis.branches, -1)
    sq = trellis.s_half.imag.reshape(1, trellis.branches, -1)

    # Keep every branch cost for the backward pass, filled a chunk at a time
    chunk = 32
    cost = workspace("cost", (s, 4 * nst, nf))
    dist_q = workspace("dist_q", (chunk, 4 * nst, nf))
    for lo in range(0, s, chunk):
        hi = min(lo + chunk, s)
        dr = cost[lo:hi]
        dq = dist_q[:hi - lo]
        np.subtract(yr[lo:hi, None, :], sr, out=dr)
        np.subtract(yq[lo:hi, None, :], sq, out=dq)
        dr *= dr
        dq *= dq
        dr += dq
        dr /= 2 * var
        dr.reshape(hi - lo, nst, 4, nf)[...] += pen[lo:hi, None, :, :]
    g = cost.reshape(s, 4, mid, 4, nf)

    alpha = workspace("alpha", (s + 1, nst, nf))
    alpha[0] = 0
    for n in range(s):
        t = alpha[n].reshape(4, mid, 1, nf) + g[n]
        a = np.minimum(np.minimum(t[0], t[1]), np.minimum(t[2], t[3])).reshape(nst, nf)
        np.subtract(a, a.min(axis=0), out=alpha[n + 1])

    beta = np.zeros((nst, nf))
    llr = np.zeros((2 * s, nf))
    for n in range(s - 1, -1, -1):
        gn = g[n]
        b4 = beta.reshape(1, mid, 4, nf)
        lam = alpha[n].reshape(4, mid, 1, nf) + gn + b4
        best = lam.reshape(nst, 4, nf).min(axis=0)
        llr[2 * n] = np.minimum(best[1], best[3]) - np.minimum(best[0], best[2])
        llr[2 * n + 1] = np.minimum(best[2], best[3]) - np.minimum(best[0], best[1])
        t = (gn + b4).reshape(nst, 4, nf)
        t = np.minimum(np.minimum(t[:, 0], t[:, 1]), np.minimum(t[:, 2], t[:, 3]))
        beta = t - t.min(axis=0)
    return llr.T - apriori


class Decoder:
    def __init__(self, code):
        self.code = code
        self.alpha = code.scale / 16.0
        z = code.z
        t = np.arange(z)
        self.index = [np.stack([c * z + (t + s) % z for c, s in layer])
                      for layer in code.layers()]

    def reset(self, nf):
        self.msg = [np.zeros((nf, len(idx), self.code.z)) for idx in self.index]

    def keep(self, frames):
        self.msg = [m[frames] for m in self.msg]

    def syndrome_ok(self, p):
        hard = (p < 0).astype(np.uint8)
        ok = np.ones(p.shape[0], dtype=bool)
        for idx in self.index:
            ok &= ~(np.bitwise_xor.reduce(hard[:, idx], axis=1).any(axis=1))
        return ok

    # One decoder pass: returns posterior after each iteration
    def run(self, lam, first_pass, iters):
        p = lam.copy()
        if first_pass:
            self.reset(lam.shape[0])
        else:
            for idx, r in zip(self.index, self.msg):
                np.add.at(p, (slice(None), idx), r)
        out = []
        for it in range(iters):
            for layer, idx in enumerate(self.index):
                q = p[:, idx] - self.msg[layer]
                mag = np.abs(q)
                order = np.argsort(mag, axis=1, kind="stable")
                min1 = np.take_along_axis(mag, order[:, :1], axis=1)
                min2 = np.take_along_axis(mag, order[:, 1:2], axis=1) if mag.shape[1] > 1 else np.full_like(min1, 100.0)
                edge = np.arange(idx.shape[0])[None, :, None]
                m = np.where(edge == order[:, :1], min2, min1) * self.alpha
                neg = q < 0
                sign = np.logical_xor(np.logical_xor.reduce(neg, axis=1, keepdims=True), neg)
                r = np.where(sign, -m, m)
                self.msg[layer] = r
                p[:, idx] = q + r
            out.append(p.copy())
        return out


# Soft symbols from a-priori LLRs in nats, frames along the first axis
def soft_symbols(apriori):
    return np.tanh(apriori[:, 0::2] / 2) + 1j * np.tanh(apriori[:, 1::2] / 2)


# Subtract the interference of the extra taps, taken as taps mem+1 onwards,
# with soft symbols of zero before the frame. The extra taps are one set for
# all frames, shape (4,), or one a frame, shape (frames, 4).
def cancel(y, extra, mem, apriori):
    xs = soft_symbols(apriori)
    s = y.shape[1]
    out = y.copy()
    if extra.ndim == 2:
        for j in range(extra.shape[1]):
            delay = mem + 1 + j
            if delay < s:
                out[:, delay:] -= extra[:, j:j + 1] * xs[:, :s - delay] / 2
        return out
    for j, g in enumerate(extra):
        delay = mem + 1 + j
        if g != 0 and delay < s:
            out[:, delay:] -= g * xs[:, :s - delay] / 2
    return out


# Preamble symbols of doc/algorithm.rst, section Tap estimation
def pilot_symbols(seq, periods):
    i = np.arange(PILOT_PREFIX + PILOT_PERIOD * periods)
    u = (seq >> (2 * ((i + PILOT_PREFIX) % PILOT_PERIOD))) & 3
    return (1 - 2 * (u & 1)) + 1j * (1 - 2 * (u >> 1))


# Estimate taps 0 to mem+4 from the preamble samples y_pilot (frames, P) by the
# block's correlation, h_k = c_k / 16 M, without rounding or limits
def estimate_taps(y_pilot, seq, periods, mem):
    p = pilot_symbols(seq, periods)
    count = len(p)
    if y_pilot.shape[-1] != count:
        raise ValueError("expected %d preamble samples, got %d" % (count, y_pilot.shape[-1]))
    c = np.stack([y_pilot[:, PILOT_PREFIX:] @ np.conj(p[PILOT_PREFIX - k:count - k])
                  for k in range(mem + 1 + EXTRA_TAPS)], axis=1)
    return c / (PILOT_PERIOD * periods)


class Receiver:
    def __init__(self, code_name, isi_name, mem=3, float_taps=True, scale=None, use_extra=True):
        self.code = Code(case_path(code_name, ".code"))
        if self.code.check(16384):
            raise SystemExit("illegal code profile")
        if scale:
            self.code.scale = scale
        self.gen = load_generator(case_path(code_name, ".gen"), self.code).astype(np.float32)
        path = case_path(isi_name, ".isi")
        self.taps = load_taps(path, float_taps)[:mem + 1]
        self.mem = mem

        # Send every tap of the set through the channel, extra taps included,
        # and leave the extra taps out of the receiver alone on request
        extra = load_extra_taps(path, float_taps)
        self.channel_taps = self.taps if extra is None else np.concatenate([self.taps, extra])
        self.extra = extra if use_extra and extra is not None and extra.any() else None
        self.profile_extra = extra if extra is not None else np.zeros(EXTRA_TAPS, dtype=complex)
        self.use_extra = use_extra
        self.trellis = Trellis(self.taps, mem)
        self.perm = self.code.interleaver()

    def variance(self, ebn0):
        rate = self.code.k / self.code.n
        energy = np.sum(np.abs(self.channel_taps) ** 2)
        return energy / (8 * rate * 10 ** (ebn0 / 10))

    # Random frames through the channel. With pilots (complex preamble
    # symbols) the preamble goes ahead of the data through the same channel,
    # its noise is drawn after the data's, and the preamble samples are
    # returned too.
    def frames(self, rng, nf, var, pilots=None):
        info = rng.integers(0, 2, size=(nf, self.code.k), dtype=np.uint8)
        parity = (info.astype(np.float32) @ self.gen.T).astype(np.int64) & 1
        cw = np.concatenate([info, parity.astype(np.uint8)], axis=1)
        tx = np.empty_like(cw)
        tx[:, self.perm] = cw
        x = (1 - 2 * tx[:, 0::2].astype(float)) + 1j * (1 - 2 * tx[:, 1::2].astype(float))
        taps = self.channel_taps
        mem = len(taps) - 1
        before = ((1 - 2 * rng.integers(0, 2, (nf, mem)))
                  + 1j * (1 - 2 * rng.integers(0, 2, (nf, mem))))
        if pilots is None:
            full = np.concatenate([before[:, ::-1], x], axis=1)
            s = x.shape[1]
            y = sum(taps[k] * full[:, mem - k:mem - k + s] for k in range(mem + 1)) / 2
            noise = rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape)
            return info, y + np.sqrt(var) * noise

        # Send the preamble and the data as one stream
        count = len(pilots)
        full = np.concatenate([before[:, ::-1], np.broadcast_to(pilots, (nf, count)), x], axis=1)
        s = count + x.shape[1]
        y = sum(taps[k] * full[:, mem - k:mem - k + s] for k in range(mem + 1)) / 2
        shape = (nf, x.shape[1])
        noise = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
        shape = (nf, count)
        pilot_noise = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
        noise = np.concatenate([pilot_noise, noise], axis=1)
        y = y + np.sqrt(var) * noise
        return info, y[:, count:], y[:, :count]

    # Taps 0 to mem+4 of each frame in an estimation mode: 1 the profile's, 2
    # the estimate's taps 0 to mem with the profile's extra taps, 3 the estimate
    def mode_taps(self, estimate, mode):
        nf = estimate.shape[0]
        profile = np.concatenate([self.taps, self.profile_extra])
        if mode == 1:
            return np.tile(profile, (nf, 1))
        if mode == 2:
            return np.concatenate([estimate[:, :self.mem + 1],
                                   np.tile(self.profile_extra, (nf, 1))], axis=1)
        if mode == 3:
            return estimate.copy()
        raise ValueError("estimation mode %r" % mode)

    # Extrinsic LLRs of one equalizer pass, in transmitted order
    def equalize_pass(self, p, y, var, apriori, taps):
        if taps is None:
            trellis = self.trellis
            if self.extra is not None and p > 1:
                y = cancel(y, self.extra, self.mem, apriori)
        else:
            trellis = Trellis(taps[:, :self.mem + 1].T, self.mem)
            if self.use_extra and p > 1:
                y = cancel(y, taps[:, self.mem + 1:], self.mem, apriori)
        return equalize(trellis, y, var, apriori)

    # Outer loop of doc/algorithm.rst, section Outer loop, without windows or limits
    #
    # taps, when given, holds taps 0 to mem+4 of each frame (frames, mem + 5),
    # which replace the profile's: taps 0 to mem in the trellis and the rest
    # cancelled, unless the receiver leaves extra taps out.
    def decode(self, y, var, outer, inner, taps=None):
        nf = y.shape[0]
        code = self.code
        dec = Decoder(code)
        apriori = np.zeros((nf, code.n))
        done = np.zeros(nf, dtype=bool)
        bits = np.zeros((nf, code.k), dtype=np.uint8)
        used_outer = np.full(nf, outer)
        used_inner = np.full(nf, inner)
        active = np.arange(nf)
        for p in range(1, outer + 1):
            ext = self.equalize_pass(p, y[active], var, apriori[active],
                                     None if taps is None else taps[active])
            lam = ext[:, self.perm]
            posts = dec.run(lam, p == 1, inner)
            for it, post in enumerate(posts, 1):
                ok = dec.syndrome_ok(post) & ~done[active]
                frames = active[ok]
                bits[frames] = (post[ok, :code.k] < 0)
                used_outer[frames] = p
                used_inner[frames] = it
                done[frames] = True
            last = posts[-1]
            running = ~done[active]
            if p == outer:
                bits[active[running]] = (last[running, :code.k] < 0)
            else:
                apriori[np.ix_(active, self.perm)] = last - lam

            # Drop converged frames, whose results are final
            active = active[running]
            dec.keep(running)
            if not active.size:
                break
        return bits, done, used_outer, used_inner


# 8PSK symbol k lies at angle pi/8 + k pi/4. Its label bits are b0 (I < 0),
# b1 (Q < 0) and b2 (|I| < |Q|), and bit value 0 sends +1 as in QPSK.
PSK8_POINTS = np.sqrt(2) * np.exp(1j * (np.pi / 8 + np.arange(8) * np.pi / 4))
PSK8_LABELS = np.array([0, 4, 5, 1, 3, 7, 6, 2])
PSK8_SYMBOL = np.argsort(PSK8_LABELS)
PSK8_BITS = (PSK8_LABELS[:, None] >> np.arange(3)[None, :]) & 1
PSK8_COS = np.cos(np.pi / 8)
PSK8_SIN = np.sin(np.pi / 8)

# A pad bit is a known zero. Its a-priori LLR stands for the strongest zero
# and stays finite so that no metric turns into inf - inf.
PSK8_PAD_LLR = 1000.0


def psk8_symbol_count(n):
    return -(-n // 3)


# Map coded bits in transmitted order to 8PSK points, pads sent as zeros
def psk8_map(tx):
    nf, n = tx.shape
    s = psk8_symbol_count(n)
    padded = np.zeros((nf, 3 * s), dtype=np.int64)
    padded[:, :n] = tx
    label = padded[:, 0::3] + 2 * padded[:, 1::3] + 4 * padded[:, 2::3]
    return PSK8_POINTS[PSK8_SYMBOL[label]]


# A-priori LLRs of the frame's bits, with the pads of the last symbol added
def psk8_pad(apriori):
    nf, n = apriori.shape
    out = np.full((nf, 3 * psk8_symbol_count(n)), PSK8_PAD_LLR)
    out[:, :n] = apriori
    return out


# Expected 8PSK symbol from the a-priori LLRs (nats) of its three bits
def psk8_soft_symbols(apriori):
    t = np.tanh(psk8_pad(apriori) / 2)
    t0, t1, t2 = t[:, 0::3], t[:, 1::3], t[:, 2::3]
    return t0 * (PSK8_COS + PSK8_SIN * t2) + 1j * t1 * (PSK8_COS - PSK8_SIN * t2)


# Subtract taps first.. of the channel from the samples with soft symbols,
# zero before the frame; taps of shape (count,), 2y = sum h_k x_(n-k)
def psk8_cancel(y, taps, first, apriori):
    xs = psk8_soft_symbols(apriori)
    s = y.shape[1]
    out = y.copy()
    for j, h in enumerate(taps):
        delay = first + j
        if h != 0 and delay < s:
            out[:, delay:] -= h * xs[:, :s - delay] / 2
    return out


# 8PSK branch outputs of taps 0 to memory. Branch b = u_0 + 8 u_1 + ..,
# newest symbol in the low bits, and state u_0 + 8 u_1 + .. of the memory
# newest symbols.
class Psk8Trellis:
    def __init__(self, taps, memory):
        self.memory = memory
        self.states = 8 ** memory
        self.branches = 8 ** (memory + 1)
        b = np.arange(self.branches)
        u = [(b >> (3 * k)) & 7 for k in range(memory + 1)]
        self.s_half = sum(PSK8_POINTS[u[k]] * taps[k] for k in range(memory + 1)) / 2
        self.u0 = u[0]


# Full-frame max-log BCJR over an 8PSK trellis, costs in nats, LLRs positive
# for bit 0. apriori holds the N bits of each frame; pads are added here.
#
# Branch b is viewed as (oldest symbol, middle symbols, newest symbol), as in
# equalize. Branch costs are formed a chunk of symbols at a time and formed
# again on the way back, so memory grows with the states, not the branches.
def psk8_equalize(trellis, y, var, apriori):
    nf, s = y.shape
    n = apriori.shape[1]
    nst = trellis.states
    mid = nst // 8
    a = psk8_pad(apriori)
    yr = np.ascontiguousarray(y.real.T)
    yq = np.ascontiguousarray(y.imag.T)

    # Penalty of each newest symbol, (s, 8, nf)
    bits = PSK8_BITS[:, :, None, None]
    ab = np.stack([a[:, 0::3].T, a[:, 1::3].T, a[:, 2::3].T])[None]
    pen = np.where(bits == 1, np.maximum(0, ab), np.maximum(0, -ab)).sum(axis=1)
    pen = pen.transpose(1, 0, 2)
    sr = trellis.s_half.real[None, :, None]
    sq = trellis.s_half.imag[None, :, None]
    chunk = max(1, min(32, (1 << 22) // (trellis.branches * nf)))

    def costs(lo, hi):
        dr = yr[lo:hi, None, :] - sr
        dq = yq[lo:hi, None, :] - sq
        g = (dr * dr + dq * dq) / (2 * var)
        g.reshape(hi - lo, nst, 8, nf)[...] += pen[lo:hi, None, :, :]
        return g.reshape(hi - lo, 8, mid, 8, nf)

    alpha = np.empty((s + 1, nst, nf))
    alpha[0] = 0
    for lo in range(0, s, chunk):
        hi = min(lo + chunk, s)
        g = costs(lo, hi)
        for i in range(hi - lo):
            t = alpha[lo + i].reshape(8, mid, 1, nf) + g[i]
            m = t.min(axis=0).reshape(nst, nf)
            np.subtract(m, m.min(axis=0), out=alpha[lo + i + 1])

    beta = np.zeros((nst, nf))
    llr = np.zeros((3 * s, nf))
    for hi in range(s, 0, -chunk):
        lo = max(0, hi - chunk)
        g = costs(lo, hi)
        for i in range(hi - lo - 1, -1, -1):
            step = lo + i
            t = g[i] + beta.reshape(1, mid, 8, nf)
            best = (alpha[step].reshape(8, mid, 1, nf) + t).min(axis=(0, 1))
            for bit in range(3):
                one = PSK8_BITS[:, bit] == 1
                llr[3 * step + bit] = best[one].min(axis=0) - best[~one].min(axis=0)
            t = t.min(axis=2).reshape(nst, nf)
            beta = t - t.min(axis=0)
    return llr.T[:, :n] - apriori


# 8PSK receiver of the same code and tap set. The trellis holds taps 0 to
# memory and cancellation removes the rest of the set's taps 0 to mem+4:
# memory mem-1 is the reduced-state trellis of the algorithm specification,
# memory mem the full-state receiver.
class Psk8Receiver(Receiver):
    def __init__(self, code_name, isi_name, mem=3, memory=None, float_taps=True, scale=None):
        super().__init__(code_name, isi_name, mem, float_taps, scale, True)
        self.memory = mem - 1 if memory is None else memory
        if not 1 <= self.memory <= mem:
            raise ValueError("8PSK trellis memory %d with L %d" % (self.memory, mem))
        taps = np.concatenate([self.taps, self.profile_extra])
        self.channel_taps = taps
        self.psk8_trellis = Psk8Trellis(taps[:self.memory + 1], self.memory)
        self.psk8_cancelled = taps[self.memory + 1:]
        self.symbols = psk8_symbol_count(self.code.n)

    # Eb is Es / (3 R) with three coded bits a symbol
    def variance(self, ebn0):
        rate = self.code.k / self.code.n
        energy = np.sum(np.abs(self.channel_taps) ** 2)
        return energy / (12 * rate * 10 ** (ebn0 / 10))

    def frames(self, rng, nf, var, pilots=None):
        if pilots is not None:
            raise ValueError("the 8PSK model has no preamble")
        info = rng.integers(0, 2, size=(nf, self.code.k), dtype=np.uint8)
        parity = (info.astype(np.float32) @ self.gen.T).astype(np.int64) & 1
        cw = np.concatenate([info, parity.astype(np.uint8)], axis=1)
        tx = np.empty_like(cw)
        tx[:, self.perm] = cw
        x = psk8_map(tx)
        taps = self.channel_taps
        before = PSK8_POINTS[rng.integers(0, 8, (nf, len(taps) - 1))]
        return info, psk8_channel(taps, x, before) + np.sqrt(var) * (
            rng.standard_normal(x.shape) + 1j * rng.standard_normal(x.shape))

    # The cancelled taps are removed from the second pass on, because on the
    # first every soft symbol is zero
    def equalize_pass(self, p, y, var, apriori, taps):
        if taps is not None:
            raise ValueError("the 8PSK model takes the profile's taps")
        if p > 1:
            y = psk8_cancel(y, self.psk8_cancelled, self.memory + 1, apriori)
        return np.concatenate([psk8_equalize(self.psk8_trellis, y[lo:lo + self.group], var,
                                             apriori[lo:lo + self.group])
                               for lo in range(0, len(y), self.group)])

    # Frames a call of the equalizer, so that the forward metrics of the
    # full-state trellis stay near 100 MB
    @property
    def group(self):
        return max(1, (100 << 20) // (8 * (self.symbols + 1) * self.psk8_trellis.states))


# Pass 8PSK symbols through the taps, 2y = sum h_k x_(n-k), with before[:, j]
# the symbol j+1 places ahead of the frame
def psk8_channel(taps, x, before):
    mem = len(taps) - 1
    full = np.concatenate([before[:, mem - 1::-1], x], axis=1)
    s = x.shape[1]
    return sum(taps[k] * full[:, mem - k:mem - k + s] for k in range(mem + 1)) / 2


# QPSK receiver, or 8PSK with trellis memory psk8 (L-1 reduced, L full-state)
def make_receiver(code, isi, mem, float_taps, scale, use_extra, psk8):
    if psk8:
        return Psk8Receiver(code, isi, mem, psk8, float_taps, scale)
    return Receiver(code, isi, mem, float_taps, scale, use_extra)


def fer_batch(args):
    code, isi, mem, float_taps, scale, use_extra, ebn0, outer, inner, nf, seed, est, psk8 = args
    rx = make_receiver(code, isi, mem, float_taps, scale, use_extra, psk8)
    rng = np.random.default_rng(seed)
    var = rx.variance(ebn0)
    mode, periods, seq = est
    if mode:
        info, y, y_pilot = rx.frames(rng, nf, var, pilot_symbols(seq, periods))
        taps = rx.mode_taps(estimate_taps(y_pilot, seq, periods, mem), mode)
    else:
        info, y = rx.frames(rng, nf, var)
        taps = None
    bits, done, used_outer, used_inner = rx.decode(y, var, outer, inner, taps)
    errors = (bits != info).any(axis=1)
    iters = (used_outer - 1) * inner + used_inner
    return int(errors.sum()), int(done.sum()), int(iters.sum()), int((bits != info).sum())


def cmd_fer(opts):
    psk8 = 0
    if opts.psk8:
        if opts.estimate or opts.no_extra:
            raise SystemExit("--8psk takes neither --estimate nor --no-extra")
        psk8 = opts.mem if opts.psk8 == "full" else opts.mem - 1
    rx = make_receiver(opts.code, opts.isi, opts.mem, not opts.int_taps, opts.scale,
                       not opts.no_extra, psk8)
    print("code %s N %d K %d, scale %d/16, taps %s (%s), memory %d, %s, %d x %d iterations"
          % (opts.code, rx.code.n, rx.code.k, rx.code.scale, opts.isi,
             "integer" if opts.int_taps else "float", opts.mem,
             "extra taps cancelled" if rx.extra is not None else "no cancellation",
             opts.outer, opts.inner))
    if psk8:
        print("8PSK, %d states, taps 0 to %d in the trellis and %d to %d cancelled"
              % (8 ** psk8, psk8, psk8 + 1, opts.mem + EXTRA_TAPS))
    if opts.estimate:
        print("estimation mode %d, preamble of %d periods, sequence %08x"
              % (opts.estimate, opts.periods, opts.seq))
    print("%8s %8s %8s %10s %10s %10s %8s" % ("Eb/N0", "frames", "errors", "FER", "BER",
                                              "converged", "iters"))
    sys.stdout.flush()
    pool = multiprocessing.Pool(opts.jobs)
    for point, ebn0 in enumerate(opts.ebn0):
        frames = errors = conv = iters = biterr = 0
        batch = 0
        start = time.time()
        while frames < opts.frames and errors < opts.errors:
            work = [(opts.code, opts.isi, opts.mem, not opts.int_taps, opts.scale, not opts.no_extra,
                     ebn0, opts.outer, opts.inner, opts.batch, [opts.seed, point, batch + j],
                     (opts.estimate, opts.periods, opts.seq), psk8)
                    for j in range(opts.jobs)]
            batch += opts.jobs
            for e, c, it, be in pool.map(fer_batch, work):
                errors += e
                conv += c
                iters += it
                biterr += be
                frames += opts.batch
        print("%8.2f %8d %8d %10.2e %10.2e %10.3f %8.2f   (%.0f s)"
              % (ebn0, frames, errors, errors / frames, biterr / (frames * rx.code.k),
                 conv / frames, iters / frames, time.time() - start))
        sys.stdout.flush()
    pool.close()


def cmd_check(opts):
    nmax = 16384 if opts.mem == 3 else 2048
    for path in opts.files:
        print("%04x %s" % (Code(path).check(nmax), path))


def cmd_decode(opts):
    rx = Receiver(opts.code, opts.isi, opts.mem, False, use_extra=not opts.no_extra)
    var = rx.variance(opts.ebn0)
    for path in opts.sym:
        words = [int(w, 16) for w in data_lines(path)]
        yi = np.array([((w & 0xFF) ^ 0x80) - 0x80 for w in words], dtype=float)
        yq = np.array([(((w >> 8) & 0xFF) ^ 0x80) - 0x80 for w in words], dtype=float)
        y = (yi + 1j * yq)[None, :]
        taps = None
        count = PILOT_PREFIX + PILOT_PERIOD * opts.periods if opts.estimate else 0
        if y.shape[1] != count + rx.code.n // 2:
            raise SystemExit("%s holds %d samples, the code and preamble need %d"
                             % (path, y.shape[1], count + rx.code.n // 2))
        if opts.estimate:
            estimate = estimate_taps(y[:, :count], opts.seq, opts.periods, opts.mem)
            taps = rx.mode_taps(estimate, opts.estimate)
            y = y[:, count:]
            print("%s: estimate %s" % (path, " ".join("%.2f%+.2fj" % (h.real, h.imag)
                                                      for h in estimate[0])))
        bits, done, used_outer, used_inner = rx.decode(y, var, opts.outer, opts.inner, taps)
        status = "converged" if done[0] else "not converged"
        info_path = path[:-4] + ".info"
        match = ""
        if os.path.exists(info_path):
            want = np.array([(int(w, 16) >> r) & 1 for w in data_lines(info_path)
                             for r in range(32)], dtype=np.uint8)
            match = ", info %s" % ("matches" if (want == bits[0]).all() else "differs")
        print("%s: %s, outer %d inner %d%s" % (path, status, used_outer[0], used_inner[0], match))


def add_estimate_options(p):
    p.add_argument("--estimate", type=int, default=0, choices=(0, 1, 2, 3),
                   help="estimation mode of the ISI profile, 0 for no preamble")
    p.add_argument("--periods", type=int, default=1, choices=(1, 2, 4, 8),
                   help="pilot periods M of the preamble")
    p.add_argument("--seq", type=lambda text: int(text, 16), default=PILOT_SEQ,
                   help="pilot sequence in hex, 16 symbols of two bits")


def main():
    parser = argparse.ArgumentParser(description="floating-point FTN receiver")
    sub = parser.add_subparsers(dest="cmd", required=True)
    p = sub.add_parser("fer", help="frame error rate at a list of Eb/N0 points")
    p.add_argument("--code", default="t10240")
    p.add_argument("--isi", default="ftn080_m3")
    p.add_argument("--mem", type=int, default=3, choices=(2, 3))
    p.add_argument("--ebn0", type=float, nargs="+", required=True)
    p.add_argument("--outer", type=int, default=4)
    p.add_argument("--inner", type=int, default=2)
    p.add_argument("--frames", type=int, default=1000, help="most frames a point")
    p.add_argument("--errors", type=int, default=50, help="stop a point after this many")
    p.add_argument("--batch", type=int, default=16)
    p.add_argument("--jobs", type=int, default=os.cpu_count())
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--int-taps", action="store_true", help="channel and receiver use the 8-bit taps")
    p.add_argument("--scale", type=int, help="normalization in sixteenths instead of the profile's")
    p.add_argument("--no-extra", action="store_true",
                   help="leave the extra taps out of the receiver, not the channel")
    p.add_argument("--8psk", dest="psk8", choices=("reduced", "full"),
                   help="send 8PSK and decode with the reduced-state or the full-state receiver")
    add_estimate_options(p)
    p.set_defaults(func=cmd_fer)
    p = sub.add_parser("check", help="CHECK_ERR mask of code profiles")
    p.add_argument("--mem", type=int, default=3, choices=(2, 3))
    p.add_argument("files", nargs="+")
    p.set_defaults(func=cmd_check)
    p = sub.add_parser("decode", help="decode frame builder samples in floating point")
    p.add_argument("--code", required=True)
    p.add_argument("--isi", required=True)
    p.add_argument("--mem", type=int, default=3, choices=(2, 3))
    p.add_argument("--ebn0", type=float, required=True)
    p.add_argument("--outer", type=int, default=4)
    p.add_argument("--inner", type=int, default=2)
    p.add_argument("--no-extra", action="store_true", help="leave the extra taps out of the receiver")
    add_estimate_options(p)
    p.add_argument("sym", nargs="+")
    p.set_defaults(func=cmd_decode)
    opts = parser.parse_args()
    opts.func(opts)


if __name__ == "__main__":
    main()
