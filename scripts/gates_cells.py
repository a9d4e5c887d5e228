#!/usr/bin/env python3
# ============================================================================
# gates_cells.py : liberty cells as UDPs for Icarus
# ============================================================================
"""Write the standard cells of a netlist as UDPs derived from liberty.

Icarus spends about 10 kB per instance of the platform's cell models (a
module scope with its port nets and one gate per operator), which puts a
netlist of two million cells out of reach. One UDP per cell costs a fraction
of that. Every table row is exact for X: an output is known only when all
0/1 values of the unknown inputs give the same value. The flop loads D on a
0-to-1 clock edge, and every other clock edge that involves X makes it X.
"""

import argparse
import glob
import gzip
import itertools
import re
import sys

# ============================================================================
# Liberty
# ============================================================================

GROUP = re.compile(r'\s*(\w+)\s*\(([^)]*)\)\s*\{')
ATTRIBUTE = re.compile(r'\s*(\w+)\s*:\s*("[^"]*"|[^;]*?)\s*;')


class Cell:

    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = {}
        self.flop = None

    def output(self):
        if len(self.outputs) != 1:
            raise ValueError('%s has %d outputs' % (self.name, len(self.outputs)))
        pin, function = next(iter(self.outputs.items()))
        if function is None:
            raise ValueError('output %s of %s has no function' % (pin, self.name))
        return pin, function


def read_liberty(path, cells):
    opener = gzip.open if path.endswith('.gz') else open
    with opener(path, 'rt') as handle:
        lines = handle.readlines()
    stack = []
    cell = None
    pin = None
    for line in lines:
        group = GROUP.match(line)
        if group:
            kind, argument = group.group(1), group.group(2).strip().strip('"')
            stack.append(kind)
            if kind == 'cell' and len(stack) == 2:
                cell = Cell(argument)
                cells[argument] = cell
            elif kind == 'pin' and cell is not None and len(stack) == 3:
                pin = {'name': argument, 'direction': None, 'function': None}
            elif kind == 'ff' and cell is not None and len(stack) == 3:
                cell.flop = {'state': [name.strip() for name in argument.split(',')]}
            elif kind in ('latch', 'statetable') and cell is not None:
                cell.flop = {'unsupported': kind}
            line = line[group.end():]
        attribute = ATTRIBUTE.match(line)
        if attribute and cell is not None:
            key, value = attribute.group(1), attribute.group(2).strip('"')
            if pin is not None and len(stack) == 3 and stack[-1] == 'pin':
                if key in ('direction', 'function'):
                    pin[key] = value
            elif len(stack) == 3 and stack[-1] == 'ff':
                cell.flop[key] = value
        for _ in range(line.count('}')):
            kind = stack.pop() if stack else None
            if kind == 'pin' and pin is not None and len(stack) == 2:
                if pin['direction'] == 'input':
                    cell.inputs.append(pin['name'])
                elif pin['direction'] == 'output':
                    cell.outputs[pin['name']] = pin['function']
                pin = None
            elif kind == 'cell':
                cell = None


# ============================================================================
# Functions
# ============================================================================

TOKEN = re.compile(r'\s*(?:([A-Za-z_][A-Za-z0-9_]*)|([01])|(\S))')


def compile_function(function, names):
    """Liberty function to a Python function of 0/1 values of names."""
    out = []
    previous = None
    for name, constant, symbol in TOKEN.findall(function):
        # Liberty also writes AND as juxtaposition
        starts_operand = bool(name or constant) or symbol in ('(', '!')
        if starts_operand and previous in ('operand', ')'):
            out.append('and')
        if name:
            if name not in names:
                raise ValueError('unknown pin %s in %r' % (name, function))
            out.append('v[%d]' % names.index(name))
            previous = 'operand'
        elif constant:
            out.append(constant)
            previous = 'operand'
        elif symbol in ('*', '&'):
            out.append('and')
            previous = 'binary'
        elif symbol in ('+', '|'):
            out.append('or')
            previous = 'binary'
        elif symbol == '!':
            out.append('not')
            previous = 'unary'
        elif symbol in '()':
            out.append(symbol)
            previous = symbol
        else:
            raise ValueError('symbol %r in %r is not handled' % (symbol, function))
    expression = ' '.join(out)
    code = compile(expression, function, 'eval')
    return lambda v: int(bool(eval(code, {}, {'v': v})))


