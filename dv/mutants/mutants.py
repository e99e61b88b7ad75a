#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUTANT_TABLE", os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "note"]

# UNITS
# Each unit's files and the test that runs against its faults. A file pattern
# listed ahead of the unit's own takes its test.
UNITS = [
    ("regs", r"dsc_regs_protect\.v", "protect"),
    ("regs", r"dsc_regs.*\.v", "regs"),
    ("timebase", r"dsc_timebase_convert\.v", "timebase_convert"),
    ("timebase", r"dsc_timebase.*\.v", "timebase_sequencer"),
    ("ingest", r"dsc_ingest.*\.v", "ingest_default"),
    ("predictor", r"dsc_predictor.*\.v", "predictor_default"),
    ("ledger", r"dsc_ledger.*\.v", "ledger"),
    ("splitter", r"dsc_(splitter.*|merge_node)\.v", "splitter_default"),
    ("packer", r"dsc_packer.*\.v", "packer_default"),
    ("dba", r"dsc_dba.*\.v", "dba_default"),
    ("emitter", r"dsc_emitter.*\.v", "emitter"),
    ("stats", r"dsc_stats.*\.v", "stats"),
]
UNIT_ORDER = ["regs", "timebase", "ingest", "predictor", "ledger",
              "splitter", "packer", "dba", "emitter", "stats"]

# RUN ORDER
# Rows start longest first, so that the pool does not end on one long row.
# The estimate is the row's seconds in the last results.tsv of the build
# folder, else the typical seconds of a row against its test on two shared
# cores, else this default.
TEST_SECONDS = {
    "ledger": 110, "emitter": 60, "regs": 45, "dba_default": 30, "packer_default": 25,
    "protect": 25, "stats": 15, "splitter_default": 13, "predictor_default": 13,
}
DEFAULT_SECONDS = 10

# What a row's copy of the tree holds: the sources, the testbench and the
# make files that build-check and test-NAME read.
TREE = ["Makefile", "rtl", "dv", "tools"]

CONTROL_NAME = re.compile(
    r"(valid|ready|state|enable|start|done|busy|last|end|flag|hold|grant|request|"
    r"pending|active|stall|full|empty|run|flush|clear|phase|select|_en\b)", re.I)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b|"
    r"localparam\b|parameter\b|module\b|endmodule|function\b|endfunction|begin\b|end\b|"
    r"else\s*$|else begin|endcase|endgenerate|generate\b|case\b|casez\b|default\b|\.|\)|"
    r"assert\b|cover\b|initial\b|\$)")

