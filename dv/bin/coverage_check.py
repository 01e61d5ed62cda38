#!/usr/bin/env python3
# =============================================================================
# coverage_check.py: line, branch and cover point limits of one build
# =============================================================================
"""Check the merged Verilator coverage of one build against the limits.

Only the runs that passed count. The runner's manifest gives the outcome
and data file of every run, and with --passing this script prints the data
files of the passing runs of one build, which make coverage merges. The
check then requires that the merged file was written from exactly those
files, that the manifest holds every test of the test lists for the build
and no other, and that no run failed. A known failure is printed, and its
data, if any, is left out.

Only points in rtl/ count. A source line is hit when any line point that
holds it has a count above zero in any instance, and a branch (one arm of an
if or a case, at one place in the source) is hit when its count summed over
the instances is above zero. Lines and branches on the exclusion list are
left out of both sums. Every excluded line must hold a coverage point of
the build and match the pattern of its entry, and the lines just before and
after the range must not match it, so that a range that has moved with an
edit fails. Every cover point of the test plan must be hit, and a cover
property of the RTL that the plan does not list fails the check as well.

A shortfall on the known-issues list, as "cover BUILD MODULE.NAME" or
"coverage BUILD lines" (or branches), is printed with its reason and does
not fail the check, as a failing test on that list does not.
"""

import argparse
import collections
import os
import re
import sys

from run_tests import read_list

POINT = re.compile(r"^C '(.*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"
PLAN_TITLE = "Cover points"


def fail(message):
    sys.exit(f"coverage: {message}")


def read_points(path):
    if not os.path.exists(path):
        fail(f"missing coverage file {path}")
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number}: cannot parse: {line[:120]}")
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            key, sep, value = item.partition("\002")
            if not sep:
                fail(f"{path}:{number}: cannot parse field {item!r}")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                fail(f"{path}:{number}: point without field {key}")
        points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path}: no coverage points")
    return points


def line_numbers(span, fallback):
    numbers = set()
    for part in (span or fallback).split(","):
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_exclusions(path, build):
    """Lines "build | file | first[-last] | pattern | reason", build being
    product, layout or both, and the pattern a regular expression that each
    line of the range matches in full, without its indentation."""
    excluded = collections.defaultdict(set)
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = [word.strip() for word in text.split("|", 4)]
            if len(words) != 5 or not words[3] or not words[4] \
                    or words[0] not in ("product", "layout", "both"):
                fail(f"{path}:{number}: expected build | file | lines | pattern | reason")
            if not re.fullmatch(r"\d+(-\d+)?", words[2]):
                fail(f"{path}:{number}: cannot parse lines {words[2]!r}")
            try:
                pattern = re.compile(words[3])
            except re.error as error:
                fail(f"{path}:{number}: cannot parse pattern {words[3]!r}: {error}")
            if not os.path.exists(words[1]):
                fail(f"{path}:{number}: no file {words[1]}")
            numbers = line_numbers(words[2], words[2])
            check_excluded_text(f"{path}:{number}", words[1], min(numbers), max(numbers),
                                pattern)
            if words[0] in (build, "both"):
                excluded[words[1]] |= numbers
                entries.append((f"{path}:{number}", words[1], numbers))
    return excluded, entries


def check_excluded_text(where, source, first, last, pattern):
    """Every line of the range matches, the lines around it do not."""
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if first < 1 or last > len(lines) or first > last:
        fail(f"{where}: lines {first}-{last} outside {source} ({len(lines)} lines)")
    for number in range(first, last + 1):
        if not pattern.fullmatch(lines[number - 1].strip()):
            fail(f"{where}: {source}:{number} does not match the pattern: "
                 f"{lines[number - 1].strip()[:100]}")
    for number in (first - 1, last + 1):
        if 1 <= number <= len(lines) and pattern.fullmatch(lines[number - 1].strip()):
            fail(f"{where}: {source}:{number} next to the range matches the pattern too")