def ternary(function, vector):
    """Exact value over 0, 1 and x: known only if every completion agrees."""
    unknown = [index for index, value in enumerate(vector) if value == 'x']
    results = set()
    for completion in itertools.product((0, 1), repeat=len(unknown)):
        values = [0 if value == 'x' else int(value) for value in vector]
        for index, bit in zip(unknown, completion):
            values[index] = bit
        results.add(function(values))
    return str(results.pop()) if len(results) == 1 else 'x'


# ============================================================================
# UDPs
# ============================================================================

def udp_name(cell):
    return 'pa_u_' + cell.name


def flop_form(cell):
    """Clock pin, data inputs and next-state function of a rising-edge flop."""
    flop = cell.flop
    if 'unsupported' in flop:
        raise ValueError('%s is a %s' % (cell.name, flop['unsupported']))
    for key in ('clear', 'preset'):
        if key in flop:
            raise ValueError('%s has a %s pin' % (cell.name, key))
    clock = flop.get('clocked_on', '')
    if clock not in cell.inputs:
        raise ValueError('%s is clocked on %r' % (cell.name, clock))
    state = flop['state'][0]
    pin, function = cell.output()
    if function.strip() != state:
        raise ValueError('%s output %s is %r' % (cell.name, pin, function))
    data = [name for name in cell.inputs if name != clock]
    return clock, data, compile_function(flop['next_state'], data)


def udp_pins(cell):
    """Output first, then the inputs in UDP order."""
    pin, _ = cell.output()
    if cell.flop is None:
        return [pin] + cell.inputs
    clock, data, _ = flop_form(cell)
    return [pin, clock] + data


def udp_text(cell):
    pins = udp_pins(cell)
    lines = ['primitive %s (%s);' % (udp_name(cell), ', '.join(pins)),
             '  output %s;' % pins[0]]
    if cell.flop is not None:
        lines.append('  reg %s;' % pins[0])
    lines.append('  input %s;' % ', '.join(pins[1:]))
    lines.append('  table')
    if cell.flop is None:
        _, function = cell.output()
        evaluate = compile_function(function, cell.inputs)
        for vector in itertools.product('01x', repeat=len(cell.inputs)):
            lines.append('    %s : %s ;' % (' '.join(vector), ternary(evaluate, vector)))
    else:
        # Clock edges not listed, those with X, give an X output
        _, data, evaluate = flop_form(cell)
        for vector in itertools.product('01x', repeat=len(data)):
            lines.append('    (01) %s : ? : %s ;' % (' '.join(vector), ternary(evaluate, vector)))
        wild = ' '.join('?' * len(data))
        lines.append('    (10) %s : ? : - ;' % wild)
        lines.append('    (x0) %s : ? : - ;' % wild)
        for index in range(len(data)):
            edge = ['?'] * len(data)
            edge[index] = '*'
            lines.append('    b %s : ? : - ;' % ' '.join(edge))
    lines.append('  endtable')
    lines.append('endprimitive')
    return '\n'.join(lines) + '\n'


# ============================================================================
# Netlist
# ============================================================================

INSTANCE = re.compile(r'^\s*(\\?\S+)\s+(\\?\S+ ?)\s*\($')
PIN = re.compile(r'^\s*\.(\w+)\((.*)\),?\s*$')
DECLARATION = ('module', 'input', 'output', 'inout', 'wire', 'reg', 'assign')


def cells_used(path, cells):
    used = set()
    with open(path) as handle:
        for line in handle:
            instance = INSTANCE.match(line)
            if instance and instance.group(1) in cells:
                used.add(instance.group(1))
    return sorted(used)


