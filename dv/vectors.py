#!/usr/bin/env python3
"""Run several vector generators in one process.

galois compiles its field kernels on first use, which took about 20 CPU seconds
in every process. In one process the generators share the compiled kernels.
Each job is a generator with its arguments, ending in --out FILE. The file is
written under a temporary name and renamed once its generator returns.
"""
import argparse
import os
import runpy
import shlex
import sys


def run_job(job):
    words = shlex.split(job)
    script, arguments = words[0], words[1:]
    if "--out" not in arguments[:-1]:
        print(f"vectors: no --out in {job!r}", file=sys.stderr)
        return False
    place = arguments.index("--out") + 1
    out = arguments[place]
    arguments[place] = out + ".tmp"
    sys.argv = [script] + arguments
    # A generator sees its own folder first on the module path, as when it runs alone. This
    # script's folder holds dv/coverage, which would hide the coverage package that numba imports.
    sys.path[0] = os.path.dirname(os.path.abspath(script))
    try:
        runpy.run_path(script, run_name="__main__")
    except SystemExit as stop:
        if stop.code not in (None, 0):
            print(f"{script}: {stop.code}", file=sys.stderr)
            return False
    os.replace(out + ".tmp", out)
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--job", action="append", default=[])
    args = parser.parse_args()
    if not args.job:
        print("vectors: no job given", file=sys.stderr)
        return 1
    for job in args.job:
        if not run_job(job):
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
