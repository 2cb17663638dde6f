#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and write them as a table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

seed_first_draw = "bafoussam-mutants-first-draw"

MUTANT_COUNT = 30
OPERATORS = (
    "invert_condition",
    "swap_and_or",
    "constant_by_one",
    "eq_to_ne",
    "drop_xor_term",
    "tie_zero",
    "tie_one",
)

CONTROL_WORDS = re.compile(
    r"\b(\w*state\w*|\w*next\w*|\w*valid\w*|\w*ready\w*|\w*req\w*|\w*ack\w*|\w*busy\w*|"
    r"\w*done\w*|\w*start\w*|\w*grant\w*|\w*phase\w*|\w*_fsm\w*|case|unique|priority)\b"
)
DECLARATION = re.compile(
    r"^\s*(module|endmodule|package|endpackage|import|input|output|inout|parameter|localparam|"
    r"typedef|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|generate|"
    r"endgenerate|always|always_ff|always_comb|always_latch|initial|final|for|foreach)\b"
)
STRUCTURE = re.compile(r"^\s*(end|begin|endcase|else|end\s+else|else\s+begin|end\s+else\s+begin|default\s*:)?\s*(:\s*\w+)?\s*$")
PUNCTUATION = re.compile(r"^\s*(\)|\(|#\(|\);|\)\s*\()")
ENUM_ITEM = re.compile(r"^\s*[A-Z][A-Z0-9_]*\s*=\s*[^=;]+,?\s*$")
# a tie is left out where the value is a bare constant, because it is too often equal to it
BARE_CONSTANT = re.compile(r"^\s*([A-Z][A-Z0-9_]*|\d+|\d*'[sS]?[bBdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ])\s*$")


def random_source(seed_name, length=1 << 16):
    """Bytes for shuf --random-source, counter-mode SHA-256 over the seed name."""
    data = bytearray()
    counter = 0
    while len(data) < length:
        data += hashlib.sha256(f"{seed_name}:{counter}".encode()).digest()
        counter += 1
    return bytes(data[:length])


