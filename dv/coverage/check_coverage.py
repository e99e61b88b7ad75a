#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

LIMIT = 90.0
SOURCES = "rtl/dsc_*.v"
COVER_ROOT = "dv"
HEADER = "# SystemC::Coverage-3"
DECISIONS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

errors = []


def fail(text):
    errors.append(text)


def line_set(spec):
    lines = set()
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# COVERAGE DATA
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text == HEADER:
                continue
            match = re.fullmatch(r"C '\x01(.*)' (\d+)", text)
            fields = {}
            if match:
                for item in match.group(1).split("\x01"):
                    key, mark, value = item.partition("\x02")
                    if not mark or key in fields:
                        match = None
                        break
                    fields[key] = value
            if not match or "t" not in fields or "f" not in fields:
                fail(f"{path}:{number}: line not understood: {text[:120]!r}")
                continue
            fields["f"] = os.path.normpath(fields["f"])
            try:
                fields["lines"] = line_set(fields["S"]) if fields.get("S") else set()
                fields["l"] = int(fields.get("l", "0"))
            except ValueError:
                fail(f"{path}:{number}: line numbers not understood: {text[:120]!r}")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def merge(results, no_data, out):
    inputs = []
    for result in results:
        words = open(result).read().split()
        status, test = (words[0], words[1]) if len(words) > 1 else ("?", result)
        data = os.path.join(os.path.dirname(result), "coverage.dat")
        if os.path.isfile(data):
            inputs.append(data)
        elif test in no_data:
            pass
        elif status == "KNOWN":
            print(f"no coverage data from the known failing run {result}")
        else:
            fail(f"coverage data missing: {data}")
    if not inputs:
        fail("no coverage data to merge")
        return None
    for data in inputs:
        read_points(data)
    merged = os.path.join(out, "coverage.dat")
    if os.path.exists(merged):
        os.remove(merged)
    command = ["verilator_coverage", "-write", merged] + inputs
    if subprocess.run(command).returncode != 0 or not os.path.isfile(merged):
        fail("verilator_coverage could not merge the data")
        return None
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out, "annotated"), merged],
                   stdout=subprocess.DEVNULL)
    return merged


# EXCLUSIONS
def read_exclusions(path, sources):
    excluded = defaultdict(dict)
    whole = {}
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        place = re.fullmatch(r"([^\s:]+)(?::(\d+)(?:-(\d+))?)?", fields[0])
        where = f"{path}:{number}"
        if len(fields) != 3 or not place:
            fail(f"{where}: expected FILE[:LINE[-LINE]] | source text | reason")
            continue
        if not fields[2]:
            fail(f"{where}: exclusion without a reason")
            continue
        name = place.group(1)
        if name not in sources:
            fail(f"{where}: {name} is not an RTL source")
            continue
        if not place.group(2):
            whole[name] = where
            continue
        first, last = int(place.group(2)), int(place.group(3) or place.group(2))
        body = sources[name]
        if last > len(body) or first > last or body[first - 1].strip() != fields[1]:
            fail(f"{where}: line {first} of {name} no longer reads '{fields[1]}'")
            continue
        for line in range(first, last + 1):
            excluded[name][line] = where
    return excluded, whole


# COVER POINTS
# Cover points are the labelled cover properties (cp_NAME) of the testbench
# and checkers. Each simulator run of make test appends "label count" lines to
# covers.txt beside its result, one per cover point that the run holds.
def declared_cover_points():
    properties, groups = [], []
    for folder, _, names in os.walk(COVER_ROOT):
        for name in sorted(names):
            if not name.endswith((".sv", ".svh", ".v")):
                continue
            path = os.path.normpath(os.path.join(folder, name))
            text = open(path, encoding="utf-8", errors="replace").read()
            text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
            text = re.sub(r"//[^\n]*", " ", text)
            properties += [(path, label) for label in
                           re.findall(r"\b(cp_\w+)\s*:\s*cover\s+property\b", text)]
            groups += [(path, group) for group in re.findall(r"\bcovergroup\s+(\w+)", text)]
    return properties, groups