def read_plan(path):
    """Rows "module name description" of the cover point table."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    titles = [index for index, line in enumerate(lines)
              if re.fullmatch(r"[\d.]+ " + PLAN_TITLE, line.strip())]
    if len(titles) != 1:
        fail(f"{path}: expected one section titled '{PLAN_TITLE}'")
    rules = []
    for index in range(titles[0] + 2, len(lines)):
        if re.fullmatch(r"=+( +=+)+", lines[index]):
            rules.append(index)
            if len(rules) == 3:
                break
        elif re.fullmatch(r"[\d.]+ .+", lines[index]) and index + 1 < len(lines) \
                and re.fullmatch(r"[-=]+", lines[index + 1]):
            break
    if len(rules) != 3:
        fail(f"{path}: the cover point table is missing or malformed")
    plan = []
    for line in lines[rules[1] + 1:rules[2]]:
        words = line.split()
        if not words or line.startswith(" "):
            continue
        if len(words) < 2 or not words[0].startswith("wsc_"):
            fail(f"{path}: cannot parse cover point row: {line}")
        plan.append((words[0], words[1]))
    if not plan:
        fail(f"{path}: the cover point table is empty")
    return plan


def read_known(path, build):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            key, _, reason = line.partition("|")
            words = key.split()
            if len(words) == 3 and words[0] in ("cover", "coverage") and words[1] == build:
                if not reason.strip():
                    fail(f"{path}: known issue without a reason: {line.rstrip()}")
                known[f"{words[0]} {words[2]}"] = reason.strip()
    return known


def read_lists(paths, build):
    """Keys "bench build test seed" of the test lists, for one build."""
    keys = set()
    for path in paths:
        if not os.path.exists(path):
            fail(f"missing test list {path}")
        keys |= {" ".join(words[:4]) for words in read_list(path) if words[1] == build}
    if not keys:
        fail(f"no test of the {build} build in " + " ".join(paths))
    return keys


def passing_data(path, build, lists):
    """Data files of the passing runs of one build, from the manifest that
    the runner writes as "outcome file bench build test seed"."""
    if not os.path.exists(path):
        fail(f"missing test manifest {path}; run the Verilator tests first")
    folder = os.path.dirname(path)
    files = []
    seen = set()
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) != 6 or words[0] not in ("pass", "known", "fail"):
                fail(f"{path}: cannot parse: {line.rstrip()}")
            outcome, data, key = words[0], words[1], " ".join(words[2:])
            expected = os.path.join(folder, "-".join(words[2:]) + ".dat")
            if os.path.abspath(data) != os.path.abspath(expected):
                fail(f"{path}: data file {data} is not the runner's file of {key}")
            if words[3] != build:
                continue
            if key in seen:
                fail(f"{path}: {key} appears twice")
            seen.add(key)
            if outcome == "fail":
                fail(f"test failed, so its coverage does not count: {key}")
            if outcome == "known":
                note = "data left out" if os.path.exists(data) else "no data"
                print(f"  known failure, {note}: {key}", file=sys.stderr)
                continue
            if not os.path.exists(data):
                fail(f"missing coverage file of a passing test: {data}")
            with open(data, encoding="utf-8") as handle_data:
                if handle_data.readline().rstrip("\n") != HEADER:
                    fail(f"{data}: not a Verilator coverage file")
            files.append(data)

    listed = read_lists(lists, build)
    unrun = sorted(listed - seen)
    unlisted = sorted(seen - listed)
    if unrun:
        fail(f"{len(unrun)} listed tests of the {build} build not in {path}, "
             f"such as {unrun[0]}")
    if unlisted:
        fail(f"{len(unlisted)} tests of the {build} build in {path} not in the lists, "
             f"such as {unlisted[0]}")
    if not files:
        fail(f"no passing test of the {build} build in {path}")
    return files


def check_inputs(path, files):
    """The merged file was written from the passing runs alone."""
    if not os.path.exists(path):
        fail(f"missing list of merged data files {path}")
    with open(path, encoding="utf-8") as handle:
        merged = handle.read().split()
    if sorted(merged) != sorted(files):
        extra = sorted(set(merged) - set(files))
        absent = sorted(set(files) - set(merged))
        fail(f"{path}: the merged files are not the passing runs "
             f"({len(extra)} others, {len(absent)} passing runs left out)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, choices=("product", "layout"))
    parser.add_argument("--manifest", required=True, help="manifest of the test runner")
    parser.add_argument("--lists", nargs="+", required=True, help="test lists of the run")
    parser.add_argument("--passing", action="store_true",
                        help="print the data files of the passing runs and stop")
    parser.add_argument("--inputs", help="data files merged into --data, one a line")
    parser.add_argument("--data", help="merged coverage file of the build")
    parser.add_argument("--exclusions")
    parser.add_argument("--plan")
    parser.add_argument("--known", help="known-issues list")
    parser.add_argument("--line-min", type=float)
    parser.add_argument("--branch-min", type=float)
    parser.add_argument("--misses", type=int, default=40, help="missed lines to print")
    args = parser.parse_args()

    if args.passing:
        for path in passing_data(args.manifest, args.build, args.lists):
            print(path)
        return
    for name in ("inputs", "data", "exclusions", "plan", "known", "line_min", "branch_min"):
        if getattr(args, name) is None:
            parser.error(f"--{name.replace('_', '-')} is required without --passing")

    print(f"Coverage of the {args.build} build")
    files = passing_data(args.manifest, args.build, args.lists)
    check_inputs(args.inputs, files)
    excluded, entries = read_exclusions(args.exclusions, args.build)
    plan = read_plan(args.plan)
    known = read_known(args.known, args.build)
    points = read_points(args.data)

    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    cover_hits = collections.defaultdict(int)
    pointed = collections.defaultdict(set)
    for fields, count in points:
        source = fields["f"]
        if not source.startswith("rtl/"):
            continue
        kind = fields["t"]
        if kind == "line":
            for number in line_numbers(fields.get("S"), fields["l"]):
                pointed[source].add(number)
                if number in excluded[source]:
                    continue
                line_hits[(source, number)] += count
        elif kind == "branch":
            number = int(fields["l"])
            pointed[source].add(number)
            if number in excluded[source]:
                continue
            key = (source, number, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count
        elif kind == "user":
            # The page names the module with its parameter suffix (wsc_commit__S4)
            module = fields.get("page", "").rpartition("/")[2].split("__")[0]
            cover_hits[(module, fields.get("o", ""))] += count
        else:
            fail(f"{args.data}: unknown point type {kind} at {source}:{fields['l']}")

    # Every excluded line holds a point of the build
    excluded_count = 0
    for where, source, numbers in entries:
        empty = sorted(numbers - pointed[source])
        if empty:
            fail(f"{where}: {source}:{empty[0]} and {len(empty) - 1} more excluded lines "
                 f"hold no point of the {args.build} build")
        excluded_count += len(numbers)

    lines_hit = sum(1 for count in line_hits.values() if count)
    branches_hit = sum(1 for count in branch_hits.values() if count)
    if not line_hits or not branch_hits:
        fail(f"{args.data}: no line or branch point of rtl/")
    line_pct = 100.0 * lines_hit / len(line_hits)
    branch_pct = 100.0 * branches_hit / len(branch_hits)

    print(f"  passing runs merged: {len(files)}")
    print(f"  exclusions: {len(entries)} entries, {excluded_count} lines, each with a point")
    print(f"  lines:    {lines_hit:6d} of {len(line_hits):6d}  {line_pct:5.1f} %"
          f"  (limit {args.line_min:g} %)")
    print(f"  branches: {branches_hit:6d} of {len(branch_hits):6d}  {branch_pct:5.1f} %"
          f"  (limit {args.branch_min:g} %)")

    missed = sorted(key for key, count in line_hits.items() if not count)
    if missed:
        print(f"  first missed lines ({len(missed)} in all):")
        for source, number in missed[:args.misses]:
            print(f"    {source}:{number}")

    failures = []
    shortfalls = []
    print("  cover points:")
    for module, name in plan:
        count = cover_hits.pop((module, name), None)
        key = f"cover {module}.{name}"
        if count is None:
            print(f"    {module:22} {name:28} not in the data")
            failures.append(f"cover point {module}.{name} not in the data")
        elif count:
            note = "  (on the known-issues list, now hit)" if key in known else ""
            print(f"    {module:22} {name:28} {count:10d}{note}")
        else:
            print(f"    {module:22} {name:28} {count:10d}")
            shortfalls.append((key, f"cover point {module}.{name} never hit"))
    for (module, name), count in sorted(cover_hits.items()):
        print(f"    {module:22} {name:28} {count:10d}  not in the test plan")
        failures.append(f"cover point {module}.{name} not in the test plan")

    if line_pct < args.line_min:
        shortfalls.append(("coverage lines",
                           f"line coverage {line_pct:.1f} % below {args.line_min:g} %"))
    if branch_pct < args.branch_min:
        shortfalls.append(("coverage branches",
                           f"branch coverage {branch_pct:.1f} % below {args.branch_min:g} %"))
    for key, message in shortfalls:
        if key in known:
            print(f"KNOWN {args.build}: {message}: {known[key]}")
        else:
            failures.append(message)
    for message in failures:
        print(f"FAIL  {args.build}: {message}")
    if failures:
        sys.exit(1)
    known_count = sum(1 for key, _ in shortfalls if key in known)
    print(f"PASS  {args.build}: line, branch and cover point limits met"
          + (f", {known_count} known shortfalls" if known_count else ""))


if __name__ == "__main__":
    main()
