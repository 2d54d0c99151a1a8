#!/usr/bin/env python3
"""Coverage report of the RTL from the Verilator runs"""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir))

from known_issues import KnownIssues  # noqa: E402


def fail(message):
    print(f"coverage: FAIL: {message}")
    return 1


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--known", required=True)
    return parser.parse_args()


def check_runs(runs, tests):
    """Return the coverage files of the runs by test and the list of problems"""
    files = {}
    problems = []
    for test in tests:
        result_path = os.path.join(runs, test, "result")
        data_path = os.path.join(runs, test, "coverage.dat")
        if not os.path.isfile(result_path):
            problems.append(f"{test}: no result (not run or build failed)")
            continue
        with open(result_path) as handle:
            verdict = handle.read().strip()
        print(f"  {test:28s} {verdict}")
        if not verdict.startswith("pass"):
            problems.append(f"{test}: {verdict}")
        if not os.path.isfile(data_path) or os.path.getsize(data_path) == 0:
            problems.append(f"{test}: coverage.dat missing")
        else:
            files[test] = data_path
    return files, problems


def parse_points(path):
    """Read a coverage.dat into a list of (fields, count)"""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="surrogateescape") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line: {text[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "page"):
                if key not in fields:
                    raise ValueError(f"{path}:{number}: point without '{key}'")
            points.append((fields, int(match.group(2))))
    return points


def cover_by_test(data_files, cover_file):
    """Hits of each cover point by test, leaving out the tests that missed it"""
    by_test = defaultdict(dict)
    for test, path in data_files.items():
        for fields, count in parse_points(path):
            if not fields["page"].startswith("v_user") or os.path.normpath(fields["f"]) != cover_file:
                continue
            name = fields.get("o", "")
            by_test[name][test] = by_test[name].get(test, 0) + count
    for name in by_test:
        by_test[name] = {test: count for test, count in by_test[name].items() if count > 0}
    return by_test


def span_lines(fields):
    """Source lines that a line point stands for"""
    lines = set()
    span = fields.get("S") or fields["l"]
    for part in span.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, rtl):
    """Exclusions as a list of (file, first, last, reason), with the problems"""
    exclusions = []
    problems = []
    if not os.path.isfile(path):
        return exclusions, [f"exclusion file {path} missing"]
    pattern = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"{path}:{number}: not FILE:LINE[-LINE] REASON")
                continue
            name, first, last, reason = match.groups()
            if name not in rtl:
                problems.append(f"{path}:{number}: {name} is not a measured RTL file")
                continue
            exclusions.append((name, int(first), int(last or first), reason))
    return exclusions, problems


def read_known_points(path):
    """Missed cover points listed as known issues, as a map from name to reason"""
    issues = KnownIssues(path)
    if not issues.exists:
        return {}, [f"known issue file {path} missing"]
    return issues.cover_points, issues.cover_problems


def ranges(lines):
    """Compress sorted line numbers into 'a-b' ranges"""
    out = []
    lines = sorted(lines)
    start = previous = None
    for line in lines:
        if start is None:
            start = previous = line
        elif line == previous + 1:
            previous = line
        else:
            out.append(f"{start}" if start == previous else f"{start}-{previous}")
            start = previous = line
    if start is not None:
        out.append(f"{start}" if start == previous else f"{start}-{previous}")
    return out


