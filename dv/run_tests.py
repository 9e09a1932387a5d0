#!/usr/bin/env python3
"""Run the tests named on the command line through make and summarize them."""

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

from job_slots import JobSlots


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


# Tests that took 40 s or more in a full run at three jobs, longest first, and the progress tests
# and the tests of the m4 and b2s4 builds that took over 75 s of CPU in a run on two cores. They
# start first when the build folder holds no durations yet.
KNOWN_LONG = [
    "top_alloc_epochs",
    "top_progress_starvation",
    "top_progress_eb",
    "top_progress_quota",
    "top_maint_invalidate_dirty",
    "top_maint_invalidate_dirty_2",
    "top_alloc_epochs_min",
    "top_dr5_quota_one_random",
    "bank_verilator",
    "top_progress_eb_m4",
    "top_progress_quota_m4",
    "top_engine_random_b2s4",
    "top_umon_counters_b2s4",
    "top_maint_set_way_traffic_m4",
    "top_perf_realloc_stall",
    "top_isolation_umon",
    "top_umon_counters_s16",
    "top_irq_sources_p8",
    "top_umon_counters_b1",
    "top_umon_counters_p8",
    "top_dr6_tag_flip_fills_pending",
    "secded_formal",
    "top_alloc_commit_fill_min",
    "top_lock_ranges",
    "top_umon_counters",
    "top_umon_counters_max",
    "top_smoke_max",
    "top_maint_partition_mask",
    "top_irq_sources",
    "top_dr11_random_initial_state",
    "top_lock_relocate",
    "top_alloc_commit_fill",
    "top_engine_random",
    "top_bursts",
]


def read_durations(path):
    """Wall-clock and CPU seconds of each test, as written by write_durations."""
    durations = {}
    cpu = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#"):
                continue
            fields = line.split()
            try:
                durations[fields[0]] = float(fields[1])
                if len(fields) > 2:
                    cpu[fields[0]] = float(fields[2])
            except (IndexError, ValueError):
                continue
    return durations, cpu


def write_durations(path, durations, cpu):
    lines = [f"{name} {seconds:.1f}" + (f" {cpu[name]:.1f}" if name in cpu else "")
             for name, seconds in sorted(durations.items())]
    path.write_text("\n".join(lines) + "\n")


# seconds a build is expected to take until it has been measured
BUILD_GUESS = 90.0


