import argparse
import itertools
import re
import sys
import time

import numba
import numpy as np
from kyupy import logic_sim, sim, verilog

import cells

SIDE_INPUTS = ('quiesce_req', 'mission_valid', 'secret_load', 'mission_data', 'secret_data', 'wsp_wrstn',
               'wsp_select_wir', 'wsp_shift', 'wsp_capture', 'wsp_update', 'wsp_si', 'core_wrap_flush')
SIDE_WIDTHS = (1, 1, 1, 32, 128, 1, 1, 1, 1, 1, 1, 1)
WIR_WIDTH = 3
# inputs that only load or override the WIR and bypass flops
WRAPPER_CONTROL = ('clk', 'rst_n', 'wsp_wrstn', 'wsp_select_wir', 'wsp_shift', 'wsp_capture', 'wsp_update', 'wsp_si',
                   'core_wrap_flush')

# netlist flops of the tokens of a chain line in the record
CELL_FLOPS = {'in': 'wrapper.input_cell_q', 'core': 'core.cell_q', 'out': 'wrapper.output_cell_q'}


class FlowError(Exception):
    pass


def bits_of(text, width):
    if len(text) != (width + 3) // 4:
        raise FlowError(f'value {text} is not {width} bits wide')
    if len(text) % 2:
        text = '0' + text
    bits = np.unpackbits(np.frombuffer(bytes.fromhex(text), dtype=np.uint8))[::-1]
    if bits[width:].any():
        raise FlowError(f'value {text} wider than {width} bits')
    return bits[:width].copy()


def wir_state(words, chains):
    """static flops of the wrapper as named in the netlist, from a W line"""
    shift, update = int(words[0]), int(words[1])
    if not (0 <= shift < 1 << WIR_WIDTH and 0 <= update < 1 << WIR_WIDTH):
        raise ValueError
    state = {}
    for k in range(WIR_WIDTH):
        state[f'wrapper.wir_shift_q[{k}]'] = (shift >> k) & 1
        state[f'wrapper.wir_update_q[{k}]'] = (update >> k) & 1
    for i, value in enumerate(bits_of(words[2], chains)):
        state[f'wrapper.bypass_q[{i}]'] = int(value)
    return tuple(sorted(state.items()))


