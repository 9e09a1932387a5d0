#!/usr/bin/env python3
"""Compare the register table, the C header and the register package with the register map and
the register rules of the interface specification, field by field.

    python3 sw/check_regs.py [--package FILE]
        exit 1 on any difference, or on a statement of the specification it cannot find
"""

import argparse
import csv
import io
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
TABLE = ROOT / "sw" / "registers.csv"
HEADER = ROOT / "sw" / "sbk_llc_regs.h"
PACKAGE = ROOT / "rtl" / "common" / "sbk_regs_pkg.sv"

FIELD = re.compile(r"(\w+)\[(\d+)(?::(\d+))?\](?:\{([^}]*)\})?")

errors = []


def fail(text):
    errors.append(text)


# register table, as the specification and sw/registers.csv write it

def parse_table(text, where):
    regs = {}
    for line, row in enumerate(csv.DictReader(io.StringIO(text)), start=2):
        name = row["name"]
        fields = {}
        rest = FIELD.sub("", row["fields"]).strip()
        if rest:
            fail(f"{where}:{line}: {name} has fields that do not parse: '{rest}'")
        for match in FIELD.finditer(row["fields"]):
            field, msb, lsb, values = match.groups()
            msb = int(msb)
            lsb = msb if lsb is None else int(lsb)
            enums = {}
            for item in (values or "").split():
                label, _, value = item.partition("=")
                enums[label] = int(value, 0)
            fields[field] = {"lsb": lsb, "width": msb - lsb + 1, "enums": enums}
        if name in regs:
            fail(f"{where}:{line}: {name} appears twice")
        regs[name] = {
            "offset": int(row["offset"], 0),
            "counts": [int(c, 0) for c in row["count"].split()],
            "strides": [int(s, 0) for s in row["stride"].split()],
            "access": row["access"],
            "reset": int(row["reset"], 0) if row["reset"] else None,
            "fields": fields,
        }
    if not regs:
        fail(f"{where}: no registers")
    return regs


def spec_sections(text):
    """Body of each section of the specification, by title."""
    lines = text.splitlines()
    sections = {}
    title = ""
    for number, line in enumerate(lines):
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"[-~=^]{3,}", following.strip() or "x") \
                and len(following.strip()) >= len(line.strip()):
            title = line.strip()
            sections[title] = []
            continue
        if title:
            sections[title].append(line)
    return {key: "\n".join(value) for key, value in sections.items()}


def spec_table(section):
    """The csv-table of the section Register map, read from its file or from its body."""
    match = re.search(r"^\.\. csv-table::.*?\n((?:[ \t]+.*\n|\n)*)", section + "\n", re.M)
    if not match:
        fail(f"{SPEC.name}: no csv-table in the section Register map")
        return None
    body = match.group(1)
    option = re.search(r"^\s+:file:\s*(\S+)", body, re.M)
    if option:
        path = (SPEC.parent / option.group(1)).resolve()
        if not path.exists():
            fail(f"{SPEC.name}: the register map names {option.group(1)}, which does not exist")
            return None
        return parse_table(path.read_text(), path.name)
    rows = [line.strip() for line in body.splitlines()
            if line.strip() and not line.strip().startswith(":")]
    return parse_table("\n".join(rows) + "\n", f"{SPEC.name} (Register map)")


def compare_tables(expected, actual, what):
    for name in expected.keys() - actual.keys():
        fail(f"{what}: register {name} is missing")
    for name in actual.keys() - expected.keys():
        fail(f"{what}: register {name} is not in the specification")
    for name in sorted(expected.keys() & actual.keys()):
        want, have = expected[name], actual[name]
        for key in ("offset", "counts", "strides", "access", "reset"):
            if key in have and want[key] != have[key]:
                fail(f"{what}: {name} {key} is {have[key]}, the specification has {want[key]}")
        for field in want["fields"].keys() - have["fields"].keys():
            fail(f"{what}: field {name}.{field} is missing")
        for field in have["fields"].keys() - want["fields"].keys():
            fail(f"{what}: field {name}.{field} is not in the specification")
        for field in sorted(want["fields"].keys() & have["fields"].keys()):
            for key in ("lsb", "width", "enums"):
                if want["fields"][field][key] != have["fields"][field][key]:
                    fail(f"{what}: {name}.{field} {key} is {have['fields'][field][key]}, "
                         f"the specification has {want['fields'][field][key]}")


