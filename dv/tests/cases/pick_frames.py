#!/usr/bin/env python3
# Picked frame check and search

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
TESTS_MK = os.path.join(ROOT, "dv", "tb", "tests.mk")

# Extra tap words that the cancellation tests write over a profile
EXTRA_EDGE = ("807f7f80", "808001ff")
EXTRA_SPARSE = ("0000e814", "7f000000")
EXTRA_ZERO = ("00000000", "00000000")


def est_ctrl(mode, periods):
    return mode | ({1: 0, 2: 1, 4: 2, 8: 3}[periods] << 4)


def isi_for(name, mem):
    return name.replace("_m3", "_m2") if mem == 2 else name


class Decode:
    """One decode of a frame of a set, as a top-level test sends it

    isi is the tap set of the profile, named as in the full build. extra
    replaces the profile's extra tap words, either by two words or by the
    extra taps of another set. est is the profile's ISI_EST, scale replaces
    the noise scale of the set, and estimate_of = (set, frame, isi, ISI_EST)
    replaces the profile's taps by the estimate of another frame. set_name
    takes the frame from another set than the pick's."""

    def __init__(self, frame, outer, inner, isi, extra=None, est=0, scale=None, estimate_of=None,
                 set_name=None):
        self.set_name = set_name
        self.frame = frame
        self.outer = outer
        self.inner = inner
        self.isi = isi
        self.extra = extra
        self.est = est
        self.scale = scale
        self.estimate_of = estimate_of

    def describe(self, mem):
        text = f"frame {self.frame} at {self.outer} by {self.inner} on {isi_for(self.isi, mem)}"
        if self.set_name:
            text = f"{self.set_name} {text}"
        if self.extra:
            extra = isi_for(self.extra, mem) if isinstance(self.extra, str) else " ".join(self.extra)
            text += f" with extra taps {extra}"
        if self.est:
            text += f", ISI_EST {self.est:02x}"
        if self.scale:
            text += f", scale {self.scale}"
        if self.estimate_of:
            text += f", taps estimated from {self.estimate_of[0]} frame {self.estimate_of[1]}"
        return text


# Behaviours, each a test over the outcomes of a pick's decodes
def stop_at(outer, inner):
    def want(results):
        return all(r["converged"] and r["outer"] == outer and r["inner"] == inner for r in results)
    return want, f"stops at pass {outer}, iteration {inner}"


def at_least(passes):
    def want(results):
        return all(r["outer"] >= passes for r in results)
    return want, f"runs at least {passes} outer passes"


def never_converges(results):
    return all(not r["converged"] and r["outer"] == r["limit"] for r in results)


def first_pass(results):
    return all(r["converged"] and r["outer"] == 1 for r in results)


def stops_mid_run(results):
    return any(r["converged"] and 2 <= r["outer"] < r["limit"] for r in results)


def pairs(results):
    return zip(results[0::2], results[1::2])


def differs_once(results):
    return any(a["stat"] != b["stat"] or a["bits"] != b["bits"] for a, b in pairs(results))


def differs_each(results):
    return all(a["stat"] != b["stat"] or a["bits"] != b["bits"] for a, b in pairs(results))


def same_each(results):
    return all(a["stat"] == b["stat"] and a["bits"] == b["bits"] for a, b in pairs(results))


NEVER = (never_converges, "never converges, so every outer pass runs")
FIRST = (first_pass, "converges on its first pass")
MID_RUN = (stops_mid_run, "a frame converges after pass 1 and before the last")
DIFFERS_ONCE = (differs_once, "some frame decodes differently in the two settings of a pair")
DIFFERS_EACH = (differs_each, "every frame decodes differently in the two settings of its pair")
SAME_EACH = (same_each, "every frame decodes the same in the two settings of its pair")


class Pick:
    """A behaviour that a test needs of frames of one set"""

    def __init__(self, test, set_name, decodes, behaviour, builds=(3, 2)):
        self.test = test
        self.set_name = set_name
        self.decodes = decodes
        self.want, self.what = behaviour
        self.builds = builds