def read_patterns(path, expected):
    """chain order, chain loads, capture frames and responses of every pattern of the run"""
    shifts_in, shifts_out, shifts_side, shifts_wir, segments = [], [], [], [], []
    side = np.zeros(sum(SIDE_WIDTHS), dtype=np.uint8)
    wir = None
    segment, configuration, order = [], {}, {}
    chains = None
    with open(path) as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            try:
                if words[0] == 'config' and words[1] == 'chain':
                    order[int(words[2])] = [(re.match(r'[a-z]+', token)[0], int(re.search(r'\d+', token)[0]))
                                            for token in words[3:]]
                elif words[0] == 'config':
                    configuration[words[1]] = ' '.join(words[2:])
                    if words[1] == 'chains':
                        chains = int(words[2])
                elif chains is None:
                    raise ValueError('record before the chain count')
                elif words[0] == 'S' and len(words) == 3:
                    # edges before the first shift are the core leaving mission
                    if shifts_in and any(edge[1] for edge in segment):
                        segments.append((len(shifts_in) - 1, segment))
                    segment = []
                    shifts_in.append(bits_of(words[1], chains))
                    shifts_out.append(bits_of(words[2], chains))
                    shifts_side.append(side)
                    shifts_wir.append(wir)
                elif words[0] == 'E' and len(words) == 4:
                    segment.append((int(words[1]), int(words[2], 16), bits_of(words[3], chains), side))
                elif words[0] == 'H' and len(words) == 3:
                    segment.extend([(int(words[1]), 0, None, side)] * int(words[2]))
                elif words[0] == 'I' and len(words) == 1 + len(SIDE_WIDTHS):
                    side = np.concatenate([bits_of(w, n) for w, n in zip(words[1:], SIDE_WIDTHS)])
                elif words[0] == 'W' and len(words) == 4:
                    wir = wir_state(words[1:], chains)
                else:
                    raise ValueError
            except (ValueError, IndexError, TypeError, FlowError) as error:
                raise FlowError(f'{path}:{number}: unparsed line ({error})') from None
    if chains is None or sorted(order) != list(range(chains)):
        raise FlowError(f'{path}: chain order missing')
    if len(segments) != expected:
        raise FlowError(f'{path}: {len(segments)} captures, expected {expected}')

    count = len(segments)
    cells = [(chain, depth, len(order[chain])) for chain in range(chains) for depth in range(len(order[chain]))]
    names = [f'{CELL_FLOPS[kind]}[{index}]' for chain in range(chains) for kind, index in order[chain]]
    longest = max(len(tokens) for tokens in order.values())
    lasts = np.array([last for last, _ in segments])
    following = np.append(lasts[1:], len(shifts_in) - 1)
    previous = np.insert(lasts[:-1], 0, -1)
    short = np.nonzero((lasts - previous < longest) | (following - lasts < longest))[0]
    if len(short):
        raise FlowError(f'pattern {short[0]}: fewer than {longest} shifts around its capture')
    into, out = np.array(shifts_in), np.array(shifts_out)
    pre_state = np.zeros((count, len(cells)), dtype=np.uint8)
    load = np.zeros((count, len(cells)), dtype=np.uint8)
    response = np.zeros((count, len(cells)), dtype=np.uint8)
    for cell, (chain, depth, length) in enumerate(cells):
        load[:, cell] = into[lasts - depth, chain]
        pre_state[:, cell] = into[lasts - 1 - depth, chain] if depth < length - 1 else out[lasts, chain]
        response[:, cell] = out[lasts + length - depth, chain]

    schedule, static = None, None
    frame_chain_in, frame_side = [], []
    for index, (last, edges) in enumerate(segments):
        # the last load shift, the capture edges, then the first unload shift
        frames = [(1, 0xF, shifts_in[last], shifts_side[last])]
        frames += edges
        frames.append((1, 0xF, shifts_in[last + 1], shifts_side[last + 1]))
        kinds = tuple((se, en) for se, en, _, _ in frames)
        if schedule is None:
            schedule = kinds
        elif kinds != schedule:
            raise FlowError(f'pattern {index}: capture sequence differs from pattern 0')
        # the wrapper's own flops must hold one state through the whole run
        for state in (shifts_wir[last], shifts_wir[last + 1]):
            if state is None:
                raise FlowError(f'pattern {index}: no wrapper state recorded')
            if static is None:
                static = state
            elif state != static:
                raise FlowError(f'pattern {index}: wrapper state differs from pattern 0')
        zeros = np.zeros(chains, dtype=np.uint8)
        frame_chain_in.append([zeros if bits is None else bits for _, _, bits, _ in frames])
        frame_side.append([values for _, _, _, values in frames])
    return {
        'configuration': configuration,
        'chains': chains,
        'cells': names,
        'static': dict(static),
        'pre_state': pre_state,
        'load': load,
        'response': response,
        'schedule': schedule,
        'chain_in': np.array(frame_chain_in, dtype=np.uint8),
        'side': np.array(frame_side, dtype=np.uint8),
    }


def fault_sites(circuit):
    """every line but those that drive nothing, reach only flop clock, set and reset pins or come from tie cells"""
    excluded = {}

    def control_only(line):
        if line.index in excluded:
            return excluded[line.index]
        reader = line.reader
        if 'dff' in reader.kind.lower():
            result = line.reader_pin != 0
        elif reader.kind == '__fork__':
            outs = [out for out in reader.outs if out is not None]
            result = bool(outs) and all(control_only(out) for out in outs)
        else:
            result = False
        excluded[line.index] = result
        return result

    sites = []
    for line in circuit.lines:
        driver = line.driver
        if driver.kind.startswith('TIE') or (driver.kind == '__fork__' and driver.ins[0].driver.kind.startswith('TIE')):
            continue
        if line.reader.kind == '__fork__' and not any(out is not None for out in line.reader.outs):
            continue
        if not control_only(line):
            sites.append(line)
    return sites