# C header

def parse_header(text):
    regs = {}
    current = None
    for line in text.splitlines():
        comment = re.match(r"/\* (\w+) \((RO|RW|WO|RW1C)\): .* \*/$", line)
        if comment:
            current = {"name": comment.group(1), "access": comment.group(2), "defines": []}
            regs[current["name"]] = current
            continue
        define = re.match(r"#define (SBK_\w+)(\([ij, ]+\))? (.*)$", line)
        if define:
            if current is None:
                fail(f"{HEADER.name}: {define.group(1)} before the first register comment")
                continue
            current["defines"].append((define.group(1), define.group(2), define.group(3)))
    out = {}
    for name, reg in regs.items():
        prefix = f"SBK_{name}_"
        values = {}
        for symbol, args, value in reg["defines"]:
            if not symbol.startswith(prefix):
                fail(f"{HEADER.name}: {symbol} sits under register {name}")
                continue
            values[symbol[len(prefix):]] = (args, value)
        field_names = {key[:-len("_SHIFT")] for key in values if key.endswith("_SHIFT")}
        fields = {}
        for field in field_names:
            shift = int(values.pop(field + "_SHIFT")[1].rstrip("u"), 0)
            if field + "_MASK" not in values:
                fail(f"{HEADER.name}: {name}.{field} has a shift and no mask")
                continue
            mask = int(values.pop(field + "_MASK")[1].rstrip("u"), 0)
            width = bin(mask).count("1")
            if mask != ((1 << width) - 1) << shift:
                fail(f"{HEADER.name}: {name}.{field} mask 0x{mask:08X} does not start at bit {shift}")
            fields[field] = {"lsb": shift, "width": width, "enums": {}}
        entry = {"access": reg["access"], "reset": None, "fields": fields}
        offset = values.pop("OFFSET", None)
        if offset is None:
            fail(f"{HEADER.name}: {name} has no offset")
            continue
        args, value = offset
        terms = re.findall(r"0x([0-9A-F]+)u", value)
        entry["offset"] = int(terms[0], 16)
        entry["strides"] = [int(t, 16) for t in terms[1:]] or [0]
        if args is None:
            entry["counts"] = [1]
        elif "COUNT" in values:
            entry["counts"] = [int(values.pop("COUNT")[1].rstrip("u"))]
        else:
            entry["counts"] = [int(values.pop(f"COUNT{i}", (None, "0u"))[1].rstrip("u"))
                               for i in range(len(entry["strides"]))]
        if "RESET" in values:
            entry["reset"] = int(values.pop("RESET")[1].rstrip("u"), 0)
        for key, (_, value) in list(values.items()):
            owner = [f for f in fields if key.startswith(f + "_")]
            if not owner:
                fail(f"{HEADER.name}: SBK_{name}_{key} belongs to no field")
                continue
            field = max(owner, key=len)
            fields[field]["enums"][key[len(field) + 1:]] = int(value.rstrip("u"), 0)
        out[name] = entry
    return out


# SystemVerilog package

