#!/usr/bin/env python3
"""Which top-level tests reach each concurrent assertion and cover point of rtl/, and a subset that reaches all.

A copy of the checkout gets a cover property beside every assertion of rtl/, on the assertion's
antecedent under its clock and disable condition (on every enabled cycle where it has none). The
default top-level model of the copy runs the tests of --test-all, and then the tests of the default
point that --test-all leaves out (--named). Each test writes the counts of its own model, so a cover
point hit in a test shows that the test reached the assertion, and the cover points of rtl/ are
read from the same counts. An assertion or cover point that the subset misses must be listed in
--misses with its reason.
"""

import argparse
import fnmatch
import glob
import json
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

from report import DataError, read_points

ASSERTION = re.compile(r"(?:\b(\w+)\s*:\s*)?assert\s+property\s*\(")
COVER = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")
CLOCK = re.compile(r"^\s*@\s*\(")
DISABLE = re.compile(r"^\s*disable\s+iff\s*\(")
PREFIX = "reach__"


def closing(text, start):
    """Index just past the parenthesis that closes the one opened before start."""
    depth = 1
    index = start
    while depth:
        if index >= len(text):
            raise ValueError("unbalanced parentheses")
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        index += 1
    return index


def split_top_level(body):
    """Antecedent of an implication at the outer level, or None."""
    depth = 0
    for index, char in enumerate(body):
        depth += {"(": 1, ")": -1, "[": 1, "]": -1, "{": 1, "}": -1}.get(char, 0)
        if depth == 0 and body.startswith(("|->", "|=>"), index):
            return body[:index].strip()
    return None


def reach_covers(path, name):
    """Source with a cover property after each assertion, the assertions and the cover points."""
    text = open(path).read()
    # comments blanked in place, so offsets match the source
    code = re.sub(r"//[^\n]*", lambda match: " " * len(match.group(0)), text)
    covers = [(name, match.group(1), code.count("\n", 0, match.start()) + 1) for match in COVER.finditer(code)]
    inserts, labels = [], []
    for match in ASSERTION.finditer(code):
        end = closing(code, match.end())
        semicolon = code.index(";", end)
        body = code[match.end():end - 1]
        clock_match = CLOCK.match(body)
        if not clock_match:
            raise ValueError(f"{name}: assertion without a clock at offset {match.start()}")
        clock_end = closing(body, clock_match.end())
        clock = body[:clock_end].strip()
        rest = body[clock_end:]
        disable = ""
        disable_match = DISABLE.match(rest)
        if disable_match:
            disable_end = closing(rest, disable_match.end())
            disable = rest[:disable_end].strip()
            rest = rest[disable_end:]
        antecedent = split_top_level(rest) or "1'b1"
        line = code.count("\n", 0, match.start()) + 1
        label = match.group(1) or f"line_{line}"
        cover_label = f"{PREFIX}{os.path.basename(name)[:-3]}__{label}"
        labels.append((name, label, line))
        inserts.append((semicolon + 1, f"\n  {cover_label} : cover property ({clock} {disable} {antecedent});"))
    for offset, insert in reversed(inserts):
        text = text[:offset] + insert + text[offset:]
    return text, labels, covers


def read_misses(path):
    """Entries of (kind, file pattern, label pattern, reason), in the order of the file."""
    misses = []
    kinds = {"assertion": "assertion", "cover": "cover point"}
    with open(path) as file:
        for number, line in enumerate(file, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4 or fields[0] not in kinds or not fields[1].startswith("rtl/"):
                raise ValueError(f"{path}:{number}: expected assertion or cover, a file, a label and a reason")
            misses.append((kinds[fields[0]], fields[1], fields[2], fields[3].strip()))
    return misses


def reason_of(misses, row):
    """Index of the first entry that names the row, or None. What no test reaches needs its own entry."""
    for index, (kind, name, label, _) in enumerate(misses):
        matches = fnmatch.fnmatchcase(row["file"], name) and fnmatch.fnmatchcase(row["label"], label)
        if kind != row["kind"] or not matches:
            continue
        if row["tests"] or (name, label) == (row["file"], row["label"]):
            return index
    return None


def copy_checkout(root, destination):
    listed = subprocess.run(["git", "-C", root, "ls-files", "-z"], capture_output=True, check=True)
    for relative in filter(None, listed.stdout.decode().split("\0")):
        source = os.path.join(root, relative)
        if not os.path.isfile(source):
            continue
        target = os.path.join(destination, relative)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)