def redundant_faults(circuit, logic):
    """pin faults that leave their cell's function unchanged because another pin of the cell reads the same net"""
    redundant, known = set(), {}
    for node in list(circuit.cells.values()):
        if node.kind not in logic:
            continue
        sources = [None if line is None else id(line.driver) if line.driver.kind == '__fork__'
                   else (id(line.driver), line.driver_pin) for line in node.ins]
        if len(set(sources)) == len(sources):
            continue
        ties = tuple(sources.index(source) for source in sources)
        if (node.kind, ties) not in known:
            known[(node.kind, ties)] = tied_pin_faults(logic[node.kind], ties)
        for pin, value in known[(node.kind, ties)]:
            redundant.add((node.ins[pin], value))
    return redundant


def tied_pin_faults(cell, ties):
    """(pin, value) faults that no input value reveals when the pins with equal ties read one net"""
    inputs, functions = cell
    nets = sorted(set(ties))
    faults = []
    for pin in range(len(ties)):
        if ties.count(ties[pin]) < 2:
            continue
        for value in (0, 1):
            unchanged = True
            for values in itertools.product((0, 1), repeat=len(nets)):
                net_value = dict(zip(nets, values))
                good = {name: net_value[tie] for name, tie in zip(inputs, ties)}
                faulty = dict(good, **{inputs[pin]: value})
                if any(cells.evaluate(tree, good) != cells.evaluate(tree, faulty) for tree in functions.values()):
                    unchanged = False
                    break
            if unchanged:
                faults.append((pin, value))
    return faults


BUF1, INV1 = int(sim.BUF1), int(sim.INV1)
AND2, AND3, AND4 = int(sim.AND2), int(sim.AND3), int(sim.AND4)
NAND2, NAND3, NAND4 = int(sim.NAND2), int(sim.NAND3), int(sim.NAND4)
OR2, OR3, OR4 = int(sim.OR2), int(sim.OR3), int(sim.OR4)
NOR2, NOR3, NOR4 = int(sim.NOR2), int(sim.NOR3), int(sim.NOR4)
XOR2, XOR3, XOR4 = int(sim.XOR2), int(sim.XOR3), int(sim.XOR4)
XNOR2, XNOR3, XNOR4 = int(sim.XNOR2), int(sim.XNOR3), int(sim.XNOR4)
AO21, AO22, OA21, OA22 = int(sim.AO21), int(sim.AO22), int(sim.OA21), int(sim.OA22)
AOI21, AOI22, OAI21, OAI22 = int(sim.AOI21), int(sim.AOI22), int(sim.OAI21), int(sim.OAI22)
AO211, OA211, AOI211, OAI211 = int(sim.AO211), int(sim.OA211), int(sim.AOI211), int(sim.OAI211)
MUX21 = int(sim.MUX21)


@numba.njit(cache=True)
def evaluate(kind, a, b, c, d):
    """one word of a kyupy primitive; unused inputs read the zero location"""
    if kind == BUF1:
        return a
    if kind == INV1:
        return ~a
    if kind == AND2:
        return a & b
    if kind == AND3:
        return a & b & c
    if kind == AND4:
        return a & b & c & d
    if kind == NAND2:
        return ~(a & b)
    if kind == NAND3:
        return ~(a & b & c)
    if kind == NAND4:
        return ~(a & b & c & d)
    if kind == OR2:
        return a | b
    if kind == OR3:
        return a | b | c
    if kind == OR4:
        return a | b | c | d
    if kind == NOR2:
        return ~(a | b)
    if kind == NOR3:
        return ~(a | b | c)
    if kind == NOR4:
        return ~(a | b | c | d)
    if kind == XOR2:
        return a ^ b
    if kind == XOR3:
        return a ^ b ^ c
    if kind == XOR4:
        return a ^ b ^ c ^ d
    if kind == XNOR2:
        return ~(a ^ b)
    if kind == XNOR3:
        return ~(a ^ b ^ c)
    if kind == XNOR4:
        return ~(a ^ b ^ c ^ d)
    if kind == AO21:
        return (a & b) | c
    if kind == AO22:
        return (a & b) | (c & d)
    if kind == OA21:
        return (a | b) & c
    if kind == OA22:
        return (a | b) & (c | d)
    if kind == AOI21:
        return ~((a & b) | c)
    if kind == AOI22:
        return ~((a & b) | (c & d))
    if kind == OAI21:
        return ~((a | b) & c)
    if kind == OAI22:
        return ~((a | b) & (c | d))
    if kind == AO211:
        return (a & b) | c | d
    if kind == OA211:
        return (a | b) & c & d
    if kind == AOI211:
        return ~((a & b) | c | d)
    if kind == OAI211:
        return ~((a | b) & c & d)
    if kind == MUX21:
        return (a & ~c) | (b & c)
    raise ValueError('unknown primitive')