def write_netlist(path, out_path, cells):
    """Copy the netlist with every cell instance written as its UDP."""
    count = 0
    with open(path) as handle, open(out_path, 'w') as out:
        lines = iter(handle)
        for line in lines:
            stripped = line.strip()
            # Attributes only cost memory in the simulator
            if stripped.startswith('(*') and stripped.endswith('*)'):
                continue
            instance = INSTANCE.match(line)
            kind = instance.group(1) if instance else None
            if kind not in cells or stripped.startswith(DECLARATION):
                out.write(line)
                continue
            connections = {}
            for pin_line in lines:
                if pin_line.strip() == ');':
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    raise ValueError('unexpected line in a %s: %r' % (kind, pin_line))
                # Keep the space that ends an escaped name
                connections[pin.group(1)] = pin.group(2).strip() + ' '
            cell = cells[kind]
            count += 1
            if not cell.inputs:
                pin, function = cell.output()
                value = compile_function(function, [])([])
                out.write("  assign %s= 1'b%d;\n" % (connections[pin], value))
                continue
            missing = [pin for pin in udp_pins(cell) if pin not in connections]
            if missing:
                raise ValueError('%s %s leaves %s open' % (kind, instance.group(2), ' '.join(missing)))
            out.write('  %s %s(%s);\n' % (udp_name(cell), instance.group(2).strip() + ' ',
                                          ', '.join(connections[pin] for pin in udp_pins(cell))))
    return count


# ============================================================================
# Comparison bench
# ============================================================================

