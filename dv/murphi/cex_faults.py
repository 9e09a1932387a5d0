#!/usr/bin/env python3
"""Run each counterexample test once against a copy of rtl/ that carries a fault of its trace's kind.

A row is caught when its test fails on a copy that built. A copy that does not build, a text that is
gone or found on several lines, and a run stopped by the wall clock are not caught.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys


def read_rows(path):
    with path.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def normal(text):
    return " ".join(text.split())


def child_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    return environment


def locate(row, lines):
    """Line number of the row's old text: the given line when it holds the text, else its one match."""
    number = int(row["line"])
    if 0 < number <= len(lines) and normal(lines[number - 1]) == normal(row["old"]):
        return number, None
    hits = [index for index, text in enumerate(lines, start=1) if normal(text) == normal(row["old"])]
    if len(hits) == 1:
        return hits[0], None
    return None, "text gone" if not hits else f"text on lines {hits}"


def first_failure(log_text):
    """The first failed assertion of the run, else the testbench's own first error."""
    lines = log_text.splitlines()
    for text in lines:
        if "Assertion failed" in text:
            return text.strip()[:300]
    for text in lines:
        if text.startswith("TEST ") and " FAILED " in text:
            return text.strip()[:300]
    for text in lines:
        if text.startswith(("ERROR", "%Error", "%Fatal")):
            return text.strip()[:300]
    return ""


def run_row(row, clean, build, make, timeout):
    name = row["test"]
    identifier = row["id"]
    folder = build / "copies" / identifier
    log_path = build / "logs" / f"{identifier}-{name}.log"
    shutil.rmtree(folder, ignore_errors=True)
    source = (clean / row["file"]).read_text().splitlines(keepends=True)
    number, problem = locate(row, source)
    if problem:
        log_path.write_text(f"{row['file']}: {problem}\n- {row['old']}\n")
        return identifier, name, problem, ""

    rtl = folder / "rtl"
    shutil.copytree(clean, rtl)
    original = source[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    source[number - 1] = indent + row["new"] + "\n"
    (rtl / row["file"]).write_text("".join(source))

    copy_build = folder / "build"
    command = [make, "--no-print-directory", f"test-{name}", f"RTL={rtl.resolve()}",
               f"BUILD={copy_build.resolve()}"]
    status = "survived"
    detail = ""
    try:
        with log_path.open("w") as log:
            log.write(f"{row['file']}:{number}\n- {row['old']}\n+ {row['new']}\n")
            log.flush()
            try:
                result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                        stdin=subprocess.DEVNULL, timeout=timeout,
                                        env=child_environment(), check=False)
                code = result.returncode
            except subprocess.TimeoutExpired:
                code = None
        built = any(copy_build.glob("tb/*/*/sbk_tb"))
        detail = first_failure(log_path.read_text())
        if code is None:
            status = "timeout"
        elif code != 0 and not built:
            status = "build error"
        elif code != 0:
            status = "caught"
    finally:
        shutil.rmtree(folder, ignore_errors=True)
    return identifier, name, status, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/murphi/cex_faults.csv")
    parser.add_argument("--build", default="build/cex_faults")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds for one run")
    parser.add_argument("--make", default="make")
    args = parser.parse_args()

    rows = read_rows(pathlib.Path(args.table))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("cex_faults: no rows")
        return 1

    build = pathlib.Path(args.build)
    shutil.rmtree(build / "copies", ignore_errors=True)
    (build / "copies").mkdir(parents=True)
    (build / "logs").mkdir(parents=True, exist_ok=True)
    clean = build / "clean" / "rtl"
    shutil.rmtree(clean.parent, ignore_errors=True)
    shutil.copytree("rtl", clean)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_row, row, clean, build, args.make, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            identifier, name, status, detail = future.result()
            results.append((identifier, name, status, detail))
            print(f"{status.upper():12} {identifier:>3} {name}  {detail}", flush=True)

    shutil.rmtree(clean.parent, ignore_errors=True)
    results.sort(key=lambda item: int(item[0]))
    with (build / "results.csv").open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "test", "status", "first failure"])
        writer.writerows(results)
    missed = [identifier for identifier, _, status, _ in results if status != "caught"]
    print(f"{len(results) - len(missed)} caught, {len(missed)} not caught")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