# Frame of each stop set, as in stop_index of dv/tb/srg_tb_tests.svh
STOP_INDEX = {3: (2, 0, 0, 0, 0, 0, 0), 2: (1, 0, 0, 2, 2, 0, 0)}

XWIN_CODES = ("c256_z64", "c320_z32", "c480_z160", "c576_z96", "c960_z192", "c1088_l32", "c1536_z256",
              "c1792_z224", "r05_2048")


def stop_picks():
    picks = []
    for mem, index in STOP_INDEX.items():
        plain = "ftn080_m3"
        picks += [
            Pick("stops", "stop_i3_p1", [Decode(index[0], 2, 4, plain), Decode(index[0], 2, 3, plain)],
                 stop_at(1, 3), (mem,)),
            Pick("stops", "stop_i4_p1", [Decode(index[1], 2, 4, plain), Decode(index[1], 1, 4, plain)],
                 stop_at(1, 4), (mem,)),
            Pick("stops", "stop_i3_p2", [Decode(index[2], 2, 4, plain)], stop_at(2, 3), (mem,)),
            Pick("stops", "stop_i4_p2", [Decode(index[3], 2, 4, plain)], stop_at(2, 4), (mem,)),
            Pick("stops", "stop_i4_mid", [Decode(index[4], 4, 4, plain)], stop_at(2, 4), (mem,)),
            Pick("stops", "stop_i1_p2", [Decode(index[5], 4, 1, plain)], stop_at(2, 1), (mem,)),
            Pick("stops", "stop_i1_p4", [Decode(index[6], 4, 1, plain)], stop_at(4, 1), (mem,)),
        ]
    return picks


