#!/usr/bin/env python3
# Mutant draw

import argparse
import glob
import hashlib
import os
import re
import shlex
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

KEYWORDS = ("logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "localparam", "parameter",
            "typedef", "import", "export", "input", "output", "inout", "function", "endfunction", "task",
            "endtask", "module", "endmodule", "package", "endpackage", "generate", "endgenerate", "always",
            "always_ff", "always_comb", "always_latch", "initial", "final", "begin", "end", "else", "for",
            "foreach", "while", "repeat", "case", "unique", "priority", "endcase", "default", "bind",
            "assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence")
DECLARATION = re.compile(r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
                         r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$")
IF_LINE = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_ITEM = re.compile(r"^([\w']+(\s*,\s*[\w']+)*)\s*:\s*(.*)$")
ASSIGNMENT = re.compile(r"^(assign\s+)?(\{[^=<>!]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*)\s*(<=|=)(?!=)\s*(.*)$")
RETURN = re.compile(r"^return\s+(.*)$")
BLOCK_END = re.compile(r"(;|\bbegin|\bbegin\s*:\s*\w+|\bend|\bend\s*:\s*\w+|\bendcase|\bendmodule|"
                       r"\bendfunction|\bendpackage|\belse)\s*$")
CONTROL_NAME = re.compile(r"(state|valid|ready|enable|_en$|push|pop|adv|busy|full|empty|stall|flush|ptr|"
                          r"count|credit|grant|pend|sent|seen|taken|timer|_wr|_rd|sel|go$|done|hit|active|open)")
ZEROS = r"(\d*'[bdh]?)?0+"
ONES = r"'1|1'b1|1"
FLAG = re.compile(r"^1'b[01];?$")
CONTROL_OPERATOR = re.compile(r"==|!=|&&|\|\||(?<![<>=!])[<>]=?(?![<>=])|^\s*!")


# Strip comments, keeping block comment state across lines
def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        text = ""
        while line:
            if in_block:
                close = line.find("*/")
                in_block, line = (True, "") if close < 0 else (False, line[close + 2:])
                continue
            match = re.search(r"/\*|//", line)
            text += line[:match.start()] if match else line
            if not match or match.group() == "//":
                break
            in_block, line = True, line[match.end():]
        code.append(text.rstrip())
    return code


# Depth of square brackets at every position of a text
def bracket_depth(text):
    depth = []
    level = 0
    for char in text:
        if char == "[":
            level += 1
        depth.append(level)
        if char == "]":
            level -= 1
    return depth


# First match of a pattern outside square brackets
def find_top(pattern, text):
    depth = bracket_depth(text)
    for match in re.finditer(pattern, text):
        if depth[match.start()] == 0:
            return match
    return None


def replace_match(text, match, new):
    return text[:match.start()] + new + text[match.end():]


# Enumeration members, in order, from every typedef enum in the given files
def enum_members(paths):
    members = {}
    for path in paths:
        with open(path) as handle:
            text = " ".join(strip_comments(handle.read().splitlines()))
        for body in re.findall(r"typedef\s+enum\b[^{]*\{([^}]*)\}", text):
            names = [re.match(r"\s*(\w+)", item).group(1) for item in body.split(",") if item.strip()]
            for index, name in enumerate(names):
                members[name] = names[(index + 1) % len(names)]
    return members


# Mutation operators, each a function of (region, complete, enums) that returns the new region or None
def invert_condition(region, complete, enums):
    if complete and CONTROL_OPERATOR.search(region) and "?" not in region:
        return "!(" + region.strip() + ")"
    return None


def equality(region, complete, enums):
    match = find_top(r"==|!=", region)
    if match:
        return replace_match(region, match, "!=" if match.group() == "==" else "==")
    return None


def relation(region, complete, enums):
    match = find_top(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", region)
    if match:
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return replace_match(region, match, swap[match.group()])
    return None


def logical(region, complete, enums):
    match = find_top(r"&&|\|\|", region)
    if match:
        return replace_match(region, match, "||" if match.group() == "&&" else "&&")
    return None


def force_one(region, complete, enums):
    if complete and not re.fullmatch(ONES, region.strip()) and region.strip() not in enums:
        return "'1"
    return None


def stick_zero(region, complete, enums):
    if complete and not re.fullmatch(ZEROS, region.strip()) and region.strip() not in enums:
        return "'0"
    return None


def next_enum(region, complete, enums):
    for match in re.finditer(r"\b[A-Z][A-Z0-9_]*\b", region):
        if match.group() in enums and enums[match.group()] != match.group():
            return replace_match(region, match, enums[match.group()])
    return None


def drop_negation(region, complete, enums):
    match = find_top(r"!(?!=)|~(?![&|^])", region)
    if match:
        return replace_match(region, match, "")
    return None


def add_subtract(region, complete, enums):
    match = find_top(r"(?<=[\w)\]'}]\s)[+-](?=\s)|(?<=[\w)\]}])[+-](?=[\w(])", region)
    if match:
        return replace_match(region, match, "-" if match.group() == "+" else "+")
    return None


def bitwise(region, complete, enums):
    match = find_top(r"(?<![&|~])[&|^](?![&|=~])", region)
    if match:
        return replace_match(region, match, {"&": "|", "|": "&", "^": "|"}[match.group()])
    return None


def literal_bit(region, complete, enums):
    match = find_top(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<![\w'$])'([01])\b|(?<![\w'.$])(\d+)\b(?!')", region)
    if not match:
        return None
    if match.group(1):
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        value = value & (value - 1) if value else 1
        digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "X")}[match.group(2)]
        return replace_match(region, match, match.group(1) + "'" + match.group(2) + digits)
    if match.group(4):
        return replace_match(region, match, "'1" if match.group(4) == "0" else "'0")
    value = int(match.group(5))
    return replace_match(region, match, str(value & (value - 1) if value else 1))


def swap_arms(region, complete, enums):
    if not complete or region.count("?") != 1 or region[:region.index("?")].count("(") != \
            region[:region.index("?")].count(")"):
        return None
    condition, arms = region.split("?")
    level = 0
    for position, char in enumerate(arms):
        level += char in "([{"
        level -= char in ")]}"
        if char == ":" and level == 0:
            return condition + "? " + arms[position + 1:].strip() + " : " + arms[:position].strip()
    return None


OPERATORS = [invert_condition, equality, relation, logical, force_one, stick_zero, next_enum, drop_negation,
             add_subtract, bitwise, literal_bit, swap_arms]


# Split an if line into its condition and whether the condition closes on this line
def if_condition(code):
    start = code.index("(") + 1
    level = 1
    for position in range(start, len(code)):
        level += code[position] == "("
        level -= code[position] == ")"
        if level == 0:
            return start, position, True
    return start, len(code), False


# Candidate lines of one file: (line number, kind, region start, region end, complete)
def candidates(path):
    with open(path) as handle:
        raw = handle.read().splitlines()
    code = strip_comments(raw)
    found = []
    pending = None
    skip_until = None
    reset_depth = 0
    for index, text in enumerate(code):
        stripped = text.strip()
        indent = len(text) - len(text.lstrip())
        if not stripped:
            continue

        # Continue an open statement or skip to its end
        if skip_until:
            skip_until = None if re.search(skip_until, stripped) else skip_until
            continue
        if pending:
            kind, level = pending
            if level is None:
                found.append((index + 1, kind, indent, len(text), False))
                pending = None if stripped.endswith(";") else pending
            else:
                end = len(text)
                for position in range(indent, len(text)):
                    level += text[position] == "("
                    level -= text[position] == ")"
                    if level == 0:
                        end = position
                        break
                found.append((index + 1, kind, indent, end, False))
                pending = None if level == 0 else (kind, level)
            continue
        if stripped.startswith("`") or "$" in stripped or "\t" in raw[index]:
            skip_until = None if stripped.endswith(";") or stripped.startswith("`") else r";$"
            continue

        # Skip reset branches, whose values are often overwritten before use and would give equivalent mutants
        if reset_depth:
            for token in re.findall(r"\b(begin|end)\b", stripped):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
            if reset_depth or not re.search(r"\belse\b", stripped):
                continue
            stripped = stripped[stripped.index("else"):]
            indent = text.index("else")
        if re.match(r"if\s*\(\s*!\s*rst_n\s*\)\s*begin", stripped):
            reset_depth = 1
            continue

        # Conditions, skipping generate blocks
        if IF_LINE.match(stripped):
            opener = re.search(r"\bbegin\b\s*(:)?", " ".join(code[index:index + 4]))
            if opener and opener.group(1):
                skip_until = None if re.search(r"\bbegin\b", stripped) else r"\bbegin\b"
                continue
            start, end, closed = if_condition(text)
            found.append((index + 1, "control", start, end, closed))
            if not closed:
                pending = ("control", text[start:].count("(") - text[start:].count(")") + 1)
            continue

        # Case items
        item = CASE_ITEM.match(stripped)
        first = stripped.split()[0].rstrip(":")
        if item and "?" not in stripped and first not in KEYWORDS and not stripped.startswith("."):
            label = item.group(1)
            rest = item.group(3)
            if rest in ("", "begin"):
                start = text.index(label)
                found.append((index + 1, "control", start, start + len(label), True))
                continue
            stripped = rest
            indent = len(text) - len(rest)
            first = stripped.split()[0]

        # Declarations, structure and instances
        if first.rstrip(";") in KEYWORDS or first.startswith((".", "(", ")", "}", "{")) and "=" not in stripped \
                or DECLARATION.match(stripped):
            if not BLOCK_END.search(stripped) and first not in ("case", "unique", "priority"):
                skip_until = r";$"
            continue

        # Assignments and returns
        assignment = ASSIGNMENT.match(stripped)
        returned = RETURN.match(stripped)
        if assignment:
            target = re.sub(r"\[.*", "", assignment.group(2)).strip()
            right = assignment.group(5)
        elif returned:
            target = ""
            right = returned.group(1)
        else:
            skip_until = None if BLOCK_END.search(stripped) else r";$"
            continue
        if target.startswith("unused"):
            skip_until = None if stripped.endswith(";") else r";$"
            continue
        base = re.sub(r"(_[qd]|_[sr]\d+)$", "", target.split(".")[-1])
        control = CONTROL_NAME.search(base) or CONTROL_OPERATOR.search(right) or FLAG.match(right)
        kind = "control" if control else "data"
        start = indent + stripped.rindex(right) if right else len(text)
        complete = right.endswith(";")
        end = len(text) - 1 if complete else len(text)
        found.append((index + 1, kind, start, end, complete))
        if not complete:
            pending = (kind, None)
    return raw, found


# Mutations of one candidate line: every operator that changes the text
def mutations(line, start, end, complete, enums):
    region = line[start:end]
    results = []
    for operator in OPERATORS:
        new = operator(region, complete, enums)
        text = line[:start] + new + line[end:] if new is not None else line
        if text != line and text not in [result[1] for result in results]:
            results.append((operator.__name__, text))
    return results


# Table records: seed, share, quick, mutant, waive and removed, tab-separated
def read_table(path=TABLE):
    table = {"seed": None, "share": {}, "quick": {}, "mutant": [], "waive": {}, "removed": []}
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if not fields[0] or fields[0].startswith("#"):
                continue
            if fields[0] == "seed":
                table["seed"] = fields[1]
            elif fields[0] == "share":
                table["share"][fields[1]] = {"control": int(fields[2]), "data": int(fields[3]),
                                             "test": fields[4], "files": fields[5].split()}
            elif fields[0] == "quick":
                table["quick"][fields[1]] = shlex.split(fields[2])
            elif fields[0] == "mutant":
                keys = ("id", "unit", "kind", "file", "line", "operator", "test", "old", "new")
                table["mutant"].append(dict(zip(keys, fields[1:])))
            elif fields[0] == "waive":
                table["waive"][fields[1]] = fields[2]
            elif fields[0] == "removed":
                table["removed"].append({"id": fields[1], "reason": fields[2], "file": fields[3],
                                         "old": fields[4]})
            else:
                sys.exit(f"draw: unknown record '{fields[0]}' in {path}")
    return table


# Random source for shuf, derived from the seed, the unit and the kind
def random_source(seed, unit, kind, folder):
    path = os.path.join(folder, f"random-{unit}-{kind}")
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{unit}:{kind}:{block}".encode()).digest())
    return path


def shuffle(keys, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description="Draw mutants for units and append them to the table")
    parser.add_argument("units", nargs="*", help="units to draw (their share must not be drawn yet)")
    parser.add_argument("--list", action="store_true", help="count candidate lines of every unit and exit")
    args = parser.parse_args()

    table = read_table()
    packages = glob.glob(os.path.join(ROOT, "rtl", "*", "*_pkg.sv"))
    used = {(row["file"], row["old"]) for row in table["mutant"] + table["removed"]}
    numbers = [int(row["id"][1:]) for row in table["mutant"] + table["removed"]]
    next_id = max(numbers, default=0) + 1
    rows = []

    for unit in args.units or (list(table["share"]) if args.list else []):
        if unit not in table["share"]:
            sys.exit(f"draw: no share record for unit '{unit}'")
        share = table["share"][unit]
        files = sorted({os.path.relpath(path, ROOT) for pattern in share["files"]
                        for path in glob.glob(os.path.join(ROOT, pattern))})
        if not files:
            print(f"draw: {unit} has no RTL yet ({' '.join(share['files'])})")
            continue
        enums = enum_members(packages + [os.path.join(ROOT, name) for name in files])

        # List candidate lines by kind
        pool = {"control": {}, "data": {}}
        for name in files:
            raw, found = candidates(os.path.join(ROOT, name))
            for number, kind, start, end, complete in found:
                options = mutations(raw[number - 1], start, end, complete, enums)
                if options:
                    pool[kind][f"{name}:{number}"] = (raw[number - 1].strip(), options)
        print(f"draw: {unit}: {len(pool['control'])} control and {len(pool['data'])} data lines in "
              f"{len(files)} files")
        if args.list:
            continue

        # Draw each kind with shuf and pick each line's operator from the seed
        present = sum(1 for row in table["mutant"] if row["unit"] == unit)
        if present:
            print(f"draw: {unit} already has {present} rows, adding only what its share lacks")
        with tempfile.TemporaryDirectory() as folder:
            for kind in ("control", "data"):
                have = sum(1 for row in table["mutant"] if row["unit"] == unit and row["kind"] == kind)
                need = share[kind] - have
                order = shuffle(sorted(pool[kind], key=lambda key: (key.split(":")[0],
                                                                    int(key.split(":")[1]))),
                                random_source(table["seed"], unit, kind, folder))
                for key in order:
                    if need <= 0:
                        break
                    name, number = key.split(":")
                    old, options = pool[kind][key]
                    if (name, old) in used:
                        continue
                    digest = hashlib.sha256(f"{table['seed']}:{name}:{old}".encode()).digest()
                    operator, new = options[int.from_bytes(digest[:4], "big") % len(options)]
                    rows.append(["mutant", f"m{next_id:02d}", unit, kind, name, number, operator, share["test"],
                                 old, new.strip()])
                    used.add((name, old))
                    next_id += 1
                    need -= 1
                if need > 0:
                    print(f"draw: {unit} has too few {kind} lines, {need} short")

    # Append the rows
    for row in rows:
        print("draw: " + "  ".join(row[1:8]) + f"\n        old  {row[8]}\n        new  {row[9]}")
    if rows:
        with open(TABLE, "a") as handle:
            for row in rows:
                handle.write("\t".join(row) + "\n")
        print(f"draw: appended {len(rows)} rows to {os.path.relpath(TABLE, ROOT)}")


if __name__ == "__main__":
    main()
