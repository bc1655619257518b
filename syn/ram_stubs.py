#!/usr/bin/env python3
"""Black boxes for the RAM wrappers, one per parameter set, and the Yosys retyping commands."""
import re
import sys

# Wrapper ports as (name, direction, width source)
WRAPPER_PORTS = {
    "rga_ram_1rw": [
        ("clk", "input", None),
        ("ram_enable", "input", None),
        ("ram_write", "input", None),
        ("ram_addr", "input", "ADDR_WIDTH"),
        ("ram_wdata", "input", "WIDTH"),
        ("ram_rdata", "output", "WIDTH"),
    ],
    "rga_ram_1r1w": [
        ("clk", "input", None),
        ("ram_read", "input", None),
        ("ram_read_addr", "input", "ADDR_WIDTH"),
        ("ram_rdata", "output", "WIDTH"),
        ("ram_write", "input", None),
        ("ram_write_addr", "input", "ADDR_WIDTH"),
        ("ram_wdata", "input", "WIDTH"),
    ],
}


def parameter_value(text):
    # Yosys prints sized constants as binary, for example 32'00000000000000000000000100000000
    if "'" in text:
        return int(text.split("'")[1], 2)
    return int(text)


def main():
    dump_file, stub_file, script_file = sys.argv[1:4]
    parameter_sets = set()
    for cell in re.finditer(r"cell \\(rga_ram_\w+) \S+\n((?:\s+parameter .*\n)*)", open(dump_file).read()):
        wrapper = cell.group(1)
        if wrapper not in WRAPPER_PORTS:
            sys.exit(f"ram_stubs: unknown RAM wrapper {wrapper}")
        parameters = dict(re.findall(r"parameter \\(\w+) (\S+)", cell.group(2)))
        parameter_sets.add((wrapper, *(parameter_value(parameters[name]) for name in ("DEPTH", "WIDTH", "ADDR_WIDTH"))))

    with open(stub_file, "w") as stubs, open(script_file, "w") as script:
        for wrapper, depth, width, addr_width in sorted(parameter_sets):
            name = f"{wrapper}_{depth}x{width}"
            widths = {"WIDTH": width, "ADDR_WIDTH": addr_width}
            ports = []
            for port, direction, source in WRAPPER_PORTS[wrapper]:
                if source is None:
                    ports.append(f"    {direction} {port}")
                else:
                    ports.append(f"    {direction} [{widths[source] - 1}:0] {port}")
            stubs.write(f"(* blackbox *)\nmodule {name} (\n" + ",\n".join(ports) + "\n);\nendmodule\n\n")
            script.write(
                f"setparam -type {name} -unset DEPTH -unset WIDTH -unset ADDR_WIDTH "
                f"t:{wrapper} r:DEPTH={depth} %i r:WIDTH={width} %i\n"
            )


if __name__ == "__main__":
    main()