def all_picks():
    x = "xtaps_m3"
    plain = "ftn080_m3"
    rot = "ftn080_rot_m3"
    picks = stop_picks()
    picks += [
        Pick("early", "early_noisy", [Decode(0, 8, 4, plain)], at_least(3)),
        Pick("early", "early_noisy", [Decode(0, 8, 4, plain)], NEVER),
        Pick("early", "early_clean", [Decode(0, 8, 4, plain)], FIRST),
        Pick("abort", "abort", [Decode(i, 8, 4, "ftn070_m3") for i in (0, 1, 5, 6, 10)], NEVER),
        Pick("throughput", "tput", [Decode(i, 4, 2, "ftn070_m3") for i in range(5)], NEVER, (3,)),
        Pick("throughput-n16384", "tput_n16384", [Decode(i, 4, 2, "ftn070_m3") for i in range(12)], NEVER, (3,)),
        Pick("cancel_throughput", "xtput", [Decode(i, 4, 2, "ftn050_m3") for i in range(4)], NEVER, (3,)),
        Pick("pilot_throughput", "ptput", [Decode(i, 4, 2, "ftn070_m3", est=est_ctrl(3, 8)) for i in range(5)],
             NEVER, (3,)),
    ]
    for code in XWIN_CODES:
        picks.append(Pick("cancel_windows", "xwin_" + code, [Decode(0, 4, 2, x), Decode(1, 4, 1, x)],
                          at_least(3)))
    picks += [
        Pick("cancel_profiles", "xprof_c576_z96",
             [Decode(0, 4, 2, x), Decode(0, 3, 1, x, EXTRA_SPARSE), Decode(1, 4, 2, x, EXTRA_EDGE)],
             at_least(3)),
        Pick("cancel_profiles", "xprof_r05_2048",
             [Decode(0, 4, 1, x, EXTRA_EDGE), Decode(1, 4, 2, x), Decode(3, 4, 2, x, EXTRA_SPARSE)],
             at_least(3)),
        Pick("cancel_profiles", "xprof_c960_z192",
             [Decode(1, 4, 2, x, EXTRA_EDGE), Decode(2, 4, 2, x), Decode(0, 4, 2, x)], at_least(3)),
        Pick("cancel_profiles", "xearly_noisy", [Decode(0, 8, 4, x)], at_least(8)),
        Pick("cancel_abort", "xabort_r05_2048",
             [Decode(0, 8, 4, x), Decode(2, 8, 4, x), Decode(3, 8, 4, x, EXTRA_EDGE)], at_least(8)),
        Pick("cancel_abort", "xabort_r05_2048", [Decode(1, 4, 2, x, EXTRA_EDGE), Decode(5, 4, 2, x)],
             at_least(4)),
        Pick("cancel_abort", "xabort_c1536_z256", [Decode(0, 8, 4, x, EXTRA_EDGE)], at_least(8)),
        Pick("cancel_abort", "xabort_c1536_z256", [Decode(1, 4, 2, x)], at_least(4)),
        Pick("cancel_early", "xearly_noisy", [Decode(0, 8, 4, x)], NEVER),
        Pick("cancel_early", "xearly_mid", [Decode(i, 8, 4, x) for i in range(4)], MID_RUN),
        Pick("cancel_rails", "xrails_r05_2048",
             [Decode(0, 4, 2, x, scale=255), Decode(1, 4, 2, x, EXTRA_EDGE, scale=255)], at_least(3)),
        Pick("cancel_rails", "xrails_c640_z160",
             [Decode(0, 4, 2, x, EXTRA_EDGE, scale=255), Decode(1, 4, 2, x, scale=255)], at_least(3)),
        Pick("cancel_legacy", "xlegacy_r05_2048", [Decode(0, 4, 2, x, EXTRA_ZERO), Decode(1, 4, 2, plain)],
             at_least(3)),
        Pick("cancel_legacy", "xlegacy_c1536_z256", [Decode(0, 4, 1, x, EXTRA_ZERO)], at_least(3)),
        Pick("cancel_tap3", "xtap3_r05_2048",
             [Decode(i, 4, 2, isi) for i in (0, 1) for isi in ("xtaps_tap3_m3", x)], at_least(3), (2,)),
        Pick("cancel_tap3", "xtap3_r05_2048",
             [Decode(i, 4, 2, isi) for i in (0, 1) for isi in ("xtaps_tap3_m3", x)], SAME_EACH, (2,)),
        Pick("cancel_tap3", "xtap3_c1792_z224", [Decode(0, 4, 2, isi) for isi in ("xtaps_tap3_m3", x)],
             at_least(3), (2,)),
        Pick("pilot_modes", "pmode",
             [Decode(i, 4, 2, rot, x, est=est_ctrl(m, 2)) for i in (0, 1) for m in (2, 1)], DIFFERS_ONCE),
        Pick("pilot_modes", "pmode",
             [Decode(i, 4, 2, rot, est=est_ctrl(m, 2)) for i in (0, 1) for m in (3, 2)], DIFFERS_ONCE),
        Pick("pilot_cancel", "pcancel_r05_2048",
             [Decode(i, 6, 2, "ftn050_m3", EXTRA_ZERO, est=est_ctrl(3, 8)) for i in range(3)], at_least(3)),
        Pick("pilot_cancel", "pcancel_c1536_z256",
             [Decode(i, 6, 2, "ftn050_m3", EXTRA_ZERO, est=est_ctrl(3, 2)) for i in range(2)], at_least(3)),
        Pick("pilot_cancel", "pcancel_r05_2048",
             [Decode(i, 6, 2, "ftn050_m3", EXTRA_ZERO, est=est_ctrl(m, 8)) for i in range(3) for m in (3, 2)]
             + [Decode(i, 6, 2, "ftn050_m3", EXTRA_ZERO, est=est_ctrl(m, 2), set_name="pcancel_c1536_z256")
                for i in range(2) for m in (3, 2)],
             DIFFERS_ONCE),
        Pick("pilot_slots", "perr_plain",
             [d for i, a, mode in ((1, 0, 2), (3, 1, 3), (5, 2, 2))
              for d in (Decode(i, 2, 2, "ftn070_m3"),
                        Decode(i, 2, 2, "ftn070_m3", estimate_of=("perr_rot_p1", a, rot, est_ctrl(mode, 1))))],
             DIFFERS_EACH),
    ]
    return picks + xcode_picks() + psk8_picks()