def pick(seed_name, key, count):
    digest = hashlib.sha256(f"{seed_name}|{key}".encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def balanced_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def mutate(operator, code, enum_names=frozenset()):
    """Return the mutated code of one line, or None when the operator does not apply."""
    if operator == "invert_condition":
        match = re.search(r"\b(if|while)\s*\(", code)
        if not match:
            return None
        open_index = match.end() - 1
        close_index = balanced_end(code, open_index)
        if close_index < 0:
            return None
        condition = code[open_index + 1 : close_index]
        return code[: open_index + 1] + "!(" + condition + ")" + code[close_index:]
    if operator == "swap_and_or":
        match = re.search(r"&&|\|\|", code)
        if not match:
            return None
        swapped = "||" if match.group(0) == "&&" else "&&"
        return code[: match.start()] + swapped + code[match.end() :]
    if operator == "constant_by_one":
        for match in re.finditer(r"(\d+)'([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$.\[:])(\d+)(?![\w'])", code):
            if match.group(4) is not None:
                value = int(match.group(4))
                replacement = str(value + 1)
            else:
                width = int(match.group(1))
                base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
                digits = match.group(3).replace("_", "")
                value = int(digits, base)
                new_value = value + 1 if value + 1 < (1 << width) else value - 1
                if new_value < 0:
                    continue
                text = {10: str(new_value), 16: format(new_value, "x"), 2: format(new_value, "b")}[base]
                replacement = f"{match.group(1)}'{match.group(2)}{text}"
            return code[: match.start()] + replacement + code[match.end() :]
        return None
    if operator == "eq_to_ne":
        match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
        if not match:
            return None
        swapped = "!=" if match.group(0) == "==" else "=="
        return code[: match.start()] + swapped + code[match.end() :]
    if operator == "drop_xor_term":
        match = re.search(r"(?<=[\w\)\]\}])\s*\^\s*(~?[\w\.]+(\[[^\]]*\])*|\([^()]*\)|\{[^{}]*\})", code)
        if not match:
            return None
        return code[: match.start()] + code[match.end() :]
    if operator in ("tie_zero", "tie_one"):
        match = re.match(r"^(\s*(assign\s+)?[\w\.\[\]:\s]+?\s*(<=|=)\s*)(.+?);\s*$", code)
        if not match or BARE_CONSTANT.match(match.group(4)):
            return None
        target = re.match(r"\s*(assign\s+)?(\w+:\s*)?(\w+)", match.group(1))
        if target and target.group(3) in enum_names:
            return None
        value = "'0" if operator == "tie_zero" else "'1"
        return match.group(1) + value + ";"
    raise ValueError(operator)


def candidate_lines(path):
    """Lines of logic before the assertion section, with the operators that apply."""
    with open(path) as file:
        lines = file.read().splitlines()
    # an enum cannot take a tie value without a cast
    enum_names = set()
    for text in lines:
        declaration = re.match(r"^\s*(\w+_e)\s+([^;]+);", strip_comment(text))
        if declaration:
            for name in declaration.group(2).split(","):
                enum_names.add(name.strip().split("[")[0].strip())
    result = []
    in_block_comment = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_block_comment = True
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            break
        code = strip_comment(text)
        if not code.strip() or "`" in code:
            continue
        if any(pattern.match(code) for pattern in (DECLARATION, STRUCTURE, PUNCTUATION, ENUM_ITEM)):
            continue
        operators = [op for op in OPERATORS if mutate(op, code, enum_names) not in (None, code)]
        if operators:
            control = bool(CONTROL_WORDS.search(code))
            result.append((number, code, operators, control, enum_names))
    return result


def changed_lines(root, unit, since):
    """Line numbers of the unit that were added or changed after commit since.

    A line that the formatter only realigned is left out, because its code did not change.
    """
    result = subprocess.run(
        ["git", "-C", root, "diff", "--ignore-all-space", "--unified=0", since, "--", unit],
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + length))
    return numbers


def read_units(path):
    units = []
    with open(path) as file:
        for line in file:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 2:
                raise SystemExit(f"{path}: expected 'file make-target', got '{line}'")
            units.append((fields[0], fields[1]))
    return units


def shuf(lines, count, seed_name, folder):
    source = os.path.join(folder, "random-source")
    with open(source, "wb") as file:
        file.write(random_source(seed_name))
    listing = os.path.join(folder, "pool")
    with open(listing, "w") as file:
        file.write("".join(f"{line}\n" for line in lines))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}", listing],
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def rst_literal(text):
    text = text.strip()
    return f"``{text}``" if text else "(empty)"


def parse_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as file:
        lines = file.read().splitlines()
    current = []
    for line in lines:
        match = re.match(r"^   \* - (.*)$", line)
        if match:
            if current:
                rows.append(current)
            current = [match.group(1)]
        elif current and re.match(r"^     - (.*)$", line):
            current.append(line[len("     - ") :])
    if current:
        rows.append(current)
    return [row for row in rows if row and row[0] != "id"]


def unliteral(text):
    return text[2:-2] if text.startswith("``") and text.endswith("``") else text


def read_notes(path):
    """Paragraphs between the seeds and the table: removals and notes on single rows."""
    if not os.path.exists(path):
        return []
    with open(path) as file:
        text = file.read()
    match = re.search(r"^Seeds of the draws: [^\n]*\n(.*?)^\.\. list-table::", text, re.M | re.S)
    if not match:
        return []
    return [paragraph.strip() for paragraph in match.group(1).split("\n\n") if paragraph.strip()]


