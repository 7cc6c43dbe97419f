#!/usr/bin/env python3
"""Runs each mutant of the table on its own copy of rtl/ against its test.

A mutant is killed when its test fails on the mutated copy, by a check, a
bound assertion or the testbench's cycle watchdog. A build error, a
wall-clock timeout or a run that leaves no results is no kill. Each named
test first runs on an unmutated copy, and a test that fails there kills
nothing. The run fails unless every survivor is proved equivalent or waived
in survivors.tsv, with at most two waivers.
"""

import argparse
import csv
import os
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

import run_tests  # noqa: E402
from mutants.draw import read_table, strip_comment  # noqa: E402

REPO = run_tests.REPO


def make_copy(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    shutil.copytree(os.path.join(REPO, "rtl"), os.path.join(folder, "rtl"))


def apply(row, folder):
    """Returns the line changed, or None when the text is gone or ambiguous."""
    # The recorded line first, else the one line elsewhere that holds the text
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and strip_comment(lines[index]).strip() == row["old"]):
        places = [i for i, text in enumerate(lines) if strip_comment(text).strip() == row["old"]]
        if len(places) != 1:
            return None
        index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def split_test(name):
    module, _, test = name.partition(".")
    return module, test or None


def verdict(outcome):
    if outcome.timed_out:
        return "timeout"
    if not outcome.built:
        return "build-error"
    if not outcome.reported:
        return "no-results"
    if any(not result.passed for result in outcome.results):
        return "killed"
    return "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    run_tests.add_sim_options(parser)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--table", default=os.path.join(REPO, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--survivors", default=os.path.join(REPO, "dv", "mutants", "survivors.tsv"),
                        help="survivors that are proved equivalent or waived")
    parser.add_argument("--reuse", help="build folder of a test run whose whole-module "
                        "outcomes stand for the unmutated runs of the same jobs")
    parser.add_argument("job", nargs="+", help="test jobs as for run_tests.py")
    options = parser.parse_args()
    options.build = os.path.abspath(options.build)

    jobs = {job.name: job for job in
            run_tests.first_ordered(map(run_tests.parse_job, options.job), options.first)}
    table = read_table(options.table)
    rows = [row for row in table if not options.only or row["id"] in options.only]
    if not rows:
        print(f"no mutants in {options.table}")
        return 1
    missing = sorted({split_test(row["test"])[0] for row in rows} - set(jobs))
    if missing:
        print(f"no test job for: {' '.join(missing)}")
        return 1

    def baseline(name):
        module, test = split_test(name)
        folder = os.path.join(options.build, "baseline", name)
        make_copy(folder)
        # A run of the same job on the same inputs tells the same, so a test
        # run's record of a whole module stands for it
        if options.reuse and test is None:
            outcome = run_tests.reuse_job(jobs[module], options, options.reuse, root=folder)
            if outcome:
                print(f"unmutated {name}: {verdict(outcome)}, from {options.reuse}")
                return name, verdict(outcome)
        outcome = run_tests.run_job(jobs[module], options, root=folder, test_filter=test,
                                    folder=os.path.join(folder, "run"))
        return name, verdict(outcome)

    def mutant(row):
        folder = os.path.join(options.build, row["id"])
        make_copy(folder)
        line = apply(row, folder)
        if line is None:
            return row, "line-gone", "old text not found once"
        note = "" if line == int(row["line"]) else f"moved to line {line}"
        module, test = split_test(row["test"])
        outcome = run_tests.run_job(jobs[module], options, root=folder, test_filter=test,
                                    folder=os.path.join(folder, "run"))
        failed = [result for result in outcome.results if not result.passed]
        if failed and not note:
            note = f"{failed[0].name}: {failed[0].reason}"[:120]
        return row, verdict(outcome), note

    # The unmutated runs and the mutants share one pool, with no wait between
    # them. A mutant whose test fails unmutated keeps no verdict of its own.
    # Mutants start in the order of their modules in the job list, which
    # puts the long modules first.
    names = sorted({row["test"] for row in rows})
    order = list(jobs)
    queued = sorted(rows, key=lambda row: order.index(split_test(row["test"])[0]))
    work = [("baseline", name) for name in names] + [("mutant", row) for row in queued]
    done = run_tests.run_all(lambda item: baseline(item[1]) if item[0] == "baseline"
                             else mutant(item[1]), work, options.jobs)
    clean = dict(done[: len(names)])
    results = [result for result in done[len(names):] if clean[result[0]["test"]] == "survived"]
    results += [(row, "test-fails-unmutated", clean[row["test"]]) for row in rows
                if clean[row["test"]] != "survived"]

    counts = {}
    report = os.path.join(options.build, "results.tsv")
    with open(report, "w", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        writer.writerow(["id", "kind", "test", "verdict", "note"])
        for row, result, note in sorted(results, key=lambda item: item[0]["id"]):
            counts[result] = counts.get(result, 0) + 1
            writer.writerow([row["id"], row["kind"], row["test"], result, note])
            print(f"{row['id']:6} {row['kind']:9} {row['test']:28} {result:12} {note}")
    print(", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    return judge(results, read_survivors(options.survivors), [row["id"] for row in table])


def read_survivors(path):
    known = {}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE):
            known[row["id"]] = (row["disposition"], row["evidence"])
    return known


def judge(results, known, table_ids):
    # A survivor passes only with a proof file or a written waiver, and at
    # most two waivers count. A row that is neither killed nor survived
    # fails, and so does a record that the run contradicts.
    problems = []
    counts = {"killed": 0, "proved": 0, "waived": 0}
    for key in sorted(set(known) - set(table_ids)):
        problems.append(f"{key}: in survivors.tsv but not in the table")
    waivers = sorted(key for key, (disposition, _) in known.items() if disposition == "waived")
    if len(waivers) > 2:
        problems.append(f"{len(waivers)} waivers ({' '.join(waivers)}), at most 2 allowed")
    for row, result, _ in results:
        key = row["id"]
        disposition, evidence = known.get(key, ("", ""))
        if result == "killed":
            counts["killed"] += 1
            if disposition:
                problems.append(f"{key}: killed, but recorded as {disposition}")
        elif result != "survived":
            problems.append(f"{key}: {result}")
        elif disposition == "proved":
            proof = os.path.join(os.path.dirname(os.path.abspath(__file__)), "eqy", key + ".eqy")
            if os.path.exists(proof):
                counts["proved"] += 1
                print(f"{key} survived, proved: {evidence}")
            else:
                problems.append(f"{key}: recorded as proved, but eqy/{key}.eqy is missing")
        elif disposition == "waived":
            if evidence.strip():
                counts["waived"] += 1
                print(f"{key} survived, waived: {evidence}")
            else:
                problems.append(f"{key}: waived with no reason")
        elif disposition:
            problems.append(f"{key}: survived, {disposition}")
        else:
            problems.append(f"{key}: survived with no proof or waiver")
    print(f"{counts['killed']} killed, {counts['proved']} proved, {counts['waived']} waived, "
          f"{len(problems)} problems")
    for problem in problems:
        print(f"FAIL {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
