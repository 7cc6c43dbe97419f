#!/usr/bin/env python3
"""Line and branch coverage per RTL file from merged Verilator data, and
the cocotb-coverage bins of the test plan."""

import argparse
import collections
import fnmatch
import glob
import json
import re
import sys

# Key fields of a Verilator coverage point
FIELD_RE = re.compile(r"\x01([a-zA-Z]+)\x02([^\x01]*)")
POINT_RE = re.compile(r"^C '(.*)' (\d+)\s*$")

# Every bin of these points must be hit
REQUIRED_POINTS = (
    "adm.tail_delayed_squash",
    "adm.only_leg_removed",
    "adm.gen_tie",
    "adm.price_limit",
    "adm.count_reduced_unsent",
)


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            match = POINT_RE.match(raw)
            if not match:
                continue
            fields = dict(FIELD_RE.findall("\x01" + match.group(1)))
            points.append((fields, int(match.group(2))))
    if not points:
        raise SystemExit(f"no coverage points in {path}")
    return points


def read_info_lines(path):
    """Per source line hit counts from the lcov file of verilator_coverage."""
    lines = collections.defaultdict(dict)
    source = None
    with open(path) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                source = raw[3:]
            elif raw.startswith("DA:") and source:
                number, count = raw[3:].split(",")[:2]
                lines[source][int(number)] = max(lines[source].get(int(number), 0), int(count))
    if not lines:
        raise SystemExit(f"no line records in {path}")
    return lines


def read_exclusions(path):
    # file | first[-last] | kinds | text on the first line | reason
    rules = []
    problems = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|", 4)]
            if len(parts) < 5 or not all(parts):
                raise SystemExit(f"{path}:{number}: want file | lines | kinds | text | reason")
            source, span, kinds, anchor, reason = parts
            first, _, last = span.partition("-")
            rule = {
                "where": f"{path}:{number}",
                "file": source,
                "first": int(first),
                "last": int(last or first),
                "kinds": set(kinds.split(",")),
                "reason": reason,
                "lines": 0,
                "branches": 0,
            }
            # The RTL moves on, so a rule whose line no longer holds its text fails
            try:
                with open(source) as rtl:
                    held = rtl.read().splitlines()[rule["first"] - 1]
            except (OSError, IndexError):
                held = ""
            if anchor not in held:
                problems.append(f"{rule['where']}: {source}:{first} no longer reads '{anchor}'")
            rules.append(rule)
    return rules, problems


def excluded(rules, source, line, kind, arm=None):
    # A kind of branch.<arm> leaves out that arm only (branch.else)
    for rule in rules:
        wanted = kind in rule["kinds"] or (arm and f"{kind}.{arm}" in rule["kinds"])
        if wanted and rule["file"] == source and rule["first"] <= line <= rule["last"]:
            rule["lines" if kind == "line" else "branches"] += 1
            return True
    return False


