#!/usr/bin/env python3
"""Print the self-test logs and total their final counts."""

import re
import sys

passed = failed = 0
for path in sys.argv[1:]:
    try:
        text = open(path).read()
    except OSError:
        text = ""
    sys.stdout.write(text)
    found = re.findall(r"^[^\n]*: (\d+) (?:checks )?passed, (\d+) failed\s*$", text, re.M)
    if found:
        passed += int(found[-1][0])
        failed += int(found[-1][1])
    else:
        print("%s: no result line" % path)
        failed += 1
print("model self-test: %d passed, %d failed" % (passed, failed))
sys.exit(1 if failed else 0)
