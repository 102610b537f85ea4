#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

COVER_MODULE = "apz_cov_scppm"
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage FAIL: {message}")
    sys.exit(1)


def parse_exclusions(path):
    """file:first[-last] and a reason, one a line"""
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(rtl/[\w.]+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
            if not match:
                fail(f"{path}:{number}: not 'rtl/FILE:LINE[-LINE] reason'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append({"file": match.group(1), "first": first, "last": last,
                          "reason": match.group(4), "where": f"{path}:{number}", "used": 0})
    return rules


def read_points(path):
    """points of the merged data, the instances of a point summed"""
    points = collections.defaultdict(int)
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if text.startswith("#") or not text:
                continue
            match = RECORD.match(text)
            if not match:
                fail(f"{path}: unparsed line {text[:80]!r}")
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
            file_name = os.path.relpath(fields.get("f", ""))
            key = (file_name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                   fields.get("o", ""), fields.get("S", fields.get("l", "0")),
                   fields.get("page", ""))
            hier = fields.get("h", "")
            if fields.get("t") == "user":
                key = key + (hier.rsplit(".", 1)[-1],)
            points[key] += int(match.group(2))
    return points


def span_lines(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def excluded(rules, file_name, line):
    for rule in rules:
        if rule["file"] == file_name and rule["first"] <= line <= rule["last"]:
            return rule
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-target", type=float, required=True)
    parser.add_argument("--branch-target", type=float, required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", default="",
                        help="count only the cover points whose names start with this prefix, "
                             "without the line and branch figures")
    args = parser.parse_args()

    # every simulated test must have left its data
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    missing = []
    for test in args.tests.split():
        if not any(os.path.basename(f) == f"{test}.dat" or os.path.basename(f).startswith(f"{test}.")
                   for f in files):
            missing.append(test)
    if missing:
        fail(f"no coverage data from {' '.join(missing)}")
    # a check of some points counts the runs of its own tests only
    if args.only:
        files = [f for f in files if any(os.path.basename(f) == f"{test}.dat" or
                                         os.path.basename(f).startswith(f"{test}.")
                                         for test in args.tests.split())]

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        fail(f"verilator_coverage --write failed: {result.stderr.strip()[:400]}")
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], capture_output=True, text=True)

    points = read_points(merged)
    rules = parse_exclusions(args.exclusions)
    problems = []

    # lines: a line of the design is hit when a line point that spans it is hit
    line_hits = {}
    # branches: every arm of an if, case or conditional operator
    arms = {}
    cover_points = {}
    for key, count in points.items():
        file_name, line, column, kind, comment, span = key[:6]
        # a parameterized module's page carries its parameter values after two underscores
        if kind == "user" and re.fullmatch(rf"v_user/{COVER_MODULE}(__\w+)?", key[6]):
            if key[7].startswith(args.only):
                cover_points[key[7]] = cover_points.get(key[7], 0) + count
            continue
        if args.only or not file_name.startswith("rtl/"):
            continue
        if kind == "line":
            for number in span_lines(span):
                rule = excluded(rules, file_name, number)
                if rule:
                    rule["used"] += 1
                    if count:
                        problems.append(f"{rule['where']}: excluded line {file_name}:{number} is hit")
                    continue
                line_hits[(file_name, number)] = line_hits.get((file_name, number), 0) + count
        if kind == "branch" or (kind == "line" and comment != "block"):
            rule = excluded(rules, file_name, line)
            if rule:
                rule["used"] += 1
                continue
            arm = (file_name, line, column, comment, span)
            arms[arm] = arms.get(arm, 0) + count

    for rule in rules:
        if not rule["used"] and not args.only:
            problems.append(f"{rule['where']}: exclusion of {rule['file']}:{rule['first']} matches no point")

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, _), count in line_hits.items():
        per_file[file_name][0] += 1
        per_file[file_name][1] += count > 0
    for (file_name, *_), count in arms.items():
        per_file[file_name][2] += 1
        per_file[file_name][3] += count > 0
    lines_total = sum(v[0] for v in per_file.values())
    lines_hit = sum(v[1] for v in per_file.values())
    arms_total = sum(v[2] for v in per_file.values())
    arms_hit = sum(v[3] for v in per_file.values())
    if not args.only and (not lines_total or not arms_total):
        fail("no line or branch points of rtl/ in the data")
    line_pct = 100.0 * lines_hit / lines_total if lines_total else 0.0
    branch_pct = 100.0 * arms_hit / arms_total if arms_total else 0.0

    report = []
    report.append(f"data files: {len(files)}")
    report.append(f"{'file':34} {'lines':>15} {'branches':>15}")
    for file_name in sorted(per_file):
        total, hit, branch_total, branch_hit = per_file[file_name]
        line_text = f"{hit}/{total}"
        branch_text = f"{branch_hit}/{branch_total}"
        report.append(f"{file_name:34} {line_text:>15} {branch_text:>15}")
    report.append("")
    report.append("cover points of the test plan:")
    if not cover_points:
        problems.append("no cover points in the data")
    for name in sorted(cover_points):
        state = "hit" if cover_points[name] else "NOT HIT"
        report.append(f"  {name:40} {cover_points[name]:>10}  {state}")
    unhit = sorted(n for n, c in cover_points.items() if not c)
    report.append(f"cover points hit: {len(cover_points) - len(unhit)} of {len(cover_points)}")
    if unhit:
        report.append(f"cover points not hit: {' '.join(unhit)}")
        problems.append(f"cover points not hit: {' '.join(unhit)}")

    # every cover property of the plan must appear in the data
    with open(args.points) as handle:
        declared = set(re.findall(r"^\s*(cp_\w+)\s*:", handle.read(), re.M))
    declared = {name for name in declared if name.startswith(args.only)}
    if not declared:
        problems.append(f"{args.points}: no cover properties found")
    absent = sorted(declared - set(cover_points))
    if absent:
        problems.append(f"cover points with no data: {' '.join(absent)}")
    report.append("")
    report.append("uncovered lines:")
    for (file_name, number) in sorted(k for k, c in line_hits.items() if not c):
        report.append(f"  {file_name}:{number}")
    report.append("uncovered branch arms:")
    for (file_name, line, column, comment, span) in sorted(k for k, c in arms.items() if not c):
        report.append(f"  {file_name}:{line} {comment}")
    report.append("")
    if not args.only:
        report.append(f"exclusions: {len(rules)}")
        report.append(f"line coverage: {lines_hit}/{lines_total} = {line_pct:.1f}% (target {args.line_target:g}%)")
        report.append(f"branch coverage: {arms_hit}/{arms_total} = {branch_pct:.1f}% (target {args.branch_target:g}%)")
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")

    # the summary and the failures on the console, the rest in the report file
    for text in report:
        if text.startswith(("cover points", "  cp_", "exclusions", "line coverage", "branch coverage")):
            print(text)
    print(f"report: {os.path.join(args.out, 'report.txt')}")
    for text in problems:
        print(f"coverage FAIL: {text}")
    status = 1 if problems else 0
    if args.only:
        sys.exit(status)
    if line_pct < args.line_target:
        print(f"coverage FAIL: line coverage {line_pct:.1f}% below {args.line_target:g}%")
        status = 1
    if branch_pct < args.branch_target:
        print(f"coverage FAIL: branch coverage {branch_pct:.1f}% below {args.branch_target:g}%")
        status = 1
    sys.exit(status)


if __name__ == "__main__":
    main()
