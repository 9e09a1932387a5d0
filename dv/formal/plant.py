#!/usr/bin/env python3
"""Runs each deliberate test bug of bugs.tsv against a copy of the design and passes only when its
proof finds a counterexample, or, for a row that names a test, when that test fails on the
assertion that the row names."""
import argparse
import pathlib
import re
import shutil
import subprocess
import sys

parser = argparse.ArgumentParser()
parser.add_argument("--table", required=True)
parser.add_argument("--rtl", required=True)
parser.add_argument("--build", required=True)
parser.add_argument("--only", default="")
args = parser.parse_args()

failed = 0
for line in pathlib.Path(args.table).read_text().splitlines():
    if not line or line.startswith("#"):
        continue
    fields = line.split("\t")
    name, proof, path, old, new = fields[:5]
    expected = fields[5] if len(fields) > 5 else ""
    if args.only and name != args.only:
        continue
    work = pathlib.Path(args.build) / name
    shutil.rmtree(work, ignore_errors=True)
    copy = work / "rtl"
    shutil.copytree(args.rtl, copy)
    target = copy / path
    text = target.read_text()
    if text.count(old) != 1:
        print(f"{name}: FAIL, the old text occurs {text.count(old)} times in {path}")
        failed += 1
        continue
    target.write_text(text.replace(old, new))
    if proof.startswith("test-"):
        # a simulation checker: the test must fail with the named assertion among its errors
        run = subprocess.run(["make", "--no-print-directory", proof, f"RTL={copy.resolve()}",
                              f"BUILD={(work / 'build').resolve()}"], capture_output=True,
                             text=True)
        log = work / "test.log"
        log.write_text(run.stdout + run.stderr)
        fired = [text for text in log.read_text().splitlines() if expected and expected in text]
        if run.returncode == 0:
            print(f"{name}: FAIL, {proof} still passes")
            failed += 1
        elif fired:
            print(f"{name}: caught by {proof}: {fired[0].strip()[:200]}")
        else:
            print(f"{name}: FAIL, {proof} failed without {expected} (see {log})")
            failed += 1
        shutil.rmtree(copy, ignore_errors=True)
        shutil.rmtree(work / "build", ignore_errors=True)
        continue
    run = subprocess.run(["make", "--no-print-directory", f"formal-{proof}", f"RTL={copy}",
                          f"BUILD={work}/build"], capture_output=True, text=True)
    log = work / "build" / "formal" / f"{proof}.log"
    text = log.read_text() if log.exists() else ""
    found = re.search(r"failed assertion \S+ at (\S+)(?: steps? (\d+))?", text)
    # smtbmc names each step it checks, and the summary of a trace replayed from abc names its step
    steps = re.findall(r"Checking assertions in step (\d+)", text)
    if found and found.group(2):
        steps = [found.group(2)]
    if run.returncode == 0:
        print(f"{name}: FAIL, {proof} still passes")
        failed += 1
    elif found:
        print(f"{name}: caught by {proof}, assertion at {found.group(1)}, failing in step "
              f"{steps[-1] if steps else 'unknown'} (step 0 is the reset cycle)")
    else:
        print(f"{name}: FAIL, {proof} failed without a counterexample (see {log})")
        failed += 1
    # the copies are large, so only the proof log is kept
    shutil.rmtree(copy, ignore_errors=True)
    for model in (work / "build" / "formal").glob("*/model"):
        shutil.rmtree(model, ignore_errors=True)

sys.exit(1 if failed else 0)
