#!/usr/bin/env python3
"""Runs cocotb test modules and pytest files, each in its own build folder."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


@dataclass
class Job:
    name: str
    module: str
    top: str
    seed: str
    args: str = ""
    extra_files: str = ""


@dataclass
class Result:
    name: str
    passed: bool
    reason: str = ""
    start_ns: float = -1.0
    stop_ns: float = -1.0


@dataclass
class Outcome:
    job: Job
    results: list = field(default_factory=list)
    built: bool = True
    reported: bool = False
    timed_out: bool = False
    log: str = ""


def parse_job(text):
    # name|module|top|seed|simulator arguments|more sources
    parts = text.split("|", 5)
    if len(parts) < 4:
        raise SystemExit(f"bad job '{text}': want name|module|top|seed[|args[|sources]]")
    parts += [""] * (6 - len(parts))
    return Job(*[p.strip() for p in parts])


def write_file_list(lists, root, path, extra=()):
    # One list with absolute paths, so the simulator can run in the job folder.
    # Sources of the testbench always come from the repository. An extra
    # source that is itself a file list joins the lists.
    lists = list(lists) + [source for source in extra if source.endswith(".f")]
    extra = [source for source in extra if not source.endswith(".f")]
    lines = []
    for list_path in lists:
        if not os.path.exists(os.path.join(root, list_path)):
            list_path = os.path.join(REPO, list_path)
        with open(os.path.join(root, list_path)) as handle:
            for raw in handle:
                line = raw.split("//")[0].strip()
                if not line or line.startswith("#"):
                    continue
                if line.startswith("+incdir+"):
                    lines.append("+incdir+" + os.path.join(root, line[8:]))
                elif line.startswith("+") or line.startswith("-"):
                    lines.append(line)
                else:
                    lines.append(os.path.join(root, line))
    lines += [os.path.join(REPO, source) for source in extra]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_junit(path):
    results = []
    tree = ElementTree.parse(path)
    for case in tree.iter("testcase"):
        name = case.get("name")
        properties = {p.get("name"): p.get("value") for p in case.iter("property")}
        bad = case.find("failure")
        if bad is None:
            bad = case.find("error")
        skipped = case.find("skipped") is not None
        reason = ""
        if bad is not None:
            reason = (bad.get("message") or bad.text or bad.tag).strip().splitlines()[0][:160]
        elif skipped:
            reason = "skipped"
        result = Result(name, bad is None and not skipped, reason)
        if "sim_time_start" in properties:
            result.start_ns = float(properties["sim_time_start"])
            result.stop_ns = float(properties["sim_time_stop"])
        results.append(result)
    return results


def blame_errors(results, log_lines, options):
    # Checker failures do not fail a cocotb test, so match each reported
    # error to the test whose simulated time span holds it.
    error_re = re.compile(options.error_re)
    time_re = re.compile(options.error_time_re) if options.error_time_re else None
    unplaced = []
    for index, line in enumerate(log_lines):
        if not error_re.search(line):
            continue
        when = None
        if time_re:
            for follow in log_lines[index : index + 3]:
                match = time_re.search(follow)
                if match:
                    when = int(match.group(1)) / options.ticks_per_ns
                    break
        owner = None
        if when is not None:
            for result in results:
                if result.start_ns <= when <= result.stop_ns:
                    owner = result
        if owner is None:
            unplaced.append(line.strip())
        elif owner.passed:
            owner.passed = False
            owner.reason = line.strip()[:160]
    return unplaced


def tree_digest(digest, top, suffixes=None):
    for folder, subfolders, names in sorted(os.walk(top)):
        subfolders[:] = sorted(name for name in subfolders if name != "__pycache__")
        for name in sorted(names):
            if suffixes and not name.endswith(suffixes):
                continue
            path = os.path.join(folder, name)
            digest.update(os.path.relpath(path, top).encode() + b"\0")
            with open(path, "rb") as handle:
                digest.update(handle.read() + b"\0")


def fingerprint(job, options, root, test_filter):
    # Everything a run depends on: the job, the simulator command and report
    # patterns, the RTL that the file lists point into, and the testbench
    digest = hashlib.sha256()
    fields = [job.name, job.module, job.top, job.seed, job.args, job.extra_files,
              test_filter or "", options.sim, options.error_re, options.error_time_re,
              str(options.ticks_per_ns), options.build_error_re, str(options.timeout)]
    fields += options.files
    digest.update("\0".join(fields).encode())
    tree_digest(digest, os.path.join(root, "rtl"))
    tree_digest(digest, os.path.join(REPO, "dv"), (".py", ".v", ".sv", ".vh", ".txt"))
    return digest.hexdigest()


def save_outcome(outcome, path, key):
    record = {"fingerprint": key, "built": outcome.built, "reported": outcome.reported,
              "timed_out": outcome.timed_out, "log": outcome.log,
              "results": [vars(result) for result in outcome.results]}
    with open(path, "w") as handle:
        json.dump(record, handle)


def load_outcome(job, path, key):
    """The outcome of an earlier run of exactly this job, or None."""
    try:
        with open(path) as handle:
            record = json.load(handle)
    except (OSError, ValueError):
        return None
    if record.get("fingerprint") != key or not record.get("results"):
        return None
    return Outcome(job, [Result(**result) for result in record["results"]], record["built"],
                   record["reported"], record["timed_out"], record["log"])


def run_job(job, options, root=REPO, test_filter=None, folder=None):
    folder = folder or os.path.join(options.build, job.name)
    os.makedirs(folder, exist_ok=True)
    record_path = os.path.join(folder, "outcome.json")
    key = fingerprint(job, options, root, test_filter)
    for stale in (record_path, os.path.join(folder, "results.xml")):
        if os.path.exists(stale):
            os.remove(stale)
    outcome = run_job_once(job, options, root, test_filter, folder)
    save_outcome(outcome, record_path, key)
    return outcome


def reuse_job(job, options, earlier, root=REPO, test_filter=None):
    """The outcome that earlier/<name> recorded for the same job on the same inputs."""
    key = fingerprint(job, options, root, test_filter)
    return load_outcome(job, os.path.join(earlier, job.name, "outcome.json"), key)


def run_job_once(job, options, root, test_filter, folder):
    results_path = os.path.join(folder, "results.xml")
    module_path = os.path.join(REPO, job.module)
    module_dir, module_file = os.path.split(module_path)
    module = os.path.splitext(module_file)[0]

    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(
        [module_dir, os.path.join(REPO, "dv"), os.path.join(REPO, "dv", "model")]
        + ([env["PYTHONPATH"]] if env.get("PYTHONPATH") else [])
    )

    if job.top == "pytest":
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                   f"--junitxml={results_path}", module_path]
        if test_filter:
            command += ["-k", test_filter]
        shell = False
    else:
        files = os.path.join(folder, "files.f")
        write_file_list(options.files, root, files, job.extra_files.split())
        env["COCOTB_TEST_MODULES"] = module
        env["COCOTB_TOPLEVEL"] = job.top
        env["COCOTB_RANDOM_SEED"] = job.seed
        env["COCOTB_RESULTS_FILE"] = results_path
        env["PYGPI_PYTHON_BIN"] = cocotb_config("--python-bin")
        env["GPI_USERS"] = cocotb_config("--libpython") + ";" + pygpi_entry()
        if test_filter:
            env["COCOTB_TEST_FILTER"] = f"(^|\\.){re.escape(test_filter)}$"
        command = options.sim.format(files=shlex.quote(files), top=job.top, args=job.args)
        shell = True

    outcome = Outcome(job)
    log_path = os.path.join(folder, "run.log")
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, shell=shell, cwd=folder, env=env, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=options.timeout)
        except subprocess.TimeoutExpired:
            # The simulator runs under a shell, so end the whole group
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            outcome.timed_out = True
    outcome.log = log_path
    with open(log_path, errors="replace") as log:
        log_lines = log.read().splitlines()

    if outcome.timed_out:
        outcome.results = [Result("", False, f"wall-clock timeout after {options.timeout} s")]
        return outcome
    try:
        outcome.results = read_junit(results_path)
    except (OSError, ElementTree.ParseError) as error:
        if options.build_error_re and any(re.search(options.build_error_re, l) for l in log_lines):
            outcome.built = False
        reason = "build failed" if not outcome.built else f"no readable results ({error.__class__.__name__})"
        outcome.results = [Result("", False, f"{reason}, exit {code}, see {log_path}")]
        return outcome
    if not outcome.results:
        outcome.results = [Result("", False, "no test ran")]
        return outcome
    outcome.reported = True

    if job.top != "pytest":
        # An exit code that no failed test explains fails the whole module
        unplaced = blame_errors(outcome.results, log_lines, options)
        if unplaced or (code != 0 and all(result.passed for result in outcome.results)):
            reason = unplaced[0][:160] if unplaced else f"simulator exit {code}"
            for result in outcome.results:
                if result.passed:
                    result.passed = False
                    result.reason = reason
    elif code not in (0, 1):
        for result in outcome.results:
            if result.passed:
                result.passed = False
                result.reason = f"pytest exit {code}"
    return outcome


class Slots:
    """Job slots shared with make. A runner always has one slot of its own.
    Under make -j every further job takes a token from make's jobserver and
    hands it back when it ends, so that all targets of one make call share
    its job count."""

    def __init__(self):
        self.fd = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                path = word.split(":", 1)[1]
                if os.path.exists(path):
                    self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)

    def take(self):
        # Without a jobserver the runner's own job count is the only limit
        if self.fd is None:
            return b"+"
        try:
            return os.read(self.fd, 1) or None
        except BlockingIOError:
            return None

    def give(self, token):
        if self.fd is not None:
            os.write(self.fd, token)


def run_all(function, items, limit):
    """Calls function on every item, at most limit at once and within the
    slots that make allows, and returns the results in the order of items."""
    slots = Slots()
    results = [None] * len(items)
    waiting = list(range(len(items)))
    running = {}
    own_free = True
    limit = max(1, limit)
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=limit) as pool:
            while waiting or running:
                while waiting and len(running) < limit:
                    if own_free:
                        token, own_free = b"", False
                    else:
                        token = slots.take()
                        if token is None:
                            break
                    index = waiting.pop(0)
                    running[pool.submit(function, items[index])] = (index, token)

                # Poll for a token only while a job waits for one
                hungry = bool(waiting) and len(running) < limit
                done, _ = concurrent.futures.wait(
                    running, timeout=0.5 if hungry else None,
                    return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    index, token = running.pop(future)
                    if token:
                        slots.give(token)
                    else:
                        own_free = True
                    results[index] = future.result()
    finally:
        for _, token in running.values():
            if token:
                slots.give(token)
    return results


_cache = {}


def cocotb_config(option):
    if option not in _cache:
        _cache[option] = subprocess.check_output(["cocotb-config", option], text=True).strip()
    return _cache[option]


def pygpi_entry():
    if "entry" not in _cache:
        _cache["entry"] = subprocess.check_output(
            [sys.executable, "-m", "cocotb_tools.config", "--pygpi-entry-point"], text=True).strip()
    return _cache["entry"]


def read_known(path):
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def add_sim_options(parser):
    parser.add_argument("--sim", required=True, help="command template with {files} {top} {args}")
    parser.add_argument("--files", nargs="+", default=["rtl/adm.f", "rtl/checkers/checkers.f"])
    parser.add_argument("--error-re", required=True)
    parser.add_argument("--error-time-re", default="")
    parser.add_argument("--ticks-per-ns", type=float, default=1000.0)
    parser.add_argument("--build-error-re", default="")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build", default=os.path.join(REPO, "build", "test"))
    parser.add_argument("--first", default="", help="job names to start first, in this order")


def first_ordered(jobs, first):
    # Long modules start first, so that the pool ends close together
    rank = {name: index for index, name in enumerate(first.split())}
    return sorted(jobs, key=lambda job: rank.get(job.name, len(rank)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    add_sim_options(parser)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--known", default=os.path.join(REPO, "dv", "known_failures.txt"))
    parser.add_argument("job", nargs="+", help="name|module|top|seed[|simulator arguments[|sources]]")
    options = parser.parse_args()
    options.build = os.path.abspath(options.build)

    jobs = [parse_job(text) for text in options.job]
    known = read_known(options.known)

    # Started in the order of --first, reported in the order given
    started = first_ordered(jobs, options.first)
    outcomes = run_all(lambda job: run_job(job, options), started, options.jobs)
    outcomes.sort(key=lambda outcome: jobs.index(outcome.job))

    passed = failed = 0
    unexpected = []
    for outcome in outcomes:
        for result in outcome.results:
            full = f"{outcome.job.name}.{result.name}" if result.name else outcome.job.name
            if result.passed:
                passed += 1
                note = "  (listed as known failure)" if full in known else ""
                print(f"PASS   {full}{note}")
            elif full in known:
                failed += 1
                print(f"KNOWN  {full}: {result.reason}  [{known[full]}]")
            else:
                failed += 1
                unexpected.append(full)
                print(f"FAIL   {full}: {result.reason}")
    if unexpected:
        print(f"{len(unexpected)} failures not in {os.path.relpath(options.known, REPO)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
