#!/usr/bin/env python3
"""Proves surviving mutants equivalent to the unmutated RTL with eqy.

Each <id>.eqy here reads gold/rtl and gate/rtl relative to its own work
folder. We copy rtl/ twice, apply the table's row to the gate copy only and
run eqy there, with the wrappers of this folder beside it. A proof that
relies on a property of the surrounding logic names the SymbiYosys proof of
that property in a line "# Relies on NAME.sby". That proof runs first, on an
unmutated copy, and the row is proved only if it passes too.

With --fail-checks every proof is run again with a second fault from the
fault file of its block in the gate copy (or in the copy of a supporting
proof), and must then end with a counterexample.
"""

import argparse
import csv
import glob
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(os.path.dirname(HERE)))

from mutants.draw import read_table  # noqa: E402
from mutants.run import apply, make_copy  # noqa: E402

REPO = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
RELIES_RE = re.compile(r"^#\s*Relies on\s+(\S+\.sby)\s*$", re.MULTILINE)


def read_faults(path):
    faults = {}
    with open(path, newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE):
            faults[row["proof"]] = dict(row, line="0")
    return faults


def run_tool(command, folder, log_path, timeout):
    """Returns the tool's own verdict: pass, fail, timeout or error."""
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    with open(log_path) as log:
        text = log.read()
    if code == 0 and "DONE (PASS" in text:
        return "pass"
    # eqy reports a partition with a counterexample in these words
    if "DONE (FAIL" in text or "partitions not equivalent" in text:
        return "fail"
    return f"error (exit {code})"


def support(name, folder, fault, timeout):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    make_copy(folder)
    if fault and apply(fault, folder) is None:
        return "fault-not-applied"
    stem = name[:-4]
    for path in glob.glob(os.path.join(HERE, stem + ".*")):
        shutil.copy(path, folder)
    return run_tool(["sby", "-f", name], folder, os.path.join(folder, "sby.log"), timeout)


def equivalence(row, config, folder, fault, jobs, timeout):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    make_copy(os.path.join(folder, "gold"))
    make_copy(os.path.join(folder, "gate"))
    if apply(row, os.path.join(folder, "gate")) is None:
        return "line-gone"
    if fault and apply(fault, os.path.join(folder, "gate")) is None:
        return "fault-not-applied"
    name = os.path.basename(config)
    shutil.copy(config, os.path.join(folder, name))
    for wrapper in glob.glob(os.path.join(HERE, "*.v")):
        shutil.copy(wrapper, folder)
    return run_tool(["eqy", "-f", "-j", str(jobs), name], folder,
                    os.path.join(folder, "eqy.log"), timeout)


def judge(result, fail_check):
    if fail_check:
        return ("fails as it must", True) if result == "fail" else (f"{result}, must fail", False)
    return ("proved", True) if result == "pass" else (f"not proved: {result}", False)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(REPO, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(REPO, "build", "mutants", "eqy"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--fail-checks", action="store_true",
                        help="add each proof's second fault and expect a counterexample")
    parser.add_argument("only", nargs="*", help="mutant ids, every proof when empty")
    options = parser.parse_args()
    build = os.path.abspath(options.build)

    rows = {row["id"]: row for row in read_table(options.table)}
    # The second faults of each block, in a file of its own
    faults = {}
    if options.fail_checks:
        for name in ("faults.tsv", "risk_faults.tsv", "book_faults.tsv"):
            faults.update(read_faults(os.path.join(HERE, name)))
    configs = sorted(glob.glob(os.path.join(HERE, "*.eqy")))
    # Each table has its own id prefix, so a run takes the proofs of that
    # prefix, and one whose row has left the table still fails below
    prefixes = {key[0] for key in rows}
    configs = [path for path in configs if os.path.basename(path)[0] in prefixes]
    if options.only:
        configs = [path for path in configs if os.path.basename(path)[:-4] in options.only]
        unknown = set(options.only) - {os.path.basename(path)[:-4] for path in configs}
        if unknown:
            print(f"no proof in this table for: {' '.join(sorted(unknown))}")
            return 1
    failures = 0
    supports = {}

    def report(key, what, result, seconds):
        nonlocal failures
        verdict, good = judge(result, options.fail_checks)
        failures += not good
        print(f"{key:10} {what:34} {verdict:24} {seconds:6.0f} s", flush=True)
        return good

    for config in configs:
        key = os.path.basename(config)[:-4]
        if key not in rows:
            print(f"{key:10} no such row in the table")
            failures += 1
            continue
        if options.fail_checks and key not in faults:
            print(f"{key:10} no second fault in the fault files")
            failures += 1
            continue
        with open(config) as handle:
            needed = RELIES_RE.findall(handle.read())
        for name in needed:
            stem = name[:-4]
            if stem in supports:
                continue
            if options.fail_checks and stem not in faults:
                print(f"{stem:10} no second fault in faults.tsv")
                failures += 1
                supports[stem] = False
                continue
            start = time.time()
            result = support(name, os.path.join(build, stem), faults.get(stem), options.timeout)
            supports[stem] = report(stem, "supporting proof", result, time.time() - start)
        start = time.time()
        result = equivalence(rows[key], config, os.path.join(build, key), faults.get(key),
                             options.jobs, options.timeout)
        broken = [name for name in needed if not supports[name[:-4]]]
        if broken and not options.fail_checks and result == "pass":
            result = f"relies on {' '.join(broken)}, which did not pass"
        report(key, rows[key]["file"], result, time.time() - start)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
