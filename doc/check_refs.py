#!/usr/bin/env python3
"""Check that the files, tests, make targets, cover points, proofs, registers and section
references named in the documents exist.

    python3 doc/check_refs.py [DOCUMENT...]    exit 1 when a name is not found
"""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DOCUMENTS = ["README.md", "doc/interface.rst", "doc/architecture.rst", "doc/design_review.rst",
             "doc/verification.rst", "doc/models.rst", "dv/README.rst", "tools/README.rst",
             "dv/mutants/README.rst"]
TITLES = {"interface specification": "doc/interface.rst", "specification": "doc/interface.rst",
          "microarchitecture manual": "doc/architecture.rst",
          "architecture manual": "doc/architecture.rst", "microarchitecture": "doc/architecture.rst",
          "test plan": "doc/verification.rst", "verification document": "doc/verification.rst",
          "protocol models": "doc/models.rst", "design review": "doc/design_review.rst"}
SOURCES = ["rtl", "dv", "syn", "sw", "tools", "Makefile", ".ci"]
SUFFIXES = (".sv", ".svh", ".v", ".py", ".mk", ".rst", ".md", ".csv", ".txt", ".h", ".cpp", ".f",
            ".sby", ".tcl", ".sdc", ".m", ".sh", ".vlt", ".bin", ".tsv", ".yaml", ".lef", ".lib")
# folders whose contents the runs write, and paths of the machine rather than of the project
GENERATED = ("build/", "/opt/", "/tmp/", "$(", "OUT_DIR", "WORK_DIR", "NAME")
TEST_NAME = re.compile(r"(top|bank|evict|frontend|regs|umon|alloc|engine|secded|sram|fifo|"
                       r"registers)_[a-z0-9_]+|secded64|fifo")


def make_database():
    result = subprocess.run(["make", "--no-print-directory", "-rqp"], cwd=ROOT, capture_output=True,
                            text=True, stdin=subprocess.DEVNULL, check=False)
    targets, patterns, variables = set(), [], {}
    for line in result.stdout.splitlines():
        variable = re.match(r"^([A-Za-z_][A-Za-z0-9_]*) :?= (.*)$", line)
        if variable:
            variables[variable.group(1)] = variable.group(2)
            continue
        rule = re.match(r"^([^\s#:=][^:=]*?):(?![=])", line)
        if rule:
            for target in rule.group(1).split():
                if "%" in target:
                    patterns.append(re.compile(re.escape(target).replace("%", ".+") + "$"))
                else:
                    targets.add(target)
    if not targets:
        sys.exit("check_refs: make printed no targets")
    return targets, patterns, variables


def sections_of(path):
    lines = path.read_text().splitlines()
    titles = set()
    for number, line in enumerate(lines[:-1]):
        following = lines[number + 1].strip()
        if line.strip() and re.fullmatch(r"[-~=^]{3,}", following or "x") \
                and len(following) >= len(line.strip()):
            titles.add(line.strip())
        heading = re.match(r"^#+ (.+)$", line)
        if heading and path.suffix == ".md":
            titles.add(heading.group(1).strip())
    return titles


def words_in_sources():
    words = set()
    names = set()
    for top in SOURCES:
        base = ROOT / top
        paths = [base] if base.is_file() else [p for p in base.rglob("*") if p.is_file()]
        for path in paths:
            names.add(path.name)
            if path.suffix in (".bin",):
                continue
            try:
                words.update(re.findall(r"[A-Za-z0-9_][A-Za-z0-9_.]*", path.read_text(errors="ignore")))
            except OSError:
                continue
    expanded = set(words)
    for word in words:
        expanded.update(word.split("."))
    return expanded, names