# Outer passes and stops that the exchange code tests need of their sets
#
# The counts of ties and saturated values are checked by the tests alone,
# since the command line prints them only with --counts.
def xcode_picks():
    x = "xtaps_m3"
    pilot = {"r05_2048": est_ctrl(3, 8), "c512_z128": est_ctrl(3, 2)}
    picks = [
        Pick("xcode_ties", "xcode_ties", [Decode(i, 4, 1, "ftn070_m3") for i in range(2)], at_least(2)),
        Pick("xcode_saturated", "xcode_rails_r05_2048",
             [Decode(i, 4, 2, "ftn080_m3", scale=255) for i in range(2)], at_least(2)),
        Pick("xcode_saturated", "xcode_rails_c640_z160",
             [Decode(i, 4, 2, "ftn060_m3", scale=255) for i in range(2)], at_least(2)),
        Pick("xcode_windows", "xcode_win_r05_2048", [Decode(i, 6, 2, "ftn080_m3") for i in range(2)], MID_RUN),
        Pick("xcode_abort", "xcode_abort_r05_2048", [Decode(i, 8, 4, "ftn070_m3") for i in range(2)],
             at_least(8)),
        Pick("xcode_abort", "xcode_abort_r05_2048", [Decode(i, 4, 2, "ftn070_m3") for i in range(2, 5)],
             at_least(4)),
        Pick("xcode_abort", "xcode_abort_c512_z128", [Decode(i, 8, 4, x) for i in range(2)], at_least(8)),
        Pick("xcode_abort", "xcode_abort_c512_z128", [Decode(3, 4, 2, x)], at_least(4)),
    ]
    for code in ("r05_2048", "c256_z64", "c512_z128", "c480_z160"):
        picks.append(Pick("xcode_windows", "xcode_win_" + code, [Decode(i, 6, 2, "ftn080_m3") for i in range(2)],
                          at_least(3)))
    for code in ("c256_z64", "c512_z128", "r05_2048", "c1536_z256"):
        picks.append(Pick("xcode_cancel", "xcode_cancel_" + code, [Decode(i, 6, 2, x) for i in range(2)],
                          at_least(4)))
    for code, est in pilot.items():
        picks.append(Pick("xcode_pilot", "xcode_pilot_" + code,
                          [Decode(i, 6, 2, "ftn050_m3", EXTRA_ZERO, est=est) for i in range(2)], at_least(4)))
    return picks


# Outer passes, stops and settings that change the outcome, which the 8PSK
# tests of dv/tb/srg_tb_psk8.svh need of their sets. A set built with --8psk
# is decoded as 8PSK.
def psk8_picks():
    x = "xtaps_psk8_m3"
    plain = "ftn080_psk8_m3"
    picks = [
        Pick("psk8_cancel", "pcan_r05_2048",
             [Decode(i, 4, 2, x) for i in range(2)] + [Decode(i, 4, 1, x, EXTRA_EDGE) for i in range(2)],
             at_least(3)),
        Pick("psk8_cancel", "pcan_c416_z32", [Decode(i, 4, 2, x) for i in range(2)], at_least(3)),
        Pick("psk8_cancel", "pcan_ftn_r05_2048", [Decode(i, 4, 1 + i, plain) for i in range(2)], at_least(3)),
        Pick("psk8_cancel", "pcan_r05_2048",
             [d for i in range(2) for d in (Decode(i, 4, 2, x), Decode(i, 4, 2, x, EXTRA_ZERO))], DIFFERS_ONCE),
        Pick("psk8_throughput", "ptput8", [Decode(i, 4, 2, plain) for i in range(8)], NEVER, (3,)),
    ]

    # Frames of profile 2 in modes 2 and 1, and of profile 3 in modes 3 and 2, as psk8_pilot sends them
    groups = (("ppil_r05_2048", 2, (1,), (2,)), ("ppil_c416_z32", 8, (1,), (2,)), ("ppil_c256_z64", 1, (1,), (2,)))
    main = [Decode(i, 4, 2, plain, x, est=est_ctrl(m, periods), set_name=name)
            for name, periods, frames, _ in groups for i in frames for m in (2, 1)]
    every = [Decode(i, 4, 2, plain, EXTRA_ZERO, est=est_ctrl(m, periods), set_name=name)
             for name, periods, _, frames in groups for i in frames for m in (3, 2)]
    picks += [Pick("psk8_pilot", "ppil_r05_2048", main, DIFFERS_ONCE),
              Pick("psk8_pilot", "ppil_r05_2048", every, DIFFERS_ONCE)]
    return picks


