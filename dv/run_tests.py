#!/usr/bin/env python3
"""Run the tests named on the command line through make and summarize them."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time


def read_known_issues(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: test {name} has no reason")
        known[name] = reason.strip()
    return known


def run_one(name, make, log_dir, timeout):
    log_path = log_dir / f"{name}.log"
    start = time.monotonic()
    with log_path.open("w") as log:
        try:
            result = subprocess.run(
                [make, "--no-print-directory", f"test-{name}"],
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                timeout=timeout,
                check=False,
            )
            status = "pass" if result.returncode == 0 else "fail"
        except subprocess.TimeoutExpired:
            log.write(f"\nrunner: stopped after {timeout} s\n")
            status = "timeout"
    return name, status, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for one test")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logs", default="build/test/logs")
    parser.add_argument("--make", default=os.environ.get("MAKE", "make"))
    args = parser.parse_args()

    known = read_known_issues(pathlib.Path(args.known))
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)
    summary_path = log_dir / "summary.txt"
    summary_path.unlink(missing_ok=True)

    duplicates = sorted({name for name in args.tests if args.tests.count(name) > 1})
    if duplicates:
        print(f"error: tests listed twice: {' '.join(duplicates)}")
        print("0 passed, 1 failed")
        summary_path.write_text("0 passed, 1 failed\n")
        return 1
    for name in sorted(set(known) - set(args.tests)):
        print(f"warning: {args.known} lists {name}, which is not a test")

    passed = failed = known_failed = 0
    jobs = max(1, args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [
            pool.submit(run_one, name, args.make, log_dir, args.timeout) for name in args.tests
        ]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds, log_path = future.result()
            if status == "pass":
                passed += 1
                note = "  (listed as known, now passes)" if name in known else ""
                print(f"PASS   {name}  {seconds:.1f} s{note}", flush=True)
            elif name in known:
                known_failed += 1
                print(f"KNOWN  {name}  {status}, {known[name]}  ({log_path})", flush=True)
            else:
                failed += 1
                print(f"FAIL   {name}  {status} after {seconds:.1f} s  ({log_path})", flush=True)

    if not args.tests:
        print("error: no tests to run")
        failed += 1
    lines = []
    if known_failed:
        lines.append(f"{known_failed} known failures, listed in {args.known}")
    lines.append(f"{passed} passed, {failed} failed")
    print("\n".join(lines))
    summary_path.write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
