# -----------------------------------------------------------------------------
# known_issues.py
# Lists the known failures of the known-issues tables
# -----------------------------------------------------------------------------
# Prints one line for each test and expected failure text, the two separated
# by a tab.

import io
import re
import sys

from docutils import nodes
from docutils.core import publish_doctree

TEST_COLUMN = "Test"
FAILURE_COLUMN = "Failure"
NAME_PATTERN = re.compile(r"[A-Za-z0-9_.-]+")
SEPARATOR_PATTERN = re.compile(r"[\s,]*")


def fail(message):
    sys.stderr.write(f"known_issues: error: {message}\n")
    sys.exit(2)


def line_of(node):
    for part in node.findall():
        if part.line:
            return part.line
    return "?"


def row_entries(row):
    entries = [child for child in row.children if isinstance(child, nodes.entry)]
    for entry in entries:
        if entry.get("morecols") or entry.get("morerows"):
            fail(f"line {line_of(row)}: a spanned cell cannot be read")
    return entries


def cell_names(entry, where):
    names = []
    for paragraph in entry.children:
        if isinstance(paragraph, nodes.system_message) and paragraph["level"] < 2:
            continue
        if not isinstance(paragraph, nodes.paragraph):
            fail(f"{where}: the {TEST_COLUMN} cell holds more than test names")
        for part in paragraph.children:
            if isinstance(part, nodes.literal) and NAME_PATTERN.fullmatch(part.astext()):
                names.append(part.astext())
            elif isinstance(part, nodes.Text) and SEPARATOR_PATTERN.fullmatch(part.astext()):
                continue
            else:
                fail(f"{where}: cannot read '{paragraph.astext()}' as ``test-name`` items")
    return names


def cell_texts(entry, where):
    texts = []
    for paragraph in entry.children:
        if isinstance(paragraph, nodes.system_message) and paragraph["level"] < 2:
            continue
        if not isinstance(paragraph, nodes.paragraph):
            fail(f"{where}: the {FAILURE_COLUMN} cell holds more than failure texts")
        for part in paragraph.children:
            if isinstance(part, nodes.literal):
                text = part.astext()
                if not text.strip() or "\n" in text or "\t" in text:
                    fail(f"{where}: the failure text '{text}' must be one line without tabs")
                texts.append(text)
            elif isinstance(part, nodes.Text) and SEPARATOR_PATTERN.fullmatch(part.astext()):
                continue
            else:
                fail(f"{where}: cannot read '{paragraph.astext()}' as ``failure text`` items")
    return texts


def table_names(table):
    groups = list(table.findall(nodes.tgroup))
    if len(groups) != 1:
        fail(f"line {line_of(table)}: a table must have exactly one group")
    heads = list(groups[0].findall(nodes.thead))
    if not heads:
        return []

    header = [entry.astext().strip() for entry in row_entries(heads[0].children[0])]
    for title in (TEST_COLUMN, FAILURE_COLUMN):
        if header.count(title) > 1:
            fail(f"line {line_of(table)}: the column {title} appears twice")
    if TEST_COLUMN not in header:
        return []
    if FAILURE_COLUMN not in header:
        fail(f"line {line_of(table)}: a table with a {TEST_COLUMN} column needs a {FAILURE_COLUMN} column")
    column = header.index(TEST_COLUMN)
    failure_column = header.index(FAILURE_COLUMN)

    failures = []
    for body in groups[0].findall(nodes.tbody):
        for row in body.children:
            where = f"line {line_of(row)}"
            entries = row_entries(row)
            if len(entries) != len(header):
                fail(f"{where}: {len(entries)} cells for {len(header)} columns")
            names = cell_names(entries[column], where)
            texts = cell_texts(entries[failure_column], where)
            if names and not texts:
                fail(f"{where}: no failure text for {' '.join(names)}")
            failures += [(name, text) for name in names for text in texts]
    return failures


def main():
    if len(sys.argv) < 2:
        fail("usage: known_issues.py FILE.rst [TEST ...]")
    path = sys.argv[1]
    listed_tests = set(sys.argv[2:])

    try:
        with open(path, encoding="utf-8") as source:
            text = source.read()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")

    messages = io.StringIO()
    document = publish_doctree(
        text,
        source_path=path,
        settings_overrides={
            "report_level": 2,
            "halt_level": 5,
            "warning_stream": messages,
            "file_insertion_enabled": False,
            "raw_enabled": False,
        },
    )
    if messages.getvalue():
        fail(f"{path} does not parse cleanly:\n{messages.getvalue().rstrip()}")

    failures = []
    for table in document.findall(nodes.table):
        failures += table_names(table)

    unknown = sorted({name for name, _ in failures} - listed_tests)
    if unknown:
        fail(f"{path} names tests that are not in the test list: {' '.join(unknown)}")

    for name, text in sorted(set(failures)):
        print(f"{name}\t{text}")


if __name__ == "__main__":
    main()
