#!/usr/bin/env python3
"""Top-level netlist for the joined timing run"""

import argparse
import re
import sys
from pathlib import Path

DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);")
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\((.*)\))?\s+(\\\S+|\w+)\s*\($")
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
NUMBER = re.compile(r"(?:(\d+)?'[sS]?([bBoOdDhH]))?([0-9a-fA-F_]+)")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


class NetlistError(Exception):
    pass


def number(text):
    """Value of a Verilog number such as 1'b1 or 12, or None for anything else"""
    match = NUMBER.fullmatch(text.strip())
    if not match:
        return None
    base = BASES[match[2].lower()] if match[2] else 10
    try:
        return int(match[3].replace("_", ""), base)
    except ValueError:
        return None


def declared_widths(lines):
    """Width of every port and wire declared in a module, by name"""
    widths = {}
    for line in lines:
        match = DECLARATION.match(line)
        if not match:
            continue
        width = abs(int(match[2]) - int(match[3])) + 1 if match[2] else 1
        for name in match[4].split(","):
            widths[name.strip()] = width
    return widths


def unit_ports(path):
    """Ports and widths of a routed unit, read from the declarations ahead of its first wire"""
    if not path.is_file():
        raise NetlistError(f"no routed netlist {path}")
    ports = {}
    with path.open() as netlist:
        for line in netlist:
            match = DECLARATION.match(line)
            if match and match[1] == "wire":
                break
            if match:
                width = abs(int(match[2]) - int(match[3])) + 1 if match[2] else 1
                ports[match[4].strip()] = width
    if not ports:
        raise NetlistError(f"{path}: no port declarations")
    return ports


def split_top(text):
    """Split a connection at the commas outside braces and brackets"""
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "{[":
            depth += 1
        elif char in "}]":
            depth -= 1
        elif char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    items.append(text[start:])
    return [item.strip() for item in items if item.strip()]


def connection_width(text, widths, where):
    """Bits of one connection: a net, a bit or range of one, a constant, or a concatenation of these"""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        return sum(connection_width(item, widths, where) for item in split_top(text[1:-1]))
    match = re.fullmatch(r"(\d+)'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_]+", text)
    if match:
        return int(match[1])
    match = re.fullmatch(r"(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?", text)
    if not match:
        raise NetlistError(f"{where}: cannot parse the connection '{text}'")
    if match[2] is None:
        if match[1] not in widths:
            raise NetlistError(f"{where}: '{match[1]}' is not declared")
        return widths[match[1]]
    if match[3] is None:
        return 1
    return abs(int(match[2]) - int(match[3])) + 1


def connections(body, where):
    """Port names and connection texts of an instance body, '.name(text)' items parted by commas"""
    found = {}
    for item in split_top(body):
        match = re.fullmatch(r"\.(\\\S+\s|\w+)\s*\((.*)\)", item, re.S)
        if not match:
            raise NetlistError(f"{where}: cannot parse '{item[:80]}'")
        found[match[1].strip()] = match[2]
    return found


def expected_parameters(words, unit):
    """Parameters that the layout of a unit was synthesized with, from words unit:NAME=VALUE"""
    parameters = {}
    for word in words:
        name, _, setting = word.partition(":")
        if name != unit:
            continue
        key, _, value = setting.partition("=")
        parameters[key] = value
    return parameters


def same_value(written, given):
    left, right = number(written), number(given)
    if left is not None and right is not None:
        return left == right
    return written.strip() == given.strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="top-level netlist with the units as black boxes")
    parser.add_argument("--out", required=True, help="netlist to write, with the units' parameters taken off")
    parser.add_argument("--results", required=True, help="folder of each unit's routed netlist, %% for the unit")
    parser.add_argument("--parameter", action="append", default=[], help="unit:NAME=VALUE of a unit's layout")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        lines = Path(args.netlist).read_text().splitlines()
        widths = declared_widths(lines)
        found = {}
        output = []
        index = 0
        while index < len(lines):
            line = lines[index]
            match = INSTANCE.match(line)
            if not match or match[1] not in args.units:
                output.append(line)
                index += 1
                continue

            # Gather the instance up to its closing line
            unit, written, name = match[1], match[2], match[3]
            where = f"{args.netlist}:{index + 1} ({name})"
            if unit in found:
                raise NetlistError(f"{where}: a second instance of {unit}")
            start = index
            while not lines[index].rstrip().endswith(");"):
                index += 1
                if index == len(lines):
                    raise NetlistError(f"{where}: instance does not end")
            body = "\n".join([line[match.end():]] + lines[start + 1:index + 1]).rstrip()[:-2]

            # Match the parameters to those of the unit's layout
            given = expected_parameters(args.parameter, unit)
            written_parameters = dict(PARAMETER.findall(written or ""))
            if set(written_parameters) != set(given):
                raise NetlistError(
                    f"{where}: parameters {sorted(written_parameters)} differ from the layout's {sorted(given)}")
            for key, value in written_parameters.items():
                if not same_value(value, given[key]):
                    raise NetlistError(f"{where}: {key} is {value} here and {given[key]} in the layout")

            # Match the ports, bit for bit
            ports = unit_ports(Path(args.results.replace("%", unit)) / "6_final.v")
            connected = connections(body, where)
            if set(connected) != set(ports):
                missing = sorted(set(ports) - set(connected))
                extra = sorted(set(connected) - set(ports))
                raise NetlistError(f"{where}: ports differ, not connected {missing[:5]}, unknown {extra[:5]}")
            for port, text in connected.items():
                bits = connection_width(text, widths, where)
                if bits != ports[port]:
                    raise NetlistError(f"{where}: {port} has {ports[port]} bits and {bits} connected")
            found[unit] = (name, len(ports), sum(ports.values()))

            indent = line[:len(line) - len(line.lstrip())]
            output.append(f"{indent}{unit} {name} (")
            output.extend(lines[start + 1:index + 1])
            index += 1

        missing = [unit for unit in args.units if unit not in found]
        if missing:
            raise NetlistError(f"{args.netlist}: no instance of {' '.join(missing)}")
    except (NetlistError, OSError) as error:
        print(f"sta: top netlist FAILED: {error}")
        return 1

    Path(args.out).write_text("\n".join(output) + "\n")
    for unit, (name, ports, bits) in found.items():
        print(f"sta: {name} ({unit}) matches its routed netlist, {ports} ports, {bits} bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