def read_cover_runs(results):
    hits = defaultdict(int)
    runs = 0
    for result in results:
        if not os.path.isfile(result):
            fail(f"no result of make test: {result} (make coverage counts the cover points "
                 f"of make test, which must run first in the same folder)")
            continue
        text = open(result).read()
        words = text.split()
        status = words[0] if words else ""
        log = os.path.join(os.path.dirname(result), "covers.txt")
        if status not in ("PASS", "KNOWN", "FAIL"):
            fail(f"{result}: result not understood: {text.strip()[:120]!r}")
            continue
        if status == "FAIL":
            print(f"cover points of the failed run {result} not counted")
            continue
        runs += 1
        if not os.path.isfile(log):
            continue
        for number, text in enumerate(open(log, encoding="utf-8", errors="replace"), 1):
            match = re.fullmatch(r"(cp_\w+) (\d+)", text.strip())
            if not match:
                fail(f"{log}:{number}: line not understood: {text.strip()[:120]!r}")
                continue
            hits[match.group(1)] += int(match.group(2))
    return hits, runs


def check_cover_points(results):
    properties, groups = declared_cover_points()
    for path, group in groups:
        fail(f"{path}: covergroup {group} is not counted by the simulator runs; "
             f"write it as labelled cover properties")
    places = defaultdict(list)
    for path, label in properties:
        places[label].append(path)
    for label, paths in sorted(places.items()):
        if len(paths) > 1:
            fail(f"cover point {label} declared more than once: {', '.join(paths)}")
    hits, runs = read_cover_runs(results)
    if runs == 0:
        fail("no run of make test to count the cover points from")
    for label in sorted(set(hits) - set(places)):
        fail(f"cover log names {label}, which no file declares")
    unhit = []
    for label, paths in sorted(places.items()):
        if label not in hits:
            unhit.append(f"{paths[0]} {label} (in no run of make test)")
        elif hits[label] == 0:
            unhit.append(f"{paths[0]} {label}")
    return len(places), unhit, runs