def test_weights(tests, durations, cpu):
    """Seconds each test is expected to take: CPU seconds of the last measurement, else its wall time.

    A test not measured yet counts as a median one, or as longer than every measured test, in the
    order of the list, if the list of known long tests names it.
    """
    measured = {name: cpu.get(name, seconds) for name, seconds in durations.items()}
    known = sorted(measured[name] for name in tests if name in measured) or [60.0]
    guess = known[len(known) // 2]
    longest = {name: known[-1] + len(KNOWN_LONG) - index for index, name in enumerate(KNOWN_LONG)}
    return {name: measured.get(name, longest.get(name, guess)) for name in tests}


def read_prerequisites(make, tests):
    """Files that make brings up to date before each test, from the database make prints."""
    result = subprocess.run([make, "--no-print-directory", "-qp"], capture_output=True, text=True,
                            stdin=subprocess.DEVNULL, check=False)
    wanted = set(tests)
    needs = {name: set() for name in tests}
    for line in result.stdout.splitlines():
        match = re.match(r"^test-([^\s:%]+):(?![:=])(.*)$", line)
        if match and match.group(1) in wanted and "=" not in match.group(2):
            needs[match.group(1)].update(match.group(2).split())
    return needs


# process groups of the tests running now, ended when the runner is interrupted
RUNNING = set()


def stop_running():
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_one(name, goal, log_path, make, timeout, slots):
    """Make one goal. Returns its status, wall-clock seconds and the CPU seconds of all it started."""
    with slots.slot():
        return run_held(name, goal, log_path, make, timeout)


def run_held(name, goal, log_path, make, timeout):
    start = time.monotonic()
    timed_out = threading.Event()
    with log_path.open("w") as log:
        # a group of its own, so that a time-out ends the simulator too and not only make
        process = subprocess.Popen(
            [make, "--no-print-directory", goal],
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        RUNNING.add(process.pid)

        def stop():
            timed_out.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        try:
            # wait4 gives the usage of make and of every process that make waited for
            _, code, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(code)
        finally:
            timer.cancel()
            RUNNING.discard(process.pid)
        if timed_out.is_set():
            log.write(f"\nrunner: stopped after {timeout} s\n")
            status = "timeout"
        else:
            status = "pass" if process.returncode == 0 else "fail"
    return name, status, time.monotonic() - start, usage.ru_utime + usage.ru_stime, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds for one test")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--logs", default="build/test/logs")
    parser.add_argument("--durations", default="build/test/durations.txt",
                        help="seconds each test took, read to order the run and written after it")
    parser.add_argument("--measured", help="durations of a complete run, for tests that the "
                        "durations file does not hold yet")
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
    durations_path = pathlib.Path(args.durations)
    durations_path.parent.mkdir(parents=True, exist_ok=True)
    durations, cpu = read_durations(pathlib.Path(args.measured)) if args.measured else ({}, {})
    last_durations, last_cpu = read_durations(durations_path)
    durations.update(last_durations)
    cpu.update(last_cpu)
    weights = test_weights(args.tests, durations, cpu)

    # Every file a test needs is made by a job of its own, started ahead of the tests behind it,
    # so that no test holds a job while it waits for a build of another. A build that fails is left
    # to fail again in each test that needs it.
    needs = read_prerequisites(args.make, args.tests)
    users = {}
    for name in args.tests:
        for target in needs[name]:
            users.setdefault(target, []).append(name)
    for target, names in users.items():
        own = cpu.get(target, durations.get(target, BUILD_GUESS))
        weights[target] = own + max(weights[name] for name in names)
    builds = sorted(users, key=lambda target: -weights[target])
    waiting = builds + sorted(args.tests, key=lambda name: -weights[name])

    # with JOB_SLOTS set, each job also holds a slot shared with the other runners of the CI run
    slots = JobSlots()
    made = set()
    cpu_total = 0.0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {}
        while waiting or running:
            while len(running) < jobs:
                ready = [name for name in waiting if name in users or needs[name] <= made]
                if not ready:
                    break
                name = max(ready, key=lambda item: weights[item])
                waiting.remove(name)
                if name in users:
                    log_path = log_dir / f"build-{os.path.relpath(name).replace('/', '_')}.log"
                    future = pool.submit(run_one, name, name, log_path, args.make, args.timeout, slots)
                else:
                    future = pool.submit(run_one, name, f"test-{name}", log_dir / f"{name}.log",
                                         args.make, args.timeout, slots)
                running[future] = name
            finished, _ = concurrent.futures.wait(running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                del running[future]
                name, status, seconds, cpu_seconds, log_path = future.result()
                durations[name] = seconds
                # a run stopped by its time-out counts its wall clock, because the usage of the
                # processes that were killed with it is lost
                if status == "timeout":
                    cpu.pop(name, None)
                else:
                    cpu[name] = cpu_seconds
                cpu_total += cpu_seconds
                write_durations(durations_path, durations, cpu)
                if name in users:
                    made.add(name)
                    word = "BUILT" if status == "pass" else "BUILD FAILED"
                    print(f"{word}  {name}  {seconds:.1f} s, {cpu_seconds:.1f} s CPU  ({log_path})",
                          flush=True)
                elif status == "pass":
                    passed += 1
                    note = "  (listed as known, now passes)" if name in known else ""
                    print(f"PASS   {name}  {seconds:.1f} s, {cpu_seconds:.1f} s CPU{note}", flush=True)
                elif name in known:
                    known_failed += 1
                    print(f"KNOWN  {name}  {status}, {known[name]}  ({log_path})", flush=True)
                else:
                    failed += 1
                    print(f"FAIL   {name}  {status} after {seconds:.1f} s  ({log_path})", flush=True)

    if not args.tests:
        print("error: no tests to run")
        failed += 1
    lines = [f"run time {time.monotonic() - start:.0f} s at {jobs} jobs, {cpu_total:.0f} s CPU"]
    if known_failed:
        lines.append(f"{known_failed} known failures, listed in {args.known}")
    lines.append(f"{passed} passed, {failed} failed")
    print("\n".join(lines))
    summary_path.write_text("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    # end the running tests before the pool waits for them
    signal.signal(signal.SIGTERM, lambda number, frame: (stop_running(), sys.exit(1)))
    try:
        sys.exit(main())
    finally:
        stop_running()
