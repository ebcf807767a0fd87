#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""Draw mutant lines once with shuf, or run the drawn table and the planted faults.

  mutants.py draw UNIT CONTROL DATA              append rows for UNIT to the table
  mutants.py check [--update]                    find each row's line, renumber moved rows
  mutants.py run [--build-root DIR] [ID ...]     apply each row to a copy and run its test
  mutants.py report BUILD_ROOT [ID ...]          print the results that runs left there
"""
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
PLANTED = os.path.join(ROOT, "dv", "mutants", "planted.tsv")
SEED = os.path.join(ROOT, "dv", "mutants", "seed.txt")
EQUIVALENT_FILE = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
SURVIVOR_FILE = os.path.join(ROOT, "dv", "mutants", "survivors.txt")
HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of\n"
          "# the RTL, never to the product. Columns: id, class, file, line, test,\n"
          "# old text, new text.\n")

# fixed operator list, first match on the line wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|pending|ack|req|full|empty)\b|_valid|_ready|state_")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s*\[|reg\s*\[|integer|module|end|genvar)")
AVOID = re.compile(r"\bfor \(|if \(!rst_n\)")


def read_rows(path):
    # tab-separated rows, comment and blank lines skipped
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def all_rows():
    # the drawn table, then the planted faults
    return read_rows(TABLE) + read_rows(PLANTED)


def is_planted(ident):
    return ident.startswith("P")


EQUIVALENT = {ident: command for ident, _reason, command in read_rows(EQUIVALENT_FILE)}


# survivors written down with a reason: waived (at most two) or known
SURVIVORS = {ident: (status.upper(), reason)
             for ident, status, reason in read_rows(SURVIVOR_FILE)}


# Rows whose fault was carried by hand to the line that now loads its
# register, because the drawn line left the RTL
CARRIED = ("M21",)


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def candidates(unit):
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not re.fullmatch(r"ut_%s(_\w+)?\.v" % unit, name):
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                code = text.split("//")[0]
                if SKIP.match(code) or AVOID.search(code) or mutate(code) is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((kind, path, number, code.rstrip()))
    return rows


def shuf(lines, count):
    if not lines:
        return []
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + SEED],
                            input="\n".join(lines) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(unit, control, data):
    rows = read_rows(TABLE)
    taken = {(row[2], row[3]) for row in rows}
    pool = [c for c in candidates(unit) if (c[1], str(c[2])) not in taken]
    picks = []
    for kind, share in (("control", control), ("data", data)):
        keyed = ["%s:%d" % (c[1], c[2]) for c in pool if c[0] == kind]
        picks += shuf(keyed, share)
    lookup = {"%s:%d" % (c[1], c[2]): c for c in pool}
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    with open(TABLE, "a") as handle:
        if handle.tell() == 0:
            handle.write(HEADER)
        for key in picks:
            kind, path, number, code = lookup[key]
            handle.write("\t".join(["M%02d" % next_id, kind, path, str(number), "test-" + unit,
                                    code.strip(), mutate(code).strip()]) + "\n")
            next_id += 1


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    shutil.copytree(os.path.join(ROOT, "sw"), os.path.join(work, "sw"))
    shutil.copytree(os.path.join(ROOT, "dv"), os.path.join(work, "dv"),
                    ignore=shutil.ignore_patterns("mutants", "__pycache__"))
    shutil.copy(os.path.join(ROOT, "Makefile"), work)


def run_one(row, build_root):
    ident, kind, path, number, test, old, new = row
    work = os.path.join(ROOT, build_root, "mutants", ident)
    copy_tree(work)
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.readlines()

    # a line that moved is found again by its text, the nearest occurrence
    index = int(number) - 1
    if index >= len(lines) or old not in lines[index]:
        matches = [i for i, text in enumerate(lines) if old in text]
        if not matches:
            return "FAIL mutant-%s line gone (%s:%s)" % (ident, path, number)
        index = min(matches, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    if ident in EQUIVALENT:
        # Proved equivalent: the recorded command reruns the proof on this copy.
        # Each of its processes is limited in CPU seconds, as the CI proofs are,
        # and a proof stopped by the limit fails.
        limit = int(os.environ.get("MUTANT_PROOF_CPU", "1200"))
        proof = subprocess.run(["bash", "-c", "ulimit -t %d && %s" % (limit, EQUIVALENT[ident])],
                               cwd=work, capture_output=True, text=True)
        with open(os.path.join(ROOT, build_root, "mutants", ident + ".proof.log"), "w") as log:
            log.write(proof.stdout + proof.stderr)
        if proof.returncode == 0:
            shutil.rmtree(work, ignore_errors=True)
            return "PASS mutant-%s proved equivalent" % ident
        return "FAIL mutant-%s equivalence proof failed (exit %d)" % (ident, proof.returncode)

    # a test named test-UNIT-spread runs the spread build of the bench
    unit = test[len("test-"):]
    variant = "quote"
    if unit.endswith("-spread"):
        unit, variant = unit[:-len("-spread")], "spread"
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, build_root, "ccache"))
    bench = "build/unit/%s/%s/Vtb_%s" % (variant, unit, unit)
    # The bench is built with the options of the main bench, so that the
    # objects of every unchanged module come from the object cache.
    build = subprocess.run(["make", "-s", "BUILD_ROOT=build", "VARIANT=" + variant, bench],
                           cwd=work, env=env, capture_output=True, text=True)
    if build.returncode != 0:
        return "FAIL mutant-%s does not build, not a kill" % ident
    # A bench that counts its errors ends at the first one here, because one
    # error already kills the mutant.
    try:
        result = subprocess.run([os.path.join(work, bench), "+verilator+rand+reset+2",
                                 "+verilator+seed+1", "+stop_on_error"],
                                cwd=work, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return "FAIL mutant-%s timed out in %s, not a kill" % (ident, test)
    if result.returncode == 0 and ("PASS tb_" + unit) in result.stdout:
        if is_planted(ident):
            return "FAIL mutant-%s planted fault survived %s (%s:%s)" % (ident, test, path, number)
        if ident in SURVIVORS:
            status, reason = SURVIVORS[ident]
            return "%s mutant-%s survived %s: %s" % (status, ident, test, reason)
        return "FAIL mutant-%s survived %s (%s:%s)" % (ident, test, path, number)
    shutil.rmtree(work, ignore_errors=True)
    return "PASS mutant-%s killed by %s" % (ident, test)


def locate(row):
    # the row's line, else the nearest line holding its text
    ident, kind, path, number, test, old, new = row
    try:
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.readlines()
    except OSError:
        return None, 0
    index = int(number) - 1
    matches = [i for i, text in enumerate(lines) if old in text]
    if index < len(lines) and old in lines[index]:
        return index + 1, len(matches)
    if not matches:
        return None, 0
    return min(matches, key=lambda i: abs(i - index)) + 1, len(matches)


def check(update):
    rows = all_rows()
    problems = []
    moved = {}
    idents = [row[0] for row in rows]
    for ident in set(idents):
        if idents.count(ident) > 1:
            problems.append("%s appears %d times" % (ident, idents.count(ident)))
    units = set(re.findall(r"^UNITS := (.*)$", open(os.path.join(ROOT, "Makefile")).read(),
                           re.M)[0].split())
    for row in rows:
        if len(row) != 7:
            problems.append("%s has %d columns, not 7" % (row[0], len(row)))
            continue
        ident, kind, path, number, test, old, new = row
        if is_planted(ident) != (row in read_rows(PLANTED)):
            problems.append("%s: ids starting with P belong to the planted table only" % ident)
        if old == new or (mutate(old) is None and ident not in CARRIED and not is_planted(ident)):
            problems.append("%s changes nothing or matches no operator" % ident)
        if test[len("test-"):].replace("-spread", "") not in units:
            problems.append("%s names no unit bench: %s" % (ident, test))
        line, count = locate(row)
        if line is None:
            problems.append("%s line gone (%s:%s)" % (ident, path, number))
        elif line != int(number):
            moved[ident] = line
            print("%s moved from %s:%s to line %d" % (ident, path, number, line))
        if count > 1:
            print("%s text stands on %d lines of %s, line %s is used" % (ident, count, path, line))
    for name, table in (("equivalent", EQUIVALENT), ("survivor", SURVIVORS)):
        for ident in table:
            if ident not in idents:
                problems.append("%s row %s is not in the table" % (name, ident))
    waived = [ident for ident, (status, _reason) in SURVIVORS.items() if status == "WAIVED"]
    if len(waived) > 2:
        problems.append("%d waived survivors, at most 2 allowed" % len(waived))

    if update and moved:
        for table in (TABLE, PLANTED):
            with open(table) as handle:
                text = handle.readlines()
            with open(table, "w") as handle:
                for line in text:
                    fields = line.rstrip("\n").split("\t")
                    if not line.startswith("#") and fields[0] in moved:
                        fields[3] = str(moved[fields[0]])
                        line = "\t".join(fields) + "\n"
                    handle.write(line)
        print("renumbered %d rows" % len(moved))
    for problem in problems:
        print("FAIL mutants-check: %s" % problem)
    if not problems:
        print("PASS mutants-check: %d rows" % len(rows))
    return not problems


def result_path(build_root, ident):
    return os.path.join(ROOT, build_root, "mutants", ident + ".result")


def run(ids, build_root):
    from concurrent.futures import ThreadPoolExecutor
    rows = [row for row in all_rows() if not ids or row[0] in ids]
    os.makedirs(os.path.join(ROOT, build_root, "mutants"), exist_ok=True)

    def one(row):
        line = run_one(row, build_root)
        with open(result_path(build_root, row[0]), "w") as handle:
            handle.write(line + "\n")
        return line

    jobs = int(os.environ.get("MUTANT_JOBS", "1"))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(one, rows))
    for line in results:
        print(line, flush=True)
    return verdict(results)


def verdict(results):
    planted = [line for line in results if re.match(r"\S+ mutant-P", line)]
    results = [line for line in results if line not in planted]
    planted_killed = sum(1 for line in planted if " killed by " in line)
    if planted:
        print("planted faults: %d rows, %d killed, %d failed"
              % (len(planted), planted_killed, len(planted) - planted_killed))
    waived = sum(1 for line in results if line.startswith("WAIVED"))
    known = sum(1 for line in results if line.startswith("KNOWN"))
    killed = sum(1 for line in results if " killed by " in line)
    proved = sum(1 for line in results if line.endswith("proved equivalent"))
    print("mutants: %d rows, %d killed, %d proved equivalent, %d waived, %d known survivors, %d failed"
          % (len(results), killed, proved, waived, known, len(results) - killed - proved - waived - known))
    if waived > 2:
        print("FAIL mutants: %d waived survivors, at most 2 allowed" % waived)
    return (waived <= 2 and planted_killed == len(planted) and
            all(line.split()[0] in ("PASS", "WAIVED", "KNOWN") for line in results))


def report(build_root, ids):
    # one line per mutant, from the results that the make jobs wrote
    results = []
    for ident in ids or [row[0] for row in all_rows()]:
        try:
            with open(result_path(build_root, ident)) as handle:
                results.append(handle.read().strip())
        except OSError:
            results.append("FAIL mutant-%s no result" % ident)
    for line in results:
        print(line, flush=True)
    return verdict(results)


if __name__ == "__main__":
    arguments = sys.argv[2:]
    build_root = "build"
    if arguments[:1] == ["--build-root"]:
        build_root, arguments = arguments[1], arguments[2:]
    if len(sys.argv) == 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), int(sys.argv[4]))
    elif len(sys.argv) in (2, 3) and sys.argv[1] == "check":
        sys.exit(0 if check(arguments == ["--update"]) else 1)
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(0 if run(arguments, build_root) else 1)
    elif len(sys.argv) >= 3 and sys.argv[1] == "report":
        sys.exit(0 if report(sys.argv[2], arguments[1:]) else 1)
    else:
        print(__doc__)
        sys.exit(2)
