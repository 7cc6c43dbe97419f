#!/usr/bin/env python3
"""Proves surviving mutants equivalent to the unmutated RTL with eqy.

Each <id>.eqy here reads gold/rtl and gate/rtl relative to its own work
folder. We copy rtl/ twice, apply the table's row to the gate copy only and
run eqy there, with the wrappers of this folder beside it.
"""

import argparse
import glob
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
sys.path.insert(0, os.path.dirname(os.path.dirname(HERE)))

from mutants.draw import read_table  # noqa: E402
from mutants.run import apply, make_copy  # noqa: E402

REPO = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))


def prove(row, config, folder, jobs, timeout):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    make_copy(os.path.join(folder, "gold"))
    make_copy(os.path.join(folder, "gate"))
    if apply(row, os.path.join(folder, "gate")) is None:
        return "line-gone"
    name = os.path.basename(config)
    shutil.copy(config, os.path.join(folder, name))
    for wrapper in glob.glob(os.path.join(HERE, "*.v")):
        shutil.copy(wrapper, folder)
    log_path = os.path.join(folder, "eqy.log")
    with open(log_path, "w") as log:
        try:
            code = subprocess.run(["eqy", "-f", "-j", str(jobs), name], cwd=folder, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    with open(log_path) as log:
        text = log.read()
    if code == 0 and "DONE (PASS" in text:
        return "proved"
    return f"not proved (exit {code})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(REPO, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--build", default=os.path.join(REPO, "build", "mutants", "eqy"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("only", nargs="*", help="mutant ids, every configuration when empty")
    options = parser.parse_args()

    rows = {row["id"]: row for row in read_table(options.table)}
    configs = sorted(glob.glob(os.path.join(HERE, "*.eqy")))
    if options.only:
        configs = [path for path in configs if os.path.basename(path)[:-4] in options.only]
    failures = 0
    for config in configs:
        key = os.path.basename(config)[:-4]
        if key not in rows:
            print(f"{key:6} no such row in the table")
            failures += 1
            continue
        result = prove(rows[key], config, os.path.join(os.path.abspath(options.build), key),
                       options.jobs, options.timeout)
        failures += result != "proved"
        print(f"{key:6} {rows[key]['file']:32} {result}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
