#!/usr/bin/env python3
"""Apply each planted fault of the mutants table to a copy of rtl/ and run the test that must catch it.

A fault is killed when its test fails, a cycle watchdog of the testbench included. A copy that does
not build, a line that no longer holds the old text and a test stopped by the wall clock count as
no kill.
"""

import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys


def read_rows(path):
    with path.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def read_waivers(path):
    waivers = {}
    if path.exists():
        for text in path.read_text().splitlines():
            text = text.strip()
            if text and not text.startswith("#"):
                identifier, _, reason = text.partition(" ")
                waivers[identifier] = reason.strip()
    return waivers


def module_of(path):
    for text in path.read_text().splitlines():
        words = text.split()
        if len(words) >= 2 and words[0] == "module":
            return words[1].rstrip("(;#")
    return None


def builds(rtl, top, log):
    command = ["slang", "--quiet", "-F", str(rtl / "sbk_llc.f")]
    command += sum((["-v", str(rtl / line)] for line in
                    (rtl / "sbk_macros_sim.f").read_text().split()), [])
    command += ["--top", top, "--allow-toplevel-iface-ports"]
    result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=False)
    return result.returncode == 0


def run_row(row, build, make, timeout):
    identifier = row["id"]
    folder = build / identifier
    if folder.exists():
        shutil.rmtree(folder)
    rtl = folder / "rtl"
    shutil.copytree("rtl", rtl)
    target = rtl / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return identifier, "line gone", folder
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    log_path = folder / "test.log"
    with log_path.open("w") as log:
        top = module_of(target)
        log.write(f"mutant {identifier}: {row['file']}:{number}\n- {row['old']}\n+ {row['new']}\n")
        if top is None or not builds(rtl, top, log):
            # a fault that the unchanged copy shares is no build error of its own
            clean = folder / "clean_rtl"
            shutil.copytree("rtl", clean)
            clean_builds = top is not None and builds(clean, top, log)
            shutil.rmtree(clean)
            if clean_builds or top is None:
                return identifier, "build error", folder
        command = [make, "--no-print-directory", f"test-{row['test']}", f"RTL={rtl}",
                   f"BUILD={folder / 'build'}"]
        # a test whose commands never name the copy cannot see the fault
        plan = subprocess.run(command[:1] + ["-n"] + command[1:], capture_output=True, text=True,
                              check=False)
        if str(rtl) not in plan.stdout:
            log.write(plan.stdout + plan.stderr)
            return identifier, "test ignores RTL", folder
        try:
            result = subprocess.run(
                command,
                stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return identifier, "timeout", folder
    return identifier, "killed" if result.returncode != 0 else "survived", folder


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--unit")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds for one test")
    parser.add_argument("--make", default="make")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    if not table.exists():
        print(f"mutants: {table} does not exist; draw it with dv/mutants/draw.py")
        print("0 killed, 0 survived")
        return 1
    rows = read_rows(table)
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if not rows:
        print(f"mutants: no rows{' for unit ' + args.unit if args.unit else ''}")
        print("0 killed, 0 survived")
        return 1
    waivers = read_waivers(pathlib.Path(args.waivers))
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
        return 1

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    counts = {}
    results = []
    by_id = {row["id"]: row for row in rows}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, row, build, args.make, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            identifier, status, folder = future.result()
            if status == "survived" and identifier in waivers:
                status = "waived"
            counts[status] = counts.get(status, 0) + 1
            row = by_id[identifier]
            results.append((int(identifier), status))
            note = f", {waivers[identifier]}" if status == "waived" else ""
            print(f"{status.upper():12} {identifier:>3} {row['unit']:8} {row['file']}:{row['line']} "
                  f"{row['operator']} -> {row['test']}{note}  ({folder / 'test.log'})", flush=True)

    with (build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "status"])
        writer.writerows(sorted(results))

    others = sum(count for status, count in counts.items() if status not in ("killed", "waived"))
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"{counts.get('killed', 0)} killed, {others} not killed")
    return 1 if others else 0


if __name__ == "__main__":
    sys.exit(main())
