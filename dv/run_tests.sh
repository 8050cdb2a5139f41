#!/usr/bin/env bash
# Build and run testbench folders. Each folder holds files.f (top module tb_<folder>) and runs,
# and may hold post and runs.<build>, whose runs are named <folder>.<build>/<run> in the output
# and in dv/known_failures. The pool and the build settings are in dv/run_tests.py.
exec python3 "$(dirname "$0")/run_tests.py" "$@"