# Frame sets of dv/tb/tests.mk, by name and ISI memory
def read_sets(path=TESTS_MK):
    sets = {}
    with open(path) as handle:
        text = handle.read()

    def add(name, mem, code, isi, ebn0, seed, frames, options):
        sets[(name, mem)] = dict(code=code, isi=isi, ebn0=ebn0, seed=int(seed), frames=int(frames),
                                 options=options.split(), mem=mem)

    for match in re.finditer(r"^\$\(call (tb_set|tb_set_mem),([^\n]*)\)$", text, re.M):
        fields = match.group(2).split(",")
        if match.group(1) == "tb_set_mem":
            add(*fields[:1], int(fields[6]), *fields[1:6], "")
            continue
        options = fields[6] if len(fields) > 6 else ""
        add(fields[0], 3, *fields[1:6], options)
        add(fields[0], 2, fields[1], isi_for(fields[2], 2), *fields[3:6], options)
    for match in re.finditer(r"^\$\(eval \$\(call tb_set_one,(\w+)_m2,([^\n]*)\)\)$", text, re.M):
        fields = match.group(2).split(",")
        add(match.group(1), 2, *fields[:6])

    # Take the N = 16,384 throughput set from its own rule
    count = re.search(r"^TB_N16384_COUNT\s*:=\s*(\d+)", text, re.M)
    rule = re.search(r"--code \$\(TB_CASES\)/(\w+)\.code .*?--isi \$\(TB_CASES\)/(\w+)\.isi[\s\\]*"
                     r"--ebn0 (\S+) --seed (\d+) --frames \$\(TB_N16384_COUNT\)", text, re.S)
    if count and rule:
        add("tput_n16384", 3, *rule.groups(), count.group(1), "")
    return sets


