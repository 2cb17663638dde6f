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
# Cover points of these modules must be hit in every position of the core complex. A position is
# the wrapper of core k, counted over every model that holds it.
PER_POSITION = {"rtl/bfs_wrapper.sv"}
POSITION = re.compile(r"\.g_core(?:\[|__BRA__)(\d+)(?:\]|__KET__)")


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

    files, instance_files = [], []
    for folder in args.folders:
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if not found:
            faults.append(f"no coverage data in {folder}")
        files += found
        for path in found:
            instance_path = os.path.join(folder, "instances", os.path.basename(path))
            if os.path.exists(instance_path):
                instance_files.append(instance_path)
            else:
                faults.append(f"{path}: no per-instance data beside it")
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

    # cover points per position, with the hits of each model
    position_hits = defaultdict(lambda: defaultdict(int))
    for path in instance_files:
        model = os.path.basename(os.path.dirname(os.path.dirname(os.path.dirname(path))))
        try:
            points = read_points(path)
        except (DataError, OSError, ValueError) as error:
            faults.append(str(error))
            continue
        for fields, count in points:
            name = source_path(fields.get("f", ""), root)
            position = POSITION.search(fields.get("h", ""))
            if fields.get("t") != "user" or name not in PER_POSITION or not position:
                continue
            position_hits[(name, fields.get("o", ""), int(position.group(1)))][model] += count

    covers, exclusions, source_faults = scan_sources(root)
    faults += source_faults
    sources = {}

    def text(name, number):
        if name not in sources:
            sources[name] = open(os.path.join(root, name)).read().split("\n")
        return sources[name][number - 1].strip() if number <= len(sources[name]) else ""

    positions = sorted({position for _, _, position in position_hits})
    position_keys = [(name, label, position) for (name, label) in sorted(covers) if name in PER_POSITION
                     for position in positions]
    if not positions:
        faults.append("no cover point of a core complex position in the data")
    elif positions != list(range(positions[-1] + 1)):
        faults.append(f"positions {sorted(set(range(positions[-1] + 1)) - set(positions))} not in the data")
    with open(os.path.join(args.out, "positions.txt"), "w") as out:
        for key in position_keys:
            models = position_hits.get(key, {})
            counts = ", ".join(f"{model} {count}" for model, count in sorted(models.items()))
            out.write(f"{key[1]} position {key[2]}: {sum(models.values())} ({counts or 'no record'})\n")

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
        for name, label, position in position_keys:
            if sum(position_hits.get((name, label, position), {}).values()) == 0:
                state = "never hit" if (name, label, position) in position_hits else "not in the data"
                out.write(f"cover {name}:{covers[(name, label)]} {label} at position {position}: {state}\n")
                faults.append(f"cover point {label} of {name} at position {position} {state}")
    with open(os.path.join(args.out, "exclusions.txt"), "w") as out:
        out.writelines(line + "\n" for line in exclusions)

    lines_hit, branches_hit = sum(line_hits.values()), sum(branch_hits.values())
    line_figure = 100.0 * lines_hit / max(len(line_hits), 1)
    branch_figure = 100.0 * branches_hit / max(len(branch_hits), 1)
    covers_hit = sum(1 for key in covers if cover_hits.get(key, 0) > 0)
    positions_hit = sum(1 for key in position_keys if sum(position_hits.get(key, {}).values()) > 0)
    position_range = f"{positions[0]} to {positions[-1]}" if positions else "none"
    summary = (f"coverage of rtl/ from {len(files)} data files: lines {lines_hit} of {len(line_hits)} "
               f"({line_figure:.1f}%), branches {branches_hit} of {len(branch_hits)} ({branch_figure:.1f}%), "
               f"cover points {covers_hit} of {len(covers)} hit, wrapper points {positions_hit} of "
               f"{len(position_keys)} hit in positions {position_range}, {len(exclusions)} exclusions")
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
