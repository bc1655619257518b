#!/usr/bin/env python3
"""Retype RAM and block instances of an elaborated design, one type per parameter set.

read_slang gives every instance of a black box the port widths of the first
instance it meets, so each parameter set gets a type of its own before Yosys
checks the hierarchy. RAMs get a Verilog black box and a Liberty timing stub.
Blocks get a name and the parameter overrides to elaborate them with.
"""
import argparse
import collections
import json
import re

import ram_stubs


def yosys_value(text):
    """Yosys parameter text as (integer or string, SystemVerilog literal)."""
    if text.startswith('"'):
        return text, text
    if "'" in text:
        width, bits = text.split("'", 1)
        return int(bits.replace("x", "0").replace("z", "0"), 2), f"{width}'b{bits}"
    return int(text), text


def source_files(list_file, seen=None):
    seen = [] if seen is None else seen
    for line in open(list_file):
        words = line.split("//")[0].split()
        if not words:
            continue
        if words[0] == "-f" and len(words) > 1:
            source_files(words[1], seen)
        elif not words[0].startswith(("-", "+")) and words[0] not in seen:
            seen.append(words[0])
    return seen


def overridable_parameters(module, files):
    """Value parameters a parent can set, from the module header."""
    for path in files:
        text = re.sub(r"//[^\n]*", "", open(path).read())
        if not re.search(r"\bmodule\s+" + module + r"\b", text):
            continue
        match = re.search(r"\bmodule\s+" + module + r"\s*(?:import\s+[^;]+;\s*)*#\s*\(", text)
        if not match:
            return []
        start = match.end()
        depth = 1
        position = start
        while depth:
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            position += 1
        items = []
        depth = 0
        current = ""
        for character in text[start : position - 1]:
            if character in "({[":
                depth += 1
            elif character in ")}]":
                depth -= 1
            if character == "," and depth == 0:
                items.append(current)
                current = ""
            else:
                current += character
        items.append(current)
        names = []
        keyword = "parameter"
        for item in items:
            words = item.split("=")[0].split()
            if not words:
                continue
            if words[0] in ("parameter", "localparam"):
                keyword = words[0]
                words = words[1:]
            if keyword == "parameter" and words and words[0] != "type":
                names.append(re.sub(r"\[.*", "", words[-1]))
        return names
    return []


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("design")
    parser.add_argument("output")
    parser.add_argument("--list", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--blocks", default="")
    parser.add_argument("--merge", default="", help="blocks timed from their first parameter set")
    parser.add_argument("--plan")
    parser.add_argument("--ram-prefix", required=True, help="writes PREFIX.v and PREFIX.lib")
    arguments = parser.parse_args()

    files = source_files(arguments.list)
    block_modules = set(arguments.blocks.split()) - {arguments.top}
    overridable = {}
    rams = set()
    groups = collections.OrderedDict()

    lines = open(arguments.design).read().split("\n")
    output = []
    attributes = []
    index = 0
    while index < len(lines):
        line = lines[index]

        # The black boxes read_slang made for retyped modules are replaced by stubs
        if line.startswith("attribute "):
            attributes.append(line)
            index += 1
            continue
        if line.startswith("module "):
            if line.split()[1].lstrip("\\") in block_modules | set(ram_stubs.WRAPPER_PORTS):
                attributes = []
                while lines[index] != "end":
                    index += 1
                index += 1
                continue
        output += attributes
        attributes = []

        cell = re.match(r"(\s*)cell \\(\S+) (\S+)$", line)
        if not cell:
            output.append(line)
            index += 1
            continue
        indent, cell_type, name = cell.groups()
        parameters = collections.OrderedDict()
        index += 1
        while index < len(lines) and lines[index].strip().startswith("parameter "):
            words = lines[index].split(None, 2)
            parameters[words[1].lstrip("\\")] = words[2]
            index += 1

        if cell_type in ram_stubs.WRAPPER_PORTS:
            depth, width, addr_width = (yosys_value(parameters[key])[0] for key in ("DEPTH", "WIDTH", "ADDR_WIDTH"))
            rams.add((cell_type, depth, width, addr_width))
            output.append(f"{indent}cell \\{cell_type}_{depth}x{width} {name}")
        elif cell_type in block_modules:
            if cell_type not in overridable:
                overridable[cell_type] = overridable_parameters(cell_type, files)
            settings = tuple((key, yosys_value(parameters[key])[1])
                             for key in overridable[cell_type] if key in parameters)
            if cell_type in arguments.merge.split():
                settings = next((key for key in groups if key[0] == cell_type), (cell_type, settings))[1]
            group = groups.setdefault((cell_type, settings), [])
            group.append(name)
            number = list(groups).index((cell_type, settings)) + 1
            output.append(f"{indent}cell \\{cell_type}@{number} {name}")
        else:
            output.append(line)
            output += [f"{indent}  parameter \\{key} {value}" for key, value in parameters.items()]

    # Blocks with one parameter set keep the module name
    per_module = collections.Counter(module for module, _ in groups)
    seen = collections.Counter()
    blocks = []
    placeholders = {}
    for number, ((module, settings), instances) in enumerate(groups.items(), start=1):
        seen[module] += 1
        name = module if per_module[module] == 1 else f"{module}_{seen[module]}"
        blocks.append({"name": name, "module": module, "parameters": dict(settings), "instances": len(instances)})
        placeholders[f"\\{module}@{number}"] = f"\\{name}"
    for index, line in enumerate(output):
        if "@" in line and line.lstrip().startswith("cell "):
            words = line.split(" ")
            output[index] = " ".join(placeholders.get(word, word) for word in words)

    with open(arguments.output, "w") as out:
        out.write("\n".join(output))
    ram_stubs.write_stubs(sorted(rams), arguments.ram_prefix + ".v", arguments.ram_prefix + ".lib")
    if arguments.plan:
        with open(arguments.plan, "w") as out:
            json.dump({"top": arguments.top, "glue": True, "blocks": blocks}, out, indent=2)


if __name__ == "__main__":
    main()