class Model:
    """Builds frames and decodes them with the model's command line"""

    def __init__(self, bin_dir, work):
        self.builder = os.path.join(bin_dir, "srg_frames")
        self.cli = os.path.join(bin_dir, "srg_model_cli")
        for tool in (self.builder, self.cli):
            if not os.access(tool, os.X_OK):
                sys.exit(f"pick_frames: {tool} missing, build it first")
        self.work = work
        self.built = {}

    def build(self, name, spec, seed=None):
        seed = spec["seed"] if seed is None else seed
        key = (name, spec["mem"], seed)
        if key in self.built:
            return self.built[key]
        prefix = os.path.join(self.work, f"{name}_m{spec['mem']}_s{seed}")
        subprocess.run([self.builder, "--code", case(spec["code"], "code"), "--gen", case(spec["code"], "gen"),
                        "--isi", case(spec["isi"], "isi"), "--ebn0", spec["ebn0"], "--seed", str(seed),
                        "--frames", str(spec["frames"]), "--mem", str(spec["mem"]), "--out", prefix]
                       + spec["options"], check=True, stdout=subprocess.DEVNULL)
        with open(prefix + ".sigma") as handle:
            sigma = next(int(line, 16) for line in handle if line.strip() and not line.startswith("//"))
        self.built[key] = (prefix, sigma)
        return prefix, sigma

    def isi_file(self, words, tag):
        path = os.path.join(self.work, f"isi_{tag}.isi")
        with open(path, "w") as handle:
            handle.write("".join(word + "\n" for word in words))
        return path

    def decode(self, code, isi, sym, sigma, outer, inner, mem, est, old, tag, psk8=False):
        desc = ((inner - 1) << 36) | ((outer - 1) << 32) | (sigma << 24)
        out = os.path.join(self.work, f"out_{tag}")
        command = [self.cli, "--code", case(code, "code"), "--isi", isi, "--sym", sym, "--desc", f"{desc:016x}",
                   "--mem", str(mem), "--out", out]
        if est:
            command += ["--est", f"{est:02x}"]
        if psk8:
            command.append("--8psk")
        if old:
            command.append("--store-6bit")
        subprocess.run(command, check=True)
        with open(out + ".stat") as handle:
            status = int(handle.read().strip(), 16)
        with open(out + ".bits") as handle:
            bits = handle.read()
        est_words = []
        if os.path.exists(out + ".est"):
            with open(out + ".est") as handle:
                est_words = handle.read().split()
            os.remove(out + ".est")
        return dict(stat=status, bits=bits, est=est_words, converged=(status >> 19) & 1,
                    outer=(status >> 20) & 0xF, inner=(status >> 24) & 0x7, unsat=(status >> 32) & 0x1FFF,
                    limit=outer)


def case(name, ext):
    return os.path.join(HERE, f"{name}.{ext}")


def isi_words(name):
    with open(case(name, "isi")) as handle:
        words = [line.strip() for line in handle if line.strip() and not line.startswith("//")]
    return words + ["00000000"] * (4 - len(words))


def run_decode(model, sets, set_name, mem, decode, seed, old, tag):
    if decode.set_name:
        set_name = decode.set_name
        seed = None
    spec = sets[(set_name, mem)]
    prefix, sigma = model.build(set_name, spec, seed)
    words = isi_words(isi_for(decode.isi, mem))
    if decode.extra:
        if isinstance(decode.extra, str):
            words[2:4] = isi_words(isi_for(decode.extra, mem))[2:4]
        else:
            words[2:4] = decode.extra
    if decode.estimate_of:
        source, frame, source_isi, source_est = decode.estimate_of
        source_prefix, source_sigma = model.build(source, sets[(source, mem)])
        source_result = model.decode(sets[(source, mem)]["code"], case(isi_for(source_isi, mem), "isi"),
                                     f"{source_prefix}_{frame}.sym", source_sigma, 2, 2, mem, source_est, old,
                                     tag + "_source", "--8psk" in sets[(source, mem)]["options"])
        words[0:2] = source_result["est"][0:2]
        if source_est & 3 == 3:
            words[2:4] = source_result["est"][2:4]
    isi = model.isi_file(words, tag)
    return model.decode(spec["code"], isi, f"{prefix}_{decode.frame}.sym", decode.scale or sigma, decode.outer,
                        decode.inner, mem, decode.est, old, tag, "--8psk" in spec["options"])


def summary(results):
    return ", ".join(f"{'C' if r['converged'] else 'N'}{r['outer']}.{r['inner']}" for r in results)


def check_pick(model, sets, pick, mem, seed=None, old_too=True):
    tag = f"{pick.set_name}_{mem}_{seed}_{id(pick)}"
    new = [run_decode(model, sets, pick.set_name, mem, d, seed, False, f"{tag}_{k}n")
           for k, d in enumerate(pick.decodes)]
    old = [run_decode(model, sets, pick.set_name, mem, d, seed, True, f"{tag}_{k}o")
           for k, d in enumerate(pick.decodes)] if old_too else None
    return new, old