def tests_of_run(log):
    """Names of the tests in the order of the run, and the cycles of each."""
    tests, cycles = [], {}
    for line in log.splitlines():
        if line.startswith(("PASS ", "FAIL ")):
            name = line.split()[1]
            tests.append(name)
            match = re.search(r"(\d+) cycles", line)
            # tests that share a name run together, so their cycles add up
            cycles[name] = cycles.get(name, 0) + (int(match.group(1)) if match else 1)
    return tests, cycles


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--work", required=True, help="folder for the copy, its build and the results")
    parser.add_argument("--shared", required=True, help="build folder whose runtime and cache the copy uses")
    parser.add_argument("--run", default="+verilator+rand+reset+2", help="plusargs of the top-level run")
    parser.add_argument("--subset", default="", help="tests whose reach is checked, separated by spaces")
    parser.add_argument("--named", default="",
                        help="tests of the default point outside --test-all, separated by spaces")
    parser.add_argument("--misses", help="file, label and reason of each assertion or cover point that the "
                        "subset misses, one a line")
    parser.add_argument("--reuse", action="store_true",
                        help="read the data of the last run, without a build; rtl/ must be as it was then")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    work = os.path.abspath(args.work)
    copy = os.path.join(work, "copy")
    misses = []
    if args.misses:
        try:
            misses = read_misses(args.misses)
        except (OSError, ValueError) as error:
            print(f"assertion-reach: {error}")
            return 1

    build = os.path.join(copy, "build")
    data = os.path.join(build, "top_default", "coverage")
    # a run of --test-all and one of the named tests, each with its own log and data folder
    runs = [("all", ["--test-all"])]
    if args.named.split():
        runs.append(("named", [option for test in args.named.split() for option in ("--test", test)]))
    if not args.reuse:
        shutil.rmtree(copy, ignore_errors=True)
        copy_checkout(root, copy)
    assertions, covers = [], []
    for path in sorted(glob.glob(os.path.join(copy, "rtl", "*.sv"))):
        name = os.path.relpath(path, copy)
        if args.reuse:
            # the copy holds the added cover points already; the rest is read from the checkout
            labels, file_covers = reach_covers(os.path.join(root, name), name)[1:]
        else:
            text, labels, file_covers = reach_covers(path, name)
            with open(path, "w") as file:
                file.write(text)
        assertions += labels
        covers += file_covers
    print(f"assertion-reach: {len(assertions)} concurrent assertions and {len(covers)} cover points in rtl/")

    if not args.reuse:
        result = subprocess.run(["make", "--no-print-directory", "build-top_default", f"BUILD={build}",
                                 f"SHARED={os.path.abspath(args.shared)}"], cwd=copy, text=True,
                                capture_output=True)
        if result.returncode != 0:
            print(result.stdout[-3000:] + result.stderr[-3000:])
            print("assertion-reach: the model did not build")
            return 1
        model = os.path.join(build, "top_default", "top_default")
        for label, options in runs:
            shutil.rmtree(data, ignore_errors=True)
            shutil.rmtree(os.path.join(work, f"data_{label}"), ignore_errors=True)
            run = subprocess.run([model] + args.run.split() + options, cwd=copy, text=True,
                                 capture_output=True)
            with open(os.path.join(work, f"run_{label}.log"), "w") as file:
                file.write(run.stdout)
            if run.returncode != 0:
                print(run.stdout[-3000:])
                print(f"assertion-reach: a test of the {label} run failed")
                return 1
            os.makedirs(data, exist_ok=True)
            shutil.move(data, os.path.join(work, f"data_{label}"))

    tests, cycles = [], {}
    reached = defaultdict(set)
    for label, _ in runs:
        with open(os.path.join(work, f"run_{label}.log")) as file:
            run_tests, run_cycles = tests_of_run(file.read())
        files = glob.glob(os.path.join(work, f"data_{label}", "*.dat"))
        if not run_tests or len(files) != len(run_tests):
            print(f"assertion-reach: the {label} run ran {len(run_tests)} tests and wrote {len(files)} data files")
            return 1
        tests += run_tests
        for test, count in run_cycles.items():
            cycles[test] = cycles.get(test, 0) + count

        # one data file per test, numbered in the order of the run
        for path in files:
            index = int(os.path.basename(path).split("_")[1].split(".")[0])
            try:
                points = read_points(path)
            except (DataError, OSError, ValueError) as error:
                print(f"assertion-reach: {error}")
                return 1
            for fields, count in points:
                # the simulator writes the second _ of a doubled underscore in a name as __05F
                what = fields.get("o", "").replace("__05F", "_")
                if fields.get("t") != "user" or count == 0:
                    continue
                key = what if what.startswith(PREFIX) else (os.path.normpath(fields.get("f", "")), what)
                reached[key].add(run_tests[index])

    table = []
    for name, label, line in assertions:
        key = f"{PREFIX}{os.path.basename(name)[:-3]}__{label}"
        table.append({"file": name, "label": label, "line": line, "kind": "assertion",
                      "tests": sorted(reached.get(key, ()))})
    for name, label, line in covers:
        table.append({"file": name, "label": label, "line": line, "kind": "cover point",
                      "tests": sorted(reached.get((name, label), ()))})
    unreached = [row for row in table if not row["tests"]]

    def figure(rows, kind):
        return sum(1 for row in rows if row["kind"] == kind)

    # greedy cover: the test that reaches most of what is left for its cycles
    left = {(row["file"], row["label"]) for row in table if row["tests"]}
    reaches = defaultdict(set)
    for row in table:
        for test in row["tests"]:
            reaches[test].add((row["file"], row["label"]))
    subset = []
    while left:
        best = max(sorted(reaches), key=lambda test: len(reaches[test] & left) / max(cycles[test], 1))
        subset.append(best)
        left -= reaches[best]

    with open(os.path.join(work, "reach.json"), "w") as file:
        json.dump({"tests": tests, "cycles": cycles, "assertions": table, "subset": subset}, file, indent=1)
    for row in table:
        kind = " (cover point)" if row["kind"] == "cover point" else ""
        print(f"{row['file']}:{row['line']} {row['label']}{kind}: {len(row['tests'])} tests")
    reached_rows = [row for row in table if row["tests"]]
    print(f"assertion-reach: {figure(reached_rows, 'assertion')} of {figure(table, 'assertion')} assertions and "
          f"{figure(reached_rows, 'cover point')} of {figure(table, 'cover point')} cover points reached by "
          f"{len(tests)} tests in {sum(cycles.values())} cycles; a subset of {len(subset)} in "
          f"{sum(cycles[test] for test in subset)} cycles reaches the same: {' '.join(subset)}")
    for row in unreached:
        print(f"assertion-reach: no test reaches {row['kind']} {row['file']}:{row['line']} {row['label']}")

    # every miss of the subset, reached by another test or by none, needs its reason
    status = 0
    if args.subset:
        chosen = set(args.subset.split())
        unknown = chosen - set(tests)
        missed = [row for row in table if not chosen & set(row["tests"])]
        for test in sorted(unknown):
            print(f"assertion-reach: {test} is no test of --test-all or --named")
        used = set()
        for row in missed:
            where = f"{row['kind']} {row['file']}:{row['line']} {row['label']}"
            others = f", reached by {len(row['tests'])} other tests" if row["tests"] else ", reached by no test"
            index = reason_of(misses, row)
            if index is not None:
                used.add(index)
                print(f"assertion-reach: the subset misses {where}{others}: {misses[index][3]}")
            else:
                print(f"assertion-reach: the subset misses {where}{others}, with no reason given")
                status = 1
        # an entry that names nothing the subset misses is stale
        for index, (kind, name, label, _) in enumerate(misses):
            if index not in used:
                print(f"assertion-reach: {kind} {name} {label} of the misses names nothing that the subset misses")
                status = 1
        chosen_rows = [row for row in table if chosen & set(row["tests"])]
        print(f"assertion-reach: the given subset of {len(chosen)} tests in "
              f"{sum(cycles.get(test, 0) for test in chosen)} cycles reaches "
              f"{figure(chosen_rows, 'assertion')} of {figure(table, 'assertion')} assertions and "
              f"{figure(chosen_rows, 'cover point')} of {figure(table, 'cover point')} cover points")
        if unknown:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