@numba.njit(cache=True)
def fault_detected(fault_row, fault_value, ops, c_locs, readers_start, readers, flop_of_line, ppi_index,
                   scan_slot, observed, good, work, mask, compare_from, op_seen, written, found):
    """simulates one fault over the frames of a block; true when an observed value differs from the good machine

    A frame evaluates only the fan-out of the fault site and of the flops whose faulty state differs, over
    words of 64 patterns. Values outside the fan-out are read from the good machine. A flop on no chain
    carries a difference to the next frame but does not count as observed."""
    frames, _, words = good.shape
    state = np.empty((len(ppi_index), words), dtype=np.uint64)
    differing = np.empty(len(ppi_index), dtype=np.int64)
    differing_count = 0
    changed = np.empty(len(ppi_index), dtype=np.int64)
    for frame in range(frames):
        count = 1
        found[0] = fault_row
        op_seen[fault_row] = True
        lowest, highest = fault_row, fault_row
        for index in range(differing_count):
            source = ppi_index[differing[index]]
            for k in range(readers_start[source], readers_start[source + 1]):
                reader = readers[k]
                if not op_seen[reader]:
                    op_seen[reader] = True
                    found[count] = reader
                    count += 1
        position = 0
        while position < count:
            row = found[position]
            lowest = min(lowest, row)
            highest = max(highest, row)
            out = ops[row, 1]
            position += 1
            for k in range(readers_start[out], readers_start[out + 1]):
                reader = readers[k]
                if not op_seen[reader]:
                    op_seen[reader] = True
                    found[count] = reader
                    count += 1

        # evaluation order: sorted rows for a small fan-out, a scan of the marks for a large one
        if count * 16 < highest - lowest:
            rows = np.sort(found[:count])
        else:
            rows = np.empty(count, dtype=np.int64)
            filled = 0
            for row in range(lowest, highest + 1):
                if op_seen[row]:
                    rows[filled] = row
                    filled += 1
        for row in rows:
            op_seen[row] = False
            written[ops[row, 1]] = True
        for row in rows:
            for column in range(2, 6):
                source = ops[row, column]
                if not written[source]:
                    location = c_locs[source]
                    for w in range(words):
                        work[location, w] = good[frame, location, w]
        for index in range(differing_count):
            slot = differing[index]
            location = c_locs[ppi_index[slot]]
            for w in range(words):
                work[location, w] = state[slot, w]

        changed_count = 0
        detected = False
        scan_changed = False
        for row in rows:
            kind, out = ops[row, 0], ops[row, 1]
            target = c_locs[out]
            a, b, c, d = c_locs[ops[row, 2]], c_locs[ops[row, 3]], c_locs[ops[row, 4]], c_locs[ops[row, 5]]
            differs = False
            for w in range(words):
                value = evaluate(kind, work[a, w], work[b, w], work[c, w], work[d, w])
                if row == fault_row:
                    value = fault_value
                work[target, w] = value
                if (value ^ good[frame, target, w]) & mask[w]:
                    differs = True
            written[out] = False
            if differs:
                slot = flop_of_line[out]
                if slot >= 0:
                    for w in range(words):
                        state[slot, w] = work[target, w]
                    changed[changed_count] = slot
                    changed_count += 1
                    scan_changed = scan_changed or scan_slot[slot]
                elif frame >= compare_from and observed[out]:
                    detected = True
        if detected or (frame >= compare_from and scan_changed):
            return True
        differing[:changed_count] = changed[:changed_count]
        differing_count = changed_count
    return False


