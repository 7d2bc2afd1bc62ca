# -----------------------------------------------------------------------------
# mutate.py
# Writes one table row's mutated file for a proof
# -----------------------------------------------------------------------------
# The row's file is copied under OUTPUT at its repository path and changed
# there in the same way as a mutant run changes its copy of the repository.

import os
import shutil
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import mutants  # noqa: E402


def main():
    if len(sys.argv) != 3:
        mutants.fail("usage: mutate.py ID OUTPUT")
    name, output = sys.argv[1], sys.argv[2]
    rows = [row for row in mutants.read_table() if row["id"] == name]
    if not rows:
        mutants.fail(f"{name} is not in the table")
    row = rows[0]

    source = os.path.join(mutants.ROOT, row["file"])
    target = os.path.join(output, row["file"])
    if not os.path.exists(source):
        mutants.fail(f"{name}: {row['file']} is missing")
    os.makedirs(os.path.dirname(target), exist_ok=True)
    shutil.copyfile(source, target)

    problem = mutants.apply(row, output)
    if problem:
        mutants.fail(f"{name}: {problem}")
    print(f"{name}: {row['file']} line {row['line']}: {row['new']}")


if __name__ == "__main__":
    main()
