#!/usr/bin/env python3
# =============================================================================
# miter.py : formal wrapper for a dropped-reset miter
# =============================================================================
"""Write the top module that drives a miter of gold and gate from one reset.

usage: miter.py MITER_IL REGISTER [INVARIANTS] > miter_top.sv

Every register of both sides is exposed as an output of the miter. The wrapper
asserts the miter's trigger, the equality of every register except the one
whose reset was dropped, and the row's own invariants, which relate that
register on both sides.
"""
import re
import sys


def miter_ports(path):
    ports = []
    module = None
    for line in open(path):
        found = re.match(r'\s*module\s+\\(\S+)', line)
        if found:
            module = found.group(1)
            continue
        if module != 'miter':
            continue
        found = re.match(r'\s*wire\s+(?:width\s+(\d+)\s+)?(input|output)\s+\d+\s+\\(\S+)', line)
        if found:
            ports.append((found.group(3), int(found.group(1) or 1), found.group(2)))
    return ports


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit(__doc__)
    ports = miter_ports(sys.argv[1])
    dropped = sys.argv[2]
    invariants = open(sys.argv[3]).read() if len(sys.argv) == 4 else ''
    if not any(name == f'gold.{dropped}' for name, _, _ in ports):
        sys.exit(f'miter.py: register {dropped} is not exposed')

    lines = ['module miter_top;']
    registers = []
    connections = []
    for name, width, kind in ports:
        if name == 'in_clk_i':
            connections.append('.in_clk_i(clk_i)')
        elif name == 'in_rst_ni':
            connections.append('.in_rst_ni(rst_ni)')
        elif kind == 'input':
            lines.append(f'  (* anyseq *) wire [{width - 1}:0] {name};')
            connections.append(f'.{name}({name})')
        elif name == 'trigger':
            connections.append('.trigger(trigger)')
        elif name.startswith(('gold.', 'gate.')):
            local = name.replace('.', '_')
            lines.append(f'  wire [{width - 1}:0] {local};')
            connections.append(f'.\\{name} ({local})')
            if name.startswith('gold.') and name[5:] != dropped:
                registers.append(name[5:])

    # One reset in the first step, free inputs after it
    lines += [
        '  reg clk_i;',
        '  (* anyseq *) wire rst_any;',
        "  reg started = 1'b0;",
        "  wire rst_ni = started ? rst_any : 1'b0;",
        '  wire trigger;',
        "  always @(posedge clk_i) started <= 1'b1;",
        '  miter u_miter (',
        '      ' + ',\n      '.join(connections),
        '  );',
        '  always @* assert (!trigger);',
        '  always @* if (started) begin',
    ]
    lines += [f'    assert (gold_{name} == gate_{name});' for name in registers]
    lines += ['    ' + line.strip() for line in invariants.splitlines()
              if line.strip() and not line.lstrip().startswith('//')]
    lines += ['  end', 'endmodule']
    print('\n'.join(lines))


if __name__ == '__main__':
    main()
