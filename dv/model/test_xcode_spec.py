#!/usr/bin/env python3
# Exchange codes of the model against the specification text

import ctypes
import math
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..")
ALGORITHM = os.path.join(ROOT, "doc", "algorithm.rst")
DEFS = os.path.join(ROOT, "rtl", "srg_defs.vh")
MODEL_HEADER = os.path.join(HERE, "srg_model.h")
TB_DIRECTIONS = os.path.join(HERE, "srg_xc_dir.svh")
LLR_MAX = 31
FROM_EQ = 0
FROM_DEC = 1
NAMES = ("LAMBDA_E", "LAMBDA_D")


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


def read_spec_table():
    """Rows of the table in the Exchange codes section of the algorithm guide."""
    with open(ALGORITHM) as handle:
        text = handle.read()
    section = text.split("\nExchange codes\n--------------\n", 1)[1].split("\n----", 1)[0]
    row = re.compile(r"^(\d+)\s+(\d+)\s+(\d+(?:-\d+)?)\s+(\d+)\s+(\d+(?:-\d+)?)\s+(\d+)\s*$")
    rows = [m.groups() for m in map(row.match, section.splitlines()) if m]

    def span(field):
        low, _, high = field.partition("-")
        return int(low), int(high or low)

    return [dict(q=int(r[0]), e=int(r[1]), e_span=span(r[2]), d=int(r[3]), d_span=span(r[4]),
                 soft=int(r[5])) for r in rows]


def read_defs_table(name):
    """Table of a define in srg_defs.vh, whose last entry is level 0."""
    with open(DEFS) as handle:
        text = handle.read()
    match = re.search(r"`define\s+SRG_%s\s+\{([^}]*)\}" % name, text)
    if not match:
        return None
    return [int(v.split("'d")[1]) for v in match.group(1).split(",")][::-1]


def read_directions(path, mark):
    """Values of SRG_XC_FROM_EQ and SRG_XC_FROM_DEC defined in a header."""
    found = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\s*%s(SRG_XC_FROM_(?:EQ|DEC))\s+(\d+)\s*$" % mark, line)
            if match:
                found[match.group(1)] = int(match.group(2))
    return found


def rule_code(levels, value):
    """Nearest magnitude, the lower index on a tie, the sign only off index 0."""
    magnitude = abs(value)
    index = min(range(len(levels)), key=lambda q: (abs(levels[q] - magnitude), q))
    return (len(levels) | index) if value < 0 and index else index


def rule_expand(levels, code):
    magnitude = levels[code % len(levels)]
    return -magnitude if code & len(levels) else magnitude


def soft(a):
    """T(a) of the cancellation, rounded half up."""
    return int(math.floor(16 * math.tanh(a / 4) + 0.5))


def load_model(path):
    model = ctypes.CDLL(path)
    for name in ("srg_xc_code", "srg_xc_expand", "srg_xc_store"):
        getattr(model, name).argtypes = [ctypes.c_int, ctypes.c_int]
        getattr(model, name).restype = ctypes.c_int
    model.srg_soft_value.argtypes = [ctypes.c_int]
    model.srg_soft_value.restype = ctypes.c_int
    model.srg_xc_table.argtypes = [ctypes.c_int]
    model.srg_xc_table.restype = ctypes.POINTER(ctypes.c_int)
    return model


def stats_type(levels):
    class Stats(ctypes.Structure):
        _fields_ = [("ties", ctypes.c_long * levels), ("saturated", ctypes.c_long),
                    ("codes", ctypes.c_long * (2 * levels))]
    return Stats


