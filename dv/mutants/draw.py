#!/usr/bin/env python3
"""Draw RTL lines for planted faults and append them to the mutants table.

Lines are drawn once with shuf and a committed random source, half from control logic and half
from data paths. Rows already in the table stay as they are; a later draw only adds rows.
"""

import argparse
import csv
import fnmatch
import pathlib
import re
import subprocess
import sys

NOTE = "# deliberate test bugs: each row is applied to a copy of rtl/, never to the design\n"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

SKIP_WORDS = re.compile(
    r"^\s*(module|endmodule|import|package|endpackage|interface|endinterface|modport|typedef|"
    r"parameter|localparam|input|output|inout|logic|wire|reg|bit|int|genvar|function|endfunction|"
    r"task|endtask|begin|end|else\s*$|endcase|default:|`|\)|\(|//)"
)
TIED_PIN = re.compile(r"^\s*\.\w+\s*\(\s*('[01]|\d*'[bdh][0-9a-fA-F_]+)\s*\),?\s*$")
# Loop headers and generate choices are left out: their faults mostly write past an end, which the
# language ignores, or swap one build of a block for an equal one.
LOOP_OR_GENERATE = re.compile(r"^\s*for \(|\bgenvar\b|begin : g_")
CONTROL_NAMES = re.compile(
    r"valid|ready|state|busy|full|empty|count|ptr|grant|req|ack|hit|sel|stall|kill|reject|"
    r"block|enable|_en\b|wake|pending|fire|last|done|lock|dirty|credit|quota"
)


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def right_operand_end(text, start):
    depth = 0
    index = start
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0 and (text.startswith("&&", index) or text.startswith("||", index)
                             or char in ";?:,"):
            return index
        index += 1
    return index