# LINES AND BRANCHES
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def measure(points, sources, excluded):
    lines = defaultdict(dict)          # file -> line -> hit
    branches = defaultdict(dict)       # file -> (line, column, kind) -> count
    spans = {}                         # (file, line, column, kind) -> lines of the arm
    for point in points:
        name = point["f"]
        if name not in sources or point["t"] not in ("line", "branch"):
            continue
        for line in point["lines"]:
            lines[name][line] = lines[name].get(line, False) or point["count"] > 0
        if point.get("o") in DECISIONS:
            key = (point["l"], point.get("n", ""), point["o"])
            branches[name][key] = branches[name].get(key, 0) + point["count"]
            spans.setdefault((name,) + key, set()).update(point["lines"])

    used = set()
    dropped = [0, 0]
    for name, marks in excluded.items():
        for line, where in marks.items():
            if line in lines[name]:
                used.add(where)
                dropped[0] += 1
                if lines[name].pop(line):
                    fail(f"{where}: excluded line {name}:{line} was hit")
        for key in list(branches[name]):
            arm = spans[(name,) + key]
            if arm <= marks.keys() if arm else key[0] in marks:
                used.add(marks[min(arm)] if arm else marks[key[0]])
                dropped[1] += 1
                if branches[name].pop(key) > 0:
                    fail(f"excluded branch {name}:{key[0]} {key[2]} was hit")
    for marks in excluded.values():
        for where in set(marks.values()) - used:
            fail(f"{where}: exclusion matches no coverage point")
    return lines, branches, dropped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--no-data", default="", help="tests that run no simulation")
    parser.add_argument("--cover-runs", required=True,
                        help="result files of the simulator runs that count the cover points")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    sources = {}
    for name in sorted(fnmatch.filter(
            (os.path.join("rtl", entry) for entry in os.listdir("rtl")), SOURCES)):
        sources[name] = open(name).read().split("\n")
    if not sources:
        fail(f"no RTL sources match {SOURCES}")
    if not os.path.isfile(args.exclusions):
        fail(f"exclusions file missing: {args.exclusions}")
        excluded, whole = {}, {}
    else:
        excluded, whole = read_exclusions(args.exclusions, sources)

    merged = merge(args.results, set(args.no_data.split()), args.out)
    points = read_points(merged) if merged else []
    lines, branches, dropped = measure(points, sources, excluded)
    cover_total, unhit, cover_runs = check_cover_points(args.cover_runs.split())

    # FIGURES
    line_hit = sum(sum(marks.values()) for marks in lines.values())
    line_total = sum(len(marks) for marks in lines.values())
    branch_hit = sum(sum(count > 0 for count in arms.values()) for arms in branches.values())
    branch_total = sum(len(arms) for arms in branches.values())
    line_rate = percent(line_hit, line_total)
    branch_rate = percent(branch_hit, branch_total)
    never = sorted(set(sources) - set(lines) - set(whole))
    for name, where in whole.items():
        if name in lines:
            fail(f"{where}: {name} now has lines or branches in the data")

    rows = []
    for name in sources:
        if name in lines:
            line_hits = sum(lines[name].values())
            branch_hits = sum(c > 0 for c in branches[name].values())
            rows.append((percent(line_hits, len(lines[name])),
                         percent(branch_hits, len(branches[name])) if branches[name] else 100.0,
                         name, len(lines[name]), len(branches[name]),
                         shown(line_hits, len(lines[name])), shown(branch_hits, len(branches[name]))))
    rows.sort()

    summary = [
        f"line coverage    {line_rate:5.1f}%  ({line_hit} of {line_total} lines of {SOURCES}, "
        f"{dropped[0]} excluded)",
        f"branch coverage  {branch_rate:5.1f}%  ({branch_hit} of {branch_total} branches, "
        f"{dropped[1]} excluded)",
        f"cover points     {cover_total - len(unhit)} of {cover_total} hit "
        f"(in {cover_runs} simulator runs of make test)",
    ]
    summary += [f"unhit cover point: {text}" for text in unhit]
    summary += [f"not built into any coverage run: {name}" for name in never]
    summary.append("least covered files (lines, branches):")
    summary += [f"  {row[5]}  {row[6]}  {row[2]}" for row in rows[:10]]

    with open(os.path.join(args.out, "report.txt"), "w") as report:
        report.write("\n".join(summary) + "\n\nFILES\n")
        for row in rows:
            report.write(f"{row[5]}  {row[6]}  {row[3]:5d} lines  {row[4]:5d} branches  {row[2]}\n")
        report.write("\nUNHIT LINES AND BRANCHES\n")
        for name in sources:
            missed = sorted(line for line, hit in lines.get(name, {}).items() if not hit)
            arms = sorted(key for key, count in branches.get(name, {}).items() if count == 0)
            for line in missed:
                report.write(f"{name}:{line}: line: {sources[name][line - 1].strip()}\n")
            for line, _, kind in arms:
                report.write(f"{name}:{line}: {kind}: {sources[name][line - 1].strip()}\n")

    print("\n".join(summary))
    print(f"full report: {os.path.join(args.out, 'report.txt')}")
    if line_total == 0 or branch_total == 0:
        fail("no line or branch coverage of the RTL in the data")
    if line_rate < LIMIT:
        fail(f"line coverage {line_rate:.1f}% is under {LIMIT:.0f}%")
    if branch_rate < LIMIT:
        fail(f"branch coverage {branch_rate:.1f}% is under {LIMIT:.0f}%")
    if unhit:
        fail(f"{len(unhit)} cover points not hit")
    if never:
        fail(f"{len(never)} RTL files have no coverage data")
    for text in errors:
        print(f"COVERAGE FAIL: {text}")
    print("COVERAGE PASSED" if not errors else "COVERAGE FAILED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
