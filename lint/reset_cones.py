#!/usr/bin/env python3
# =============================================================================
# reset_cones.py : reset of the flops ahead of kept RAMs
# =============================================================================
import argparse
import json
import re
import sys

PORTS = ("req_i", "we_i", "addr_i", "wdata_i", "wmask_i")
PLAIN_FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce"}
ASYNC_FLOPS = {
    "$adff": ("ARST",),
    "$adffe": ("ARST",),
    "$aldff": ("ALOAD", "AD"),
    "$aldffe": ("ALOAD", "AD"),
    "$dffsr": ("SET", "CLR"),
    "$dffsre": ("SET", "CLR"),
}
CONTROL = {"$adff": "ARST", "$adffe": "ARST", "$aldff": "ALOAD", "$aldffe": "ALOAD"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--kept", required=True, help="regular expression of kept RAM instances")
    parser.add_argument("--list", type=int, default=8, help="offending flops printed per instance")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = json.load(handle)["modules"]
    if len(modules) != 1:
        sys.exit(f"reset cones: expected one flattened module, found {len(modules)}")
    module = next(iter(modules.values()))
    cells = module["cells"]
    nets = module["netnames"]

    # -------------------------------------------------------------------------
    # Drivers and names
    # -------------------------------------------------------------------------
    driver = {}
    for name, cell in cells.items():
        for port, direction in cell["port_directions"].items():
            if direction == "output":
                for bit in cell["connections"][port]:
                    if isinstance(bit, int):
                        driver[bit] = (name, port)
    inputs = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                inputs[bit] = name
    bit_name = {}
    for name, net in sorted(nets.items(), key=lambda item: (item[1]["hide_name"], len(item[0]))):
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and bit not in bit_name:
                bit_name[bit] = f"{name}[{index}]" if len(net["bits"]) > 1 else name

    def is_flop(cell):
        if cell["type"] == "$memrd_v2":
            return int(cell["parameters"]["CLK_ENABLE"], 2) != 0
        return cell["type"] in PLAIN_FLOPS or cell["type"] in ASYNC_FLOPS

    def extend(bits, index, signed):
        if index < len(bits):
            return [bits[index]]
        return [bits[-1]] if signed and bits else []

    def inputs_of(cell, port, index):
        """Input bits on which output bit index of a combinational cell depends."""
        kind = cell["type"]
        conn = cell["connections"]
        params = cell["parameters"]
        signed_a = int(params.get("A_SIGNED", "0"), 2) != 0
        signed_b = int(params.get("B_SIGNED", "0"), 2) != 0
        if kind in ("$buf", "$pos", "$not"):
            return extend(conn["A"], index, signed_a)
        if kind in ("$and", "$or", "$xor", "$xnor"):
            return extend(conn["A"], index, signed_a) + extend(conn["B"], index, signed_b)
        if kind == "$mux":
            return [conn["A"][index], conn["B"][index]] + conn["S"]
        if kind == "$bwmux":
            return [conn["A"][index], conn["B"][index], conn["S"][index]]
        width = len(conn[port])
        if kind == "$pmux":
            return [conn["A"][index]] + conn["B"][index::width] + conn["S"]
        if kind == "$bmux":
            return conn["A"][index::width] + conn["S"]
        if kind == "$demux":
            return [conn["A"][index % len(conn["A"])]] + conn["S"]
        if kind in ("$add", "$sub"):
            return conn["A"][: index + 1] + conn["B"][: index + 1]
        return [b for p, d in cell["port_directions"].items() if d == "input" for b in conn[p]]

    def cone(bits):
        """Flop bits and input ports that drive bits through combinational cells."""
        flops, ports, seen = {}, set(), set()
        stack = [bit for bit in bits if isinstance(bit, int)]
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in inputs:
                ports.add(inputs[bit])
                continue
            if bit not in driver:
                continue
            name, port = driver[bit]
            cell = cells[name]
            if is_flop(cell):
                flops.setdefault(name, set()).add(bit)
                continue
            index = cell["connections"][port].index(bit)
            stack.extend(b for b in inputs_of(cell, port, index) if isinstance(b, int))
        return flops, ports

    def async_pins(cell):
        if cell["type"] == "$memrd_v2":
            return [b for b in cell["connections"]["ARST"] if isinstance(b, int)]
        pins = CONTROL.get(cell["type"])
        if pins:
            return [b for b in cell["connections"][pins] if isinstance(b, int)]
        return [b for p in ASYNC_FLOPS.get(cell["type"], ()) for b in cell["connections"][p]
                if isinstance(b, int)]

    # A reset whose assertion is synchronized comes from flops without any
    # asynchronous pin of their own
    verdict = {}

    def unsynchronized(name):
        if name not in verdict:
            pins = async_pins(cells[name])
            if not pins:
                verdict[name] = None
            else:
                flops, ports = cone(pins)
                bad = sorted(ports) + sorted(f for f in flops if async_pins(cells[f]))
                verdict[name] = bad or None
        return verdict[name]

    def flop_name(name):
        cell = cells[name]
        port = "DATA" if cell["type"] == "$memrd_v2" else "Q"
        bits = [b for b in cell["connections"][port] if isinstance(b, int)]
        return bit_name.get(bits[0], name) if bits else name

    # -------------------------------------------------------------------------
    # Wrapper instances
    # -------------------------------------------------------------------------
    wrappers = set()
    for cell in cells.values():
        memid = cell["parameters"].get("MEMID", "") if cell["type"].startswith("$mem") else ""
        if memid.endswith(".mem_q"):
            path = memid.lstrip("\\")[: -len(".mem_q")]
            if all(f"{path}.{port}" in nets for port in PORTS):
                wrappers.add(path)
    kept = sorted(path for path in wrappers if re.fullmatch(args.kept, path))
    print(f"reset cones: {len(wrappers)} RAM wrapper instances, {len(kept)} kept ({args.kept})")
    if not kept:
        print("reset cones: no kept RAM instance found, nothing was checked")
        return 1

    failed = 0
    for path in kept:
        bits = [b for port in PORTS for b in nets[f"{path}.{port}"]["bits"]]
        flops, ports = cone(bits)
        offenders = [f for f in sorted(flops, key=flop_name) if unsynchronized(f)]
        with_pin = sum(1 for f in flops if async_pins(cells[f]))
        width = sum(len(bits) for bits in flops.values())
        print(f"reset cones: {path}: {len(flops)} flops ({width} bits) in the cone, {with_pin} "
              f"with an asynchronous pin, {len(offenders)} of them unsynchronized")
        if ports:
            failed += 1
            print(f"reset cones:   ports reach the RAM inputs without a flop: {sorted(ports)}")
        if offenders:
            failed += 1
            for name in offenders[: args.list]:
                source = ", ".join(flop_name(s) if s in cells else s for s in verdict[name][:2])
                print(f"reset cones:   {flop_name(name)} ({cells[name]['type']}) reset from {source}")
            if len(offenders) > args.list:
                print(f"reset cones:   and {len(offenders) - args.list} more")
    if failed:
        print(f"reset cones: FAIL, {failed} findings")
        return 1
    print("reset cones: every flop ahead of a kept RAM is reset by a clocked reset or not at all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
