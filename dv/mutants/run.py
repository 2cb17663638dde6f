#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading

from draw import parse_table, unliteral

KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build error"
TIME_OUT = "time-out"
LINE_GONE = "line gone"
EQUIVALENT = "proved equivalent"
NOT_PROVED = "not proved"

BUILD_ERROR_PATTERNS = (
    re.compile(r"%Error: Exiting due to"),
    re.compile(r"^\S+:\d+:\d+: error:", re.M),
    re.compile(r"No rule to make target"),
)


def copy_repository(root, destination):
    """Committed tree of HEAD, so work in progress of the checkout never leaks in."""
    os.makedirs(destination)
    archive = subprocess.run(
        ["git", "-C", root, "archive", "--format=tar", "HEAD"], capture_output=True, check=True
    )
    subprocess.run(["tar", "-x", "-C", destination], input=archive.stdout, check=True)


def apply_mutant(copy, path, number, old_text, new_text):
    target = os.path.join(copy, path)
    if not os.path.exists(target):
        return False
    with open(target) as file:
        lines = file.read().split("\n")
    index = number - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != old_text.strip():
        # edits above the line move it; the mutant follows its text to the nearest occurrence
        matches = [i for i, text in enumerate(lines) if text.split("//", 1)[0].strip() == old_text.strip()]
        distances = sorted((abs(i - index), i) for i in matches)
        if not distances or (len(distances) > 1 and distances[0][0] == distances[1][0]):
            return False
        index = distances[0][1]
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    lines[index] = indent + new_text.strip()
    with open(target, "w") as file:
        file.write("\n".join(lines))
    return True


def lint_copy(copy, path, timeout):
    """The mutated module must still elaborate with the units it instantiates.

    Its own file is read with the package, and the simulator finds the modules below it in rtl/
    by name, one module to a file, so the read costs a fraction of the whole design's.
    """
    module = os.path.splitext(os.path.basename(path))[0]
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-y", "rtl",
         "--top-module", module, "rtl/bfs_pkg.sv", path],
        cwd=copy,
        capture_output=True,
        text=True,
        timeout=timeout,
    )
    return result.returncode == 0, result.stdout + result.stderr


class JobSlots:
    """Slots of the calling make's job server, so the copies share its job limit.

    Each running copy holds one slot, which its own make uses as its implicit job. Without a
    job server (a make older than 4.4 or no -j) the copies run one make job each.
    """

    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(match.group(1), os.O_RDWR) if match else None

    def acquire(self):
        return os.read(self.fifo, 1) if self.fifo is not None else b""

    def release(self, token):
        if token:
            os.write(self.fifo, token)


# a mutant that fires an assertion every cycle can print hundreds of megabytes
LOG_HEAD_BYTES = 1 << 20
LOG_TAIL_BYTES = 1 << 20


def copy_bounded(stream, log):
    """Writes the first and last megabyte of the stream, and how much was left out between them."""
    written = 0
    tail = bytearray()
    dropped = 0
    for chunk in iter(lambda: stream.read(65536), b""):
        room = LOG_HEAD_BYTES - written
        if room > 0:
            log.write(chunk[:room])
            written += min(room, len(chunk))
            chunk = chunk[room:]
        tail += chunk
        if len(tail) > LOG_TAIL_BYTES:
            dropped += len(tail) - LOG_TAIL_BYTES
            del tail[: len(tail) - LOG_TAIL_BYTES]
    if dropped:
        log.write(f"\n[{dropped} bytes of output left out]\n".encode())
    log.write(bytes(tail))


def run_target(copy, target, shared, gold, timeout, log_path):
    # One failing point of a test kills the mutant, so the points of the target run one after
    # another and the first failure ends the run, even when the calling make keeps going.
    with open(log_path, "wb") as log:
        process = subprocess.Popen(
            ["make", f"--eval=.NOTPARALLEL: {target}", "--no-keep-going", target, f"BUILD={copy}/build",
             f"SHARED={shared}", f"GOLD={gold}"],
            cwd=copy,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        reader = threading.Thread(target=copy_bounded, args=(process.stdout, log))
        reader.start()
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            reader.join()
            return None
        reader.join()
    return process.returncode


def run_mutant(root, row, scratch, shared, timeout, keep, slots):
    identifier, path, number, old_text, new_text, test = row[:6]
    path = unliteral(path)
    target = unliteral(test).split()[-1]
    copy = os.path.join(scratch, f"mutant_{identifier}")
    log_path = os.path.join(scratch, f"mutant_{identifier}.log")
    token = slots.acquire()
    try:
        copy_repository(root, copy)
        if not apply_mutant(copy, path, int(number), unliteral(old_text), unliteral(new_text)):
            return identifier, LINE_GONE, log_path
        try:
            builds, lint_log = lint_copy(copy, path, timeout)
        except subprocess.TimeoutExpired:
            builds, lint_log = False, "lint timed out\n"
        if not builds:
            with open(log_path, "w") as log:
                log.write(lint_log)
            return identifier, BUILD_ERROR, log_path
        status = run_target(copy, target, shared, root, timeout, log_path)
        if status is None:
            return identifier, TIME_OUT, log_path
        # a survivor shown equivalent runs its proof instead of a test
        if target.startswith("prove-"):
            return identifier, EQUIVALENT if status == 0 else NOT_PROVED, log_path
        if status == 0:
            return identifier, SURVIVED, log_path
        with open(log_path, errors="replace") as log:
            text = log.read()
        if any(pattern.search(text) for pattern in BUILD_ERROR_PATTERNS):
            return identifier, BUILD_ERROR, log_path
        return identifier, KILLED, log_path
    finally:
        slots.release(token)
        if not keep:
            shutil.rmtree(copy, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.rst")
    parser.add_argument("--work", default="build/mutants", help="scratch folder for the copies and logs")
    parser.add_argument("--shared", default="build", help="build folder whose runtime and vectors the copies use")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids, all when empty")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per mutant")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rows = parse_table(os.path.join(root, args.table))
    if not rows:
        print(f"no mutants in {args.table}")
        print("0 passed, 1 failed")
        return 1
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row[0] in wanted]
    if any(len(row) < 6 for row in rows):
        print(f"unparsed row in {args.table}")
        print("0 passed, 1 failed")
        return 1

    work = os.path.abspath(os.path.join(root, args.work))
    os.makedirs(work, exist_ok=True)
    scratch = tempfile.mkdtemp(prefix="run_", dir=work)
    shared = os.path.abspath(os.path.join(root, args.shared))
    slots = JobSlots()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [
            pool.submit(run_mutant, root, row, scratch, shared, args.timeout, args.keep, slots) for row in rows
        ]
        for future in concurrent.futures.as_completed(futures):
            identifier, status, log_path = future.result()
            results[identifier] = status
            print(f"mutant {identifier}: {status} ({log_path})", flush=True)

    summary = os.path.join(scratch, "results.txt")
    with open(summary, "w") as file:
        for row in rows:
            file.write(f"{row[0]}\t{unliteral(row[1])}:{row[2]}\t{results[row[0]]}\n")
    killed = sum(1 for status in results.values() if status in (KILLED, EQUIVALENT))
    print(f"results in {summary}")
    for status in (EQUIVALENT, SURVIVED, NOT_PROVED, BUILD_ERROR, TIME_OUT, LINE_GONE):
        ids = [row[0] for row in rows if results[row[0]] == status]
        if ids:
            print(f"{status}: {', '.join(ids)}")
    print(f"{killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