def main():
    args = parse_args()
    status = 0
    rtl = [os.path.normpath(path) for path in args.rtl]

    # Check the runs
    print(f"coverage: {len(args.tests)} tests")
    data_files, problems = check_runs(args.runs, args.tests)
    for problem in problems:
        status |= fail(problem)
    if not data_files:
        return fail("no coverage files to merge")

    # Merge and annotate
    merged = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    print(f"coverage: merging {len(data_files)} files into {merged}")
    result = subprocess.run(["verilator_coverage", "--write", merged] + list(data_files.values()))
    if result.returncode != 0 or not os.path.isfile(merged):
        return fail("verilator_coverage --write failed")
    print(f"coverage: annotating into {annotated}")
    result = subprocess.run(["verilator_coverage", "--annotate", annotated, merged],
                            stdout=subprocess.DEVNULL)
    if result.returncode != 0:
        status |= fail("verilator_coverage --annotate failed")

    try:
        points = parse_points(merged)
    except ValueError as error:
        return fail(str(error))

    exclusions, problems = read_exclusions(args.exclude, rtl)
    for problem in problems:
        status |= fail(problem)

    # Sort the points by file and kind
    #
    # Every line and branch point marks the lines of its span. Branch points
    # are the if and else arms and the case arms. A point counts once for all
    # instances of its module, hit when any instance in any test reached it.
    line_hits = defaultdict(lambda: defaultdict(int))
    branch_hits = defaultdict(lambda: defaultdict(int))
    user_hits = {}
    cover_file = os.path.normpath(args.cover)
    for fields, count in points:
        name = os.path.normpath(fields["f"])
        page = fields["page"]
        comment = fields.get("o", "")
        if page.startswith("v_user"):
            if name == cover_file:
                user_hits[comment] = user_hits.get(comment, 0) + count
            continue
        if name not in rtl:
            continue
        if not page.startswith(("v_line", "v_branch")):
            status |= fail(f"{name}:{fields['l']}: point of unknown kind {page}")
            continue
        for line in span_lines(fields):
            line_hits[name][line] += count
        if page.startswith("v_branch") or comment == "case":
            key = (int(fields["l"]), int(fields.get("n", 0)), comment, fields.get("S", ""))
            branch_hits[name][key] += count

    # Drop the excluded lines and the arms that lie on them. An entry that a
    # test reaches, or whose lines have no point, fails.
    excluded_lines = 0
    excluded_branches = 0
    for name, first, last, reason in exclusions:
        where = f"{name}:{first}" if first == last else f"{name}:{first}-{last}"
        lines = set(range(first, last + 1))
        found = False
        for line in sorted(lines & set(line_hits[name])):
            found = True
            if line_hits[name].pop(line) > 0:
                status |= fail(f"exclusion {where} reached at line {line} ({reason})")
            excluded_lines += 1
        for key in list(branch_hits[name]):
            if span_lines({"l": str(key[0]), "S": key[3]}) & lines:
                found = True
                if branch_hits[name].pop(key) > 0:
                    status |= fail(f"exclusion {where} reached at the {key[2]} arm of line {key[0]}")
                excluded_branches += 1
        if not found:
            status |= fail(f"exclusion {where} has no coverage point")

    # Table
    print()
    print(f"{'file':28s} {'lines':>15s} {'branches':>15s}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    uncovered = []
    for name in rtl:
        lines = line_hits.get(name, {})
        branches = branch_hits.get(name, {})
        lines_hit = sum(1 for count in lines.values() if count > 0)
        branches_hit = sum(1 for count in branches.values() if count > 0)
        total_lines[0] += lines_hit
        total_lines[1] += len(lines)
        total_branches[0] += branches_hit
        total_branches[1] += len(branches)

        def cell(hit, total):
            if total == 0:
                return f"{'no points':>15s}"
            return f"{hit:5d}/{total:<5d} {100.0 * hit / total:3.0f}%"

        print(f"{os.path.basename(name):28s} {cell(lines_hit, len(lines))} {cell(branches_hit, len(branches))}")
        missed_lines = [line for line, count in lines.items() if count == 0]
        missed_branches = sorted(key for key, count in branches.items() if count == 0)
        if missed_lines or missed_branches:
            uncovered.append(f"{name}")
            if missed_lines:
                uncovered.append(f"  lines: {', '.join(ranges(missed_lines))}")
            for line, column, comment, span in missed_branches:
                uncovered.append(f"  {comment} arm at {line}:{column}, lines {span}")

    line_percent = 100.0 * total_lines[0] / total_lines[1] if total_lines[1] else 0.0
    branch_percent = 100.0 * total_branches[0] / total_branches[1] if total_branches[1] else 0.0
    print(f"{'total':28s} {total_lines[0]:5d}/{total_lines[1]:<5d} {line_percent:3.1f}%"
          f" {total_branches[0]:5d}/{total_branches[1]:<5d} {branch_percent:3.1f}%")
    print(f"excluded: {excluded_lines} lines and {excluded_branches} branch points"
          f" from {args.exclude}")

    uncovered_path = os.path.join(args.out, "uncovered.txt")
    with open(uncovered_path, "w") as handle:
        handle.write("\n".join(uncovered) + "\n")
    print(f"uncovered lines and branches: {uncovered_path}")

    # Cover points
    #
    # A missed point fails unless dv/known_issues.txt lists it with its
    # reason. A listed point that is hit is reported, and one that does not
    # exist fails, so a renamed point cannot hide.
    print()
    known, problems = read_known_points(args.known)
    for problem in problems:
        status |= fail(problem)
    if not user_hits:
        status |= fail("no cover points in the merged data")
    missed = []
    for name in sorted(user_hits):
        note = ""
        if name in known:
            note = "  listed as a known issue" + (", but hit" if user_hits[name] else f": {known[name]}")
        print(f"  {name:36s} {user_hits[name]}{note}")
        if user_hits[name] == 0:
            missed.append(name)
    print(f"cover points: {len(user_hits) - len(missed)} of {len(user_hits)} hit")
    try:
        by_test = cover_by_test(data_files, cover_file)
    except ValueError as error:
        status |= fail(str(error))
        by_test = {}
    by_test_path = os.path.join(args.out, "cover_tests.txt")
    with open(by_test_path, "w") as handle:
        for name in sorted(user_hits):
            tests = by_test.get(name, {})
            hits = ", ".join(f"{test} {tests[test]}" for test in sorted(tests, key=lambda test: -tests[test]))
            handle.write(f"{name} {user_hits[name]}: {hits or 'no test'}\n")
    print(f"tests that hit each cover point: {by_test_path}")
    for name in missed:
        if name in known:
            print(f"cover point {name} missed, known issue: {known[name]}")
        else:
            status |= fail(f"cover point {name} missed and not listed in {args.known}")
    for name in sorted(set(known) - set(user_hits)):
        status |= fail(f"{args.known} lists cover point {name}, which does not exist")

    # Thresholds
    print()
    if line_percent < args.min:
        status |= fail(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        status |= fail(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    print("coverage: FAILED" if status else "coverage: passed")
    return status


if __name__ == "__main__":
    sys.exit(main())
