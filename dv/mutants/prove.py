#!/usr/bin/env python3
"""Prove a surviving planted fault equivalent to the design with eqy.

The unchanged module is the gold design and the module with the fault applied is the gate. Only the
ports and the registers keep their names, so every partition runs from registers to registers and
the intermediate wires that the fault changes are not compared. The proof passes only when eqy
exits 0.
"""

import argparse
import pathlib
import shutil
import subprocess
import sys

import run

SCRIPT = """read_slang {sources} {design} --top {top}
prep -flatten -top {top}
memory_map
select -set keep x:* t:*dff* %x:+[Q] t:*dff* %d
rename -hide w:* @keep %d
"""

STRATEGY = """[collect *]

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of the mutants table")
    parser.add_argument("--sources", nargs="*", default=[],
                        help="packages and submodules the module needs, below rtl/, in order")
    parser.add_argument("--top", required=True, help="the module that holds the fault")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--build", default="build/mutants/proofs")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    row = next((row for row in run.read_rows(table) if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"prove: no row {args.id} in {table}")
    lines = pathlib.Path("rtl", row["file"]).read_text().splitlines(keepends=True)
    number, problem, note = run.locate(row, lines, run.History(table))
    if problem:
        sys.exit(f"prove: row {args.id}: {problem} {note}")

    folder = pathlib.Path(args.build) / args.id
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for source in args.sources:
        shutil.copy(pathlib.Path("rtl", source), folder / pathlib.Path(source).name)
    (folder / "gold.sv").write_text("".join(lines))
    original = lines[number - 1]
    lines[number - 1] = original[:len(original) - len(original.lstrip())] + row["new"] + "\n"
    (folder / "gate.sv").write_text("".join(lines))

    sources = " ".join(pathlib.Path(source).name for source in args.sources)
    config = ""
    for side in ("gold", "gate"):
        config += f"[{side}]\n" + SCRIPT.format(sources=sources, design=f"{side}.sv", top=args.top)
        config += "\n"
    (folder / "proof.eqy").write_text(config + STRATEGY)
    print(f"prove: row {args.id}, {row['file']} line {number}: {row['old']} -> {row['new']}")
    result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=folder, check=False)
    print(f"prove: row {args.id} {'equivalent' if result.returncode == 0 else 'not proved'}"
          f" (eqy exit {result.returncode}, log in {folder / 'proof' / 'logfile.txt'})")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
