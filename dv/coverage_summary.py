#!/usr/bin/env python3
"""Sum the line, branch and cover-point counts of a merged Verilator coverage file."""

import argparse
import collections
import pathlib
import re
import sys

KINDS = ("line", "branch")


def parse_record(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        key, sep, value = item.partition("\x02")
        if not sep:
            raise ValueError(f"field without a value: {item!r}")
        fields[key] = value
    return fields


def read_points(path):
    """Coverage points of the file as (fields, count), one per instance."""
    points = []
    record = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="strict").splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = record.match(line)
        if not match:
            sys.exit(f"{path}:{number}: line not understood: {line[:80]!r}")
        fields = parse_record(match.group(1))
        keys = ("f", "l", "page", "h") if fields.get("t") == "covergroup" else ("f", "l", "page", "o")
        for key in keys:
            if key not in fields:
                sys.exit(f"{path}:{number}: point without '{key}'")
        points.append((fields, int(match.group(2))))
    if not points:
        sys.exit(f"{path}: no coverage points")
    return points


def line_set(text):
    """Source lines of a block, written as in '130-131,133'."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def point_kind(page):
    prefix = page.split("/", 1)[0]
    return {"v_line": "line", "v_branch": "branch", "v_user": "user",
            "v_covergroup": "covergroup"}.get(prefix, prefix)


def read_waivers(path):
    """Lines of the form 'file:line | kind [point] | text on the line | reason'."""
    waivers = {}
    if not path.exists():
        sys.exit(f"{path}: no such file")
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 4 or not all(parts):
            sys.exit(f"{path}:{number}: expected 'file:line | kind [point] | text | reason'")
        where, kind, source_text, reason = parts
        kind, _, comment = kind.partition(" ")
        file_name, _, line_number = where.rpartition(":")
        if kind not in KINDS or not line_number.isdigit():
            sys.exit(f"{path}:{number}: bad location or kind")
        waivers[(file_name, int(line_number), kind, comment.strip())] = (source_text, reason, number)
    return waivers


PLANNED = re.compile(r"^(cp|cc)_|^dr\d+(_|$)")


def read_plan(path):
    """Cover point names of the test plan, and the points it lists as not reached."""
    if not path.exists():
        sys.exit(f"{path}: no such file")
    named = set()
    unreached = {}
    section = ""
    in_points = False
    lines = path.read_text().splitlines()
    for number, line in enumerate(lines, start=1):
        if number < len(lines) and re.fullmatch(r"[-~=^]{3,}", lines[number].strip() or "x") \
                and len(lines[number].strip()) >= len(line.strip()) > 0:
            section = line.strip()
            if lines[number].strip()[0] == "-":
                in_points = section == "Cover points"
            continue
        if not in_points:
            continue
        for name in re.findall(r"``([a-z][a-z0-9_.]*)``", line):
            if PLANNED.match(name):
                named.add(name)
        if section == "Cover points not reached":
            match = re.match(r"^\s*\* - ``([a-z][a-z0-9_.]*)``", line)
            if match:
                unreached[match.group(1)] = number
    if not named:
        sys.exit(f"{path}: no cover points found in the section Cover points")
    return named, unreached


def covered_by(point, names):
    """The plan name that a point of the coverage data belongs to, if any."""
    for name in names:
        if point == name or point.startswith(name + "_") or point.startswith(name + "."):
            return name
    return None


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "   n/a"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data")
    parser.add_argument("--dirs", required=True, help="design folders, separated by spaces")
    parser.add_argument("--excluded", required=True, help="folders that are not design RTL")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--out", required=True, help="folder for the file table and the misses")
    parser.add_argument("--plan", required=True, help="test plan naming the cover points")
    parser.add_argument("--runs", nargs="*", default=[],
                        help="coverage files of single tests, NAME=FILE, to name the tests of each point")
    args = parser.parse_args()

    dirs = args.dirs.split()
    excluded = args.excluded.split()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    errors = []

    # Instances of one source point are summed, so a point counts once however often its module
    # is placed. A source line counts as reached when every statement block that spans it was.
    blocks = collections.defaultdict(int)
    spans = {}
    items = {}
    users = collections.defaultdict(int)
    places = {}
    for fields, count in read_points(pathlib.Path(args.data)):
        kind = point_kind(fields["page"])
        file_name = fields["f"]
        if kind == "user":
            users[(fields["o"], file_name)] += count
            places[(fields["o"], file_name)] = int(fields["l"])
            continue
        if kind == "covergroup":
            # the hierarchy of a bin is group.point.bin, the same in every instance
            users[(fields["h"], file_name)] += count
            places[(fields["h"], file_name)] = int(fields["l"])
            continue
        if kind not in KINDS:
            errors.append(f"point of unknown kind {fields['page']} in {file_name}")
            continue
        folder = str(pathlib.PurePath(file_name).parent)
        # the simulator's own library, which its covergroup support pulls in
        if pathlib.PurePath(file_name).is_absolute():
            continue
        if folder in excluded:
            continue
        if folder not in dirs:
            errors.append(f"point in {file_name}, which is in no listed folder")
            continue
        if kind == "branch":
            key = (file_name, int(fields["l"]), kind, f"{fields['o']} column {fields.get('n', '?')}")
            items[key] = items.get(key, 0) + count
            continue
        key = (file_name, int(fields["l"]), fields.get("n", ""), fields["o"])
        blocks[key] += count
        spans[key] = line_set(fields.get("S", fields["l"]))
    for key, count in blocks.items():
        for line_number in spans[key]:
            item = (key[0], line_number, "line", "")
            items[item] = min(items.get(item, count), count)

    # exclusions
    waivers = read_waivers(pathlib.Path(args.waivers))
    used = set()
    refused = set()
    waived = []
    for key in sorted(items):
        file_name, line_number, kind, name = key
        wkey = (file_name, line_number, kind, name.split(" ")[0] if name else "")
        if wkey not in waivers:
            wkey = (file_name, line_number, kind, "")
        if wkey not in waivers:
            continue
        source_text, reason, number = waivers[wkey]
        lines = pathlib.Path(file_name).read_text().splitlines()
        if line_number > len(lines) or source_text not in lines[line_number - 1]:
            errors.append(f"waiver on line {number} of {args.waivers}: {file_name}:{line_number} "
                          f"no longer reads '{source_text}'")
            refused.add(wkey)
            continue
        if items[key]:
            errors.append(f"waiver on line {number} of {args.waivers}: {file_name}:{line_number} "
                          f"{kind} {name} was reached {items[key]} times")
            refused.add(wkey)
            continue
        used.add(wkey)
        waived.append(key)
        del items[key]
    for wkey, (_, _, number) in waivers.items():
        if wkey not in used and wkey not in refused:
            errors.append(f"waiver on line {number} of {args.waivers} matches no point")

    # sums per file and folder
    per_file = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for (file_name, _, kind, _), count in items.items():
        per_file[file_name][kind][1] += 1
        per_file[file_name][kind][0] += 1 if count else 0
    per_dir = {folder: {kind: [0, 0] for kind in KINDS} for folder in dirs}
    overall = {kind: [0, 0] for kind in KINDS}
    for file_name, sums in per_file.items():
        folder = str(pathlib.PurePath(file_name).parent)
        for kind in KINDS:
            for index in (0, 1):
                per_dir[folder][kind][index] += sums[kind][index]
                overall[kind][index] += sums[kind][index]

    def row(name, sums):
        line_hit, line_total = sums["line"]
        branch_hit, branch_total = sums["branch"]
        return (f"{name:<34} lines {line_hit:5d}/{line_total:<5d} {percent(line_hit, line_total)}"
                f"   branches {branch_hit:5d}/{branch_total:<5d} {percent(branch_hit, branch_total)}")

    summary = [row(folder, per_dir[folder]) for folder in dirs]
    summary.append(row("overall", overall))
    user_hit = sum(1 for count in users.values() if count)
    summary.append(f"{'cover properties and bins':<34} {user_hit}/{len(users)} reached")

    # test plan cover points against the data
    named, unreached = read_plan(pathlib.Path(args.plan))
    planned = {}
    for (name, _), count in users.items():
        if PLANNED.match(name):
            planned[name] = planned.get(name, 0) + count
    for name in sorted(named):
        if not any(covered_by(point, [name]) for point in planned):
            errors.append(f"cover point {name} of the test plan is not written")
    for point in sorted(planned):
        if not covered_by(point, named):
            errors.append(f"cover point {point} is not named in the test plan")
    missed = sorted(point for point, count in planned.items() if not count)
    for point in missed:
        if point not in unreached:
            errors.append(f"cover point {point} was not reached, and the test plan does not list it")
    notes = []
    for point, number in sorted(unreached.items()):
        if point not in planned:
            errors.append(f"line {number} of {args.plan} lists {point}, which is no cover point")
        elif planned[point]:
            notes.append(f"{point} is listed as not reached but was reached {planned[point]} times")
    reached_by = collections.defaultdict(list)
    for run in args.runs:
        test, _, data = run.partition("=")
        for fields, count in read_points(pathlib.Path(data)):
            kind = point_kind(fields["page"])
            name = fields["o"] if kind == "user" else fields["h"] if kind == "covergroup" else ""
            if count and PLANNED.match(name) and test not in reached_by[name]:
                reached_by[name].append(test)
    with (out / "cover_points.txt").open("w") as handle:
        for point, count in sorted(planned.items()):
            tests = " ".join(sorted(reached_by[point]))
            handle.write(f"{point} {count} {tests}\n".rstrip() + "\n")
    plan_hit = sum(1 for count in planned.values() if count)
    summary.append(f"{'test plan cover points':<34} {plan_hit}/{len(planned)} reached, "
                   f"{len(unreached)} listed as not reached")
    summary.append(f"{'exclusions':<34} {len(waived)} points, {len(used)} entries of {args.waivers}")

    # files, least covered first by the share of their points reached
    def share(sums):
        hit = sums["line"][0] + sums["branch"][0]
        total = sums["line"][1] + sums["branch"][1]
        return hit / total if total else 1.0

    files = sorted(per_file, key=lambda name: (share(per_file[name]), name))
    (out / "files.txt").write_text("".join(row(name, per_file[name]) + "\n" for name in files))

    misses = sorted(key for key, count in items.items() if not count)
    with (out / "misses.txt").open("w") as handle:
        for file_name, line_number, kind, name in misses:
            text = pathlib.Path(file_name).read_text().splitlines()[line_number - 1].strip()
            label = f"{kind} {name}".strip()
            handle.write(f"{file_name}:{line_number} {label}: {text}\n")
    with (out / "cover_properties.txt").open("w") as handle:
        for (name, file_name), count in sorted(users.items()):
            handle.write(f"{count:10d}  {name}  {file_name}:{places[(name, file_name)]}\n")

    print("\n".join(summary))
    (out / "summary.txt").write_text("\n".join(summary) + "\n")
    for note in notes:
        print(f"coverage: note: {note}")
    for error in errors:
        print(f"coverage: error: {error}")
    if errors:
        return 1
    below = [kind for kind in KINDS
             if overall[kind][1] == 0 or 100.0 * overall[kind][0] / overall[kind][1] < args.minimum]
    if below:
        print(f"coverage: overall {' and '.join(below)} below {args.minimum:g}%")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
