# -----------------------------------------------------------------------------
# mutants.py
# Draws and runs one-line RTL faults
# -----------------------------------------------------------------------------
# The faults in the table are deliberate test bugs. Each is applied to a copy of
# the repository, never to the product, and run against its named test.

import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUTANT_TABLE", os.path.join(ROOT, "dv", "mutants", "table.tsv"))
UNITS = ["csr", "db", "qpc", "wqe", "key", "sched", "pbuf", "dma", "build",
         "rxp", "resp", "rel", "cqe"]
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# =============================================================================
# Operators, in the order they are tried on a line
# =============================================================================
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?=[a-z(])", ""),
]

# Declarations, loop headers and constant functions are elaboration-time code,
# where a fault gives a design that does not build rather than a wrong one.
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg|integer|localparam|parameter|"
                         r"`|module|endmodule|function|endfunction|genvar|for\s*\(|//)")
CONSTANT_FUNCTION = re.compile(r"\bfunction\s+(automatic\s+)?integer\b")
FUNCTION_END = re.compile(r"\bendfunction\b")
ELABORATION_NAME = re.compile(r"\bclog2\b")
CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|count|credit|full|empty|==|!=")


def fail(message):
    sys.stderr.write(f"mutants: {message}\n")
    sys.exit(1)


def read_table():
    if not os.path.exists(TABLE):
        fail(f"{TABLE} is missing")
    rows = []
    with open(TABLE) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if header != COLUMNS:
            fail("table header does not match")
        for number, text in enumerate(handle, start=2):
            if text.startswith("#") or not text.strip():
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != len(COLUMNS):
                fail(f"table line {number} has {len(cells)} cells")
            rows.append(dict(zip(COLUMNS, cells)))
    return rows


# =============================================================================
# Draw
# =============================================================================
def candidates(unit):
    lines = []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".v"):
            continue
        path = os.path.join("rtl", unit, name)
        with open(os.path.join(ROOT, path)) as handle:
            in_constant_function = False
            for number, text in enumerate(handle, start=1):
                # The line is kept as it stands, line end included, so an operator
                # at its end still has the white space its pattern asks for. The
                # fault is chosen on this same text when the row is written.
                code = text.split("//")[0]
                if CONSTANT_FUNCTION.search(code):
                    in_constant_function = True
                if in_constant_function and FUNCTION_END.search(code):
                    in_constant_function = False
                    continue
                if (in_constant_function or DECLARATION.match(code) or ELABORATION_NAME.search(code)
                        or not code.strip()):
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        lines.append((path, number, kind, code))
                        break
    return lines


def shuffled(items, count):
    if not items:
        return []
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = subprocess.run(["sh", "-c", "yes dulnain-rnic | head -c 1048576"],
                            capture_output=True, check=True).stdout
    source_path = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source_path), exist_ok=True)
    with open(source_path, "wb") as handle:
        handle.write(source)
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source", source_path],
                            input=listing, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in picked.stdout.split()]


def draw(total):
    rows = read_table() if os.path.exists(TABLE) else []
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "data": []}
    for unit in UNITS:
        if not os.path.isdir(os.path.join(ROOT, "rtl", unit)):
            continue
        for path, number, kind, code in candidates(unit):
            if (path, str(number)) not in taken:
                pool[kind].append((unit, path, number, kind, code))
    picks = shuffled(pool["control"], total // 2) + shuffled(pool["data"], total - total // 2)
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    with open(TABLE, "a" if rows else "w") as handle:
        if not rows:
            handle.write("\t".join(COLUMNS) + "\n")
        for unit, path, number, kind, code in picks:
            fault = None
            for pattern, replacement in OPERATORS:
                match = re.search(pattern, code)
                if match:
                    fault = (code.strip(), (code[:match.start()] + replacement + code[match.end():]).strip())
                    break
            if fault is None:
                fail(f"{path}:{number} matches no operator")
            old, new = fault
            handle.write("\t".join([f"M{next_id:02d}", unit, path, str(number), kind,
                                    old, new, unit]) + "\n")
            next_id += 1


# =============================================================================
# Run
# =============================================================================
def apply(row, copy_root):
    path = os.path.join(copy_root, row["file"])
    if not os.path.exists(path):
        return "line gone"
    with open(path) as handle:
        lines = handle.readlines()

    # The line may have moved since the draw; take the nearest exact match.
    matches = [number for number, text in enumerate(lines)
               if text.split("//")[0].strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda number: abs(number + 1 - int(row["line"])))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def top_level_only(folder, names):
    # Only the repository's own build and .git folders stay out of a copy.
    if os.path.abspath(folder) != ROOT:
        return []
    return [name for name in names if name in ("build", ".git")]


def run_one(row, make_command):
    copy_root = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(copy_root, ignore_errors=True)
    shutil.copytree(ROOT, copy_root, ignore=top_level_only)
    problem = apply(row, copy_root)
    if problem:
        return row, "GONE", problem
    result = subprocess.run(make_command + ["-C", copy_root, "JOBS=1", "mutant-test",
                                            f"NAME={row['test']}"],
                            capture_output=True, text=True)
    log = os.path.join(ROOT, "build", "mutants", f"{row['id']}.log")
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    shutil.rmtree(copy_root, ignore_errors=True)
    if "mutant-build-error" in result.stdout:
        return row, "NO BUILD", log

    # A wall-clock time-out is no kill; the testbench's cycle watchdog is.
    if "timed out" in result.stdout:
        return row, "TIMED OUT", log
    return row, ("killed" if result.returncode != 0 else "SURVIVED"), log


def run(units, make_command):
    rows = read_table()
    selected = [row for row in rows if row["unit"] in units]
    if not selected:
        fail("no mutant selected")
    workers = max(1, int(os.environ.get("JOBS", os.cpu_count() or 1)))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, make_command), selected))
    failures = []
    for row, verdict, detail in outcomes:
        # A survivor with a proof folder is equivalent; make mutants-eqy runs the proof.
        if verdict == "SURVIVED" and os.path.isdir(os.path.join(ROOT, "dv", "mutants", "eqy", row["id"])):
            verdict = "equivalent"
        print(f"{row['id']} {row['unit']:6} {row['test']:12} {verdict}")
        if verdict not in ("killed", "equivalent"):
            failures.append(f"{row['id']} {verdict}: {detail}")
    print(f"{len(selected) - len(failures)} killed or equivalent, {len(failures)} not")
    for line in failures:
        print(line)
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]))
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:], [os.environ.get("MAKE", "make"), "--no-print-directory"]))
    else:
        fail("usage: mutants.py draw COUNT | run UNIT ...")