def check_text(used, constants):
    """Compare every UDP with the platform's model of the cell.

    A combinational UDP must give, for every input vector over 0, 1 and x,
    the exact value of the platform's model: known only where all 0/1
    completions of the unknown inputs give the same output of the model.
    Where the model's own output is known it must be equal. A flop must follow
    the model exactly for a random sequence of data values over 0, 1 and x
    with 0/1 clock edges from power-on, and in a second sequence with an
    unknown clock it may only be more pessimistic than the model.
    """
    out = ['`timescale 1ns / 10ps', 'module tb_gates_cells;',
           '  integer errors = 0;', '  integer vectors = 0;', '  integer sharper = 0;',
           '  integer seed = 1;', '  integer code;', '  integer bits;', '  integer digit;',
           '  integer step;', '  reg [7:0] vector;', '  reg [7:0] known;',
           '  reg seen0, seen1, seenx, udp_value, model_value, exact;', '',
           '  function automatic reg pick(input integer value);',
           "    pick = value == 0 ? 1'b0 : value == 1 ? 1'b1 : 1'bx;",
           '  endfunction', '']
    body = []
    for index, cell in enumerate(used):
        prefix = 'c%d' % index
        pins = udp_pins(cell)
        inputs = pins[1:]
        width = len(inputs)
        out.append('  // %s' % cell.name)
        out.append('  reg [%d:0] %s_udp_in, %s_model_in;' % (width - 1, prefix, prefix))
        out.append('  wire %s_udp, %s_model;' % (prefix, prefix))
        out.append('  %s u_%s_udp (%s_udp, %s);' % (
            udp_name(cell), prefix, prefix,
            ', '.join('%s_udp_in[%d]' % (prefix, bit) for bit in range(width))))
        connections = ['.%s(%s_model_in[%d])' % (pin, prefix, bit) for bit, pin in enumerate(inputs)]
        connections.append('.%s(%s_model)' % (pins[0], prefix))
        out.append('  %s u_%s_model (%s);' % (cell.name, prefix, ', '.join(connections)))
        if cell.flop is None:
            body += [
                '    // %s' % cell.name,
                '    for (code = 0; code < %d; code = code + 1) begin' % 3 ** width,
                '      vector = 0;',
                '      known = 0;',
                '      for (bits = 0; bits < %d; bits = bits + 1) begin' % width,
                '        digit = (code / (3 ** bits)) % 3;',
                '        vector[bits] = pick(digit);',
                "        known[bits] = digit != 2;",
                '      end',
                '      %s_udp_in = vector; %s_model_in = vector; #1;' % (prefix, prefix),
                '      udp_value = %s_udp; model_value = %s_model;' % (prefix, prefix),
                "      seen0 = 0; seen1 = 0; seenx = 0;",
                '      for (bits = 0; bits < %d; bits = bits + 1) begin' % 2 ** width,
                "        if (((bits ^ vector) & known & 8'hFF) == 0) begin",
                '          %s_model_in = bits; #1;' % prefix,
                "          if (%s_model === 1'b0) seen0 = 1;" % prefix,
                "          else if (%s_model === 1'b1) seen1 = 1;" % prefix,
                '          else seenx = 1;',
                '        end',
                '      end',
                "      exact = seenx || (seen0 && seen1) ? 1'bx : seen1;",
                '      vectors = vectors + 1;',
                '      if (udp_value !== exact || (model_value !== 1\'bx && model_value !== exact)) begin',
                '        errors = errors + 1;',
                '        $display("ERROR %s in %%b: UDP %%b, model %%b, exact %%b", vector[%d:0],'
                % (cell.name, width - 1),
                '                 udp_value, model_value, exact);',
                '      end',
                "      if (udp_value !== 1'bx && model_value === 1'bx) sharper = sharper + 1;",
                '    end']
        else:
            clock, data, _ = flop_form(cell)
            body += ['    // %s' % cell.name,
                     '    %s_udp_in = 0; %s_model_in = 0; #1;' % (prefix, prefix),
                     '    for (step = 0; step < 4000; step = step + 1) begin',
                     '      vector = %s_udp_in;' % prefix]
            for bit in range(1, width):
                body.append('      vector[%d] = pick({$random(seed)} %% 3);' % bit)
            body += [
                '      %s_udp_in = vector; %s_model_in = vector; #1;' % (prefix, prefix),
                '      vector[0] = step < 2000 ? ~vector[0] : pick({$random(seed)} % 3);',
                '      %s_udp_in = vector; %s_model_in = vector; #1;' % (prefix, prefix),
                '      vectors = vectors + 1;',
                "      if (step < 2000 ? %s_udp !== %s_model :" % (prefix, prefix),
                "          %s_udp !== 1'bx && %s_udp !== %s_model) begin" % (prefix, prefix, prefix),
                '        errors = errors + 1;',
                '        $display("ERROR %s step %%0d: UDP %%b, model %%b", step, %s_udp, %s_model);'
                % (cell.name, prefix, prefix),
                '      end',
                '    end']
    for index, cell in enumerate(constants):
        prefix = 't%d' % index
        pin, function = cell.output()
        value = compile_function(function, [])([])
        out.append('  // %s' % cell.name)
        out.append('  wire %s_model;' % prefix)
        out.append('  %s u_%s_model (.%s(%s_model));' % (cell.name, prefix, pin, prefix))
        body += ['    // %s' % cell.name,
                 '    vectors = vectors + 1;',
                 "    if (%s_model !== 1'b%d) begin" % (prefix, value),
                 '      errors = errors + 1;',
                 '      $display("ERROR %s: model %%b, liberty %d", %s_model);' % (cell.name, value, prefix),
                 '    end']
    out.append('')
    out.append('  initial begin')
    out.extend(body)
    out.append('    $display("cell check: %%0d cell types, %%0d comparisons, %%0d sharper than the'
               ' model, %%0d errors", %d, vectors, sharper, errors);' % (len(used) + len(constants)))
    out.append('    if (errors == 0) $display("CELLS PASS");')
    out.append('    else $display("CELLS FAIL");')
    out.append('    $finish;')
    out.append('  end')
    out.append('')
    out.append('endmodule')
    return '\n'.join(out) + '\n'


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--liberty', action='append', required=True,
                        help='liberty file or glob, repeatable')
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--udp', help='UDP of every cell type used')
    parser.add_argument('--check', help='testbench comparing the UDPs with the cell models')
    parser.add_argument('--netlist-out', help='netlist copy with every cell as its UDP')
    args = parser.parse_args()

    cells = {}
    for pattern in args.liberty:
        paths = sorted(glob.glob(pattern))
        if not paths:
            sys.exit('no liberty file matches %s' % pattern)
        for path in paths:
            read_liberty(path, cells)

    names = cells_used(args.netlist, cells)
    used = [cells[name] for name in names]
    print('cells: %d cell types used' % len(used))
    with_udp = [cell for cell in used if cell.inputs]
    if args.udp:
        with open(args.udp, 'w') as out:
            for cell in with_udp:
                out.write(udp_text(cell))
    if args.check:
        with open(args.check, 'w') as out:
            out.write(check_text(with_udp, [cell for cell in used if not cell.inputs]))
    if args.netlist_out:
        count = write_netlist(args.netlist, args.netlist_out, {name: cells[name] for name in names})
        print('cells: %d instances written as UDPs or constants' % count)


if __name__ == '__main__':
    main()
