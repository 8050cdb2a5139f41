#!/usr/bin/env bash
# Apply each deliberate test bug of table.tsv to a copy of the tree and run its test
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
enabled=$root/dv/mutants/enabled
work=${BUILD_DIR:-$root/build}/mutants
parallel=${MUTANT_JOBS:-4}
mkdir -p "$work"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"; mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1].strip() != old:
    sys.exit(1)
indent = lines[line - 1][:len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id LINE-GONE $file:$line"; return
  fi
  # test is dv-relative: unit/<name> or top/<name>, optionally /<run>
  local folder run
  folder=$(echo "$test" | cut -d/ -f1-2)
  run=$(echo "$test" | cut -s -d/ -f3)
  if [ -n "$run" ]; then
    grep -E "^$run[[:space:]]" "$root/dv/$folder/runs" >"$copy/dv/$folder/runs"
  fi
  rm -f "$copy/dv/known_failures"
  if (cd "$copy" && JOBS=2 BUILD_DIR="$copy/build" RUN_TIMEOUT=600 dv/run_tests.sh "dv/$folder") >"$copy/result.log" 2>&1; then
    echo "$id SURVIVED $file:$line ($test)"
  elif grep -q "^BUILD FAILED" "$copy/result.log"; then
    echo "$id NO-BUILD $file:$line"
  else
    echo "$id KILLED $file:$line ($test)"
  fi
}
export -f run_one
export root work

[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$enabled" ] || { echo "missing $enabled"; exit 1; }
grep -v '^#' "$table" | while IFS=$'\t' read -r id file line class old new test; do
  folder=$(echo "$test" | cut -d/ -f1-2)
  grep -qx "$folder" <(sed 's/[[:space:]]*#.*//' "$enabled") || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _ | sort | tee "$work/summary.txt"

# A build error or a lost line is no kill: such a row must leave the table
killed=$(grep -c ' KILLED ' "$work/summary.txt")
other=$(grep -vc ' KILLED ' "$work/summary.txt")
echo "mutants: $killed killed, $other not killed"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
