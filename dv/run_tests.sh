#!/usr/bin/env bash
# Build and run testbench folders; each holds files.f (top module tb_<folder>) and runs
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build}
jobs=${JOBS:-$(nproc)}
parallel=${BUILD_PARALLEL:-4}
[ "$#" -lt "$parallel" ] && parallel=$#
[ "$parallel" -ge 1 ] || parallel=1
known=$root/dv/known_failures
passed=0; failed=0; known_failed=0
failures=()

is_known() { [ -f "$known" ] && grep -qx "$1" <(sed 's/[[:space:]]*#.*//' "$known"); }

# gcc needs minutes at -O1 or above for the large evaluation functions that Verilator writes,
# while every run is short, so the testbenches are compiled at -O0
build_one() {
  local dir=$1 name out
  name=$(basename "$dir")
  out=$build/$name
  mkdir -p "$out"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "$(( jobs / parallel > 0 ? jobs / parallel : 1 ))" \
      +incdir+"$root"/rtl +incdir+"$root"/dv/model -f "$root/$dir/files.f" --top-module "tb_$name" \
      -CFLAGS "-O0 -I$root/dv/model" -Mdir "$out/obj" -o "$out/sim" >"$out/build.log" 2>&1
  echo $? >"$out/build.rc"
}
export -f build_one
export root build jobs parallel

# Builds run side by side, runs one after another
printf '%s\n' "$@" | (cd "$root" && xargs -P "$parallel" -I{} bash -c 'build_one "$@"' _ {})

for dir in "$@"; do
  name=$(basename "$dir")
  out=$build/$name
  if [ "$(cat "$out/build.rc" 2>/dev/null)" != 0 ]; then
    echo "BUILD FAILED $name (see $out/build.log)"
    tail -n 20 "$out/build.log"
    failed=$((failed + 1)); failures+=("$name:build")
    continue
  fi
  while read -r run seed args; do
    case "$run" in ""|\#*) continue ;; esac
    log=$out/$run.log
    start=$(date +%s)
    # shellcheck disable=SC2086
    (cd "$root" && timeout "${RUN_TIMEOUT:-900}" "$out/sim" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" +seed="$seed" $args) >"$log" 2>&1
    rc=$?
    secs=$(( $(date +%s) - start ))
    if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
      echo "PASS $name/$run (${secs}s)"; passed=$((passed + 1))
    elif is_known "$name/$run"; then
      echo "KNOWN FAIL $name/$run (rc $rc, listed in dv/known_failures)"; known_failed=$((known_failed + 1))
    else
      echo "FAIL $name/$run (rc $rc, ${secs}s, see $log)"; tail -n 15 "$log"
      failed=$((failed + 1)); failures+=("$name/$run")
    fi
  done <"$root/$dir/runs"
  # Optional check over the run logs, for figures computed outside the simulator
  if [ -x "$root/$dir/post" ]; then
    if (cd "$root" && "$root/$dir/post" "$out") >"$out/post.log" 2>&1 && grep -q '^TEST PASSED' "$out/post.log"; then
      echo "PASS $name/post"; passed=$((passed + 1))
    elif is_known "$name/post"; then
      echo "KNOWN FAIL $name/post"; known_failed=$((known_failed + 1))
    else
      echo "FAIL $name/post (see $out/post.log)"; tail -n 15 "$out/post.log"
      failed=$((failed + 1)); failures+=("$name/post")
    fi
  fi
done

echo "known failures: $known_failed"
[ $failed -eq 0 ] || echo "failed: ${failures[*]}"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
