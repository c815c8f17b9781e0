#!/usr/bin/env python3
# =============================================================================
# cells.py : cell models from the Liberty functions, for Verilator
# =============================================================================
"""Write a Verilog model of every standard cell that a netlist uses.

The models are built from the functions, flip-flop and latch groups of the
cell library's Liberty file, without timing. A cell whose behaviour the script
cannot build from those groups stops the run.
"""
import argparse
import re
import sys


def groups(text, kind):
    """Yield (name, body) of every group of one kind at the top of text."""
    pattern = re.compile(r'\b%s\s*\(([^)]*)\)\s*\{' % kind)
    position = 0
    while True:
        match = pattern.search(text, position)
        if not match:
            return
        depth = 1
        index = match.end()
        while depth:
            if text[index] == '{':
                depth += 1
            elif text[index] == '}':
                depth -= 1
            index += 1
        yield match.group(1).strip().strip('"'), text[match.end():index - 1]
        position = index


def attribute(body, name):
    match = re.search(r'\b%s\s*:\s*"?([^";]*)"?\s*;' % name, body)
    return match.group(1).strip() if match else None


def expression(function):
    text = function.replace('*', ' & ').replace('+', ' | ').replace('!', '~')
    return re.sub(r'\s+', ' ', text).strip()


def active_low(condition, cell):
    match = re.fullmatch(r'!\s*(\w+)', condition or '')
    if not match:
        sys.exit('cells.py: %s: unsupported asynchronous condition %r' % (cell, condition))
    return match.group(1)


def model(cell, body):
    pins = {}
    for name, pin in groups(body, 'pin'):
        pins[name] = (attribute(pin, 'direction'), attribute(pin, 'function'))
    if any(kind in body for kind in ('statetable', 'state_function', 'test_cell')):
        for kind in ('statetable', 'state_function'):
            if kind in body:
                sys.exit('cells.py: %s: %s is not modelled' % (cell, kind))
    inputs = [name for name, (direction, _) in pins.items() if direction == 'input']
    outputs = [name for name, (direction, _) in pins.items() if direction == 'output']
    lines = ['module %s (' % cell]
    lines.append(',\n'.join(['    input  wire %s' % name for name in inputs] +
                            ['    output wire %s' % name for name in outputs]))
    lines.append(');')

    flops = list(groups(body, 'ff'))
    latches = list(groups(body, 'latch'))
    for state_names, state in flops + latches:
        true_name, inverted_name = [name.strip() for name in state_names.split(',')]
        lines.append('  reg %s;' % true_name)
        lines.append('  wire %s = ~%s;' % (inverted_name, true_name))
        clear = attribute(state, 'clear')
        preset = attribute(state, 'preset')
        if (state_names, state) in flops:
            clock = attribute(state, 'clocked_on')
            if not re.fullmatch(r'\w+', clock or ''):
                sys.exit('cells.py: %s: unsupported clock %r' % (cell, clock))
            events = ['posedge %s' % clock]
            events += ['negedge %s' % active_low(c, cell) for c in (clear, preset) if c]
            lines.append('  always @(%s) begin' % ' or '.join(events))
            branch = 'if'
            if clear:
                lines.append('    %s (!%s) %s <= 1\'b0;' % (branch, active_low(clear, cell), true_name))
                branch = 'else if'
            if preset:
                lines.append('    %s (!%s) %s <= 1\'b1;' % (branch, active_low(preset, cell), true_name))
                branch = 'else if'
            update = '%s <= %s;' % (true_name, expression(attribute(state, 'next_state')))
            lines.append('    else %s' % update if branch != 'if' else '    %s' % update)
            lines.append('  end')
        else:
            enable = expression(attribute(state, 'enable'))
            lines.append('  always @* begin')
            if clear:
                lines.append('    if (!%s) %s = 1\'b0;' % (active_low(clear, cell), true_name))
                lines.append('    else if (%s) %s = %s;' % (enable, true_name,
                                                          expression(attribute(state, 'data_in'))))
            else:
                lines.append('    if (%s) %s = %s;' % (enable, true_name,
                                                     expression(attribute(state, 'data_in'))))
            lines.append('  end')

    for name in outputs:
        function = pins[name][1]
        if function is None:
            sys.exit('cells.py: %s: output %s has no function' % (cell, name))
        value = {'0': "1'b0", '1': "1'b1"}.get(function, expression(function))
        lines.append('  assign %s = %s;' % (name, value))
    lines.append('endmodule')
    return '\n'.join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--liberty', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()

    library = dict(groups(open(args.liberty).read(), 'cell'))
    used = sorted(set(re.findall(r'^\s*(sg13g2_\w+)\s', open(args.netlist).read(), re.M)))
    missing = [cell for cell in used if cell not in library]
    if missing:
        sys.exit('cells.py: not in the library: %s' % ' '.join(missing))

    text = ['// Generated by dv/gate/cells.py from %s, do not edit' % args.liberty.split('/')[-1],
            '// verilator lint_off UNUSEDSIGNAL']
    text += [model(cell, library[cell]) for cell in used]
    open(args.out, 'w').write('\n\n'.join(text) + '\n')
    print('cells.py: %d cell models' % len(used))


if __name__ == '__main__':
    main()
