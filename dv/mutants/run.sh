#!/usr/bin/env bash
# Apply each deliberate test bug of table.tsv to a copy of the tree and run its test
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
enabled=$root/dv/mutants/enabled
work=${BUILD_DIR:-$root/build}/mutants
parallel=${MUTANT_JOBS:-4}
[ -f "$table" ] || { echo "missing $table"; exit 1; }
[ -f "$enabled" ] || { echo "missing $enabled"; exit 1; }
mkdir -p "$work"
rm -f "$work"/*.result

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id folder run
  rm -rf "$copy"; mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new" >"$copy/apply.log" 2>&1; then
    echo "$id LINE-GONE $file:$line" >"$work/$id.result"; return
  fi
  # test is dv-relative: unit/<name> or top/<name>, optionally /<run>
  folder=$(echo "$test" | cut -d/ -f1-2)
  run=$(echo "$test" | cut -s -d/ -f3)
  if [ -n "$run" ]; then
    grep -E "^$run[[:space:]]" "$root/dv/$folder/runs" >"$copy/dv/$folder/runs"
  fi
  rm -f "$copy/dv/known_failures"
  if (cd "$copy" && JOBS=2 BUILD_PARALLEL=1 BUILD_DIR="$copy/build" RUN_TIMEOUT=600 \
      dv/run_tests.sh "dv/$folder") >"$copy/result.log" 2>&1; then
    echo "$id SURVIVED $file:$line ($test)" >"$work/$id.result"
  elif grep -q "^BUILD FAILED" "$copy/result.log"; then
    echo "$id NO-BUILD $file:$line" >"$work/$id.result"
  else
    echo "$id KILLED $file:$line ($test) by $(grep -m1 -oE '^FAIL [^ ]+' "$copy/result.log" | cut -d' ' -f2)" \
        >"$work/$id.result"
  fi
}

# Rows whose test folder is enabled, one job each
jobs=()
while IFS=$'\t' read -r id file line class old new test; do
  case "$id" in ""|\#*) continue ;; esac
  folder=$(echo "$test" | cut -d/ -f1-2)
  # MUTANT_IDS narrows a run to some rows while a test is being written
  if [ -n "${MUTANT_IDS:-}" ] && ! echo " $MUTANT_IDS " | grep -q " $id "; then
    continue
  fi
  if grep -qx "$folder" <(sed 's/[[:space:]]*#.*//' "$enabled"); then
    jobs+=("$id")
  fi
done <"$table"
[ ${#jobs[@]} -gt 0 ] || { echo "no mutant is enabled"; exit 1; }

running=0
while IFS=$'\t' read -r id file line class old new test; do
  case "$id" in ""|\#*) continue ;; esac
  printf '%s\n' "${jobs[@]}" | grep -qx "$id" || continue
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
  running=$((running + 1))
  if [ $running -ge "$parallel" ]; then
    wait -n; running=$((running - 1))
  fi
done <"$table"
wait

cat "$work"/*.result | sort | tee "$work/summary.txt"
[ "$(wc -l <"$work/summary.txt")" -eq ${#jobs[@]} ] || { echo "mutants: results missing"; exit 1; }
killed=$(grep -c ' KILLED ' "$work/summary.txt")
waived=0; other=0
while read -r id verdict rest; do
  [ "$verdict" = KILLED ] && continue
  if [ "$verdict" = SURVIVED ] && grep -q "^$id[[:space:]]" "$root/dv/mutants/waived" 2>/dev/null; then
    waived=$((waived + 1))
  else
    other=$((other + 1))
  fi
done <"$work/summary.txt"
# A build error or a lost line is no kill: such a row must leave the table
echo "mutants: $killed killed, $waived waived, $other neither, of ${#jobs[@]} enabled"
echo "$((killed + waived)) passed, $other failed"
[ "$other" -eq 0 ] && [ "$waived" -le 2 ]
