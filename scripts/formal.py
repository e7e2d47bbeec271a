#!/usr/bin/env python3
import os
import re
import shutil
import subprocess
import sys
import time

USAGE = """usage: scripts/formal.py proof NAME
       scripts/formal.py fault ID
       scripts/formal.py summary"""
PROOFS = "dv/formal/proofs.tsv"
FAULTS = "dv/formal/faults.tsv"
KNOWN = "dv/known_issues.list"
OUT = "build/formal"
TOOLS = ["sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2", "bitwuzla"]
COPY_DIRS = ["rtl", "dv/assert", "dv/formal"]


def rows(path, width):
    table = []
    for line in open(path):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) < width:
            sys.exit("%s: short row: %s" % (path, line.strip()))
        table.append(fields)
    return table


def proofs():
    return {row[0]: row for row in rows(PROOFS, 4)}


def faults():
    return {row[0]: row for row in rows(FAULTS, 5)}


def known():
    names = set()
    for line in open(KNOWN):
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def missing_tools():
    return [tool for tool in TOOLS if shutil.which(tool) is None]


def run_sby(tree, sby, task, workdir):
    # sby resolves the paths of its [files] section from the working folder.
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(os.path.dirname(os.path.abspath(workdir)), exist_ok=True)
    log = workdir + ".log"
    start = time.time()
    with open(log, "w") as handle:
        subprocess.run(["sby", "-f", sby, task, "-d", os.path.abspath(workdir)],
                       cwd=os.path.join(tree, "dv/formal"), stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    text = open(log).read()
    done = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    status = done[-1] if done else "NO RESULT"
    engine = re.search(r"engine_0: (.+)", text)
    failed = [name.split(".")[-1] for name in re.findall(r"failed assertion (\S+) at", text)]
    induction = "successful proof by k-induction" in text
    pdr = "abc pdr" in (engine.group(1) if engine else "")
    return {
        "status": status,
        "seconds": seconds,
        "engine": engine.group(1).strip() if engine else "none",
        "failed": failed,
        "unbounded": status == "PASS" and (induction or pdr),
        "log": log,
    }


def sby_depth(tree, sby, task):
    # A task takes the lines tagged with its own name or one of its groups.
    tags = {None, task}
    depth = None
    section = None
    for line in open(os.path.join(tree, "dv/formal", sby)):
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section == "[tasks]" and line.split() and line.split()[0] == task:
            tags.update(line.split()[1:])
        match = re.match(r"(?:(\w+):\s*)?depth\s+(\d+)", line)
        if section == "[options]" and match and match.group(1) in tags:
            depth = int(match.group(2))
    return depth


def clear_result(name):
    # A run that stops before writing its result must not leave an old one.
    path = os.path.join(OUT, name + ".result")
    if os.path.exists(path):
        os.remove(path)


def write_result(name, result, line):
    os.makedirs(OUT, exist_ok=True)
    with open(os.path.join(OUT, name + ".result"), "w") as handle:
        handle.write(result + "\n" + line + "\n")
    print(line)


def run_proof(name):
    table = proofs()
    if name not in table:
        sys.exit("no proof %s in %s" % (name, PROOFS))
    _, sby, task, unit = table[name][:4]
    clear_result("proof_" + name)
    tools = missing_tools()
    if tools:
        write_result("proof_" + name, "FAIL", "FAIL  formal_%s: missing %s" % (name, ", ".join(tools)))
        return
    outcome = run_sby(".", sby, task, os.path.join(OUT, "proof_" + name))
    depth = sby_depth(".", sby, task)
    if outcome["unbounded"]:
        reach = "unbounded"
    else:
        reach = "bounded, depth %s" % depth
    detail = "%s, %s, %s, %.0f s" % (unit, outcome["engine"], reach, outcome["seconds"])
    if outcome["status"] == "PASS":
        write_result("proof_" + name, "PASS", "PASS  formal_%s (%s)" % (name, detail))
        return
    detail = "%s, %s, %.0f s" % (unit, outcome["engine"], outcome["seconds"])
    why = outcome["status"]
    if outcome["failed"]:
        why += " " + " ".join(sorted(set(outcome["failed"])))
    verdict = "KNOWN" if "formal_" + name in known() else "FAIL"
    write_result("proof_" + name, verdict, "%s  formal_%s: %s (%s, see %s)" %
                 (verdict.ljust(5), name, why, detail, outcome["log"]))


def run_fault(ident):
    table = faults()
    if ident not in table:
        sys.exit("no fault %s in %s" % (ident, FAULTS))
    _, proof, path, old, new = table[ident][:5]
    clear_result("fault_" + ident)
    tools = missing_tools()
    if tools:
        write_result("fault_" + ident, "FAIL", "FAIL  fault %s: missing %s" % (ident, ", ".join(tools)))
        return
    _, sby, task, unit = proofs()[proof][:4]
    # A row may name another task of the proof's sby file, a bounded run deep
    # enough to show the counterexample that the proof's own task cannot.
    if len(table[ident]) > 5 and table[ident][5]:
        task = table[ident][5]
    tree = os.path.join(OUT, "faults", ident)
    shutil.rmtree(tree, ignore_errors=True)
    for folder in COPY_DIRS:
        shutil.copytree(folder, os.path.join(tree, folder))
    target = os.path.join(tree, path)
    text = open(target).read()
    if text.count(old) != 1:
        write_result("fault_" + ident, "FAIL",
                     "FAIL  fault %s: old text found %d times in %s" % (ident, text.count(old), path))
        return
    open(target, "w").write(text.replace(old, new))
    outcome = run_sby(tree, sby, task, os.path.join(tree, "run"))
    if outcome["status"] == "FAIL" and outcome["failed"]:
        write_result("fault_" + ident, "PASS", "PASS  fault %s caught by formal_%s (%s, %.0f s)" %
                     (ident, proof, " ".join(sorted(set(outcome["failed"]))), outcome["seconds"]))
    else:
        write_result("fault_" + ident, "FAIL", "FAIL  fault %s not caught by formal_%s: %s (see %s)" %
                     (ident, proof, outcome["status"], outcome["log"]))


def summary():
    names = ["proof_" + name for name in proofs()] + ["fault_" + ident for ident in faults()]
    counts = {"PASS": 0, "FAIL": 0, "KNOWN": 0}
    for name in names:
        path = os.path.join(OUT, name + ".result")
        if not os.path.exists(path):
            print("FAIL  %s (no result)" % name)
            counts["FAIL"] += 1
            continue
        result, line = open(path).read().split("\n")[:2]
        print(line)
        counts[result if result in counts else "FAIL"] += 1
    if counts["KNOWN"]:
        print("%d known issues" % counts["KNOWN"])
    print("%d passed, %d failed" % (counts["PASS"], counts["FAIL"]))
    return counts["FAIL"] == 0


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "proof":
        run_proof(sys.argv[2])
    elif len(sys.argv) == 3 and sys.argv[1] == "fault":
        run_fault(sys.argv[2])
    elif len(sys.argv) == 2 and sys.argv[1] == "summary":
        sys.exit(0 if summary() else 1)
    else:
        sys.exit(USAGE)


if __name__ == "__main__":
    main()
