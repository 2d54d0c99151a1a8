#!/usr/bin/env python3
# Exchange code stimulus search

import argparse
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
DIRECTIONS = ("E", "D")
SATURATED = 31


def parse_args():
    parser = argparse.ArgumentParser(
        description="Build frames with the frame builder, decode them with the model's command line "
                    "and print the first seed whose set shows the wanted exchange behaviour on every "
                    "build asked for. Build the two programs first with make build/model/srg_model_cli "
                    "build/tb/srg_frames.",
        epilog="example: find_xcode.py --code r05_2048 --isi ftn080 --ebn0 6 --seeds 601 620 "
               "--outer 4 --inner 1 --saturated E --saturated D")
    parser.add_argument("--code", required=True)
    parser.add_argument("--isi", required=True, help="tap set without the _m2 or _m3 suffix")
    parser.add_argument("--mem", type=int, nargs="+", choices=(2, 3), default=[3, 2])
    parser.add_argument("--ebn0", type=float, nargs="+", required=True)
    parser.add_argument("--seeds", type=int, nargs=2, metavar=("FIRST", "LAST"), required=True)
    parser.add_argument("--frames", type=int, default=2)
    parser.add_argument("--outer", type=int, default=4)
    parser.add_argument("--inner", type=int, default=2)
    parser.add_argument("--scale", type=int, help="noise scale instead of the builder's")
    parser.add_argument("--est", help="ISI_EST value in hex, for frames with a preamble")
    parser.add_argument("--no-extra", action="store_true", help="decode without the extra taps of the set")
    parser.add_argument("--build-option", action="append", default=[],
                        help="option for the frame builder, such as --rails or '--preamble 8'")
    parser.add_argument("--min-passes", type=int, default=1, help="outer passes every frame must run")
    parser.add_argument("--converged", action="store_true", help="some frame of each build must converge")
    parser.add_argument("--saturated", action="append", default=[], choices=DIRECTIONS,
                        help="the set writes +/-31 and both signs of the top level in this direction")
    parser.add_argument("--saturated-every", action="append", default=[], choices=DIRECTIONS,
                        help="every frame writes +/-31 in this direction")
    parser.add_argument("--ties", action="store_true",
                        help="the set writes a value on every tie of both tables of rtl/srg_defs.vh")
    parser.add_argument("--bin", default=os.path.join(ROOT, "build"))
    return parser.parse_args()


def read_sigma(path):
    with open(path) as handle:
        for line in handle:
            if not line.startswith("//") and line.strip():
                return int(line.strip(), 16)
    raise ValueError(f"no noise scale in {path}")


# Read the level tables of the RTL, lowest level first
def read_tables():
    text = open(os.path.join(ROOT, "rtl", "srg_defs.vh")).read()
    tables = {}
    for direction in DIRECTIONS:
        match = re.search(r"`define\s+SRG_LAMBDA_" + direction + r"\s+\{([^}]*)\}", text)
        if not match:
            sys.exit(f"find_xcode: no SRG_LAMBDA_{direction} in rtl/srg_defs.vh")
        levels = [int(item.split("'d")[1]) for item in match.group(1).split(",")]
        tables[direction] = levels[::-1]
    return tables


def read_counts(path):
    counts = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            ties = words.index("ties")
            codes = words.index("codes")
            counts[words[0]] = {"saturated": int(words[2]),
                                "ties": [0] + [int(word) for word in words[ties + 1:codes]],
                                "codes": [int(word) for word in words[codes + 1:]]}
    if set(counts) != set(DIRECTIONS):
        raise ValueError(f"{path} does not hold both directions")
    return counts


def add_counts(total, counts):
    for direction in DIRECTIONS:
        mine = total.setdefault(direction, {"saturated": 0, "ties": [0] * len(counts[direction]["ties"]),
                                            "codes": [0] * len(counts[direction]["codes"])})
        mine["saturated"] += counts[direction]["saturated"]
        mine["ties"] = [a + b for a, b in zip(mine["ties"], counts[direction]["ties"])]
        mine["codes"] = [a + b for a, b in zip(mine["codes"], counts[direction]["codes"])]


