#!/usr/bin/env python3
"""List the nets and the cells of a flat gate netlist with the most loads, clock, reset and ties
left out. A cell's loads are those of every net it reaches through buffers and inverters."""

import argparse
import collections
import re
import sys

# Output pins of the standard cells and macros
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK", "H", "L", "rd_out", "rdata_out"}
TIE_CELLS = ("TIEHI", "TIELO")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(")
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")


def read_netlist(path):
    """Return the loads of every net, and the driving cell and instance of every net."""
    loads = collections.Counter()
    driver = {}
    single_input = {}
    cell = instance = None
    inputs = []
    with open(path) as netlist:
        for line in netlist:
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire"):
                cell, instance = match.group(1), match.group(2)
                inputs = []
            for pin, nets in CONNECTION.findall(line):
                names = [net.strip() for net in nets.strip("{}").split(",")]
                names = [net for net in names if net and not net.startswith(("1'b", "'"))]
                if pin in OUTPUT_PINS:
                    for net in names:
                        driver[net] = (cell, instance)
                        single_input[net] = inputs
                else:
                    inputs.extend(names)
                    for net in names:
                        loads[net] += 1
    return loads, driver, single_input


def source(net, driver, single_input):
    """Follow buffers and inverters back to the cell that sets the net's value."""
    seen = set()
    while net in driver and net not in seen:
        seen.add(net)
        cell, instance = driver[net]
        if not cell.startswith(("BUF", "INV", "CKINV", "HB")) or len(single_input[net]) != 1:
            return f"{cell} {instance}"
        net = single_input[net][0]
    return net


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", type=int, default=10)
    parser.add_argument("--exclude", action="append", default=["i_clk", "i_rst_n"])
    args = parser.parse_args()

    print(f"fanout: reading {args.netlist}", file=sys.stderr)
    loads, driver, single_input = read_netlist(args.netlist)

    # Report driven nets only, and leave out the nets of tie cells
    # Literal constants have no driver, but the netlist also ties pins through TIEHI and TIELO
    # cells, whose nets reach every unused macro data bit.
    shown = 0
    print("loads net source")
    for net, count in loads.most_common():
        if net not in driver:
            continue
        origin = source(net, driver, single_input)
        if origin in args.exclude or net in args.exclude or origin.startswith(TIE_CELLS):
            continue
        print(f"{count:5d} {net} {origin}")
        shown += 1
        if shown == args.top:
            break
    if shown == 0:
        print("fanout: no driven net found", file=sys.stderr)
        return 1

    # Add up the loads of each cell across the nets it reaches through buffers and inverters
    # Buffer and inverter inputs are counted on the way, so subtract one per such net.
    totals = collections.Counter()
    for net, count in loads.items():
        if net not in driver:
            continue
        origin = source(net, driver, single_input)
        if origin in args.exclude or net in args.exclude or origin.startswith(TIE_CELLS):
            continue
        totals[origin] += count
        if f"{driver[net][0]} {driver[net][1]}" != origin:
            totals[origin] -= 1
    print()
    print("loads cell (through buffers and inverters)")
    for origin, count in totals.most_common(args.top):
        print(f"{count:5d} {origin}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
