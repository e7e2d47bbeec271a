#!/usr/bin/env python3
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

USAGE = """usage: scripts/mutants.py draw UNIT COUNT TEST FILE...
       scripts/mutants.py run [ID...]   (MUTANT_JOBS sets the parallel runs)"""
TABLE = "dv/mutants.tsv"
HEADER = (
    "# Deliberate one-line faults, planted only in copies of the RTL to check\n"
    "# that the tests catch them. Rows are drawn by scripts/mutants.py draw and\n"
    "# only ever added. Columns: id, unit, kind, file, line, test, old text, new\n"
    "# text (tab separated, text with leading spaces kept) and an optional note.\n"
    "# A row noted as equivalent was proved so with eqy, and a row noted as\n"
    "# waived has the reason beside it. Neither is run, and at most two rows\n"
    "# may be waived.\n"
)
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ 1\b", " - 1"),
    (r" - 1\b", " + 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]
CONTROL = re.compile(
    r"valid|ready|state|busy|may_|commit|grant|release|hold|retire|free|alloc|"
    r"credit|count|head|tail|pointer|link|done|pending|blocked|chain|mark|watch"
)
SKIP = re.compile(
    r"^\s*(//|input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
    r"module|endmodule|`|function|endfunction|\)|\.\w+\()"
)
SEED_TEXT = b"friarbird-iocb mutant draw\n" * 4096


def eligible(text):
    if SKIP.match(text):
        return []
    code = text.split("//")[0]
    return [(old, new) for old, new in OPERATORS if re.search(old, code)]


def read_table():
    rows = []
    if os.path.exists(TABLE):
        for line in open(TABLE):
            if line.startswith("#") or not line.strip():
                continue
            rows.append(line.rstrip("\n").split("\t"))
    return rows


def draw(unit, count, test, files):
    seed_file = "build/mutants/seed"
    os.makedirs("build/mutants", exist_ok=True)
    with open(seed_file, "wb") as handle:
        handle.write(SEED_TEXT)
    candidates = []
    for path in files:
        for number, text in enumerate(open(path), 1):
            if eligible(text):
                candidates.append("%s:%d" % (path, number))
    shuffled = subprocess.run(
        ["shuf", "--random-source=" + seed_file],
        input="\n".join(candidates) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    rows = read_table()
    taken = {(row[3], row[4]) for row in rows}
    wanted = {"control": (count + 1) // 2, "data": count // 2}
    picked = []
    for place in shuffled:
        path, number = place.rsplit(":", 1)
        if (path, number) in taken:
            continue
        text = open(path).read().split("\n")[int(number) - 1]
        kind = "control" if CONTROL.search(text.split("//")[0]) else "data"
        if wanted[kind] == 0:
            continue
        choices = eligible(text)
        old, new = choices[int(number) % len(choices)]
        code, _, comment = text.partition("//")
        mutated = re.sub(old, new, code, count=1) + ("//" + comment if comment else "")
        picked.append([unit, kind, path, number, test, text, mutated])
        wanted[kind] -= 1
        if not any(wanted.values()):
            break
    if any(wanted.values()):
        sys.exit("not enough eligible lines in %s" % " ".join(files))
    # Rows whose line is gone leave the table, so new IDs follow the highest.
    first = max([int(row[0][1:]) for row in rows], default=0) + 1
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(HEADER)
        for offset, row in enumerate(picked):
            handle.write("\t".join(["M%02d" % (first + offset)] + row) + "\n")
    print("added %d rows for %s" % (len(picked), unit))


def run_one(row):
    ident, unit, kind, path, number, test, old, new = row[:8]
    copy = "build/mutants/" + ident
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("Makefile", "rtl", "dv", "scripts"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(copy, item))
        else:
            shutil.copy(item, copy)
    lines = open(os.path.join(copy, path)).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index] != old:
        # Edits above the line move it. The row still stands while its old
        # text is found exactly once in the file.
        places = [place for place, text in enumerate(lines) if text == old]
        if len(places) != 1:
            return "GONE", "line changed, row may leave the table"
        index = places[0]
    lines[index] = new
    open(os.path.join(copy, path), "w").write("\n".join(lines))
    result = subprocess.run(
        ["make", "-s", "-C", copy, "test-" + test, "TEST_TIMEOUT=600"],
        capture_output=True,
        text=True,
    )
    outcome_file = os.path.join(copy, "build/tests/%s.result" % test)
    outcome = open(outcome_file).read().strip() if os.path.exists(outcome_file) else "MISSING"
    log = os.path.join(copy, "build/tests/%s.log" % test)
    log_text = open(log).read() if os.path.exists(log) else ""
    if "no simulation binary" in log_text or outcome == "MISSING":
        return "NOBUILD", "see " + copy
    if "timed out" in result.stdout:
        return "TIMEOUT", "a wall-clock time-out is no kill"
    if outcome in ("FAIL", "KNOWN"):
        shutil.rmtree(copy, ignore_errors=True)
        return "KILLED", "by " + test
    return "SURVIVED", test + " passes"


def run(ids, jobs):
    rows = [row for row in read_table() if not ids or row[0] in ids]
    counts = {}
    active = []
    for row in rows:
        if len(row) > 8 and row[8].startswith("equivalent"):
            print("EQUIV    %s %s %s:%s" % (row[0], row[1], row[3], row[4]))
            counts["EQUIV"] = counts.get("EQUIV", 0) + 1
        elif len(row) > 8 and row[8].startswith("waived"):
            print("WAIVED   %s %s %s:%s (%s)" % (row[0], row[1], row[3], row[4], row[8]))
            counts["WAIVED"] = counts.get("WAIVED", 0) + 1
        else:
            active.append(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, (status, note) in zip(active, pool.map(run_one, active)):
            print("%-8s %s %s %s:%s (%s)" % (status, row[0], row[1], row[3], row[4], note))
            counts[status] = counts.get(status, 0) + 1
    print(
        "%d killed, %d survived, %d equivalent, %d waived, %d not run"
        % (
            counts.get("KILLED", 0),
            counts.get("SURVIVED", 0) + counts.get("TIMEOUT", 0),
            counts.get("EQUIV", 0),
            counts.get("WAIVED", 0),
            counts.get("NOBUILD", 0) + counts.get("GONE", 0),
        )
    )
    settled = counts.get("KILLED", 0) + counts.get("EQUIV", 0) + counts.get("WAIVED", 0)
    return 0 if settled == len(rows) and counts.get("WAIVED", 0) <= 2 else 1


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5:])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:], int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))))
    else:
        sys.exit(USAGE)