def tracked_files():
    result = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True, check=True)
    return set(result.stdout.split())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("documents", nargs="*", default=DOCUMENTS)
    args = parser.parse_args()

    targets, patterns, variables = make_database()
    tests = set(variables.get("TESTS", "").split())
    if not tests:
        sys.exit("check_refs: make gave no TESTS")
    words, file_names = words_in_sources()
    files = tracked_files()
    file_names |= {Path(f).name for f in files}
    folders = {str(Path(f).parent) + "/" for f in files} | {str(p) + "/" for f in files
                                                           for p in Path(f).parents}
    registers = {}
    with open(ROOT / "sw" / "registers.csv", newline="") as handle:
        for row in csv.DictReader(handle):
            registers[row["name"]] = set(re.findall(r"(\w+)\[", row["fields"]))
    section_titles = {doc: sections_of(ROOT / doc) for doc in set(TITLES.values())}
    problems = []
    checked = 0

    def is_target(name):
        return name in targets or any(p.match(name) for p in patterns)

    for document in args.documents:
        path = ROOT / document
        text = path.read_text()
        own_titles = sections_of(path)
        for number, line in enumerate(text.splitlines(), start=1):
            where = f"{document}:{number}"
            quoted = re.findall(r"``([^`]+)``", line) if path.suffix == ".rst" else \
                re.findall(r"(?<!`)`([^`]+)`(?!`)", line)
            links = re.findall(r"\]\(([^)#]+)\)", line)

            # make targets, as quoted commands
            for item in quoted:
                goals = re.match(r"make ([^`]*)$", item.strip())
                if not goals:
                    continue
                for name in goals.group(1).split():
                    if "=" in name or name.startswith("-"):
                        continue
                    if re.search(r"[A-Z]{3}", name):
                        continue
                    if not re.fullmatch(r"[a-z][\w.-]*", name):
                        break
                    checked += 1
                    if not is_target(name):
                        problems.append(f"{where}: make target '{name}' does not exist")

            # files and folders
            for item in quoted + links:
                item = item.strip()
                if any(mark in item for mark in GENERATED) or " " in item or "*" in item and \
                        not item.startswith(("rtl/", "dv/", "syn/", "sw/", "doc/", "tools/")):
                    continue
                if "/" in item and re.fullmatch(r"[\w./*-]+", item) and \
                        not re.match(r"^\d|.*\.\.$", item):
                    candidate = item.lstrip("./")
                    if document.startswith("doc/") and item.startswith("../"):
                        candidate = str(Path(item[3:]))
                    if "*" in candidate:
                        exists = any(Path(f).match(candidate) for f in files)
                    else:
                        exists = candidate in files or candidate.rstrip("/") + "/" in folders \
                            or (ROOT / candidate).exists()
                    if not exists and "/" in item and item.endswith(SUFFIXES + ("/",)) and \
                            Path(item).name not in words:
                        problems.append(f"{where}: path '{item}' does not exist")
                    if item.endswith(SUFFIXES + ("/",)):
                        checked += 1
                    continue
                if item.endswith(SUFFIXES) and re.fullmatch(r"[\w.-]+", item):
                    checked += 1
                    if item not in file_names and item not in words:
                        problems.append(f"{where}: file '{item}' is not in the repository")

            # tests, cover points, proofs and named identifiers
            for item in quoted:
                item = item.strip()
                if not re.fullmatch(r"[a-z][a-z0-9_.]*", item):
                    continue
                if item.startswith("make ") or item.endswith(SUFFIXES):
                    continue
                if TEST_NAME.fullmatch(item):
                    checked += 1
                    if item not in tests and item not in words:
                        problems.append(f"{where}: '{item}' is no test and is not in the sources")
                    continue
                if re.fullmatch(r"(cp|cc|dr\d+)_[a-z0-9_]+", item) or \
                        re.fullmatch(r"sbk_[a-z0-9_]+", item) or re.fullmatch(r"[a-z]+\.[a-z_]+", item):
                    checked += 1
                    # a cover point of the plan also names the points that extend it
                    if item not in words and not (item.startswith(("cp_", "cc_")) and
                                                  any(w.startswith(item + "_") for w in words)):
                        problems.append(f"{where}: '{item}' is not in the sources")

            # registers and fields
            for name, field in re.findall(r"\b([A-Z][A-Z0-9_]{2,})(?:\[\w+\])*\.([A-Z][A-Z0-9_]*)\b",
                                          line):
                if name in registers:
                    checked += 1
                    if field not in registers[name]:
                        problems.append(f"{where}: register field {name}.{field} does not exist")

            # sections of other documents, named after their title
            for title, rest in re.findall(
                    r"\b(interface specification|specification|microarchitecture manual|"
                    r"architecture manual|microarchitecture|test plan|verification document|"
                    r"[Pp]rotocol models|design review)(?:,| \(| lists in its)? sections? (?=([A-Z].*))",
                    line):
                titles = section_titles[TITLES[title.lower()]]
                checked += 1
                if not any(rest.startswith(name) for name in titles):
                    problems.append(f"{where}: the {title.lower()} has no section that begins "
                                    f"'{rest[:40]}'")
            for title, name in re.findall(r"\((test plan|[Pp]rotocol models|interface specification|"
                                          r"architecture manual), ([A-Z][^,()]*)\)", line):
                checked += 1
                if name not in section_titles[TITLES[title.lower()]]:
                    problems.append(f"{where}: the {title.lower()} has no section '{name}'")
            for outer, name in re.findall(r"\(([A-Z][^,()]*), ([A-Z][^,()]*), in the "
                                          r"architecture manual\)", line):
                checked += 1
                if name not in section_titles["doc/architecture.rst"]:
                    problems.append(f"{where}: the architecture manual has no section '{name}'")

            # sections of the same document
            if path.suffix == ".rst":
                for name in re.findall(r"(?<!`)`([^`<]+)`_", line):
                    checked += 1
                    if " ".join(name.split()) not in own_titles and \
                            f".. _{name}:" not in text:
                        problems.append(f"{where}: no section '{name}' in this document")

    for problem in problems:
        print(problem)
    print(f"check_refs: {checked} names checked in {len(args.documents)} documents, "
          f"{len(problems)} not found")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
