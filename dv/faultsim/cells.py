import gzip
import itertools
import re

from kyupy.techlib import TechLib

CELL = re.compile(r'^\s*cell\s*\(\s*"?([\w]+)"?\s*\)')
PIN = re.compile(r'^\s*pin\s*\(\s*"?([\w]+)"?\s*\)')
DIRECTION = re.compile(r'^\s*direction\s*:\s*(\w+)')
FUNCTION = re.compile(r'^\s*function\s*:\s*"([^"]*)"')
AND_OR_FAMILY = re.compile(r'^(AOI|OAI|AO|OA)(\d+)x')
SIMPLE_FAMILY = re.compile(r'^(NAND|NOR|AND|OR|XNOR|XOR)(\d)x')


def read_liberty(paths, wanted):
    """pins and output functions of the wanted cells, in pin order of the liberty file"""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        cell = pin = None
        with opener(path, 'rt') as text:
            for line in text:
                if match := CELL.match(line):
                    cell = match[1] if match[1] in wanted else None
                    if cell:
                        cells[cell] = {'inputs': [], 'outputs': {}}
                    pin = None
                elif cell and (match := PIN.match(line)):
                    pin = match[1]
                elif cell and pin and (match := DIRECTION.match(line)):
                    if match[1] == 'input':
                        cells[cell]['inputs'].append(pin)
                    else:
                        cells[cell]['outputs'].setdefault(pin, None)
                elif cell and pin and (match := FUNCTION.match(line)):
                    cells[cell]['outputs'][pin] = match[1]
    return cells


def parse_function(text):
    """liberty boolean function to a tree of ('and'|'or'|'xor', [..]), ('not', x) and pin names"""
    tokens = re.findall(r"[A-Za-z_]\w*|[!()*+^&|']", text)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def disjunction():
        terms = [conjunction()]
        while peek() in ('+', '|'):
            take()
            terms.append(conjunction())
        return terms[0] if len(terms) == 1 else ('or', terms)

    def conjunction():
        terms = [parity()]
        while peek() in ('*', '&'):
            take()
            terms.append(parity())
        return terms[0] if len(terms) == 1 else ('and', terms)

    def parity():
        terms = [unary()]
        while peek() == '^':
            take()
            terms.append(unary())
        return terms[0] if len(terms) == 1 else ('xor', terms)

    def unary():
        token = take()
        if token == '!':
            return ('not', unary())
        if token == '(':
            inner = disjunction()
            if take() != ')':
                raise ValueError(f'unbalanced function "{text}"')
            return inner
        if not re.match(r'[A-Za-z_]', token):
            raise ValueError(f'unexpected "{token}" in function "{text}"')
        if peek() == "'":
            take()
            return ('not', token)
        return token

    tree = disjunction()
    if position != len(tokens):
        raise ValueError(f'unparsed tail of function "{text}"')
    return tree


def evaluate(tree, values):
    if isinstance(tree, str):
        return values[tree]
    kind, operands = tree
    if kind == 'not':
        return 1 - evaluate(operands, values)
    bits = [evaluate(x, values) for x in operands]
    if kind == 'and':
        return int(all(bits))
    if kind == 'or':
        return int(any(bits))
    return sum(bits) & 1


def structure(name, inputs, outputs):
    """a compact gate structure from the cell name, where the name gives one"""
    if name.startswith('FAx'):
        majority = ('or', [('and', ['A', 'B']), ('and', ['A', 'CI']), ('and', ['B', 'CI'])])
        return {'CON': ('not', majority), 'SN': ('not', ('xor', ['A', 'B', 'CI']))}
    if len(outputs) != 1:
        return None
    output = next(iter(outputs))
    if match := AND_OR_FAMILY.match(name):
        family, sizes = match[1], [int(digit) for digit in match[2]]
        inner, outer = ('and', 'or') if family.startswith('AO') else ('or', 'and')
        groups = []
        for letter, size in zip('ABCDEFG', sizes):
            pins = [f'{letter}{k}' for k in range(1, size + 1)]
            if size == 1 and letter in inputs:
                pins = [letter]
            groups.append(pins[0] if size == 1 else (inner, pins))
        tree = (outer, groups)
        return {output: ('not', tree) if family.endswith('I') else tree}
    if match := SIMPLE_FAMILY.match(name):
        family = match[1]
        base = {'NAND': 'AND', 'NOR': 'OR', 'XNOR': 'XOR'}.get(family, family)
        tree = (base.lower(), list(inputs))
        return {output: ('not', tree) if base != family else tree}
    if name.startswith('MAJ'):
        majority = ('or', [('and', ['A', 'B']), ('and', ['A', 'C']), ('and', ['B', 'C'])])
        return {output: ('not', majority) if name.startswith('MAJI') else majority}
    return None


