#!/usr/bin/env bash
# Apply each enabled row of table.tsv to a copy of the tree and run its test, side by side
exec python3 "$(dirname "$0")/../run_tests.py" --mutants "$@"