# OPERATORS
# The fixed list, tried in this order from a rotating start. Each entry is a
# name, the kinds of line it applies to and a pattern with its replacement.
OPERATORS = [
    ("negate-condition", "control", r"\bif \((.*)\)(\s*begin)?\s*$", None),
    ("eq-to-ne", "any", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", "any", r"!=(?!=)", "=="),
    ("and-to-or", "any", r"&&", "||"),
    ("or-to-and", "any", r"\|\|", "&&"),
    ("lt-to-le", "any", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", "any", r">=", ">"),
    ("gt-to-ge", "any", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", "any", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", "any", r"(?<![-])-(?![->:1])", "+"),
    ("bitand-to-or", "any", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-and", "any", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-or", "any", r"\^", "|"),
    ("drop-not", "any", r"!(?!=)|~", ""),
    ("one-to-zero", "any", r"1'b1", "1'b0"),
    ("zero-to-one", "any", r"1'b0", "1'b1"),
]


def unit_of(name):
    for unit, pattern, test in UNITS:
        if re.fullmatch(pattern, name):
            return unit, test
    return None, None


def split_statement(text):
    """Return (prefix, mutable part) of a line; the part left of an assignment is kept."""
    match = re.match(r"^(\s*(?:assign\s+)?[\w\[\]\.:+\-\s`{},]+?\s*(?:<=|=)(?!=)\s*)(.*)$", text)
    if match and not re.match(r"^\s*(if|else)\b", text):
        return match.group(1), match.group(2)
    return "", text


def masked(body):
    """Blank out bit selects and replication counts, where a fault only breaks the build."""
    chars = list(body)
    depth = 0
    for index, char in enumerate(body):
        if char == "[":
            depth += 1
        if depth:
            chars[index] = " "
        if char == "]":
            depth = max(depth - 1, 0)
    text = "".join(chars)
    for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", text):
        start, end = match.span(1)
        text = text[:start] + " " * (end - start) + text[end:]
    return text


def find(pattern, body):
    return re.search(pattern, masked(body))


def applicable(text, kind):
    prefix, body = split_statement(text)
    found = []
    for name, scope, pattern, replacement in OPERATORS:
        if scope == "control" and kind != "control":
            continue
        if name == "negate-condition":
            if re.search(pattern, text):
                found.append(name)
        elif find(pattern, body):
            found.append(name)
    return found


def mutate(text, operator):
    if operator == "negate-condition":
        return re.sub(OPERATORS[0][2], lambda m: "if (!(%s))%s" % (m.group(1), m.group(2) or ""),
                      text, count=1)
    prefix, body = split_statement(text)
    for name, _, pattern, replacement in OPERATORS:
        if name == operator:
            match = find(pattern, body)
            return prefix + body[:match.start()] + replacement + body[match.end():]
    raise ValueError(operator)


def classify(text):
    if re.match(r"^\s*(end\s+)?(else\s+)?if\b", text) or "?" in text:
        return "control"
    prefix, _ = split_statement(text)
    if prefix and CONTROL_NAME.search(prefix):
        return "control"
    return "data"


def candidates():
    """Every mutable line of the ten units, as (unit, kind, path, number, text)."""
    result = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        unit, _ = unit_of(name)
        if unit is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().split("\n")
        in_body = False
        reset_indent = None
        for number, text in enumerate(lines, 1):
            indent = len(text) - len(text.lstrip())
            if re.match(r"^\s*\);\s*$", text):
                in_body = True
                continue
            # Reset values are left alone: the block's own reset test covers them.
            if reset_indent is not None and text.strip() and indent <= reset_indent:
                reset_indent = None
            if "rst_n" in text:
                if re.match(r"^\s*if \(!rst_n\)", text):
                    reset_indent = indent
                continue
            if reset_indent is not None:
                continue
            if not in_body or SKIP_LINE.match(text) or not text.strip():
                continue
            if "//" in text or text.count("(") != text.count(")"):
                continue
            if re.match(r"^\s*for\b", text) or "begin :" in text:
                continue
            if not re.search(r"(;|\bbegin|\))\s*$", text):
                continue
            kind = classify(text)
            if applicable(text, kind):
                result.append((unit, kind, path, number, text))
    return result


def random_source(seed, folder):
    path = os.path.join(folder, "random-source")
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(b"%d:%d" % (seed, block)).digest())
    return path


def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit("mutants: table line not understood: %s" % line.rstrip())
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def changed_lines(commit):
    """Lines of rtl/ added or changed since the commit, by their number in the current tree."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", commit, "--", "rtl"],
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    path = None
    for line in diff.split("\n"):
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            start = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            changed.update((path, number) for number in range(start, start + count))
    return changed


def blamed_lines(commits):
    """Lines of rtl/ that git blame puts on one of the commits, by their number in the current tree."""
    wanted = set()
    for commit in commits:
        wanted.add(subprocess.run(["git", "-C", ROOT, "rev-parse", "--verify", commit + "^{commit}"],
                                  capture_output=True, text=True, check=True).stdout.strip())
    blamed = set()
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if unit_of(name)[0] is None:
            continue
        path = os.path.join("rtl", name)
        # Moved and copied lines keep their commit, so a line of a file split
        # off later still counts for the commit that wrote it.
        porcelain = subprocess.run(["git", "-C", ROOT, "blame", "--porcelain", "-w", "-M", "-C",
                                    "--", path], capture_output=True, text=True, check=True).stdout
        for line in porcelain.split("\n"):
            header = re.match(r"^([0-9a-f]{40}) \d+ (\d+)(?: (\d+))?$", line)
            if header and header.group(1) in wanted:
                blamed.add((path, int(header.group(2))))
    return blamed


def draw(arguments):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [entry for entry in candidates() if (entry[2], entry[4].strip()) not in taken]
    if arguments.since:
        changed = changed_lines(arguments.since)
        pool = [entry for entry in pool if (entry[2], entry[3]) in changed]
    if arguments.commits:
        blamed = blamed_lines(arguments.commits.split(","))
        pool = [entry for entry in pool if (entry[2], entry[3]) in blamed]
    if arguments.exclude:
        excluded = {os.path.join("rtl", name) for name in arguments.exclude.split(",")}
        pool = [entry for entry in pool if entry[2] not in excluded]
    restricted = bool(arguments.since or arguments.commits)

    # The count is spread evenly over all ten units, or with --since or
    # --commits over the units with a line in the pool, also when --units
    # draws only some of them.
    units = [unit for unit in UNIT_ORDER
             if not restricted or any(entry[0] == unit for entry in pool)]
    per_unit = arguments.count // len(units)
    if per_unit * len(units) != arguments.count:
        sys.exit("mutants: the count must be a multiple of %d units" % len(units))
    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        for index, unit in enumerate(units):
            if arguments.units and unit not in arguments.units.split(","):
                continue
            # Control and data lines alternate between units, so half are control.
            # With --since or --commits, a slot whose unit has no line of its
            # kind left goes to the first unit in order that has one.
            for slot in range(per_unit):
                kind = "control" if (index * per_unit + slot) % 2 == 0 else "data"
                used = {(entry[2], entry[3]) for entry in drawn}
                for owner in [unit] + (units if restricted else []):
                    lines = ["%s:%d" % (e[2], e[3]) for e in pool
                             if e[0] == owner and e[1] == kind and (e[2], e[3]) not in used]
                    if lines:
                        break
                if not lines:
                    sys.exit("mutants: no %s line left in %s" % (kind, unit))
                source = random_source(arguments.seed * 1000 + len(drawn), folder)
                chosen = subprocess.run(["shuf", "-n", "1", "--random-source=" + source],
                                        input="\n".join(lines) + "\n", capture_output=True,
                                        text=True, check=True).stdout.strip()
                drawn.append(next(e for e in pool if "%s:%d" % (e[2], e[3]) == chosen))
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the tree, never\n")
            handle.write("# to the product. Drawn by dv/mutants/mutants.py draw; rows are only added.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for offset, (unit, kind, path, number, text) in enumerate(drawn):
            options = applicable(text, kind)
            operator = options[(next_id + offset) % len(options)]
            _, test = unit_of(os.path.basename(path))
            new = mutate(text, operator)
            handle.write("\t".join(["m%02d" % (next_id + offset), unit, kind, path, str(number),
                                    operator, text.strip(), new.strip(), test, "-"]) + "\n")
    print("mutants: %d rows added to %s" % (len(drawn), os.path.relpath(TABLE, ROOT)))


def locate(row, tree):
    """The file and line of the row's old text: its own line, else the one match in the unit."""
    path = os.path.join(tree, row["file"])
    if os.path.exists(path):
        with open(path) as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if 0 < number <= len(lines) and lines[number - 1].strip() == row["old"]:
            return path, lines, number
    # A line that moved is the same line: in its own file the match nearest
    # its old number, else the one match in a file split off the unit.
    if os.path.exists(path):
        own = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if own:
            return path, lines, min(own, key=lambda found: abs(found - int(row["line"])))
    matches = []
    for name in sorted(os.listdir(os.path.join(tree, "rtl"))):
        if unit_of(name)[0] != row["unit"]:
            continue
        with open(os.path.join(tree, "rtl", name)) as handle:
            lines = handle.read().split("\n")
        matches += [(os.path.join(tree, "rtl", name), lines, i + 1)
                    for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else (None, None, None)


def apply(row, tree):
    path, lines, number = locate(row, tree)
    if path is None:
        return "line gone"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def unit_top(row):
    """The unit's own top module, which build-check elaborates alone."""
    return "dsc_" + row["unit"]


def copy_tree(tree):
    os.makedirs(tree)
    for name in TREE:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, name),
                            ignore=shutil.ignore_patterns("build", "obj_dir", "__pycache__"))
        else:
            shutil.copy2(source, tree)


