#!/usr/bin/env python3
"""LEF macros for Liberty-only cells (RAM stubs, block timing models) so OpenROAD can link them."""
import math
import re
import sys

# Pin rectangles are spread along one edge on this layer and pitch (um)
PIN_LAYER = "M4"
PIN_PITCH = 0.048


def liberty_cells(path):
    """Yields (cell, area, [(pin, direction)]) with bus members expanded to bits."""
    text = open(path).read()
    types = {}
    for match in re.finditer(r"type\s*\(\s*\"?(\w+)\"?\s*\)\s*\{([^}]*)\}", text):
        fields = dict(re.findall(r"(\w+)\s*:\s*([^;]+);", match.group(2)))
        types[match.group(1)] = (int(fields["bit_from"]), int(fields["bit_to"]))

    for cell in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text):
        depth = 1
        position = cell.end()
        while depth:
            character = text[position]
            depth += character == "{"
            depth -= character == "}"
            position += 1
        body = text[cell.end() : position]
        area_match = re.search(r"\barea\s*:\s*([0-9.]+)", body)
        area = float(area_match.group(1)) if area_match else 0.0
        pins = []
        named = set()
        for group in re.finditer(r"\b(pin|bus)\s*\(\s*\"?([\w\[\]]+)\"?\s*\)\s*\{\s*([^{}]*)", body):
            kind, name, head = group.groups()
            direction = re.search(r"direction\s*:\s*(\w+)", head)
            direction = direction.group(1) if direction else "input"
            if kind == "bus":
                first, last = types[re.search(r"bus_type\s*:\s*\"?(\w+)", head).group(1)]
                for bit in range(min(first, last), max(first, last) + 1):
                    if f"{name}[{bit}]" not in named:
                        named.add(f"{name}[{bit}]")
                        pins.append((f"{name}[{bit}]", direction))
            elif name not in named:
                named.add(name)
                pins.append((name, direction))
        yield cell.group(1), area, pins


def main():
    output = sys.argv[1]
    with open(output, "w") as lef:
        lef.write('VERSION 5.8 ;\nBUSBITCHARS "[]" ;\nDIVIDERCHAR "/" ;\n\n')
        for path in sys.argv[2:]:
            for cell, area, pins in liberty_cells(path):
                height = max(math.sqrt(max(area, 1.0)), PIN_PITCH * (len(pins) + 1))
                width = max(math.sqrt(max(area, 1.0)), 1.0)
                width = round(width / 0.054 + 0.5) * 0.054
                height = round(height / 0.27 + 0.5) * 0.27
                lef.write(f"MACRO {cell}\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n")
                lef.write(f"  SIZE {width:.3f} BY {height:.3f} ;\n")
                for index, (pin, direction) in enumerate(pins):
                    use = "CLOCK" if pin == "clk" else "SIGNAL"
                    low = PIN_PITCH * index
                    lef.write(f"  PIN {pin}\n    DIRECTION {direction.upper()} ;\n    USE {use} ;\n")
                    lef.write(f"    PORT\n      LAYER {PIN_LAYER} ;\n")
                    lef.write(f"        RECT 0.000 {low:.3f} 0.024 {low + 0.024:.3f} ;\n    END\n  END {pin}\n")
                lef.write(f"END {cell}\n\n")
        lef.write("END LIBRARY\n")


if __name__ == "__main__":
    main()