def write_table(path, rows, seeds, notes=()):
    header = [
        "Mutants",
        "=======",
        "",
        "Every row below is a deliberate test bug: a one-line fault put into a copy",
        "of the RTL to show that a test catches it. None of them is part of the",
        "design. The lines were drawn with ``shuf`` from the units listed in",
        "``units.txt``, half from control logic and half from the rest, and each",
        "fault was picked from a fixed list of operators. Rows are only added by",
        "later draws. A row is removed only when it does not build or its line is",
        "gone.",
        "",
        "Seeds of the draws: " + ", ".join(f"``{seed}``" for seed in seeds) + ".",
        "",
        *[line for note in notes for line in (note, "")],
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - id",
        "     - file",
        "     - line",
        "     - old text",
        "     - new text",
        "     - test",
    ]
    body = []
    for row in rows:
        body.append(f"   * - {row[0]}")
        for cell in row[1:]:
            body.append(f"     - {cell}")
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as file:
        file.write("\n".join(header + body) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--table", default="dv/mutants/mutants.rst")
    parser.add_argument("--seed", default=seed_first_draw, help="named seed of this draw")
    parser.add_argument("--count", type=int, default=MUTANT_COUNT)
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--changed-since", default="", help="draw only lines added or changed after this commit")
    parser.add_argument("--remove", default="", help="id of a row that does not build or whose line is gone")
    parser.add_argument("--reason", default="", help="why the row is removed")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table)
    existing = parse_table(table)
    notes = read_notes(table)
    if args.remove:
        if not args.reason:
            raise SystemExit("a removal needs --reason")
        kept = [row for row in existing if row[0] != args.remove]
        if len(kept) == len(existing):
            raise SystemExit(f"no row {args.remove}")
        with open(table) as file:
            seeds = re.findall(r"``([^`]+)``", re.search(r"^Seeds of the draws: (.*)\.$", file.read(), re.M).group(1))
        write_table(table, kept, seeds, notes + [f"Row {args.remove} was removed: {args.reason}."])
        print(f"row {args.remove} removed")
        return 0
    if existing and not args.add:
        raise SystemExit(f"{args.table} already holds rows; later draws only add rows (--add)")

    seeds = []
    if os.path.exists(table):
        with open(table) as file:
            match = re.search(r"^Seeds of the draws: (.*)\.$", file.read(), re.M)
        if match:
            seeds = re.findall(r"``([^`]+)``", match.group(1))
    if args.seed in seeds:
        raise SystemExit(f"seed {args.seed} was already drawn")

    taken = {(row[1].strip("`"), row[2]) for row in existing}
    pools = {True: [], False: []}
    targets = {}
    details = {}
    for unit, target in read_units(os.path.join(root, args.units)):
        targets[unit] = target
        changed = changed_lines(root, unit, args.changed_since) if args.changed_since else None
        for number, code, operators, control, enum_names in candidate_lines(os.path.join(root, unit)):
            key = f"{unit}:{number}"
            if (unit, str(number)) in taken or (changed is not None and number not in changed):
                continue
            pools[control].append(key)
            details[key] = (code, operators, enum_names)

    control_count = args.count // 2
    wanted = {True: control_count, False: args.count - control_count}
    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        for control in (True, False):
            pool = sorted(pools[control])
            if len(pool) < wanted[control]:
                raise SystemExit(
                    f"only {len(pool)} {'control' if control else 'other'} lines, {wanted[control]} wanted"
                )
            kind = "control" if control else "other"
            drawn += shuf(pool, wanted[control], f"{args.seed}/{kind}", folder)

    rows = list(existing)
    next_id = max((int(row[0]) for row in existing), default=0) + 1
    for key in drawn:
        unit, number = key.rsplit(":", 1)
        code, operators, enum_names = details[key]
        operator = operators[pick(args.seed, key, len(operators))]
        new_code = mutate(operator, code, enum_names)
        rows.append(
            [
                str(next_id),
                f"``{unit}``",
                number,
                rst_literal(code),
                rst_literal(new_code),
                f"``make {targets[unit]}``",
            ]
        )
        next_id += 1

    write_table(table, rows, seeds + [args.seed], notes)
    print(f"{len(drawn)} mutants drawn with seed {args.seed} into {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