def holds_always(source):
    try:
        with open(source) as handle:
            return re.search(r"^\s*always\b", handle.read(), re.MULTILINE) is not None
    except OSError:
        return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_coverage(options):
    rules, failures = read_exclusions(options.exclusions)
    info = read_info_lines(options.info)

    # Verilator's branch points are the two arms of every if and ?:. Case
    # items and elsif arms are line points and count in the line figures.
    # Arms are keyed by source position, so that a shared function or a
    # module placed many times counts each arm once.
    arms = {}
    for fields, count in read_points(options.data):
        if fields.get("t") != "branch":
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        arms[key] = arms.get(key, 0) + count

    # Structural files (instances and assigns only) hold no points but are listed
    on_disk = {path for pattern in options.rtl for path in glob.glob(pattern)}
    files = sorted(source for source in set(info) | {key[0] for key in arms} | on_disk
                   if any(fnmatch.fnmatch(source, pattern) and source.count("/") == pattern.count("/")
                          for pattern in options.rtl))
    if not files:
        raise SystemExit("no RTL file in the coverage data")

    totals = [0, 0, 0, 0]
    raw = [0, 0, 0, 0]
    holes = []
    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    for source in files:
        line_hit = line_all = branch_hit = branch_all = 0
        for line, count in sorted(info.get(source, {}).items()):
            raw[0] += bool(count)
            raw[1] += 1
            if excluded(rules, source, line, "line"):
                continue
            line_all += 1
            if count:
                line_hit += 1
            else:
                holes.append(f"{source}:{line} line")
        for (name, line, column, arm), count in sorted(arms.items()):
            if name != source:
                continue
            raw[2] += bool(count)
            raw[3] += 1
            if excluded(rules, source, line, "branch", arm):
                continue
            branch_all += 1
            if count:
                branch_hit += 1
            else:
                holes.append(f"{source}:{line} {arm} arm (column {column})")
        for index, value in enumerate((line_hit, line_all, branch_hit, branch_all)):
            totals[index] += value
        if not line_all and not branch_all:
            print(f"{source:32} {'no points':>16} {'no points':>16}")
            if options.expect_points and source not in info and holds_always(source):
                failures.append(f"{source} holds always blocks but no coverage point")
            continue
        print(f"{source:32} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
              f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"{'total':32} {totals[0]:5}/{totals[1]:<5} {line_pct:5.1f}%"
          f" {totals[2]:5}/{totals[3]:<5} {branch_pct:5.1f}%")

    print(f"{'before exclusions':32} {raw[0]:5}/{raw[1]:<5} {percent(raw[0], raw[1]):5.1f}%"
          f" {raw[2]:5}/{raw[3]:<5} {percent(raw[2], raw[3]):5.1f}%")

    print("\nexclusions")
    stale = []
    for rule in rules:
        print(f"  {rule['file']}:{rule['first']}-{rule['last']} {rule['lines']} lines,"
              f" {rule['branches']} arms: {rule['reason']}")
        if rule["lines"] + rule["branches"] == 0:
            stale.append(rule["where"])

    if options.holes:
        with open(options.holes, "w") as handle:
            handle.write("\n".join(holes) + "\n")

    if stale:
        failures.append("exclusions that match no point: " + ", ".join(stale))
    if line_pct < options.target:
        failures.append(f"line coverage {line_pct:.1f}% is below {options.target:g}%")
    if branch_pct < options.target:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {options.target:g}%")
    return failures


def cover_points(paths, wanted):
    """Sum the bins that every test module exported."""
    hits = collections.defaultdict(lambda: collections.Counter())
    for path in paths:
        with open(path) as handle:
            for name, bins in json.load(handle).items():
                for label, count in bins.items():
                    hits[name][label] += count

    # A pattern takes every exported point it matches, and must match one
    failures = []
    required = []
    for pattern in wanted:
        if not any(mark in pattern for mark in "*?["):
            required.append(pattern)
            continue
        matched = sorted(name for name in hits if fnmatch.fnmatch(name, pattern))
        if not matched:
            failures.append(f"no exported cover point matches {pattern}")
        required += matched

    print("\ncover points")
    for name in required:
        if name not in hits:
            failures.append(f"cover point {name} was never sampled")
            print(f"  {name:28} not sampled")
            continue
        missed = [label for label, count in hits[name].items() if count == 0]
        hit = len(hits[name]) - len(missed)
        print(f"  {name:28} {hit}/{len(hits[name])}"
              + ("  missed: " + ", ".join(missed) if missed else ""))
        for label, count in sorted(hits[name].items()):
            print(f"      {label:28} {count}")
        if missed:
            failures.append(f"{name} misses {', '.join(missed)}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage.dat")
    parser.add_argument("--info", required=True, help="lcov file of the same data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", nargs="+", default=["rtl/*.v", "rtl/*.vh"])
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--holes", help="write every unhit line and arm here")
    parser.add_argument("--cover", nargs="*", default=[], help="cover point exports")
    parser.add_argument("--expect-points", action="store_true",
                        help="fail for a listed file with always blocks but no coverage point")
    parser.add_argument("--points", nargs="+", default=list(REQUIRED_POINTS),
                        help="cover points, or patterns of them, whose every bin must be hit")
    options = parser.parse_args()

    failures = code_coverage(options)
    if not options.cover:
        failures.append("no cover point export was found")
    failures += cover_points(options.cover, options.points)
    if failures:
        print("\ncoverage report FAIL")
        for failure in failures:
            print("  " + failure)
        return 1
    print("\ncoverage report PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