def parse_args():
    parser = argparse.ArgumentParser(
        description="Decode the frames that the top-level tests picked for a behaviour, with the model's "
                    "command line as the tests send them, and report whether each still shows it. The "
                    "outcome is written C (converged) or N, then the outer pass and iteration of the stop. "
                    "With --search, try other seeds for one set. Build the two programs first with "
                    "make build/model/srg_model_cli build/model/srg_frames.",
        epilog="example: pick_frames.py --search xearly_mid --mem 2 --seeds 1 200")
    parser.add_argument("--sets", nargs="*", help="check only these sets")
    parser.add_argument("--tests", nargs="*", help="check only the picks of these tests")
    parser.add_argument("--search", metavar="SET", help="find the first seed for which every pick of SET holds")
    parser.add_argument("--mem", type=int, choices=(2, 3), help="only this build (default both)")
    parser.add_argument("--seeds", type=int, nargs=2, metavar=("FIRST", "LAST"), default=(1, 200))
    parser.add_argument("--bin", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--jobs", type=int, default=2)
    return parser.parse_args()


def check(args, model, sets):
    picks = [p for p in all_picks() if (not args.sets or p.set_name in args.sets)
             and (not args.tests or p.test in args.tests)]
    work = [(p, mem) for p in picks for mem in p.builds if args.mem in (None, mem)]
    if not work:
        sys.exit("pick_frames: no pick matches the options")
    lost = 0

    # Build every set first, so that no two decodes build one
    for pick, mem in work:
        model.build(pick.set_name, sets[(pick.set_name, mem)])
        for decode in pick.decodes:
            if decode.set_name:
                model.build(decode.set_name, sets[(decode.set_name, mem)])
            if decode.estimate_of:
                model.build(decode.estimate_of[0], sets[(decode.estimate_of[0], mem)])
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(check_pick, model, sets, p, mem) for p, mem in work]
        for (pick, mem), future in zip(work, futures):
            new, old = future.result()
            spec = sets[(pick.set_name, mem)]
            held_new = pick.want(new)
            held_old = pick.want(old)
            build = "full" if mem == 3 else "reduced"
            print(f"{pick.test}, {build}: {pick.set_name} (seed {spec['seed']}) {pick.what}")
            for decode, a, b in zip(pick.decodes, old, new):
                print(f"    {decode.describe(mem)}: 6-bit {summary([a])}, coded {summary([b])}")
            print(f"    6-bit storage {'holds' if held_old else 'does not hold'}, coded storage "
                  f"{'holds' if held_new else 'LOST'}")
            lost += not held_new
    print(f"pick_frames: {len(work)} picks checked, {lost} lost with coded storage")
    return 1 if lost else 0


def search(args, model, sets):
    work = [(p, mem) for p in all_picks() if p.set_name == args.search for mem in p.builds
            if args.mem in (None, mem)]
    if not work:
        sys.exit(f"pick_frames: no pick uses {args.search}")
    for seed in range(args.seeds[0], args.seeds[1] + 1):
        outcomes = [check_pick(model, sets, p, mem, seed, False)[0] for p, mem in work]
        held = all(p.want(o) for (p, _), o in zip(work, outcomes))
        print(f"seed {seed}: {'; '.join(summary(o) for o in outcomes)}: {'holds' if held else 'no'}")
        if held:
            builds = " and ".join("full" if m == 3 else "reduced" for m in sorted({m for _, m in work}, reverse=True))
            print(f"// {args.search}: seed {seed} in the {builds} build: "
                  + "; ".join(sorted({p.what for p, _ in work})))
            return 0
    print(f"// none found for {args.search} in seeds {args.seeds[0]} to {args.seeds[1]}")
    return 1


def main():
    args = parse_args()
    sets = read_sets()
    with tempfile.TemporaryDirectory() as work:
        model = Model(args.bin, work)
        if args.search:
            return search(args, model, sets)
        return check(args, model, sets)


if __name__ == "__main__":
    sys.exit(main())
