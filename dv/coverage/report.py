#!/usr/bin/env python3
"""Line, branch and cover point figures of rtl/ from the coverage data of the test runs."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = BRANCH_KINDS | {"block"}
POINT = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)$")
COVER_PROPERTY = re.compile(r"\b(cp_\w+)\s*:\s*cover\s+property\b")


class DataError(Exception):
    pass


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as file:
        if file.readline().strip() != "# SystemC::Coverage-3":
            raise DataError(f"{path}: not a coverage data file")
        for number, line in enumerate(file, 2):
            match = POINT.match(line.rstrip("\n"))
            if not match:
                raise DataError(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            points.append((fields, int(match.group(2))))
    return points


def source_path(name, root):
    path = os.path.relpath(name, root) if os.path.isabs(name) else os.path.normpath(name)
    return path if path.startswith("rtl/") else None


def line_ranges(text):
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def scan_sources(root):
    """Cover property labels, and the exclusions, each with its reason on the comment line above."""
    covers, exclusions, faults = {}, [], []
    for path in sorted(glob.glob(os.path.join(root, "rtl", "*.sv"))):
        name = os.path.relpath(path, root)
        lines = open(path).read().split("\n")
        code = "\n".join(text.split("//", 1)[0] for text in lines)
        for match in COVER_PROPERTY.finditer(code):
            covers[(name, match.group(1))] = code.count("\n", 0, match.start()) + 1
        start = None
        for number, text in enumerate(lines, 1):
            reason = lines[number - 2].strip() if number > 1 else ""
            if "verilator coverage_off" in text or "verilator coverage_block_off" in text:
                if start is not None or not reason.startswith("//") or "verilator" in reason:
                    faults.append(f"{name}:{number}: exclusion without a reason or nested")
            if "verilator coverage_block_off" in text:
                exclusions.append(f"{name}:{number} (block): {reason.lstrip('/ ')}")
            elif "verilator coverage_off" in text:
                start = (number, reason.lstrip("/ "))
            elif "verilator coverage_on" in text:
                if start is None:
                    faults.append(f"{name}:{number}: coverage_on without coverage_off")
                else:
                    exclusions.append(f"{name}:{start[0]}-{number}: {start[1]}")
                start = None
        if start is not None:
            faults.append(f"{name}:{start[0]}: coverage_off never ends")
    return covers, exclusions, faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--min-lines", type=float, required=True)
    parser.add_argument("--min-branches", type=float, required=True)
    parser.add_argument("folders", nargs="+", help="coverage folder of each model of the suite")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    os.makedirs(args.out, exist_ok=True)
    faults = []

    files = []
    for folder in args.folders:
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if not found:
            faults.append(f"no coverage data in {folder}")
        files += found
    if not files:
        print("coverage: no data file found")
        return 1

    # branch arms on one line are told apart by their order within the instance
    line_hits, branch_hits, arm_lines, cover_hits = {}, {}, {}, defaultdict(int)
    for path in files:
        try:
            points = read_points(path)
        except (DataError, OSError, ValueError) as error:
            faults.append(str(error))
            continue
        ranks = defaultdict(int)
        for fields, count in sorted(points, key=lambda point: int(point[0].get("n", 0))):
            name = source_path(fields.get("f", ""), root)
            kind, what = fields.get("t"), fields.get("o", "")
            if name is None:
                continue
            if kind == "user":
                cover_hits[(name, what)] += count
                continue
            if kind not in ("line", "branch") or what not in LINE_KINDS:
                faults.append(f"{path}: point of unknown kind {kind}/{what} at {name}:{fields.get('l')}")
                continue
            for number in line_ranges(fields.get("S", "")):
                line_hits[(name, number)] = line_hits.get((name, number), False) or count > 0
            if what in BRANCH_KINDS:
                arm = (name, int(fields["l"]), what)
                rank = ranks[(fields.get("h"),) + arm]
                ranks[(fields.get("h"),) + arm] += 1
                key = arm + (rank,)
                branch_hits[key] = branch_hits.get(key, False) or count > 0
                arm_lines[key] = fields.get("S", "")

    # merged data and annotated sources for reading
    merged = os.path.join(args.out, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + files,
                    ["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                     "--annotate-min", "1", merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            faults.append(f"{command[1]} failed: {result.stderr.strip()[-400:]}")

    covers, exclusions, source_faults = scan_sources(root)
    faults += source_faults
    sources = {}

    def text(name, number):
        if name not in sources:
            sources[name] = open(os.path.join(root, name)).read().split("\n")
        return sources[name][number - 1].strip() if number <= len(sources[name]) else ""

    with open(os.path.join(args.out, "uncovered.txt"), "w") as out:
        for (name, number), hit in sorted(line_hits.items()):
            if not hit:
                out.write(f"line {name}:{number}: {text(name, number)}\n")
        # the simulator drops the count of an arm that leaves its function by return
        for key, hit in sorted(branch_hits.items()):
            name, number, what, rank = key
            if not hit:
                returns = any(re.search(r"\breturn\b", text(name, line)) for line in line_ranges(arm_lines[key]))
                note = " (arm with return, never counted)" if returns else ""
                out.write(f"branch {name}:{number} {what} {rank}: {text(name, number)}{note}\n")
        for (name, label), number in sorted(covers.items()):
            if cover_hits.get((name, label), 0) == 0:
                state = "never hit" if (name, label) in cover_hits else "not in the data"
                out.write(f"cover {name}:{number} {label}: {state}\n")
                faults.append(f"cover point {label} of {name} {state}")
    with open(os.path.join(args.out, "exclusions.txt"), "w") as out:
        out.writelines(line + "\n" for line in exclusions)

    lines_hit, branches_hit = sum(line_hits.values()), sum(branch_hits.values())
    line_figure = 100.0 * lines_hit / max(len(line_hits), 1)
    branch_figure = 100.0 * branches_hit / max(len(branch_hits), 1)
    covers_hit = sum(1 for key in covers if cover_hits.get(key, 0) > 0)
    summary = (f"coverage of rtl/ from {len(files)} data files: lines {lines_hit} of {len(line_hits)} "
               f"({line_figure:.1f}%), branches {branches_hit} of {len(branch_hits)} ({branch_figure:.1f}%), "
               f"cover points {covers_hit} of {len(covers)} hit, {len(exclusions)} exclusions")
    with open(os.path.join(args.out, "summary.txt"), "w") as out:
        out.write(summary + "\n")
    print(summary)
    if line_figure < args.min_lines or not line_hits:
        faults.append(f"lines below {args.min_lines:g}%")
    if branch_figure < args.min_branches or not branch_hits:
        faults.append(f"branches below {args.min_branches:g}%")
    for fault in faults[:40]:
        print(f"coverage: {fault}")
    if faults:
        print(f"coverage: failed, uncovered list in {os.path.join(args.out, 'uncovered.txt')}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
