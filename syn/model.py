#!/usr/bin/env python3
"""Liberty boundary model of a timed block from its per-port figures."""
import collections
import re
import sys

import ram_stubs

PIN_CAPACITANCE = 1.0
OUTPUT_TRANSITION = 20


def pin_lines(pin, direction, value):
    attributes = f"direction : {direction};"
    if direction == "input":
        attributes += f" capacitance : {PIN_CAPACITANCE};"
    if value is None:
        return [f"      pin ({pin}) {{ {attributes} }}"]
    if direction == "input":
        arc = ("timing () { related_pin : \"clk\"; timing_type : setup_rising; "
               + ram_stubs.scalar("rise_constraint", value) + " " + ram_stubs.scalar("fall_constraint", value) + " }")
    else:
        arc = ("timing () { related_pin : \"clk\"; timing_type : rising_edge; "
               + ram_stubs.scalar("cell_rise", value) + " " + ram_stubs.scalar("cell_fall", value) + " "
               + ram_stubs.scalar("rise_transition", OUTPUT_TRANSITION) + " "
               + ram_stubs.scalar("fall_transition", OUTPUT_TRANSITION) + " }")
    return [f"      pin ({pin}) {{ {attributes}", f"        {arc}", "      }"]


def main():
    name, ports_file, liberty_file = sys.argv[1:4]
    area = 0.0
    scalars = []
    buses = collections.OrderedDict()
    for line in open(ports_file):
        words = line.split()
        if words[0] == "area":
            area = float(words[1])
            continue
        direction = "input" if words[0] in ("input", "clock") else "output"
        value = None if words[0] == "clock" or words[2] == "-" else max(float(words[2]), 0.0)
        bit = re.fullmatch(r"(.+)\[(\d+)\]", words[1])
        if bit:
            buses.setdefault(bit.group(1), []).append((int(bit.group(2)), direction, value))
        else:
            scalars.append((words[1], direction, value, words[0] == "clock"))

    lines = [ram_stubs.LIBERTY_HEADER.replace("rga_ram_stubs", f"{name}_model").rstrip("\n")]
    ranges = {bus: (max(bit for bit, _, _ in bits), min(bit for bit, _, _ in bits)) for bus, bits in buses.items()}
    for high, low in sorted(set(ranges.values())):
        lines.append(f"  type (bus_{high}_{low}) {{ base_type : array; data_type : bit; "
                     f"bit_width : {high - low + 1}; bit_from : {high}; bit_to : {low}; downto : true; }}")
    lines += [f"  cell ({name}) {{", f"    area : {area};", "    dont_use : true;"]
    for pin, direction, value, clock in scalars:
        if clock:
            lines.append(f"    pin ({pin}) {{ direction : input; clock : true; capacitance : {PIN_CAPACITANCE}; }}")
        else:
            lines += [line[2:] for line in pin_lines(pin, direction, value)]
    for bus, bits in buses.items():
        high, low = ranges[bus]
        lines.append(f"    bus ({bus}) {{ bus_type : bus_{high}_{low}; direction : {bits[0][1]};")
        for bit, direction, value in sorted(bits, reverse=True):
            lines += pin_lines(f"{bus}[{bit}]", direction, value)
        lines.append("    }")
    lines += ["  }", "}"]
    with open(liberty_file, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
