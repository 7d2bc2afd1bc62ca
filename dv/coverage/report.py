# -----------------------------------------------------------------------------
# report.py
# Line, branch and cover point report of merged coverage
# -----------------------------------------------------------------------------
import fnmatch
import glob
import re
import sys
from collections import defaultdict

# =============================================================================
# Arguments
# =============================================================================
# report.py DATA EXCLUSIONS LINE_GOAL BRANCH_GOAL SOURCE_LIST...
# A source list is the list of files that one build of a passing run read.
data_path, exclusions_path = sys.argv[1], sys.argv[2]
line_goal, branch_goal = float(sys.argv[3]), float(sys.argv[4])
rtl_files = sorted(glob.glob("rtl/**/*.v", recursive=True))
built_files = set()
for list_path in sys.argv[5:]:
    with open(list_path) as handle:
        built_files.update(re.findall(r'"(rtl/[^"]+)"', handle.read()))
faults = []

# =============================================================================
# Exclusions
# =============================================================================
# Each line: PATH[:FIRST[-LAST]] or PATH:FUNCTION, followed by its reason
exclusions = []
with open(exclusions_path) as handle:
    for number, text in enumerate(handle, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        match = re.fullmatch(r"([^:]+)(?::(?:(\d+)(?:-(\d+))?|([A-Za-z_]\w*)))?", fields[0])
        if len(fields) < 2 or not match:
            faults.append(f"{exclusions_path}:{number}: needs a path and a reason")
            continue
        first = int(match[2]) if match[2] else 0
        last = int(match[3]) if match[3] else (first if match[2] else 1 << 30)
        exclusions.append([match[1], first, last, 0, number, match[4]])

function_spans = {}


def function_span(path, name):
    # Lines from the function's header to its endfunction
    if (path, name) not in function_spans:
        function_spans[(path, name)] = None
        try:
            source = open(path).read().splitlines()
        except OSError:
            return None
        for index, text in enumerate(source):
            if re.match(rf"\s*function\b.*\b{name}\s*[;(]", text):
                end = next(i for i in range(index, len(source)) if "endfunction" in source[i])
                function_spans[(path, name)] = (index + 1, end + 1)
                break
    return function_spans[(path, name)]


def excluded(path, line):
    for rule in exclusions:
        if not fnmatch.fnmatch(path, rule[0]):
            continue
        span = function_span(path, rule[5]) if rule[5] else (rule[1], rule[2])
        if span and span[0] <= line <= span[1]:
            rule[3] += 1
            return True
    return False


# =============================================================================
# Coverage points
# =============================================================================
# Points of one file and line are merged over instances.
BRANCH_ARMS = {"if", "else", "elsif", "case"}
lines = defaultdict(int)
branches = defaultdict(int)
covers = defaultdict(int)

with open(data_path) as handle:
    for text in handle:
        if not text.startswith("C '"):
            if text.strip() and not text.startswith("#"):
                faults.append(f"{data_path}: unparsed line {text.strip()[:60]}")
            continue
        body, count = text.rsplit("'", 1)
        fields = dict(
            item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item
        )
        count = int(count)
        path, line, kind = fields.get("f", ""), int(fields.get("l", 0)), fields.get("t")
        if kind in ("user", "covergroup"):
            name = fields.get("o") if kind == "user" else fields.get("h")
            if not excluded(path, line):
                covers[(path, line, name)] += count
            continue
        if not path.startswith("rtl/") or excluded(path, line):
            continue
        if kind == "line":
            span = fields.get("S", str(line))
            for part in span.split(","):
                low, _, high = part.partition("-")
                for source_line in range(int(low), int(high or low) + 1):
                    lines[(path, source_line)] += count
        if kind == "branch" or (kind == "line" and fields.get("o") in BRANCH_ARMS):
            branches[(path, line, fields.get("n"), fields.get("o"))] += count

for rule in exclusions:
    if rule[3] == 0:
        faults.append(f"{exclusions_path}:{rule[4]}: {rule[0]}{':' + rule[5] if rule[5] else ''} excludes no point")

# =============================================================================
# Per unit
# =============================================================================
def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


totals = defaultdict(lambda: [0, 0, 0, 0])
for (path, _), count in lines.items():
    totals[unit_of(path)][0] += 1
    totals[unit_of(path)][1] += count > 0
for (path, *_), count in branches.items():
    totals[unit_of(path)][2] += 1
    totals[unit_of(path)][3] += count > 0


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


print(f"{'Unit':<10} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
overall = [0, 0, 0, 0]
for unit in sorted(totals):
    lines_total, lines_hit, branches_total, branches_hit = totals[unit]
    overall = [a + b for a, b in zip(overall, totals[unit])]
    print(f"{unit:<10} {lines_hit:>6}/{lines_total:<6} {percent(lines_hit, lines_total):>6.1f}"
          f" {branches_hit:>6}/{branches_total:<6} {percent(branches_hit, branches_total):>6.1f}")
line_percent = percent(overall[1], overall[0])
branch_percent = percent(overall[3], overall[2])
print(f"{'overall':<10} {overall[1]:>6}/{overall[0]:<6} {line_percent:>6.1f}"
      f" {overall[3]:>6}/{overall[2]:<6} {branch_percent:>6.1f}")

# =============================================================================
# Cover points
# =============================================================================
print()
print(f"Cover points: {sum(1 for c in covers.values() if c)} of {len(covers)} hit")
for (path, line, name), count in sorted(covers.items()):
    print(f"  {count:>8}  {path}:{line} {name}")
    if count == 0:
        faults.append(f"cover point {name} ({path}:{line}) never hit")
if not covers:
    faults.append("no cover point in the data")

# =============================================================================
# Verdict
# =============================================================================
for path in rtl_files:
    if path not in built_files and not excluded(path, 0):
        faults.append(f"{path} not measured: no passing run builds it")
if overall[0] == 0 or line_percent < line_goal:
    faults.append(f"lines {line_percent:.1f}% under {line_goal:g}%")
if overall[2] == 0 or branch_percent < branch_goal:
    faults.append(f"branches {branch_percent:.1f}% under {branch_goal:g}%")

print()
for fault in faults:
    print(f"coverage: {fault}")
print("coverage: FAIL" if faults else "coverage: PASS")
sys.exit(1 if faults else 0)