@numba.njit(parallel=True, cache=True)
def simulate_faults(fault_rows, fault_values, ops, c_locs, readers_start, readers, flop_of_line, ppi_index,
                    scan_slot, observed, good, mask, compare_from, work, op_seen, written, found):
    detected = np.zeros(len(fault_rows), dtype=np.bool_)
    for index in numba.prange(len(fault_rows)):
        thread = numba.get_thread_id()
        detected[index] = fault_detected(fault_rows[index], fault_values[index], ops, c_locs, readers_start,
                                         readers, flop_of_line, ppi_index, scan_slot, observed, good,
                                         work[thread], mask,
                                         compare_from, op_seen[thread], written[thread], found[thread])
    return detected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--liberty', nargs='+', required=True)
    parser.add_argument('--patterns', required=True)
    parser.add_argument('--count', type=int, required=True)
    parser.add_argument('--block', type=int, default=256)
    parser.add_argument('--threads', type=int, default=2)
    parser.add_argument('--undetected', help='file for the list of undetected faults')
    args = parser.parse_args()
    started = time.time()

    # netlist
    text = open(args.netlist).read()
    used = set(re.findall(r'^\s*([A-Za-z]\w*)\s+\\?\S+\s*\(', text, re.M)) - {'module', 'input', 'output', 'wire'}
    library, logic = cells.techlib(args.liberty, used)
    circuit = verilog.load(args.netlist, tlib=library)
    circuit.eliminate_1to1_forks()
    sites = fault_sites(circuit)
    if not sites:
        raise FlowError('the netlist has no fault sites')
    site_of_line = {line: index for index, line in enumerate(sites)}
    redundant = np.zeros((len(sites), 2), dtype=np.bool_)
    for line, value in redundant_faults(circuit, logic):
        if line in site_of_line:
            redundant[site_of_line[line], value] = True
    site_names = [f'{line.driver.name}->{line.reader.name}' for line in sites]
    for node in list(circuit.nodes):
        if node.kind in library.cells and 'dff' not in node.kind.lower():
            circuit.substitute(node, library.cells[node.kind][0])
    site_lines = np.array([line.index for line in sites], dtype=np.int64)
    if any(circuit.lines[index] is not line for index, line in zip(site_lines, sites)):
        raise FlowError('fault sites moved while the cells were resolved')

    block = args.block
    if block % 64:
        raise FlowError('the block of patterns must be a multiple of 64')
    simulator = logic_sim.LogicSim2V(circuit, sims=block)
    ops = simulator.ops
    c_locs = simulator.c_locs
    s_nodes = circuit.s_nodes

    # flops, on a chain or static through the run
    run = read_patterns(args.patterns, args.count)
    chains = run['chains']
    cell_count = len(run['cells'])
    cell_of_name = {name: cell for cell, name in enumerate(run['cells'])}
    cell_slot = np.full(cell_count, -1, dtype=np.int64)
    static_slots, static_values = [], []
    for slot, node in enumerate(s_nodes):
        if 'dff' not in node.kind.lower():
            continue
        name = node.name.lstrip('\\').split('$')[0]
        if name in cell_of_name:
            cell_slot[cell_of_name[name]] = slot
        elif name in run['static']:
            static_slots.append(slot)
            static_values.append(run['static'][name])
        else:
            raise FlowError(f'flop {node.name} is neither on a chain nor in the recorded wrapper state')
    if (cell_slot < 0).any():
        raise FlowError(f'{int((cell_slot < 0).sum())} scan cells missing from the netlist')
    static_slots = np.array(static_slots, dtype=np.int64)
    flop_slots = np.concatenate([cell_slot, static_slots])
    scan_slot = np.zeros(len(s_nodes), dtype=np.bool_)
    scan_slot[cell_slot] = True

    input_slot = {}
    for slot, node in enumerate(circuit.io_nodes):
        if node.kind == 'input' and c_locs[simulator.ppi_offset + slot] >= 0:
            input_slot[node.name] = slot
    known = {'clk', 'rst_n', 'scan_enable', 'chain_in', 'clock_enable'}
    inputs = {}
    for name, slot in input_slot.items():
        match = re.match(r'(\w+)(?:\[(\d+)\])?$', name)
        base, bit = match[1], int(match[2] or 0)
        if base not in known and base not in SIDE_INPUTS:
            raise FlowError(f'input {name} of the netlist has no value in the pattern file')
        inputs[(base, bit)] = slot

    schedule = run['schedule']
    frames = len(schedule)
    print(f'{len(circuit.cells)} nodes after cell resolution, {len(ops)} operations, '
          f'{len(run["load"])} patterns of {frames} frames, {cell_count} scan cells and '
          f'{len(static_slots)} static flops, read in {time.time() - started:.0f} s', flush=True)

    # wrapper control: lines whose value follows only the WIR, the bypass flops, the wrapper serial port,
    # the override and constants
    controlled = np.ones(simulator.c.shape[0], dtype=np.bool_)
    controlled[c_locs[simulator.ppi_offset + cell_slot]] = False
    for (base, bit), slot in inputs.items():
        if base not in WRAPPER_CONTROL:
            controlled[c_locs[simulator.ppi_offset + slot]] = False
    for row in ops[:, :6].tolist():
        controlled[c_locs[row[1]]] = all(controlled[c_locs[line]] for line in row[2:6])
    control_sites = controlled[c_locs[site_lines]]

    # fan-out tables
    lines_total = len(c_locs)
    line_count = np.zeros(lines_total + 1, dtype=np.int64)
    for column in range(2, 6):
        np.add.at(line_count, ops[:, column] + 1, 1)
    readers_start = np.cumsum(line_count)
    readers = np.zeros(readers_start[-1], dtype=np.int64)
    fill = readers_start[:-1].copy()
    for row, sources in enumerate(ops[:, 2:6].tolist()):
        for source in sources:
            readers[fill[source]] = row
            fill[source] += 1
    op_of_line = np.full(lines_total, -1, dtype=np.int64)
    op_of_line[ops[:, 1]] = np.arange(len(ops))
    flop_of_line = np.full(lines_total, -1, dtype=np.int64)
    ppi_index = np.zeros(len(s_nodes), dtype=np.int64)
    for slot in flop_slots:
        flop_of_line[s_nodes[slot].ins[0].index] = slot
        ppi_index[slot] = simulator.ppi_offset + slot
    observed = np.zeros(lines_total, dtype=np.bool_)
    for slot, node in enumerate(circuit.io_nodes):
        if node.kind == 'output' and node.name.startswith('chain_out['):
            observed[node.ins[0].index] = True
    numba.set_num_threads(args.threads)
    op_seen = np.zeros((args.threads, len(ops)), dtype=np.bool_)
    written = np.zeros((args.threads, lines_total), dtype=np.bool_)
    found = np.zeros((args.threads, len(ops)), dtype=np.int64)

    def frame_inputs(frame, patterns):
        """input rows of one frame as (c location, bits per pattern)"""
        se, enable = schedule[frame]
        values = []
        for (base, bit), slot in inputs.items():
            loc = c_locs[simulator.ppi_offset + slot]
            if base == 'chain_in':
                bits = run['chain_in'][patterns, frame, bit]
            elif base == 'clock_enable':
                bits = np.full(len(patterns), (enable >> bit) & 1, dtype=np.uint8)
            elif base == 'scan_enable':
                bits = np.full(len(patterns), se, dtype=np.uint8)
            elif base == 'rst_n':
                bits = np.ones(len(patterns), dtype=np.uint8)
            elif base == 'clk':
                bits = np.zeros(len(patterns), dtype=np.uint8)
            else:
                offset = sum(SIDE_WIDTHS[:SIDE_INPUTS.index(base)])
                bits = run['side'][patterns, frame, offset + bit]
            values.append((loc, bits))
        return values

    def pack(bits):
        padded = np.zeros(block, dtype=np.uint8)
        padded[:len(bits)] = bits
        return np.packbits(padded, bitorder='little')

    ppi_locs = c_locs[simulator.ppi_offset + flop_slots]
    ppo_locs = c_locs[simulator.ppo_offset + flop_slots]
    remaining = np.ones((len(sites), 2), dtype=np.bool_)
    mismatches = 0
    for first in range(0, len(run['load']), block):
        patterns = np.arange(first, min(first + block, len(run['load'])))
        mask = pack(np.ones(len(patterns), dtype=np.uint8)).view(np.uint64)

        # good machine, checked against the load and the response of the run
        good = np.zeros((frames,) + simulator.c.shape, dtype=np.uint8)
        static = np.array([pack(np.full(len(patterns), value, dtype=np.uint8)) for value in static_values])
        state = np.array([pack(run['pre_state'][patterns, cell]) for cell in range(cell_count)])
        state = np.concatenate([state, static.reshape(-1, state.shape[1])])
        for frame in range(frames):
            simulator.c[...] = 0
            for loc, bits in frame_inputs(frame, patterns):
                simulator.c[loc, 0] = pack(bits)
            simulator.c[ppi_locs, 0] = state
            simulator.c_prop()
            good[frame] = simulator.c
            state = simulator.c[ppo_locs, 0].copy()
            mismatches += int((state[cell_count:] != static).any(axis=1).sum())
            if frame == 0:
                expected = np.array([pack(run['load'][patterns, cell]) for cell in range(cell_count)])
                mismatches += int((state[:cell_count] != expected).any(axis=1).sum())
            if frame == frames - 2:
                expected = np.array([pack(run['response'][patterns, cell]) for cell in range(cell_count)])
                mismatches += int((state[:cell_count] != expected).any(axis=1).sum())
        if mismatches:
            raise FlowError(f'good machine differs from the run at {mismatches} cells in patterns from {first}')

        # faulty machines
        good = good.reshape(frames, len(simulator.c), -1).view(np.uint64)
        work = np.zeros((args.threads,) + good.shape[1:], dtype=np.uint64)
        sites_left, models_left = np.nonzero(remaining & (op_of_line[site_lines] >= 0)[:, None])
        for start in range(0, len(sites_left), 20000):
            chunk = slice(start, start + 20000)
            rows = op_of_line[site_lines[sites_left[chunk]]]
            values = np.where(models_left[chunk] == 1, ~np.uint64(0), np.uint64(0)).astype(np.uint64)
            hits = simulate_faults(rows, values, ops, c_locs, readers_start, readers, flop_of_line, ppi_index,
                                   scan_slot, observed, good, mask, frames - 2, work, op_seen, written, found)
            remaining[sites_left[chunk][hits], models_left[chunk][hits]] = False
            print(f'  {min(start + 20000, len(sites_left))} of {len(sites_left)} faults, '
                  f'{time.time() - started:.0f} s', flush=True)
        detected = int((~remaining).sum())
        print(f'patterns {first} to {patterns[-1]}: {detected} of {remaining.size} faults detected, '
              f'{time.time() - started:.0f} s', flush=True)

    total = remaining.size
    detected = int((~remaining).sum())
    if args.undetected:
        with open(args.undetected, 'w') as out:
            for index, model in zip(*np.nonzero(remaining)):
                note = ' redundant' if redundant[index, model] else ''
                out.write(f'{site_names[index]} stuck-at-{model}{note}\n')
    print(f'configuration: {run["configuration"]}')
    print(f'patterns {len(run["load"])}, frames per capture {frames}, {chains} chains of {cell_count} cells, '
          f'{len(static_slots)} flops on no chain')
    if (redundant & ~remaining).any():
        raise FlowError('a fault proved redundant was detected')
    proved = int(redundant.sum())
    print(f'faults {total}, detected {detected}, undetected {total - detected}, '
          f'of which {proved} proved redundant at their cell')
    control_total = 2 * int(control_sites.sum())
    control_detected = int((~remaining[control_sites]).sum())
    print(f'faults on wrapper control lines (WIR, decode, bypass flops) {control_total}, '
          f'detected {control_detected}, undetected {control_total - control_detected}')
    print(f'stuck-at coverage {100.0 * detected / total:.2f} %')
    print(f'coverage without the redundant faults {100.0 * detected / (total - proved):.2f} %, '
          f'{time.time() - started:.0f} s')


if __name__ == '__main__':
    try:
        main()
    except (FlowError, OSError, ValueError) as error:
        print(f'measure-stuck-at: {error}', file=sys.stderr)
        sys.exit(1)