# The copy's own build folder, also when the make that started this script
# was given another one, which its sub-makes would otherwise inherit and share.
TREE_MAKE = ["make", "BUILD_DIR=build"]


def run_environment():
    # grep reads a long log forty times slower in a UTF-8 locale, and the log
    # of a killed unit test can reach a gigabyte (about 100 s against 3 s
    # for the judge's last-line grep on the emitter).
    environment = dict(os.environ)
    environment["LC_ALL"] = "C"
    return environment


# What a row keeps once its verdict is known: its run.log, the copy's sources
# and the result, seconds and log of each test run. The rest of the copy's
# build folder goes, the simulator's model cache included (about 100 MB a
# row). A killed test can write a log of over a gigabyte, so a longer log
# keeps only its first 256 KiB and its last 64 KiB.
LOG_HEAD = 256 * 1024
LOG_TAIL = 64 * 1024


def trim_log(path):
    size = os.path.getsize(path)
    if size <= LOG_HEAD + LOG_TAIL:
        return
    with open(path, "rb") as handle:
        head = handle.read(LOG_HEAD)
        handle.seek(size - LOG_TAIL)
        tail = handle.read()
    head = head[:head.rfind(b"\n") + 1]
    tail = tail[tail.find(b"\n") + 1:]
    cut = size - len(head) - len(tail)
    with open(path + ".trimmed", "wb") as handle:
        handle.write(head + b"[mutants: %d bytes cut]\n" % cut + tail)
    os.replace(path + ".trimmed", path)