def bench_lines(tree, net, counter, lines):
    """emit gates for the tree driving net"""
    if isinstance(tree, str):
        lines.append(f'{net}=BUF1({tree})')
        return
    kind, operands = tree
    negate = kind == 'not' and not isinstance(operands, str)
    if kind == 'not' and isinstance(operands, str):
        lines.append(f'{net}=INV1({operands})')
        return
    if negate:
        kind, operands = operands
        if kind == 'not':
            bench_lines(operands, net, counter, lines)
            return
    names = []
    for operand in operands:
        if isinstance(operand, str):
            names.append(operand)
        else:
            counter[0] += 1
            inner = f'n{counter[0]}'
            bench_lines(operand, inner, counter, lines)
            names.append(inner)
    gate = {'and': 'and', 'or': 'or', 'xor': 'xor'}[kind]
    if negate:
        gate = {'and': 'nand', 'or': 'nor', 'xor': 'xnor'}[kind]
    lines.append(f'{net}={gate}({",".join(names)})')


def is_sequential(name):
    return name.startswith(('DFF', 'SDF', 'DHL', 'DLL', 'ICG'))


def techlib(liberty_paths, used_cells):
    """kyupy library of the used cells, every structure checked against the liberty function, and the
    input pins and output functions of each combinational cell"""
    cells = read_liberty(liberty_paths, set(used_cells))
    missing = sorted(set(used_cells) - set(cells))
    if missing:
        raise ValueError(f'cells not found in the liberty files: {" ".join(missing)}')
    entries, logic = [], {}
    for name in sorted(cells):
        inputs, outputs = cells[name]['inputs'], cells[name]['outputs']
        if name.startswith('DFF'):
            # flops stay whole; D must be the first input and QN the second output
            if set(outputs) != {'QN'} or 'D' not in inputs:
                raise ValueError(f'unsupported flop {name}')
            pins = ['D'] + [p for p in inputs if p != 'D']
            entries.append(f'{name} input({",".join(pins)}) output(Q,QN) Q=DFF(D,CLK) QN=INV1(Q)')
            continue
        if is_sequential(name):
            raise ValueError(f'unsupported sequential cell {name}')
        if name.startswith('TIE'):
            constant = 'INV1' if name.startswith('TIEHI') else 'BUF1'
            entries.append(f'{name} input() output({",".join(outputs)}) '
                           + ' '.join(f'{pin}={constant}()' for pin in outputs))
            continue
        functions = {pin: parse_function(text) for pin, text in outputs.items() if text}
        if len(functions) != len(outputs):
            raise ValueError(f'output without a function in {name}')
        trees = structure(name, inputs, outputs) or functions
        for values in itertools.product((0, 1), repeat=len(inputs)):
            assignment = dict(zip(inputs, values))
            for pin in outputs:
                if evaluate(trees[pin], assignment) != evaluate(functions[pin], assignment):
                    raise ValueError(f'structure of {name}.{pin} differs from its liberty function')
        logic[name] = (inputs, functions)
        lines, counter = [], [0]
        for pin in outputs:
            bench_lines(trees[pin], pin, counter, lines)
        entries.append(f'{name} input({",".join(inputs)}) output({",".join(outputs)}) {" ".join(lines)}')
    return TechLib(' ;\n'.join(entries) + ' ;\n'), logic
