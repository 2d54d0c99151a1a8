#!/usr/bin/env python3
# Stop iteration search

import argparse
import os
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))


def parse_args():
    parser = argparse.ArgumentParser(
        description="Decode the frame builder's frames with the model's command line and print the "
                    "first frames that converge at each wanted iteration and pass. Build the two "
                    "programs first with make build/model/srg_model_cli build/model/srg_frames.",
        epilog="example: find_stops.py --code r05_2048 --isi ftn080_m3 --mem 3 --ebn0 1.5 2.5 "
               "--seeds 1 40 --outer 2 --want 3:1 4:1 3:2 4:2")
    parser.add_argument("--code", required=True)
    parser.add_argument("--isi", required=True)
    parser.add_argument("--mem", type=int, choices=(2, 3), default=3)
    parser.add_argument("--ebn0", type=float, nargs="+", required=True)
    parser.add_argument("--seeds", type=int, nargs=2, metavar=("FIRST", "LAST"), required=True)
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--outer", type=int, default=4)
    parser.add_argument("--inner", type=int, default=4)
    parser.add_argument("--want", nargs="+", required=True,
                        help="INNER:OUTER pairs, OUTER 0 for any pass")
    parser.add_argument("--bin", default=os.path.join(ROOT, "build", "model"))
    return parser.parse_args()


def read_sigma(path):
    with open(path) as handle:
        for line in handle:
            if not line.startswith("//") and line.strip():
                return int(line.strip(), 16)
    raise ValueError(f"no noise scale in {path}")


def main():
    args = parse_args()
    builder = os.path.join(args.bin, "srg_frames")
    model = os.path.join(args.bin, "srg_model_cli")
    for tool in (builder, model):
        if not os.access(tool, os.X_OK):
            sys.exit(f"find_stops: {tool} missing, build it first")
    code = os.path.join(HERE, args.code + ".code")
    gen = os.path.join(HERE, args.code + ".gen")
    isi = os.path.join(HERE, args.isi + ".isi")

    wanted = {}
    for item in args.want:
        inner, _, outer = item.partition(":")
        wanted[(int(inner), int(outer or 0))] = None

    # Decode every frame and keep the first of each wanted stop
    with tempfile.TemporaryDirectory() as work:
        for ebn0 in args.ebn0:
            for seed in range(args.seeds[0], args.seeds[1] + 1):
                if all(found is not None for found in wanted.values()):
                    break
                prefix = os.path.join(work, "set")
                subprocess.run([builder, "--code", code, "--gen", gen, "--isi", isi,
                                "--ebn0", str(ebn0), "--seed", str(seed),
                                "--frames", str(args.frames), "--mem", str(args.mem),
                                "--out", prefix], check=True, stdout=subprocess.DEVNULL)
                sigma = read_sigma(prefix + ".sigma")
                desc = ((args.inner - 1) << 36) | ((args.outer - 1) << 32) | (sigma << 24)
                for frame in range(args.frames):
                    subprocess.run([model, "--code", code, "--isi", isi,
                                          "--sym", f"{prefix}_{frame}.sym", "--desc",
                                          f"{desc:016x}", "--mem", str(args.mem),
                                          "--out", prefix], check=True)
                    with open(prefix + ".stat") as handle:
                        status = int(handle.read().strip(), 16)
                    converged = (status >> 19) & 1
                    outer = (status >> 20) & 0xF
                    inner = (status >> 24) & 0x7
                    unsat = (status >> 32) & 0x1FFF
                    print(f"ebn0 {ebn0} seed {seed} frame {frame}: sigma {sigma}, converged {converged},"
                          f" outer {outer}, inner {inner}, unsat {unsat}")
                    if not converged:
                        continue
                    for key in ((inner, outer), (inner, 0)):
                        if key in wanted and wanted[key] is None:
                            wanted[key] = (ebn0, seed, frame, status)

    # Print the chosen frames
    print()
    missing = 0
    for (inner, outer), found in sorted(wanted.items()):
        where = f"pass {outer}" if outer else "any pass"
        if found is None:
            print(f"// none found: stop at iteration {inner}, {where}")
            missing += 1
            continue
        ebn0, seed, frame, status = found
        print(f"// stop at iteration {inner}, {where}: Eb/N0 {ebn0}, seed {seed}, frame {frame},"
              f" status {status:016x} at {args.outer} by {args.inner}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