def prune(tree):
    build = os.path.join(tree, "build")
    if not os.path.isdir(build):
        return
    for name in os.listdir(build):
        if name == "sim":
            continue
        path = os.path.join(build, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        else:
            os.remove(path)
    for folder, _, files in os.walk(os.path.join(build, "sim")):
        if "run.log" in files:
            trim_log(os.path.join(folder, "run.log"))


def run_one(row, arguments):
    outcome = judge_row(row, arguments)
    prune(os.path.join(arguments.build, row["id"], "tree"))
    return outcome


def judge_row(row, arguments):
    folder = os.path.join(arguments.build, row["id"])
    tree = os.path.join(folder, "tree")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    times = {}
    began = time.time()
    copy_tree(tree)
    problem = apply(row, tree)
    times["copy"] = time.time() - began
    if problem:
        return row, problem, "", times
    environment = run_environment()
    log = os.path.join(folder, "run.log")
    with open(log, "w") as handle:
        # The unit's files are elaborated alone at their default parameters,
        # which are those of the default build.
        began = time.time()
        built = subprocess.run(TREE_MAKE + ["-C", tree, "build-check-" + unit_top(row)], stdout=handle,
                               stderr=subprocess.STDOUT, env=environment)
        times["check"] = time.time() - began
        if built.returncode != 0:
            return row, "does not build", log, times
        seeds = subprocess.run(TREE_MAKE + ["-s", "--no-print-directory", "-C", tree,
                                "seeds-" + row["test"]], capture_output=True, text=True,
                               env=environment).stdout.split()
        # One seed at a time, in the table's order, up to the first that
        # kills: a failure other than a time-out.
        ran = None
        times["seeds"] = []
        for seed in seeds or [""]:
            handle.flush()
            began = time.time()
            ran = subprocess.run(TREE_MAKE + ["-C", tree, "test-" + row["test"],
                                  "SIM_TIMEOUT=%d" % arguments.timeout] +
                                 (["SEED=" + seed] if seed else []),
                                 stdout=handle, stderr=subprocess.STDOUT, env=environment)
            times["seeds"].append(time.time() - began)
            handle.flush()
            with open(log) as reading:
                failed = [line for line in reading if re.match(r"^FAIL ", line)]
            if any("time-out" not in line for line in failed):
                break
    with open(log) as handle:
        results = [line for line in handle if re.match(r"^(PASS|FAIL|KNOWN) ", line)]
    if not results:
        return row, "no result", log, times
    failed = [line for line in results if line.startswith("FAIL")]
    if any("time-out" not in line for line in failed):
        return row, "killed", log, times
    if failed:
        return row, "survived (time-out only)", log, times
    if ran.returncode != 0:
        return row, "no result", log, times
    return row, "survived", log, times


def timing(times):
    """Seconds spent on the copy, the build check and each seed's run."""
    parts = ["copy %.0f" % times.get("copy", 0)]
    if "check" in times:
        parts.append("check %.0f" % times["check"])
    if times.get("seeds"):
        parts.append("seeds %s" % "+".join("%.0f" % seconds for seconds in times["seeds"]))
    return ", ".join(parts)


def total_seconds(times):
    return times.get("copy", 0) + times.get("check", 0) + sum(times.get("seeds", []))


def estimates(build):
    """The seconds of each row in the last results.tsv of the build folder."""
    found = {}
    path = os.path.join(build, "results.tsv")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 8 and re.fullmatch(r"\d+", fields[6]):
                    found[fields[0]] = int(fields[6])
    return found


def run(arguments):
    rows = read_table()
    if not rows:
        sys.exit("mutants: the table %s is empty" % os.path.relpath(TABLE, ROOT))
    if arguments.only:
        wanted = arguments.only.split(",")
        rows = [row for row in rows if row["id"] in wanted]
        unknown = sorted(set(wanted) - set(row["id"] for row in rows))
        if unknown:
            sys.exit("mutants: no row %s in the table" % ",".join(unknown))
    os.makedirs(arguments.build, exist_ok=True)
    last = estimates(arguments.build)
    order = sorted(rows, key=lambda row: -last.get(
        row["id"], TEST_SECONDS.get(row["test"], DEFAULT_SECONDS)))
    began = time.time()
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        done = dict((outcome[0]["id"], outcome)
                    for outcome in pool.map(lambda row: run_one(row, arguments), order))
    outcomes = [done[row["id"]] for row in rows]
    failures = 0
    waived = 0
    known = 0
    summary = os.path.join(arguments.build, "results.tsv")
    with open(summary, "w") as handle:
        for row, status, log, times in outcomes:
            note = row["note"]
            verdict = "ok"
            if status != "killed":
                # A note stands only for a row that ran to the end and survived.
                # A row that did not build, lost its line, gave no result or
                # timed out fails whatever its note says.
                if status != "survived":
                    verdict = "FAIL"
                    failures += 1
                elif note.startswith("equivalent:"):
                    verdict = "equivalent"
                elif note.startswith("waived:"):
                    waived += 1
                    verdict = "waived"
                elif note.startswith("open:"):
                    # A survivor still without a kill or a proof is reported and
                    # listed among the known issues, like a known failing test.
                    known += 1
                    verdict = "KNOWN"
                else:
                    verdict = "FAIL"
                    failures += 1
            line = "%s\t%s\t%s:%s\t%s\t%s\t%s\t%.0f\t%s" % (
                row["id"], row["test"], row["file"], row["line"], row["operator"], status, verdict,
                total_seconds(times), timing(times))
            handle.write(line + "\n")
            print(line)
    killed = sum(1 for _, status, _, _ in outcomes if status == "killed")
    spent = [total_seconds(times) for _, _, _, times in outcomes]
    print("mutants: %.0f s of row time in %.0f s on %d jobs, longest row %.0f s" %
          (sum(spent), time.time() - began, arguments.jobs, max(spent, default=0)))
    print("mutants: %d of %d killed, %d waived, %d known survivors, %d failing" %
          (killed, len(outcomes), waived, known, failures))
    if waived > 2:
        print("mutants: more than two waivers")
        failures += 1
    return 1 if failures else 0


def relocate(arguments):
    """Give every row the place of its line in the working tree, followed from a commit."""
    rows = read_table()
    moved = 0
    lost = 0
    for row in rows:
        number = int(row["line"])
        # Follow the line through the hunks of git diff, which keeps a line that
        # only moved apart from other lines of the same text
        diff = subprocess.run(["git", "diff", "-U0", arguments.since, "--", row["file"]], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
        shift = 0
        followed = number
        for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", diff, re.M):
            old_start, old_count = int(hunk.group(1)), int(hunk.group(2) or 1)
            new_count = int(hunk.group(4) or 1)
            old_end = old_start + old_count - 1 if old_count else old_start
            if old_count and old_start <= number <= old_end:
                followed = None
                break
            if (old_count and old_end < number) or (not old_count and old_start < number):
                shift += new_count - old_count
        path = os.path.join(ROOT, row["file"])
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        if followed is not None:
            followed += shift
            if not (0 < followed <= len(lines) and lines[followed - 1].strip() == row["old"]):
                followed = None
        if followed is not None:
            place = (row["file"], followed)
        else:
            found, _, found_number = locate(row, ROOT)
            if found is None:
                print("mutants: %s: line gone" % row["id"])
                lost += 1
                continue
            place = (os.path.relpath(found, ROOT), found_number)
            print("mutants: %s: line changed since %s, found by its text at %s:%d"
                  % (row["id"], arguments.since, place[0], place[1]))
        if place != (row["file"], number):
            print("mutants: %s: %s:%d is now %s:%d" % (row["id"], row["file"], number, place[0], place[1]))
            row["file"], row["line"] = place[0], str(place[1])
            moved += 1
    # Rewrite the rows in place and keep every comment line where it is
    output = []
    by_id = {row["id"]: row for row in rows}
    with open(TABLE) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if not line.startswith("#") and fields[0] in by_id:
                line = "\t".join(by_id[fields[0]][column] for column in COLUMNS) + "\n"
            output.append(line)
    with open(TABLE, "w") as handle:
        handle.write("".join(output))
    print("mutants: %d rows moved, %d lines gone" % (moved, lost))
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, required=True)
    drawing.add_argument("--units", default="", help="comma-separated units, all by default")
    drawing.add_argument("--since", default="", help="draw only lines changed since this commit")
    drawing.add_argument("--commits", default="",
                         help="comma-separated commits; draw only lines that git blame, following "
                              "moved and copied lines, puts on one of them")
    drawing.add_argument("--exclude", default="",
                         help="comma-separated files of rtl/ to draw no line from")
    running = commands.add_parser("run")
    running.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=600)
    running.add_argument("--only", default="", help="comma-separated row ids, every row by default")
    listing = commands.add_parser("candidates")
    relocating = commands.add_parser("relocate")
    relocating.add_argument("--since", required=True,
                            help="the commit at which every row's file and line were last right")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
    elif arguments.command == "relocate":
        sys.exit(relocate(arguments))
    elif arguments.command == "candidates":
        for unit, kind, path, number, text in candidates():
            print("%s\t%s\t%s:%d\t%s\t%s" % (unit, kind, path, number, ",".join(applicable(text, kind)),
                                           text.strip()))
    else:
        sys.exit(run(arguments))


if __name__ == "__main__":
    main()
