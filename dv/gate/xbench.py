#!/usr/bin/env python3
# =============================================================================
# xbench.py : reset-from-X bench of a unit netlist, for Icarus
# =============================================================================
"""Write an Icarus bench that starts a netlist from X and checks its outputs.

Every flop and macro starts unknown. The inputs are held at zero and the reset
is asserted for eight clocks and released on a falling edge. From the second
clock after the release, the named control outputs must be known in every one
of 64 clocks.
"""
import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--top', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('controls', nargs='+', help='output bits, such as job_o[163]')
    args = parser.parse_args()

    text = open(args.netlist).read()
    match = re.search(r'^module %s\(.*?\);(.*?)^endmodule' % re.escape(args.top), text, re.S | re.M)
    if not match:
        sys.exit('xbench.py: no module %s in %s' % (args.top, args.netlist))
    ports = re.findall(r'^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\w+)\s*;', match.group(1), re.M)
    names = {name for _, _, name in ports}
    for required in ('clk_i', 'rst_ni'):
        if required not in names:
            sys.exit('xbench.py: %s has no port %s' % (args.top, required))
    for control in args.controls:
        if control.split('[')[0] not in names:
            sys.exit('xbench.py: %s has no output %s' % (args.top, control))

    inputs = [(width, name) for kind, width, name in ports
              if kind == 'input' and name not in ('clk_i', 'rst_ni')]
    outputs = [(width, name) for kind, width, name in ports if kind == 'output']
    lines = ['`timescale 1ns/1ps', 'module tb_gate_x;', "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    lines += ['  reg %s %s;' % (width, name) for width, name in inputs]
    lines += ['  wire %s %s;' % (width, name) for width, name in outputs]
    lines.append('  integer cycle;')
    lines.append('  integer unknown = 0;')
    lines.append('')
    lines.append('  %s u_dut (' % args.top)
    lines.append(',\n'.join('      .%s(%s)' % (name, name) for _, _, name in ports))
    lines.append('  );')
    lines.append('')
    lines.append('  always #5 clk_i = ~clk_i;')
    lines.append('')
    lines.append('  initial begin')
    lines += ['    %s = 0;' % name for _, name in inputs]
    lines.append('    repeat (8) @(posedge clk_i);')
    lines.append("    @(negedge clk_i) rst_ni = 1'b1;")
    lines.append('    repeat (2) @(posedge clk_i);')
    lines.append('    for (cycle = 0; cycle < 64; cycle = cycle + 1) begin')
    lines.append('      @(negedge clk_i);')
    for control in args.controls:
        lines.append("      if (^(%s) === 1'bx) begin" % control)
        lines.append('        unknown = unknown + 1;')
        lines.append('        $display("unknown %s in clock %%0d", cycle);' % control)
        lines.append('      end')
    lines.append('    end')
    lines.append('    if (unknown == 0) $display("TEST PASSED");')
    lines.append('    else $display("TEST FAILED: %0d unknown control samples", unknown);')
    lines.append('    $finish;')
    lines.append('  end')
    lines.append('endmodule')
    open(args.out, 'w').write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
