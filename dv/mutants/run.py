#!/usr/bin/env python3
"""Apply each planted fault of the mutants table to a copy of rtl/ and run the test that must catch it.

Every run reads a snapshot of the sources taken at the start (rtl/ and what the tests' make targets
read: the Makefile, dv/, tools/, sw/ and syn/), so that edits made during the run reach none of them.

A fault is killed when its test fails, a cycle watchdog of the testbench included. A copy that does
not build, a text that is gone or found on several lines, a test that fails on the clean copy, a run
stopped by the wall clock or by the log limit are no kill.
"""

import argparse
import concurrent.futures
import csv
import difflib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
from job_slots import JobSlots  # noqa: E402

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


def normal(text):
    return " ".join(text.split())


def child_environment():
    # the runner's own make options must not reach the runs of the copies
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    return environment


def folder_bytes(path):
    total = 0
    for root, _, files in os.walk(path):
        for name in files:
            try:
                total += os.lstat(os.path.join(root, name)).st_size
            except OSError:
                pass
    return total


# what the make targets of the tests read besides rtl/
TREE_FILES = ("Makefile",)
TREE_FOLDERS = ("dv", "tools", "sw", "syn")


def take_snapshot(tree):
    """Copies rtl/ and what the tests read into tree. Returns the copy of rtl/."""
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in TREE_FILES:
        shutil.copy2(name, tree / name)
    for name in TREE_FOLDERS:
        shutil.copytree(name, tree / name, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copytree("rtl", tree / "rtl")
    return tree / "rtl"


def run_capped(command, log, watch, timeout, limit, tree):
    """Run a command in tree, in its own process group. Returns its exit code, "timeout" or "log limit"."""
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True,
                               env=child_environment(), cwd=tree)
    start = time.monotonic()
    outcome = None
    while process.poll() is None:
        time.sleep(1)
        if time.monotonic() - start > timeout:
            outcome = "timeout"
        elif folder_bytes(watch) > limit:
            outcome = "log limit"
        if outcome:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.wait()
            log.write(f"\nmutants: run stopped, {outcome}\n".encode())
            return outcome
    return process.returncode