def main():
    if len(sys.argv) != 2:
        print("usage: test_xcode_spec.py LIBRARY")
        return 2
    tally = Tally()
    model = load_model(sys.argv[1])

    # Read the tables of the algorithm guide and of srg_defs.vh
    rows = read_spec_table()
    levels = len(rows)
    tally.check(levels == 16 and [r["q"] for r in rows] == list(range(levels)),
                "algorithm guide table has rows 0 to 15 (found %d rows)" % levels)
    if not rows:
        print("xcode_spec: FAILED, no table rows in %s" % ALGORITHM)
        return 1
    spec = ([r["e"] for r in rows], [r["d"] for r in rows])
    print("xcode_spec: %d rows read from the algorithm guide" % levels)
    for direction in (FROM_EQ, FROM_DEC):
        table = spec[direction]
        defs = read_defs_table(NAMES[direction])
        print("  %s %s" % (NAMES[direction], " ".join(map(str, table))))
        tally.check(defs == table, "SRG_%s of srg_defs.vh is the guide's table (%s)"
                    % (NAMES[direction], defs))
        tally.check(table[0] == 0 and all(b > a for a, b in zip(table, table[1:]))
                    and table[-1] <= LLR_MAX, "%s is zero first, rising and at most 31"
                    % NAMES[direction])
        model_table = [model.srg_xc_table(direction)[q] for q in range(levels)]
        tally.check(model_table == table, "model %s in force is the guide's (%s)"
                    % (NAMES[direction], model_table))

    # Check the testbench's direction names against the model's
    want = {"SRG_XC_FROM_EQ": FROM_EQ, "SRG_XC_FROM_DEC": FROM_DEC}
    model_dirs = read_directions(MODEL_HEADER, "#define\\s+")
    tb_dirs = read_directions(TB_DIRECTIONS, "`define\\s+")
    tally.check(model_dirs == want, "srg_model.h directions %s, want %s" % (model_dirs, want))
    tally.check(tb_dirs == want, "srg_xc_dir.svh directions %s, want %s" % (tb_dirs, want))
    print("  directions of srg_model.h and srg_xc_dir.svh checked")

    # Check the guide's magnitude spans against the rule
    for direction, key in ((FROM_EQ, "e_span"), (FROM_DEC, "d_span")):
        table = spec[direction]
        for magnitude in range(LLR_MAX + 1):
            q = rule_code(table, magnitude)
            low, high = rows[q][key]
            tally.check(low <= magnitude <= high, "%s: |v| = %d takes index %d by the rule, "
                        "outside the guide's span %d-%d" % (NAMES[direction], magnitude, q, low,
                                                            high))
    print("  magnitude spans of the guide checked against the rule")

    # Compare the model with the rule on every value and every code
    for direction in (FROM_EQ, FROM_DEC):
        table = spec[direction]
        bad = 0
        for value in range(-LLR_MAX, LLR_MAX + 1):
            want = rule_code(table, value)
            got = model.srg_xc_code(direction, value)
            stored = model.srg_xc_store(direction, value)
            bad += got != want or stored != rule_expand(table, want)
            tally.check(got == want, "%s: code of %d is %d, the rule gives %d"
                        % (NAMES[direction], value, got, want))
            tally.check(stored == rule_expand(table, want), "%s: stored value of %d is %d"
                        % (NAMES[direction], value, stored))
        for code in range(2 * levels):
            got = model.srg_xc_expand(direction, code)
            tally.check(got == rule_expand(table, code), "%s: expansion of code %d is %d"
                        % (NAMES[direction], code, got))
            bad += got != rule_expand(table, code)
        print("  %s: 63 values and %d codes compared, %d differ" % (NAMES[direction],
                                                                  2 * levels, bad))

    # Soft levels of the a-priori codes
    bad = 0
    for code in range(2 * levels):
        q = code % levels
        level = rows[q]["soft"]
        want = -level if code & levels else level
        got = model.srg_soft_value(model.srg_xc_expand(FROM_DEC, code))
        tally.check(level == soft(spec[FROM_DEC][q]), "guide's T(LAMBDA_D[%d]) is %d, "
                    "round(16 tanh(%d / 4)) is %d" % (q, level, spec[FROM_DEC][q],
                                                      soft(spec[FROM_DEC][q])))
        tally.check(got == want, "soft level of code %d is %d, the guide gives %d"
                    % (code, got, want))
        bad += got != want
    print("  soft levels of %d a-priori codes compared, %d differ" % (2 * levels, bad))

    # Count every value once in each direction
    stats = stats_type(levels)
    model.srg_xc_stats.argtypes = [ctypes.c_int]
    model.srg_xc_stats.restype = ctypes.POINTER(stats)
    model.srg_xc_stats_clear()
    for direction in (FROM_EQ, FROM_DEC):
        for value in range(-LLR_MAX, LLR_MAX + 1):
            model.srg_xc_store(direction, value)
    for direction in (FROM_EQ, FROM_DEC):
        table = spec[direction]
        counts = model.srg_xc_stats(direction).contents
        ties = [0] * levels
        for value in range(-LLR_MAX, LLR_MAX + 1):
            for q in range(1, levels):
                if 2 * abs(value) == table[q - 1] + table[q]:
                    ties[q] += 1
        codes = [0] * (2 * levels)
        for value in range(-LLR_MAX, LLR_MAX + 1):
            codes[rule_code(table, value)] += 1
        tally.check(list(counts.ties)[1:] == ties[1:], "%s: ties counted %s, halfway values %s"
                    % (NAMES[direction], list(counts.ties)[1:], ties[1:]))
        tally.check(counts.saturated == 2, "%s: values at +/-31 counted %d, want 2"
                    % (NAMES[direction], counts.saturated))
        tally.check(list(counts.codes) == codes, "%s: codes counted %s, want %s"
                    % (NAMES[direction], list(counts.codes), codes))
        print("  %s: %d halfway values and 2 values at +/-31 counted" % (NAMES[direction],
                                                                        sum(ties)))
    model.srg_xc_stats_clear()

    print("xcode_spec: %d checks passed, %d failed" % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
