#!/usr/bin/env python3
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
# survivors proved equivalent: id, top module, its source files
EQUIVALENT = "dv/mutants/equivalent.tsv"
# survivors proved equivalent from reset by a symbiyosys miter: id, job in dv/formal, and a control
# fault on the same file, old and new text, that the miter must show to differ
MITER = "dv/mutants/miter.tsv"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"
# the summary line of a testbench run in which a check failed
FAILED_CHECKS = r"\d+ passed, [1-9]\d* failed"

# operator list, tried in order of the shuf draw; each rewrites the first match on the line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", ">="), (r"(?<![<>=!-])>(?![>=])", "<="),
    (r"<=(?= )", "<"), (r">=", ">"), (r"(?<![+])\+(?![+:])", "-"), (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"\^", "|"), (r"!(?!=)", ""), (r"~(?!\^)", ""),
]
CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|done|start|cancel|count|cnt|full|empty|"
                     r"first|last|stop|abort|lock|hit|owner|free)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|assert|cover|assume|else \$|\$error|import|module|endmodule|input|"
                  r"output|parameter|localparam|typedef|function|end|begin|\)|\(|logic\s|case\s*\(|"
                  r"default:|always|initial|genvar|for\s*\(|\.|property)")


def changed_lines(path, since):
    """numbers of the lines of path added or changed since the revision, every line of a new file"""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(start)
        numbers.update(range(first, first + (1 if length == "" else int(length))))
    return numbers


def candidate_lines(files, since=None):
    out = []
    for path in files:
        in_assert = False
        changed = changed_lines(path, since) if since else None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if text.startswith("`ifndef SYNTHESIS"):
                    in_assert = True
                if text.startswith("`endif"):
                    in_assert = False
                if in_assert or SKIP.match(text) or not text.strip():
                    continue
                if changed is not None and number not in changed:
                    continue
                code = text.split("//")[0]
                if any(re.search(op, code) for op, _ in OPERATORS):
                    out.append((path, number, text.rstrip("\n")))
    return out


# a seeded draw gives each shuf call its own random source, taken from the seed, the unit and the
# call's position, so that the same seed and tree repeat the draw
SEED = {"value": None, "calls": 0}


def shuf(items, count):
    if not items:
        return []
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    command = ["shuf", "-n", str(count)]
    if SEED["value"] is not None:
        SEED["calls"] += 1
        source = os.path.join("build", "mutants", "random_source")
        os.makedirs(os.path.dirname(source), exist_ok=True)
        with open(source, "wb") as handle:
            key = f"{SEED['value']}:{SEED['calls']}".encode()
            handle.write(hashlib.shake_256(key).digest(1 << 20))
        command.append("--random-source=" + source)
    picked = subprocess.run(command, input=data, capture_output=True, text=True,
                            check=True).stdout.split()
    return [items[int(i)] for i in picked]


ASSIGN = re.compile(r"^\s*[\w\[\]\.:+\-']+\s*<=")


def mutate(text):
    code = text.split("//")[0]
    # a nonblocking assignment is no comparison
    if ASSIGN.match(code):
        head = code.index("<=") + 2
        rest = mutate(code[head:])
        return None if rest is None else code[:head] + rest
    order = shuf(list(range(len(OPERATORS))), len(OPERATORS))
    for index in order:
        op, new = OPERATORS[index]
        for match in re.finditer(op, code):
            depth = code[:match.start()].count("[") - code[:match.start()].count("]")
            if new in ("+", "-") and depth > 0:
                continue
            # a nonblocking assignment sits outside every parenthesis
            parens = code[:match.start()].count("(") - code[:match.start()].count(")")
            if op == r"<=(?= )" and parens == 0:
                continue
            return code[:match.start()] + new + code[match.end():]
    return None


def draw(unit, count, test, files, since=None):
    lines = candidate_lines(files, since)
    control = [line for line in lines if CONTROL.search(line[2].split("//")[0])]
    data = [line for line in lines if line not in control]
    half = count // 2
    picks = [("control", line) for line in shuf(control, len(control))]
    picks = [p for p in picks if mutate(p[1][2])][:count - half]
    more = [("datapath", line) for line in shuf(data, len(data))]
    picks += [p for p in more if mutate(p[1][2])][:half]
    if not os.path.exists(TABLE):
        with open(TABLE, "w") as handle:
            handle.write(HEADER)
    with open(TABLE) as handle:
        next_id = 1 + max([0] + [int(row.split("\t")[0]) for row in handle if row[0].isdigit()])
    with open(TABLE, "a") as handle:
        for kind, (path, number, text) in picks:
            new = mutate(text)
            if new is None:
                continue
            handle.write(f"{next_id}\t{unit}\t{path}\t{number}\t{kind}\t{text.strip()}\t"
                         f"{new.strip()}\t{test}\n")
            next_id += 1