# Decode the frames of one seed on one build and judge the set
def try_set(args, tables, builder, model, work, ebn0, seed, mem):
    code = os.path.join(HERE, args.code + ".code")
    gen = os.path.join(HERE, args.code + ".gen")
    isi = os.path.join(HERE, f"{args.isi}_m{mem}.isi")
    prefix = os.path.join(work, "set")
    options = [word for option in args.build_option for word in option.split()]
    subprocess.run([builder, "--code", code, "--gen", gen, "--isi", isi, "--ebn0", str(ebn0),
                    "--seed", str(seed), "--frames", str(args.frames), "--mem", str(mem),
                    "--out", prefix] + options, check=True, stdout=subprocess.DEVNULL)
    sigma = args.scale if args.scale is not None else read_sigma(prefix + ".sigma")
    desc = ((args.inner - 1) << 36) | ((args.outer - 1) << 32) | (sigma << 24)
    failures = []
    converged_any = False
    total = {}
    for frame in range(args.frames):
        command = [model, "--code", code, "--isi", isi, "--sym", f"{prefix}_{frame}.sym",
                   "--desc", f"{desc:016x}", "--mem", str(mem), "--out", prefix, "--counts"]
        if args.est:
            command += ["--est", args.est]
        if args.no_extra:
            command.append("--no-extra")
        subprocess.run(command, check=True)
        with open(prefix + ".stat") as handle:
            status = int(handle.read().strip(), 16)
        counts = read_counts(prefix + ".xc")
        add_counts(total, counts)
        converged = (status >> 19) & 1
        outer = (status >> 20) & 0xF
        converged_any = converged_any or converged
        print(f"m{mem} ebn0 {ebn0} seed {seed} frame {frame}: sigma {sigma}, converged {converged}, outer {outer}, "
              + "; ".join(f"{d} saturated {counts[d]['saturated']} ties {counts[d]['ties'][1:]}"
                          for d in DIRECTIONS))
        if outer < args.min_passes:
            failures.append(f"frame {frame} runs {outer} passes")
        for direction in args.saturated_every:
            if counts[direction]["saturated"] == 0:
                failures.append(f"frame {frame} writes no {direction} value at +/-{SATURATED}")

    # Judge the whole set
    if args.converged and not converged_any:
        failures.append("no frame converges")
    for direction in args.saturated:
        mine = total[direction]
        top = len(tables[direction]) - 1
        if mine["saturated"] == 0 or mine["codes"][top] == 0 or mine["codes"][len(tables[direction]) + top] == 0:
            failures.append(f"no {direction} value at +/-{SATURATED} or top level of one sign missing")
    if args.ties:
        for direction in DIRECTIONS:
            levels = tables[direction]
            for q in range(1, len(levels)):
                if (levels[q - 1] + levels[q]) % 2 == 0 and total[direction]["ties"][q] == 0:
                    failures.append(f"no {direction} value on the tie between {levels[q - 1]} and {levels[q]}")
    return failures


def main():
    args = parse_args()
    builder = os.path.join(args.bin, "tb", "srg_frames")
    model = os.path.join(args.bin, "model", "srg_model_cli")
    for tool in (builder, model):
        if not os.access(tool, os.X_OK):
            sys.exit(f"find_xcode: {tool} missing, build it first")
    tables = read_tables()
    print(f"find_xcode: tables E {tables['E']}, D {tables['D']}")

    # Take the first seed that passes on every build
    with tempfile.TemporaryDirectory() as work:
        for ebn0 in args.ebn0:
            for seed in range(args.seeds[0], args.seeds[1] + 1):
                failures = []
                for mem in args.mem:
                    failures += [f"m{mem}: {text}" for text in try_set(args, tables, builder, model, work,
                                                                        ebn0, seed, mem)]
                    if failures:
                        break
                if not failures:
                    print(f"// pick: {args.code} on {args.isi}, Eb/N0 {ebn0}, seed {seed}, {args.frames} frames"
                          f" at {args.outer} by {args.inner}")
                    return 0
                print(f"find_xcode: ebn0 {ebn0} seed {seed} rejected: {failures[0]}")
    print("// none found")
    return 1


if __name__ == "__main__":
    sys.exit(main())
