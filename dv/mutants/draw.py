#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from the datapath. A later draw keeps every row already in the
table and only adds new ones.
"""

import argparse
import csv
import fnmatch
import glob
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COLUMNS = ["id", "file", "line", "old", "new", "kind", "test"]

# Each block draws from its own files, leaving out its top and wrappers
BLOCKS = {
    "engine": {
        "prefix": "M",
        "include": "adm_*.v",
        "skip": ("adm_risk_*.v", "adm_book_*.v"),
        "excluded": {"adm_top.v", "adm_ram_1r1w.v"},
    },
    "risk": {
        "prefix": "R",
        "include": "adm_risk_*.v",
        "skip": (),
        "excluded": {"adm_risk_top.v", "adm_risk_ram.v", "adm_risk_sync.v"},
    },
    "book": {
        "prefix": "K",
        "include": "adm_book_*.v",
        "skip": (),
        "excluded": {"adm_book_top.v", "adm_book_ram.v"},
    },
}

# Lines that only declare or frame
SKIP_RE = re.compile(
    r"^\s*(`|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b|"
    r"localparam\b|parameter\b|function\b|endfunction|task\b|endtask|generate\b|endgenerate|"
    r"begin\b|end\b|else\s*begin|else\s*$|case\b|casez\b|endcase|default\s*:|initial\b|"
    r"for\b|if\s*\(\s*rst\s*\)|\)|\(|\.[a-zA-Z_]\w*\s*\()"
)

# The reset branch of a clocked block, begin on the same line or one statement
RESET_RE = re.compile(r"^\s*if\s*\(\s*rst\s*\)\s*(begin\b)?(.*)$")

CONTROL_RE = re.compile(
    r"state|valid|ready|pend|dirty|grant|req|busy|squash|commit|spec|launch|fire|stall|"
    r"ack|enable|_en\b|ptr|pointer|count|credit|deficit|lap|hold|sel|last|first|done|"
    r"open|clear|live|stale|sync|lock|gate|pass|drop|wait|phase|slot|bank|row|cycle|"
    r"pick|send|turn|tag|match|hit|full|empty|snapshot|changed|ok\b|err|resp|mask|flag|"
    r"load|land|take|skid|fifo|head|tail|arb|win|idle|request|hazard|fresh|kill|flush|bypass|"
    r"alive|event|trace|strobe",
    re.IGNORECASE,
)

# Unit to the top-level test that should catch its faults, where the unit has
# no bench of its own. The test column can still be edited before a first run.
UNIT_TESTS = {
    "ingress": "test_protocol",
    "store": "test_pricing",
    "sched": "test_targets",
    "net": "test_pricing",
    "qual": "test_pricing",
    "conflate": "test_random",
    "csr": "test_registers",
}
DEFAULT_TEST = "test_random"

# The gate's units and the module of its tests aimed at each
RISK_UNIT_TESTS = {
    "intake": "test_stalls",
    "egress": "test_stalls",
    "fifo": "test_stalls",
    "ref": "test_reference",
    "slots": "test_flow",
    "exposure": "test_limits",
    "check": "test_checks",
    "csr": "test_kill",
}

# The order-book builder's units and the module of its tests aimed at each
BOOK_UNIT_TESTS = {
    "ingress": "test_opcodes",
    "orders": "test_capacity",
    "levels": "test_deep",
    "alloc": "test_capacity",
    "publish": "test_publish",
    "csr": "test_registers",
}


def strip_comment(text):
    return text.split("//")[0].rstrip()


def assignment_span(code):
    # The nonblocking assignment operator is not a comparison
    match = re.match(r"^\s*[^=<>!;?]*?<=", code)
    return match.span() if match else (0, 0)


def mutations(code):
    """Every fault the operator list gives for one line, in a fixed order."""
    found = []
    protect_end = assignment_span(code)[1]
    head, body = code[:protect_end], code[protect_end:]

    def replace_each(pattern, replacement, kind):
        for match in re.finditer(pattern, body):
            new_body = body[: match.start()] + replacement(match) + body[match.end():]
            found.append((kind, head + new_body))

    replace_each(r"==", lambda m: "!=", "eq-to-ne")
    replace_each(r"!=", lambda m: "==", "ne-to-eq")
    replace_each(r"(?<![<>=!])<(?![<=])", lambda m: "<=", "lt-to-le")
    replace_each(r"(?<![<>=!])<=", lambda m: "<", "le-to-lt")
    replace_each(r"(?<![<>=!-])>(?![>=])", lambda m: ">=", "gt-to-ge")
    replace_each(r"(?<![<>=!])>=", lambda m: ">", "ge-to-gt")
    replace_each(r"&&", lambda m: "||", "and-to-or")
    replace_each(r"\|\|", lambda m: "&&", "or-to-and")
    replace_each(r"(?<![&~])&(?!&)", lambda m: "|", "band-to-bor")
    replace_each(r"(?<![|~])\|(?!\|)", lambda m: "&", "bor-to-band")
    replace_each(r"(?<=[\w\)\]] )\+(?= )", lambda m: "-", "add-to-sub")
    replace_each(r"(?<=[\w\)\]] )-(?= )", lambda m: "+", "sub-to-add")
    replace_each(r"(?<=[\s(])!(?!=)", lambda m: "", "drop-not")
    replace_each(r"(?<=[\s(])~(?![&|^])", lambda m: "", "drop-invert")
    replace_each(r" (\+|&&|\|\|) [\w\[\]:.']+(?=[\s;)])", lambda m: "", "drop-term")
    replace_each(r"(\d+)'([bdh])([0-9a-fA-F_]+)", lambda m: bump_constant(m), "constant")
    replace_each(r"\b[a-z]\w*\[(\d+)\]", lambda m: "1'b0", "stuck-0")
    replace_each(r"\b[a-z]\w*\[(\d+)\]", lambda m: "1'b1", "stuck-1")
    condition = re.match(r"^(\s*(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", code)
    if condition:
        found.append(("invert-if", f"{condition.group(1)}(!({condition.group(2)})){condition.group(3) or ''}"))
    return [(kind, new) for kind, new in found if new != code]


def bump_constant(match):
    width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
    limit = (1 << int(width)) - 1
    value = value + 1 if value < limit else value - 1
    text = {"b": format(value, f"0{len(digits)}b"), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{base}{text}"


def classify(code):
    # Conditions are control. An assignment goes by the signal it drives.
    if re.match(r"^\s*(else\s+)?if\b", code):
        return "control"
    target = re.match(r"^\s*(?:assign\s+)?([^=<>!;?]*?)\s*<?=[^=]", code)
    text = target.group(1) if target else code
    return "control" if CONTROL_RE.search(text) else "datapath"


def pick_fault(code, seed):
    # First the operator, then which of its places on the line
    choices = mutations(code)
    rng = random.Random(seed)
    kind = rng.choice(sorted({kind for kind, _ in choices}))
    return rng.choice([new for each, new in choices if each == kind])


def reset_branch_lines(text_lines):
    """Line numbers inside the reset branch of a clocked block."""
    inside = set()
    depth = 0
    for number, text in enumerate(text_lines, start=1):
        code = strip_comment(text)
        if depth == 0:
            start = RESET_RE.match(code)
            if not start:
                continue
            if not start.group(1):
                # One statement on the same line, else the next line alone
                if start.group(2).strip():
                    inside.add(number)
                else:
                    depth = -1
                continue
            depth = 1
            code = code[start.end():]
        elif depth == -1:
            inside.add(number)
            depth = 0
            continue
        else:
            inside.add(number)
        for token in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if token == "begin" else -1
            if depth == 0:
                break
    return inside


def candidates(rtl_dir, block, skip_reset=False):
    lines = {"control": [], "datapath": []}
    for path in sorted(glob.glob(os.path.join(rtl_dir, block["include"]))):
        name = os.path.basename(path)
        if name in block["excluded"]:
            continue
        if any(fnmatch.fnmatch(name, pattern) for pattern in block["skip"]):
            continue
        with open(path) as handle:
            text_lines = handle.read().splitlines()
        reset_lines = reset_branch_lines(text_lines) if skip_reset else set()
        for number, text in enumerate(text_lines, start=1):
            code = strip_comment(text)
            if number in reset_lines:
                continue
            if not code.strip() or SKIP_RE.match(code):
                continue
            if not mutations(code):
                continue
            kind = classify(code)
            lines[kind].append(f"{name}:{number}")
    return lines


def shuffle(items, seed, scratch):
    # shuf reads its randomness from a byte stream made from the seed
    source = os.path.join(scratch, f"random_{seed}.bin")
    with open(source, "wb") as handle:
        handle.write(hashlib.shake_256(f"adm-mutants-{seed}".encode()).digest(1 << 16))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def test_for(file_name):
    if file_name.startswith("adm_book_"):
        unit = file_name[len("adm_book_"):-len(".v")].split("_")[0]
        return BOOK_UNIT_TESTS.get(unit, DEFAULT_TEST)
    if file_name.startswith("adm_risk_"):
        unit = file_name[len("adm_risk_"):-len(".v")]
        return RISK_UNIT_TESTS.get(unit, DEFAULT_TEST)
    unit = file_name[len("adm_"):-len(".v")].split("_")[0]
    benches = sorted(glob.glob(os.path.join(REPO, "dv", "unit", unit, "test_*.py")))
    if benches:
        return os.path.splitext(os.path.basename(benches[0]))[0]
    return UNIT_TESTS.get(unit, DEFAULT_TEST)


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(handle, rows):
    writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                            escapechar="\\", lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default=os.path.join(REPO, "rtl"))
    parser.add_argument("--table", default=os.path.join(REPO, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2027)
    parser.add_argument("--skip-reset", action="store_true",
                        help="leave out every line in the reset branch of a clocked block")
    parser.add_argument("--dry-run", action="store_true", help="print the new rows only")
    options = parser.parse_args()

    rows = read_table(options.table)
    taken = {(row["file"], row["old"].strip()) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    block = BLOCKS[options.block]
    pool = candidates(options.rtl, block, options.skip_reset)

    added = []
    with tempfile.TemporaryDirectory() as scratch:
        for index, kind in enumerate(["control", "datapath"]):
            want = options.count // 2 + (options.count % 2 if index == 0 else 0)
            drawn = shuffle(pool[kind], options.seed + len(rows) + index, scratch)
            for place in drawn:
                if want == 0:
                    break
                name, number = place.split(":")
                with open(os.path.join(options.rtl, name)) as handle:
                    text = handle.read().splitlines()[int(number) - 1]
                code = strip_comment(text)
                if (f"rtl/{name}", code.strip()) in taken:
                    continue
                new = pick_fault(code, f"{options.seed}:{place}")
                added.append({
                    "id": f"{block['prefix']}{next_id:02d}",
                    "file": f"rtl/{name}",
                    "line": number,
                    "old": code.strip(),
                    "new": new.strip(),
                    "kind": kind,
                    "test": test_for(name),
                })
                taken.add((f"rtl/{name}", code.strip()))
                next_id += 1
                want -= 1
            if want:
                print(f"only {len(pool[kind])} {kind} lines to draw from", file=sys.stderr)
                return 1

    if options.dry_run:
        write_table(sys.stdout, added)
    else:
        with open(options.table, "w", newline="") as handle:
            write_table(handle, rows + added)
        print(f"{len(added)} rows added to {os.path.relpath(options.table, REPO)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