def parse_package(text):
    regs = {}
    order = []
    current = None
    for line in text.splitlines():
        comment = re.match(r"\s*// (\w+)$", line)
        if comment:
            current = comment.group(1).upper()
            regs[current] = {}
            order.append(current)
            continue
        param = re.match(r"\s*localparam .*? (REG_\w+) = (.*);$", line)
        if param and current:
            regs[current][param.group(1)] = param.group(2)
    rows = re.findall(r"'\{12'h([0-9A-F]+), 8'd(\d+), 12'h([0-9A-F]+), 8'd(\d+), 12'h([0-9A-F]+), "
                      r"REG_ACCESS_(\w+), 32'h([0-9A-F]+), 32'h([0-9A-F]+)\}", text)
    if len(rows) != len(order):
        fail(f"{PACKAGE.name}: {len(rows)} descriptor rows for {len(order)} registers")

    def number(value):
        literal = re.fullmatch(r"(?:\d+)?'([hd])([0-9A-Fa-f]+)", value)
        if literal:
            return int(literal.group(2), 16 if literal.group(1) == "h" else 10)
        return int(value)

    out = {}
    for index, name in enumerate(order):
        values = {key[len(f"REG_{name}_"):]: value for key, value in regs[name].items()
                  if key.startswith(f"REG_{name}_")}
        fields = {}
        for key in [k for k in values if k.endswith("_LSB")]:
            field = key[:-len("_LSB")]
            fields[field] = {"lsb": number(values.pop(key)),
                             "width": number(values.pop(field + "_WIDTH", "0")), "enums": {}}
        entry = {"fields": fields, "offset": number(values.pop("OFFSET", "-1"))}
        if index < len(rows):
            row = rows[index]
            counts = [int(row[1]), int(row[3])]
            strides = [int(row[2], 16), int(row[4], 16)]
            entry["access"] = row[5]
            reset = int(row[6], 16)
            if int(row[0], 16) != entry["offset"]:
                fail(f"{PACKAGE.name}: {name} descriptor offset 0x{row[0]} differs from its constant")
            if counts[1] == 1 and strides[1] == 0:
                counts, strides = counts[:1], strides[:1]
            entry["counts"], entry["strides"] = counts, strides
            entry["reset_row"] = reset
        if "RESET" in values:
            entry["reset"] = number(values.pop("RESET"))
        for key in ("USED", "COUNT", "STRIDE", "COUNT0", "STRIDE0", "COUNT1", "STRIDE1"):
            values.pop(key, None)
        for key, value in values.items():
            owner = [f for f in fields if key.startswith(f + "_")]
            if not owner:
                fail(f"{PACKAGE.name}: REG_{name}_{key} belongs to no field")
                continue
            field = max(owner, key=len)
            fields[field]["enums"][key[len(field) + 1:]] = number(value)
        out[name] = entry
    return out


# statements of the specification about its registers

def find(section, pattern, what):
    match = re.search(pattern, section, re.S)
    if not match:
        fail(f"{SPEC.name}: statement not found ({what}): /{pattern}/")
    return match


def names_in(text):
    return re.findall(r"\b[A-Z][A-Z0-9_]*[A-Z0-9]\b", text)


def field_value(regs, name, field):
    reg = regs[name]
    spec = reg["fields"][field]
    return (reg["reset"] >> spec["lsb"]) & ((1 << spec["width"]) - 1)