def invert_condition(code):
    match = re.search(r"\bif \(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    index = start
    while index < len(code) and depth:
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        index += 1
    if depth:
        return None
    return code[:start] + "!(" + code[start:index - 1] + ")" + code[index - 1:]


def replace_first(pattern, replacement):
    def apply(code):
        match = re.search(pattern, code)
        if not match:
            return None
        return code[:match.start()] + match.expand(replacement) + code[match.end():]
    return apply


def swap_zero_one(code):
    match = re.search(r"1'b([01])", code)
    if not match:
        return None
    other = "1" if match.group(1) == "0" else "0"
    return code[:match.start()] + "1'b" + other + code[match.end():]


def drop_term(code):
    match = re.search(r" (&&|\|\|) ", code)
    if not match:
        return None
    end = right_operand_end(code, match.end())
    if end == match.end():
        return None
    return code[:match.start()] + code[end:]


# the fixed list of fault operators
OPERATORS = [
    ("invert_condition", invert_condition),
    ("eq_to_ne", replace_first(r" == ", " != ")),
    ("ne_to_eq", replace_first(r" != ", " == ")),
    ("and_to_or", replace_first(r" && ", " || ")),
    ("or_to_and", replace_first(r" \|\| ", " && ")),
    ("bitand_to_bitor", replace_first(r" & ", " | ")),
    ("bitor_to_bitand", replace_first(r" \| ", " & ")),
    ("plus_one_to_zero", replace_first(r"\+ (1'b1|1'd1|1)\b", "+ 0")),
    ("minus_one_to_zero", replace_first(r"- (1'b1|1'd1|1)\b", "- 0")),
    ("swap_zero_one", swap_zero_one),
    ("drop_term", drop_term),
    ("lt_to_le", replace_first(r"(?<![<=]) < (?![<=])", " <= ")),
    ("gt_to_ge", replace_first(r"(?<![->]) > (?![>=])", " >= ")),
]


def apply_operator(function, code):
    result = function(code)
    return result if result is not None and result != code else None


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_comment = False
    for number, text in enumerate(lines, start=1):
        if in_comment:
            if "*/" in text:
                in_comment = False
            continue
        if text.strip().startswith("/*"):
            in_comment = "*/" not in text
            continue
        code = code_part(text)
        if (not code.strip() or SKIP_WORDS.match(code) or TIED_PIN.match(code) or '"' in code
                or "$" in code or LOOP_OR_GENERATE.search(code)):
            continue
        applicable = [name for name, function in OPERATORS if apply_operator(function, code)]
        if applicable:
            control = bool(re.search(r"\bif \(|\bcase\b| \? ", code)) or bool(
                CONTROL_NAMES.search(code.split("=", 1)[0]))
            yield number, text, applicable, "control" if control else "data"


def read_tests(path):
    # a pattern, its test, and the unit when it is not the file's folder
    rules = []
    for text in path.read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            fields = text.split()
            if len(fields) not in (2, 3):
                sys.exit(f"draw.py: cannot read the line '{text}' of {path}")
            rules.append((fields[0], fields[1], fields[2] if len(fields) == 3 else None))
    return rules


def rule_for(rules, relative):
    return next((rule for rule in rules if fnmatch.fnmatch(relative, rule[0])), None)


def read_table(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def removed_ids(path):
    # a removed row stays as a comment line with its reason, and its id is never given again
    if not path.exists():
        return []
    return [int(match.group(1)) for match in
            (re.match(r"# removed (\d+)\b", line) for line in path.read_text().splitlines())
            if match]


def shuf(items, count, source):
    if not items or count == 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--tests", default="dv/mutants/tests.txt")
    parser.add_argument("--random-source", default="dv/mutants/random_source.bin")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", nargs="*", help="folders of rtl/ (default: all but macros and checkers)")
    parser.add_argument("--files", nargs="*",
                        help="draw only from files that fit these patterns below rtl/")
    args = parser.parse_args()

    rtl = pathlib.Path(args.rtl)
    units = args.units or sorted(p.name for p in rtl.iterdir()
                                 if p.is_dir() and p.name not in ("macros", "checkers"))
    rows = read_table(pathlib.Path(args.table))
    taken = {(row["file"], row["line"]) for row in rows}
    rules = read_tests(pathlib.Path(args.tests))

    pools = {"control": [], "data": []}
    details = {}
    for unit in units:
        for path in sorted((rtl / unit).glob("*.sv")):
            if path.name.endswith(("_pkg.sv", "_if.sv")):
                continue
            relative = path.relative_to(rtl).as_posix()
            if args.files and not any(fnmatch.fnmatch(relative, pattern) for pattern in args.files):
                continue
            rule = rule_for(rules, relative) or (None, None, None)
            for number, text, applicable, kind in candidate_lines(path):
                key = f"{relative}:{number}"
                if (relative, str(number)) in taken:
                    continue
                pools[kind].append(key)
                details[key] = (rule[2] or unit, relative, number, text, applicable, kind, rule[1])

    half = args.count // 2
    drawn = shuf(pools["control"], half, args.random_source)
    drawn += shuf(pools["data"], args.count - half, args.random_source)
    if len(drawn) < args.count:
        sys.exit(f"draw.py: only {len(drawn)} lines could be drawn")

    random_bytes = pathlib.Path(args.random_source).read_bytes()
    next_id = max([int(row["id"]) for row in rows] + removed_ids(pathlib.Path(args.table)),
                  default=0) + 1
    new_rows = []
    for position, key in enumerate(drawn):
        unit, relative, number, text, applicable, kind, test = details[key]
        if test is None:
            sys.exit(f"draw.py: no test in {args.tests} for {relative}")
        # the operator takes the byte at the row's id from the end, so no byte serves two rows
        operator = applicable[random_bytes[-(next_id + position)] % len(applicable)]
        function = dict(OPERATORS)[operator]
        code = code_part(text)
        mutated = function(code) + text[len(code):]
        new_rows.append({"id": next_id + position, "unit": unit, "file": relative, "line": number,
                         "kind": kind, "operator": operator, "old": text.strip(),
                         "new": mutated.strip(), "test": test})

    table = pathlib.Path(args.table)
    write_header = not table.exists()
    with table.open("a", newline="") as handle:
        if write_header:
            handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"draw.py: {len(new_rows)} rows added to {table}")


if __name__ == "__main__":
    main()