def run_one(fields, sources):
    start = time.monotonic()
    try:
        status = run_mutant(fields, sources)
    except Exception as error:  # noqa: BLE001 -- a mutant that cannot be run fails with its reason
        status = f"not run ({type(error).__name__}: {error})"
    return status, round(time.monotonic() - start)


def source_files():
    """the files of the tree that a build reads: those git knows, or every file outside the
    build folder when the tree is no git work tree"""
    proc = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                          capture_output=True)
    if proc.returncode == 0:
        return [name for name in proc.stdout.decode().split("\0") if name and os.path.isfile(name)]
    names = []
    for root, dirs, files in os.walk("."):
        dirs[:] = [name for name in dirs if name not in ("build", ".git")]
        names += [os.path.relpath(os.path.join(root, name)) for name in files]
    return names


def copy_tree(work, sources):
    for name in sources:
        os.makedirs(os.path.join(work, os.path.dirname(name)), exist_ok=True)
        shutil.copy2(name, os.path.join(work, name))


def run_mutant(fields, sources):
    ident, unit, path, number, kind, old, new, test = fields
    work = os.path.join("build", "mutants", ident)
    shutil.rmtree(work, ignore_errors=True)
    copy_tree(work, sources)
    target = os.path.join(work, path)
    if not apply_fault(target, target, number, old, new):
        return "line gone"
    proc = subprocess.run(["timeout", "1800", "make", "--no-print-directory", "-C", work] +
                          test.split() + ["BUILD=build"], capture_output=True, text=True)
    output = proc.stdout + proc.stderr
    # some test targets keep each run's output in a log of its own in the copy's build folder
    for root, dirs, files in os.walk(os.path.join(work, "build")):
        dirs[:] = [name for name in dirs if name != "ccache"]
        for name in sorted(files):
            if name.endswith(".log"):
                with open(os.path.join(root, name), errors="replace") as handle:
                    output += handle.read()
    # the log stays beside the copy, and a killed mutant's copy and build are removed for space
    with open(work + ".log", "w") as handle:
        handle.write(output)
    # a kill needs the testbench to have run: a failed check, an assertion or the cycle watchdog
    ran = re.search(FAILED_CHECKS + r"|watchdog|Assertion failed|%Fatal|"
                    r"%Error: \S+\.sv:\d+: ", output)
    if re.search(r"%Error: Exiting due to|No rule to make", output):
        ran = None
    if proc.returncode == 0:
        return "SURVIVED"
    # a test of the row that failed its checks kills the mutant even when another test of the
    # row then ran into the wall-clock limit
    if proc.returncode == 124 and not re.search(FAILED_CHECKS, output):
        return "timeout (no kill)"
    if not ran:
        return "no build (no kill)"
    shutil.rmtree(work, ignore_errors=True)
    return "killed"


def locate(text, number, old):
    """index of the drawn line; edits above it may have moved it, so its text decides"""
    index = int(number) - 1
    if index < len(text) and text[index].strip() == old:
        return index
    matches = [i for i, line in enumerate(text) if line.strip() == old]
    return matches[0] if len(matches) == 1 else None


def apply_fault(source, copy, number, old, new):
    """writes source with the drawn line replaced to copy; False when the line is gone"""
    with open(source) as handle:
        text = handle.readlines()
    index = locate(text, number, old)
    if index is None:
        return False
    line = text[index]
    text[index] = line[:len(line) - len(line.lstrip())] + new + "\n"
    with open(copy, "w") as handle:
        handle.writelines(text)
    return True


def prove(ident, top, files, path, number, old, new):
    work = os.path.abspath(os.path.join("build", "mutants", "eqy_" + ident))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(os.path.join(work, "gate"))
    gate = []
    for name in files:
        if name == path:
            copy = os.path.join(work, "gate", os.path.basename(name))
            if not apply_fault(name, copy, number, old, new):
                return False
            gate.append(copy)
        else:
            gate.append(os.path.abspath(name))
    gold = " ".join(os.path.abspath(name) for name in files)
    with open(os.path.join(work, "mutant.eqy"), "w") as handle:
        for section, sources in (("gold", gold), ("gate", " ".join(gate))):
            handle.write(f"[{section}]\nread_slang -D SYNTHESIS {sources} --top {top}\n"
                         f"prep -top {top}\nmemory_map\n\n")
        # the sat strategy also proves partitions whose registers differ, so every partition goes
        # through smtbmc by k-induction instead
        handle.write("[strategy sby]\nuse sby\nengine smtbmc yices\ndepth 5\n")
    proc = subprocess.run(["timeout", "600", "eqy", "-f", "mutant.eqy"], cwd=work,
                          capture_output=True, text=True)
    return proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout


def write_mutant(source, copy, number, old, new):
    """the mutated file, its module renamed with a _mutant suffix to sit beside the original"""
    if not apply_fault(source, copy, number, old, new):
        return False
    with open(copy) as handle:
        text = handle.read()
    text, count = re.subn(r"^module (\w+)", r"module \1_mutant", text, count=1, flags=re.MULTILINE)
    with open(copy, "w") as handle:
        handle.write(text)
    return count == 1


def run_miter(work, job, task, path, number, old, new):
    """the sby result of one task of the miter job on the fault, or None when it cannot be set up"""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    shutil.copytree(os.path.join("dv", "formal"), os.path.join(work, "dv", "formal"))
    name = os.path.splitext(os.path.basename(path))[0] + "_mutant.sv"
    if not write_mutant(path, os.path.join(work, "dv", "formal", name), number, old, new):
        return None
    proc = subprocess.run(["timeout", "1800", "sby", "-f", job + ".sby", task],
                          cwd=os.path.join(work, "dv", "formal"), capture_output=True, text=True)
    with open(work + ".log", "w") as handle:
        handle.write(proc.stdout + proc.stderr)
    done = re.findall(r"\] DONE \(([A-Z]+)", proc.stdout)
    return done[-1] if done else None


def prove_miter(ident, job, path, number, old, new, control_old, control_new):
    """k-induction proof of the row, trusted only when the control fault fails the same miter"""
    base = os.path.join("build", "mutants", "miter_" + ident)
    with open(path) as handle:
        lines = [line.strip() for line in handle]
    if lines.count(control_old) != 1:
        return False
    control = run_miter(base + "_control", job, "outputs", path, lines.index(control_old) + 1,
                        control_old, control_new)
    if control != "FAIL":
        print(f"mutants: miter of {ident} misses its control fault ({control or 'no result'})")
        return False
    return run_miter(base, job, "prove", path, number, old, new) == "PASS"


def run(units, jobs, only=None):
    rows = []
    with open(TABLE) as handle:
        next(handle)
        for row in handle:
            fields = row.rstrip("\n").split("\t")
            if fields[1] in units and (not only or fields[0] in only):
                rows.append(fields)
    sources = source_files()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = pool.map(lambda fields: run_one(fields, sources), rows)
        results, seconds = zip(*runs) if rows else ((), ())
    results = list(results)
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for row in handle:
                if row.strip() and not row.startswith("id\t"):
                    ident, reason = row.rstrip("\n").split("\t", 1)
                    waived[ident] = reason
    equivalent = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT) as handle:
            for row in handle:
                if row[0].isdigit():
                    ident, top, files = row.rstrip("\n").split("\t")
                    equivalent[ident] = (top, files.split())
    miter = {}
    if os.path.exists(MITER):
        with open(MITER) as handle:
            for row in handle:
                if row[0].isdigit():
                    ident, job, control_old, control_new = row.rstrip("\n").split("\t")
                    miter[ident] = (job, control_old, control_new)
    failed = 0
    for index, fields in enumerate(rows):
        if results[index] == "SURVIVED" and fields[0] in equivalent:
            top, files = equivalent[fields[0]]
            if prove(fields[0], top, files, fields[2], fields[3], fields[5], fields[6]):
                results[index] = "equivalent (eqy)"
        if results[index] == "SURVIVED" and fields[0] in miter:
            job, control_old, control_new = miter[fields[0]]
            if prove_miter(fields[0], job, fields[2], fields[3], fields[5], fields[6], control_old,
                           control_new):
                results[index] = "equivalent (miter)"
    # the table allows at most two waivers
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 allowed")
        failed += 1
    for fields, status, took in zip(rows, results, seconds):
        if status not in ("killed", "equivalent (eqy)", "equivalent (miter)"):
            if fields[0] in waived:
                status = "waived: " + waived[fields[0]]
            else:
                failed += 1
        print(f"{fields[0]:>3} {fields[1]:<10} {fields[2]}:{fields[3]} {status} ({took} s)")
    print(f"mutants: {results.count('killed')} killed, "
          f"{results.count('equivalent (eqy)') + results.count('equivalent (miter)')} proved "
          f"equivalent, {failed} neither")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 0 if rows and failed == 0 else 1


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        # draw [--seed N] [--since REV] unit count test files...; --since keeps the lines added
        # or changed since that revision
        args = sys.argv[2:]
        options = {}
        while args and args[0] in ("--seed", "--since"):
            options[args[0]] = args[1]
            args = args[2:]
        if "--seed" in options:
            SEED["value"] = f"{options['--seed']}:{args[0]}"
        draw(args[0], int(args[1]), args[2], args[3:], options.get("--since"))
    elif sys.argv[1] == "run":
        # MUTANT_IDS, when set, runs those rows of the units alone
        sys.exit(run(sys.argv[2].split(), int(os.environ.get("JOBS", "4")),
                     os.environ.get("MUTANT_IDS", "").split()))