class History:
    """Follows a drawn line from the commit that added its row to the table up to the copy."""

    def __init__(self, table):
        self.origin = {}
        result = subprocess.run(["git", "blame", "--line-porcelain", str(table)],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            return
        commit = None
        for text in result.stdout.splitlines():
            if re.match(r"^[0-9a-f]{40} ", text):
                commit = text.split()[0]
            elif text.startswith("\t"):
                fields = text[1:].split(",", 1)
                if fields[0].isdigit() and set(commit) != {"0"}:
                    self.origin[fields[0]] = commit

    def follow(self, row, lines):
        commit = self.origin.get(row["id"])
        if commit is None:
            return None
        result = subprocess.run(["git", "show", f"{commit}:rtl/{row['file']}"],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            return None
        drawn = result.stdout.splitlines()
        index = int(row["line"]) - 1
        if index >= len(drawn) or normal(drawn[index]) != normal(row["old"]):
            return None
        matcher = difflib.SequenceMatcher(None, [normal(text) for text in drawn],
                                          [normal(text) for text in lines], autojunk=False)
        for start, new_start, size in matcher.get_matching_blocks():
            if start <= index < start + size:
                return new_start + index - start + 1
        return None


def locate(row, lines, history):
    """Line number of the row's old text in the copy, or the reason it cannot be found."""
    # the exact text first, then the text with its spacing aligned anew by the formatter
    hits = [number for number, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if not hits:
        hits = [number for number, text in enumerate(lines, start=1)
                if normal(text) == normal(row["old"])]
    if not hits:
        return None, "text gone", ""
    if len(hits) == 1:
        return hits[0], None, ""
    followed = history.follow(row, lines)
    if followed in hits:
        return followed, None, f"text on lines {hits}, drawn line followed to {followed}"
    return None, "ambiguous text", f"text on lines {hits}"


def make_command(make, test, rtl, build, *extra):
    return [make, "--no-print-directory", f"test-{test}", f"RTL={rtl.resolve()}",
            f"BUILD={build.resolve()}", *extra]


def check_clean(test, clean, folder, make, timeout, limit):
    """Build and run a test on the clean copy. Returns None when it passes, else the reason."""
    build = folder / "build"
    log_path = folder / f"clean-{test}.log"
    tree = clean.parent
    with log_path.open("wb") as log:
        status = run_capped(make_command(make, test, clean, build, "SIM_BUILD_ONLY=1"),
                            log, folder, timeout, limit, tree)
        if status == 0:
            status = run_capped(make_command(make, test, clean, build), log, folder, timeout, limit,
                                tree)
    shutil.rmtree(build, ignore_errors=True)
    return None if status == 0 else f"{status} (see {log_path})"


def run_row(row, clean, build, make, timeout, limit, history, clean_failures):
    identifier = row["id"]
    folder = build / "copies" / identifier
    log_path = build / "logs" / f"{identifier}.log"
    shutil.rmtree(folder, ignore_errors=True)
    if row["test"] in clean_failures:
        return identifier, "test fails on clean RTL", "", log_path

    source = (clean / row["file"]).read_text().splitlines(keepends=True)
    number, problem, note = locate(row, source, history)
    with log_path.open("wb") as log:
        log.write(f"mutant {identifier}: {row['file']} drawn at line {row['line']}\n".encode())
        if problem:
            log.write(f"{problem} {note}\n- {row['old']}\n".encode())
            return identifier, problem, note, log_path
        log.write(f"found at line {number}\n- {row['old']}\n+ {row['new']}\n".encode())
        if note:
            log.write(f"{note}\n".encode())

        rtl = folder / "rtl"
        shutil.copytree(clean, rtl)
        original = source[number - 1]
        indent = original[:len(original) - len(original.lstrip())]
        source[number - 1] = indent + row["new"] + "\n"
        (rtl / row["file"]).write_text("".join(source))

        try:
            command = make_command(make, row["test"], rtl, folder / "build")
            # a test whose commands never name the copy cannot see the fault
            plan = subprocess.run(command[:1] + ["-n"] + command[1:], capture_output=True,
                                  text=True, check=False, env=child_environment(),
                                  cwd=clean.parent)
            if str(rtl.resolve()) not in plan.stdout:
                log.write((plan.stdout + plan.stderr).encode())
                return identifier, "test ignores RTL", note, log_path

            # the clean copy built, so a build error here is the fault's own
            log.flush()
            status = run_capped(command + ["SIM_BUILD_ONLY=1"], log, folder, timeout, limit,
                                clean.parent)
            if status != 0:
                return identifier, "build error" if isinstance(status, int) else status, note, log_path

            status = run_capped(command, log, folder, timeout, limit, clean.parent)
        finally:
            shutil.rmtree(folder, ignore_errors=True)
    if isinstance(status, str):
        return identifier, status, note, log_path
    return identifier, "killed" if status != 0 else "survived", note, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--unit", nargs="+", help="run only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds for one run")
    parser.add_argument("--limit-mb", type=int, default=200,
                        help="largest copy with its build and log, in MB")
    parser.add_argument("--make", default="make")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    if not table.exists():
        print(f"mutants: {table} does not exist; draw it with dv/mutants/draw.py")
        print("0 killed, 1 not killed")
        return 1
    rows = read_rows(table)
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print(f"mutants: no rows{' for unit ' + ' '.join(args.unit) if args.unit else ''}")
        print("0 killed, 1 not killed")
        return 1
    waivers = read_waivers(pathlib.Path(args.waivers))
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most 2 are allowed")
        return 1

    build = pathlib.Path(args.build)
    shutil.rmtree(build / "copies", ignore_errors=True)
    (build / "copies").mkdir(parents=True)
    (build / "logs").mkdir(parents=True, exist_ok=True)
    limit = args.limit_mb * 1000 * 1000

    # every copy starts from one snapshot, and every run reads the snapshot's Makefile and testbenches,
    # so edits made during the run reach none of them
    clean = take_snapshot(build.resolve() / "clean")
    history = History(table)

    jobs = max(1, args.jobs)
    tests = sorted({row["test"] for row in rows})
    folders = {test: build / "copies" / f"clean-{test}" for test in tests}
    for folder in folders.values():
        folder.mkdir(parents=True)
    clean_failures = {}
    counts = {}
    results = []
    by_id = {row["id"]: row for row in rows}

    def report(future):
        identifier, status, note, log_path = future.result()
        if status == "survived" and identifier in waivers:
            status = "waived"
        counts[status] = counts.get(status, 0) + 1
        row = by_id[identifier]
        results.append((int(identifier), status, note))
        detail = f", {waivers[identifier]}" if status == "waived" else ""
        detail += f", {note}" if note else ""
        print(f"{status.upper():24} {identifier:>3} {row['unit']:7} {row['file']}:{row['line']} "
              f"{row['operator']} -> {row['test']}{detail}  ({log_path})", flush=True)

    # with JOB_SLOTS set, each run also holds a slot shared with the other runners of the CI run
    slots = JobSlots()

    def held(function, *arguments):
        with slots.slot():
            return function(*arguments)

    # The rows of a test start as soon as its run on the clean copy has passed, so that one long
    # clean run holds up no other test's rows.
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        checks = {pool.submit(held, check_clean, test, clean, folders[test], args.make, args.timeout,
                              limit): test for test in tests}
        faults = []
        for future in concurrent.futures.as_completed(checks):
            test = checks[future]
            reason = future.result()
            if reason:
                clean_failures[test] = reason
                print(f"CLEAN FAIL   {test}: {reason}", flush=True)
            else:
                print(f"CLEAN PASS   {test}", flush=True)
            for log in folders[test].glob("clean-*.log"):
                shutil.move(str(log), build / "logs" / log.name)
            shutil.rmtree(folders[test], ignore_errors=True)
            faults += [pool.submit(held, run_row, row, clean, build, args.make, args.timeout, limit,
                                   history, clean_failures) for row in rows if row["test"] == test]
        for future in concurrent.futures.as_completed(faults):
            report(future)

    shutil.rmtree(clean.parent, ignore_errors=True)
    with (build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "status", "note"])
        writer.writerows(sorted(results))

    others = sum(count for status, count in counts.items() if status not in ("killed", "waived"))
    print(", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"{counts.get('killed', 0)} killed, {others} not killed")
    return 1 if others else 0


if __name__ == "__main__":
    sys.exit(main())