def check_statements(sections, regs):
    def need(name, field=None, where=""):
        if name not in regs:
            fail(f"{SPEC.name}: {where} names register {name}, which the map does not hold")
            return False
        if field is not None and field not in regs[name]["fields"]:
            fail(f"{SPEC.name}: {where} names {name}.{field}, which the map does not hold")
            return False
        return True

    text = "\n".join(sections.values())

    # every REG.FIELD and REG[i].FIELD in the text
    for name, field in re.findall(r"\b([A-Z][A-Z0-9_]+)(?:\[\w+\])*\.([A-Z][A-Z0-9_]*)\b", text):
        need(name, field, "the text")

    # access rules
    rules = sections.get("Access rules", "")
    match = find(rules, r"command register \(([^)]*)\)", "command registers")
    if match:
        listed = set(names_in(match.group(1)))
        write_only = {n for n, r in regs.items() if r["access"] == "WO"}
        if listed != write_only:
            fail(f"{SPEC.name}: command registers listed {sorted(listed)}, "
                 f"WO in the map {sorted(write_only)}")
    match = find(rules, r"except ([A-Z_, and]+), which return", "access-phase reads")
    if match:
        for name in names_in(match.group(1)):
            if need(name, where="Access rules") and regs[name]["access"] not in ("RO", "RW1C"):
                fail(f"{SPEC.name}: {name} is read in the access phase but is {regs[name]['access']}")
    match = find(rules, r"``NUM_WAYS`` in ([A-Z_, and]+) read 0", "way bits")
    if match:
        for name in names_in(match.group(1)):
            if need(name, "WAYS", "Access rules") and regs[name]["fields"]["WAYS"]["width"] != 16:
                fail(f"{SPEC.name}: {name}.WAYS is not 16 bits wide")
    match = find(rules, r"Registers are (\d+) bits wide", "register width")
    if match:
        for name, reg in regs.items():
            for field, spec in reg["fields"].items():
                if spec["lsb"] + spec["width"] > int(match.group(1)):
                    fail(f"{SPEC.name}: {name}.{field} lies beyond bit {int(match.group(1)) - 1}")
    apb = sections.get("APB", "")
    match = find(apb, r"``paddr``\s*\n\s*- in\s*\n\s*- (\d+)", "paddr width")
    if match:
        limit = 1 << int(match.group(1))
        for name, reg in regs.items():
            last = reg["offset"] + sum((c - 1) * s for c, s in zip(reg["counts"], reg["strides"]))
            if last >= limit:
                fail(f"{SPEC.name}: {name} ends at 0x{last:X}, beyond paddr")

    # register map: the two-level array
    regmap = sections.get("Register map", "")
    match = find(regmap, r"(\w+)\[s\]\[k\] is at (0x[0-9A-F]+) \+ s x (0x[0-9A-F]+) \+ k x (\d+)",
                 "monitor counter addresses")
    if match and need(match.group(1), where="Register map"):
        reg = regs[match.group(1)]
        stated = [int(match.group(2), 16), int(match.group(3), 16), int(match.group(4))]
        if [reg["offset"]] + reg["strides"] != stated:
            fail(f"{SPEC.name}: {match.group(1)} is stated at {stated}, the map gives "
                 f"{[reg['offset']] + reg['strides']}")

    # field behaviour: every register and field named in the first column
    behaviour = sections.get("Field behaviour", "")
    rows = re.findall(r"^   \* - (.+)$", behaviour, re.M)
    if len(rows) < 10:
        fail(f"{SPEC.name}: the field behaviour table has {len(rows)} rows")
    for row in rows[1:]:
        reg_name = None
        for item in row.split(","):
            item = item.strip()
            wild = re.fullmatch(r"([A-Z]+)_\*", item)
            if wild:
                if not any(n.startswith(wild.group(1) + "_") for n in regs):
                    fail(f"{SPEC.name}: field behaviour names {item}, which matches no register")
                continue
            parts = re.fullmatch(r"([A-Z][A-Z0-9_]*)(?:\[\w+\])*(?:\.([A-Za-z0-9_]+))?", item)
            if not parts:
                fail(f"{SPEC.name}: field behaviour entry '{item}' does not parse")
                continue
            first, second = parts.groups()
            if second is not None:
                reg_name = first
                fields = [second]
            elif reg_name and first not in regs:
                fields = [first]
            else:
                reg_name, fields = first, []
                need(first, where="Field behaviour")
                continue
            for field in fields:
                pattern = re.fullmatch(r"([A-Z]+)n", field)
                if pattern and reg_name in regs:
                    if not any(re.fullmatch(pattern.group(1) + r"\d+", f)
                               for f in regs[reg_name]["fields"]):
                        fail(f"{SPEC.name}: field behaviour names {reg_name}.{field}, "
                             "which matches no field")
                    continue
                need(reg_name, field, "Field behaviour")

    # error log: type numbers and names, counts and interrupt bits
    log = sections.get("Error log", "")
    types = dict((name, int(number)) for number, name in
                 re.findall(r"^   \* - (\d+) ([A-Z_]+)$", log, re.M))
    if not types:
        fail(f"{SPEC.name}: no error types in the section Error log")
    elif need("ERR_INFO", "TYPE", "Error log"):
        if regs["ERR_INFO"]["fields"]["TYPE"]["enums"] != types:
            fail(f"{SPEC.name}: error types {types} differ from ERR_INFO.TYPE "
                 f"{regs['ERR_INFO']['fields']['TYPE']['enums']}")
    table_rows = re.split(r"^   \* - ", log, flags=re.M)[1:]
    irq_bits = set()
    for row in table_rows:
        cells = [cell.split("\n\n")[0].strip() for cell in re.split(r"^     - ", row, flags=re.M)]
        if len(cells) == 6 and re.match(r"\d+ ", cells[0]):
            if cells[4] != "none":
                need(cells[4], where="Error log")
            need("IRQ_STATUS", cells[5], "Error log")
            irq_bits.add(cells[5])

    # interrupts: the three outputs and the bits they take
    irq = sections.get("Interrupts", "")
    outputs = re.findall(r"(irq_\w+)\s*=\s*\|?\(?IRQ_STATUS\[(\d+)(?::(\d+))?\]\s*&\s*"
                         r"IRQ_ENABLE\[(\d+)(?::(\d+))?\]", irq)
    if len(outputs) != 3:
        fail(f"{SPEC.name}: the section Interrupts gives {len(outputs)} of the 3 outputs")
    if "IRQ_STATUS" in regs and "IRQ_ENABLE" in regs:
        status_fields = regs["IRQ_STATUS"]["fields"]
        if status_fields != regs["IRQ_ENABLE"]["fields"]:
            fail(f"{SPEC.name}: IRQ_STATUS and IRQ_ENABLE have different fields")
        by_bit = {f["lsb"]: name for name, f in status_fields.items() if f["width"] == 1}
        taken = set()
        for out, msb, lsb, emsb, elsb in outputs:
            bits = set(range(int(lsb or msb), int(msb) + 1))
            if (msb, lsb) != (emsb, elsb):
                fail(f"{SPEC.name}: {out} takes other bits of IRQ_STATUS and IRQ_ENABLE")
            taken |= bits
            named = {by_bit.get(bit) for bit in bits}
            if None in named:
                fail(f"{SPEC.name}: {out} takes an IRQ_STATUS bit that is no field")
            if out == "irq_err" and named != irq_bits:
                fail(f"{SPEC.name}: irq_err takes {sorted(n for n in named if n)}, the error log "
                     f"raises {sorted(irq_bits)}")
            if out == "irq_epoch" and named != {"EPOCH"}:
                fail(f"{SPEC.name}: irq_epoch takes {named}")
            if out == "irq_done" and not all(n and n.endswith("_DONE") for n in named):
                fail(f"{SPEC.name}: irq_done takes {named}")
        if taken != set(by_bit):
            fail(f"{SPEC.name}: the outputs take bits {sorted(taken)}, IRQ_STATUS has "
                 f"{sorted(by_bit)}")

    # maintenance and lock commands
    maint = sections.get("Maintenance", "")
    for field, label in (("OP", "OP"), ("SCOPE", "SCOPE")):
        match = find(maint, rf"   \* - {label}\n.*?(?=\n\n[^ ]|\Z)", f"{label} table")
        if match and need("MAINT_CMD", field, "Maintenance"):
            listed = set(re.findall(r"^   \* - ([A-Z_]+)$", match.group(0), re.M)) - {label}
            enums = regs["MAINT_CMD"]["fields"][field]["enums"]
            if listed != set(enums):
                fail(f"{SPEC.name}: MAINT_CMD.{field} values {sorted(listed)} in the text, "
                     f"{sorted(enums)} in the map")
    match = find(maint, r"with OP (\d+) or SCOPE (\d+), is ignored", "ignored maintenance commands")
    if match and "MAINT_CMD" in regs:
        fields = regs["MAINT_CMD"]["fields"]
        if int(match.group(1)) in fields["OP"]["enums"].values() or \
                int(match.group(2)) in fields["SCOPE"]["enums"].values():
            fail(f"{SPEC.name}: an ignored OP or SCOPE value is a named value in the map")
    lock = sections.get("Lock and preload", "")
    commands = set(re.findall(r"\b(PRELOAD|RELEASE|SUSPEND)\(q\)", lock))
    if need("LOCK_CMD", "CMD", "Lock and preload"):
        enums = regs["LOCK_CMD"]["fields"]["CMD"]["enums"]
        if commands != set(enums):
            fail(f"{SPEC.name}: lock commands {sorted(commands)} in the text, {sorted(enums)} in the map")
        match = find(lock, r"A write with CMD (\d+) is ignored", "ignored lock command")
        if match and int(match.group(1)) in enums.values():
            fail(f"{SPEC.name}: the ignored lock command value is a named value in the map")

    # build parameters against BUILD0 to BUILD2
    params = sections.get("Build parameters", "")
    defaults = dict(re.findall(r"^   \* - ``(\w+)``\n     - (\d+)\n", params, re.M))
    ranges = dict(re.findall(r"^   \* - ``(\w+)``\n     - \d+\n     - (.+)\n", params, re.M))
    fixed = find(params, r"fixed: (\d+) slave ports.*?, (\d+) eviction buffer entries, (\d+) monitor slots",
                 "fixed sizes")
    if fixed:
        defaults.update({"NUM_PORTS": fixed.group(1), "EB_ENTRIES": fixed.group(2),
                         "UMON_SLOTS": fixed.group(3)})
    reported = set()
    for name in ("BUILD0", "BUILD1", "BUILD2"):
        if not need(name, where="Build parameters"):
            continue
        for field in regs[name]["fields"]:
            reported.add(field)
            if field not in defaults:
                fail(f"{SPEC.name}: {name}.{field} is no build parameter or fixed size")
                continue
            if field_value(regs, name, field) != int(defaults[field]):
                fail(f"{SPEC.name}: {name}.{field} resets to {field_value(regs, name, field)}, "
                     f"the default is {defaults[field]}")
            top = max(int(n) for n in re.findall(r"\d+", ranges.get(field, defaults[field])))
            if top >> regs[name]["fields"][field]["width"]:
                fail(f"{SPEC.name}: {name}.{field} is too narrow for {top}")
    for name in defaults.keys() - reported:
        fail(f"{SPEC.name}: build parameter {name} is not reported in BUILD0 to BUILD2")

    # widths and resets that follow from the defaults and ranges
    def top_of(param):
        return max(int(n) for n in re.findall(r"\d+", ranges.get(param, "0")))

    ways, banks = top_of("NUM_WAYS"), top_of("NUM_BANKS")
    sets, parts = top_of("SETS_PER_BANK"), top_of("NUM_PARTITIONS")
    mshrs = top_of("MSHRS_PER_BANK")
    needed = {
        ("ERR_INFO", "BANK"): banks - 1, ("ERR_INFO", "SET"): sets - 1,
        ("ERR_INFO", "WAY"): ways - 1, ("MAINT_CMD", "BANK"): banks - 1,
        ("MAINT_CMD", "SET"): sets - 1, ("MAINT_CMD", "WAY"): ways - 1,
        ("MAINT_CMD", "PARTITION"): parts - 1, ("LOCK_CMD", "PARTITION"): parts - 1,
        ("UMON_BIND", "PARTITION"): parts - 1, ("PART_CFG", "MSHR_QUOTA"): mshrs,
        ("PART_CFG", "MIN_WAYS"): ways,
    }
    for (name, field), value in needed.items():
        if need(name, field, "the map") and value >> regs[name]["fields"][field]["width"]:
            fail(f"{SPEC.name}: {name}.{field} is too narrow for {value}")
    for name in ("MASK_SHADOW", "MASK_ACTIVE", "PART_CFG", "OCC", "HIT", "MISS", "WB"):
        if need(name, where="the map") and regs[name]["counts"] != [parts]:
            fail(f"{SPEC.name}: {name} does not have one entry per partition")
    match = find(sections.get("Field behaviour", ""), r"MASK_ACTIVE\[p\]\n\s+- .*?both reset to the "
                 r"low ``NUM_WAYS`` bits set", "mask reset")
    if match:
        for name in ("MASK_SHADOW", "MASK_ACTIVE"):
            if need(name, where="Field behaviour") and \
                    regs[name]["reset"] != (1 << int(defaults.get("NUM_WAYS", 0))) - 1:
                fail(f"{SPEC.name}: {name} does not reset to the low NUM_WAYS bits")
    match = find(sections.get("Field behaviour", ""), r"MSHR_QUOTA\n\s+- .*?resets to "
                 r"``MSHRS_PER_BANK``", "quota reset")
    if match and need("PART_CFG", "MSHR_QUOTA", "Field behaviour"):
        if field_value(regs, "PART_CFG", "MSHR_QUOTA") != int(defaults.get("MSHRS_PER_BANK", 0)):
            fail(f"{SPEC.name}: PART_CFG.MSHR_QUOTA does not reset to MSHRS_PER_BANK")
    match = find(sections.get("Field behaviour", ""), r"split into LO \(bits 31:0\) and HI "
                 r"\(bits 39:32\)", "address split")
    for name, reg in regs.items():
        if re.search(r"_(LO|HI)$", name) and "ADDR" in reg["fields"]:
            width = reg["fields"]["ADDR"]["width"]
            if width != (32 if name.endswith("_LO") else 8):
                fail(f"{SPEC.name}: {name}.ADDR is {width} bits wide")

    # counter widths stated in the text
    counters = sections.get("Counters and epochs", "")
    match = find(counters, r"Each slot has (\d+) counters of (\d+) bits", "monitor counters")
    if match and need("UMON_CNT", "COUNT", "Counters and epochs"):
        reg = regs["UMON_CNT"]
        if reg["counts"][-1] != int(match.group(1)) or \
                reg["fields"]["COUNT"]["width"] != int(match.group(2)):
            fail(f"{SPEC.name}: UMON_CNT is not {match.group(1)} counters of {match.group(2)} bits")
        if fixed and reg["counts"][0] != int(fixed.group(3)):
            fail(f"{SPEC.name}: UMON_CNT has {reg['counts'][0]} slots")
    if fixed and need("UMON_BIND", where="the map") and regs["UMON_BIND"]["counts"] != [int(fixed.group(3))]:
        fail(f"{SPEC.name}: UMON_BIND has {regs['UMON_BIND']['counts']} entries")
    stated = [("Error log", r"Both counts are (\d+) bits", ("ERR_CORR_CNT", "ERR_UNCORR_CNT")),
              ("Ownership and counters", r"HIT, MISS and WB are (\d+)-bit", ("HIT", "MISS", "WB")),
              ("Lock and preload", r"saturating at 0x(F+)\)", ("LOCK_FAIL_CNT",))]
    for section, pattern, names in stated:
        match = find(sections.get(section, ""), pattern, section)
        if not match:
            continue
        bits = int(match.group(1)) if match.group(1).isdigit() else 4 * len(match.group(1))
        for name in names:
            if need(name, "COUNT", section) and regs[name]["fields"]["COUNT"]["width"] != bits:
                fail(f"{SPEC.name}: {name}.COUNT is not {bits} bits wide")

    # the weights: one field per port and one for the engine
    if fixed and need("WEIGHT", where="the map"):
        names = set(regs["WEIGHT"]["fields"])
        wanted = {f"PORT{p}" for p in range(int(fixed.group(1)))} | {"ENGINE"}
        if names != wanted:
            fail(f"{SPEC.name}: WEIGHT fields {sorted(names)}, expected {sorted(wanted)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--package", type=Path, default=PACKAGE,
                        help="register package to check (default rtl/common/sbk_regs_pkg.sv)")
    args = parser.parse_args()
    text = SPEC.read_text()
    sections = spec_sections(text)
    if "Register map" not in sections:
        sys.exit(f"{SPEC.name}: no section Register map")
    spec = spec_table(sections["Register map"])
    if spec is None:
        sys.exit("\n".join(errors))
    table = parse_table(TABLE.read_text(), TABLE.name)
    compare_tables(spec, table, TABLE.name)
    header = parse_header(HEADER.read_text())
    compare_tables(spec, header, HEADER.name)
    package = parse_package(args.package.read_text())
    for name, entry in package.items():
        if name in spec and "reset_row" in entry:
            if entry["reset_row"] != (spec[name]["reset"] or 0):
                fail(f"{PACKAGE.name}: {name} descriptor reset 0x{entry['reset_row']:08X}")
    compare_tables(spec, package, PACKAGE.name)
    check_statements(sections, spec)
    for line in errors:
        print(f"registers: {line}")
    fields = sum(len(reg["fields"]) for reg in spec.values())
    if errors:
        sys.exit(f"registers: {len(errors)} differences")
    print(f"registers: {len(spec)} registers and {fields} fields agree in the specification, "
          f"{TABLE.name}, {HEADER.name} and {PACKAGE.name}")


if __name__ == "__main__":
    main()
