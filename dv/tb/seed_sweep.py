#!/usr/bin/env python3
"""Run top-level harness tests on many seeds and log test, build, seed, result and cycles."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

STATUS = re.compile(r"^cycles (\d+), responses")


def parse_seeds(text):
    seeds = []
    for part in text.replace(",", " ").split():
        first, _, last = part.partition("-")
        if last:
            seeds.extend(range(int(first, 0), int(last, 0) + 1))
        else:
            seeds.append(int(first, 0))
    return seeds


def parse_run(text):
    fields = text.split(":")
    if len(fields) not in (2, 3) or not all(fields):
        sys.exit(f"seed_sweep: run {text!r} is not NAME:BUILD[:TEST]")
    name, build = fields[0], fields[1]
    return name, build, fields[2] if len(fields) == 3 else name


def read_done(log):
    done = set()
    if not log.exists():
        return done
    for line in log.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 4 and not line.startswith("#"):
            done.add((fields[0], fields[1], fields[2]))
    return done


def run_one(args, name, build, test, seed):
    folder = args.tb_build / build
    out = args.log_dir / f"{name}_{build}_{seed}.log"
    command = [
        "nice",
        "./sbk_tb",
        f"+test={test}",
        f"+seed={seed}",
        "+verilator+rand+reset+2",
        f"+verilator+seed+{seed}",
    ]
    started = time.monotonic()
    with open(out, "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        timer = threading.Timer(args.timeout, lambda: os.killpg(process.pid, signal.SIGKILL))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    wall = time.monotonic() - started
    cpu = usage.ru_utime + usage.ru_stime
    text = out.read_text(errors="replace")
    cycles = "-"
    for line in text.splitlines():
        match = STATUS.match(line)
        if match:
            cycles = match.group(1)
    passed_line = f"TEST {test} PASSED" in text
    if wall >= args.timeout:
        result = "TIMEOUT"
    elif process.returncode == 0 and passed_line:
        result = "PASS"
    else:
        result = "FAIL"
    first = ""
    if result != "PASS":
        lines = text.splitlines()
        marked = [x for x in lines if x.startswith(f"TEST {test} FAILED")]
        marked += [x for x in lines if "%Error" in x or "Assertion" in x or "terminate" in x]
        first = (marked or lines[-1:] or [""])[0].strip()[:200]
    return f"{name} {build} {seed} {result} {cycles} {cpu:.1f} {first}".rstrip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tb-build", type=pathlib.Path, required=True, help="folder of the harness builds")
    parser.add_argument("--seeds", required=True, help="seeds, such as 1001-1020 or 5,9")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="wall clock seconds of one run")
    parser.add_argument("--log", type=pathlib.Path, required=True)
    parser.add_argument("runs", nargs="+", help="NAME:BUILD[:TEST]")
    args = parser.parse_args()
    args.tb_build = args.tb_build.resolve()
    args.log_dir = args.log.parent / "logs"
    args.log_dir.mkdir(parents=True, exist_ok=True)
    runs = [parse_run(r) for r in args.runs]
    for _, build, _ in runs:
        if not (args.tb_build / build / "sbk_tb").exists():
            sys.exit(f"seed_sweep: no harness build {build} in {args.tb_build}")

    # seeds in the outer loop, so a sweep that is stopped early has run every test about as often
    done = read_done(args.log)
    jobs = [(n, b, t, s) for s in parse_seeds(args.seeds) for n, b, t in runs if (n, b, str(s)) not in done]
    if not args.log.exists():
        args.log.write_text("# test build seed result cycles cpu_s first_error\n")
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args, *job) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            line = future.result()
            print(line, flush=True)
            with open(args.log, "a") as log:
                log.write(line + "\n")
            if line.split()[3] != "PASS":
                failed += 1
    print(f"{len(jobs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
