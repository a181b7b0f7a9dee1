#!/usr/bin/env python3
"""Every name the design review cites as covering a finding must be a test or run of the project."""
import re
import sys
from pathlib import Path

REVIEW = Path("doc/design_review.rst")


# A unit testbench runs its tests as a sequence of task calls in an initial
# block. A task counts as a test when an initial block calls it, no other task
# or always block calls it, and it lets simulation time pass (a clock edge, a
# wait or a delay, itself or through the tasks it calls). That leaves out
# helpers such as fail, check, drain and wait_cycles, which the tests call too,
# and final_checks, which only checks what ran.
BLOCK = re.compile(r"^\s*(task|function|initial|always\w*|final|endtask|endfunction|endmodule)\b(.*)$", re.M)
TIMED = re.compile(r"@\s*[(\w]|\bwait\s*\(|#\s*\d")


def unit_tests(text):
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r'"(?:[^"\\\n]|\\.)*"', '""', text)
    bodies = {}
    processes = []
    marks = list(BLOCK.finditer(text)) + [None]
    for mark, following in zip(marks, marks[1:]):
        body = text[mark.end():following.start() if following else len(text)]
        if mark.group(1) == "task":
            name = re.match(r"\s*(?:automatic\s+)?(\w+)", mark.group(2))
            if name:
                bodies[name.group(1)] = body
        elif mark.group(1) == "initial" or mark.group(1).startswith("always"):
            processes.append((mark.group(1), body))

    def calls(body):
        return {task for task in bodies if re.search(rf"\b{task}\s*[(;]", body)}

    called_by_initial = set()
    called_elsewhere = set()
    for kind, body in processes:
        (called_by_initial if kind == "initial" else called_elsewhere).update(calls(body))
    for task, body in bodies.items():
        called_elsewhere.update(calls(body) - {task})

    timed = {task for task, body in bodies.items() if TIMED.search(body)}
    grown = True
    while grown:
        more = {task for task, body in bodies.items() if calls(body) & timed} - timed
        timed |= more
        grown = bool(more)
    return sorted((called_by_initial - called_elsewhere) & timed)


def known_names():
    names = {}
    for line in Path("dv/tests/list.txt").read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            names[line.split()[0]] = "top-level test"

    # make targets, proof tasks, unit testbench tests, checker assertions
    for path in [Path("Makefile"), *Path(".").glob("*/*.mk"), *Path(".").glob("*/*/*.mk")]:
        for target in re.findall(r"^([A-Za-z][\w-]*):", path.read_text(), re.M):
            names[f"make {target}"] = "make target"
    for path in Path("formal").glob("*.sby"):
        tasks = re.search(r"^\[tasks\]\n(.*?)^\[", path.read_text(), re.M | re.S)
        for line in tasks.group(1).splitlines() if tasks else []:
            if line.strip() and not line.startswith("#"):
                names.setdefault(line.split()[0], "proof")
    for path in Path("dv/unit").glob("*/*.sv"):
        for task in unit_tests(path.read_text()):
            names.setdefault(task, "unit test")
    for path in Path("dv/chk").glob("*.sv"):
        text = path.read_text()
        for label in re.findall(r"^\s*(\w+)\s*:\s*(?:assert|assume|cover)\b", text, re.M):
            names.setdefault(label, "assertion")
        for module in re.findall(r"^\s*module\s+(\w+)", text, re.M):
            names.setdefault(module, "checker")
    return names


# Last cell of every body row of every list-table
def covered_cells(text):
    cells = []
    for table in re.split(r"^\.\. list-table::", text, flags=re.M)[1:]:
        rows = re.split(r"^   \* - ", table, flags=re.M)[1:]
        for row in rows[1:]:
            fields = re.split(r"^     - ", row, flags=re.M)
            cells.append((fields[0].split("\n")[0].strip(), " ".join(fields[-1].split())))
    return cells


def main():
    names = known_names()
    cells = covered_cells(REVIEW.read_text())
    if not cells:
        sys.exit(f"{REVIEW}: no table rows found")
    cited = 0
    unknown = []
    for row, cell in cells:
        for name in re.findall(r"``([^`]+)``", cell):
            cited += 1
            if name not in names:
                unknown.append(f"{REVIEW} row {row}: ``{name}`` is no test, make target, proof, unit test or assertion")
    for line in unknown:
        print(line)
    print(f"design review: {len(cells)} rows, {cited} names cited, {len(unknown)} unknown")
    sys.exit(1 if unknown else 0)


if __name__ == "__main__":
    main()
