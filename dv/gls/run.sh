#!/usr/bin/env bash
# Gate-level runs of a synthesized tak_top: run.sh WORK OUT PART...
set -uo pipefail
work=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
shift 2
parts=("$@")
root=$(cd "$(dirname "$0")/../.." && pwd)
cells=${FLOW_HOME:?}/platforms/asap7/verilog/stdcell
run=${GLS_TEST:-diag_version}
jobs=${GLS_JOBS:-3}
steps=${GLS_STEPS:-test reset_x}
rtl_parts=${GLS_RTL:-}
reserve=${GLS_RESERVE_GB:-2}
process_gb=${GLS_PROCESS_GB:-6}
testbench_gb=${GLS_TB_GB:-4}
assign=${GLS_ASSIGN:-1}
split=${GLS_SPLIT-tak_fit.u_prod}
reset_lengths=${GLS_RESET_CYCLES:-1}
cd "$root" || exit 1
mkdir -p "$out"
netlist=$out/netlist

# A run of the one-bank lists brings its own seed and plusargs, as in the RTL runs. Any other name
# is taken as a test.
listed=$(awk -v run="$run" '$1 == run {print; exit}' dv/top/tak_top/runs dv/top/tak_top/runs.selftest)
if [ -n "$listed" ]; then
  read -r _ listed_seed plusargs <<<"$listed"
  read -ra plusargs <<<"$plusargs"
else
  plusargs=("+test=$run")
fi
seed=${GLS_SEED:-${listed_seed:-98}}
test=$(printf '%s\n' "${plusargs[@]}" | sed -n 's/^+test=//p' | tail -n 1)

# Register values of the one-bank build, from the register map
expect_id=54414b12
expect_sizes=10010008

# Cell models. Verilator takes our flop instead of the UDP model of the library.
combinational=("$cells"/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_RVT_TT_201020.v "$cells/empty.v")
macros=(rtl/lib/fake*.v rtl/lib/tak_macro_model.v)

# Part netlists, then parts left to their RTL (GLS_RTL), are found by module name. A cell has no
# file there, so a cell without a model still fails.
search=(-y "$netlist")
library=()
if [ -n "$rtl_parts" ]; then
  search+=(-y rtl -y rtl/lib)
  library=(+libdir+rtl +libdir+rtl/lib +libext+.v)
fi

design=${parts[${#parts[@]} - 1]}

# Each step runs in its own process group, which is stopped when the machine runs short of
# memory, and no process of it may take more than GLS_PROCESS_GB of address space. The netlist
# builds take many GB and a layout may be running beside them.
step() {
  local name=$1 log=$2
  shift 2
  local start pid rc peak available used group_peak
  start=$(date +%s)
  setsid /usr/bin/time -v -o "$log.time" prlimit --as=$((${cap_gb:-$process_gb} << 30)) "$@" \
    >"$log" 2>&1 &
  pid=$!
  group_peak=0
  while kill -0 $pid 2>/dev/null; do
    used=$(ps -o rss= -p "$(pgrep -d, -g $pid)" | awk '{sum += $1} END {print int(sum / 1024)}')
    [ "$used" -le "$group_peak" ] || group_peak=$used
    available=$(awk '/MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
    if [ "$available" -lt "$reserve" ]; then
      kill -- -$pid
      echo "gls $name: stopped at $((used / 1024)) GB with $available GB of memory left on the machine" >>"$log"
      break
    fi
    sleep 2
  done
  wait $pid
  rc=$?
  peak=$(awk -F': ' '/Maximum resident/ {printf "%.1f", $2 / 1048576}' "$log.time" 2>/dev/null)
  echo "gls $name: $([ $rc = 0 ] && echo done || echo failed) in $(($(date +%s) - start)) s," \
    "largest process ${peak:-?} GB, all processes up to $(awk "BEGIN {printf \"%.1f\", $group_peak / 1024}") GB," \
    "log $log"
  grep -h "^gls $name: stopped" "$log"
  if [ $rc != 0 ] && grep -q -E "bad_alloc|out of memory|memory exhausted" "$log"; then
    echo "gls $name: out of memory under the cap of ${cap_gb:-$process_gb} GB per process"
  fi
  return $rc
}

# A cell or macro without a model must fail the run, never become an empty box
unknown_modules() {
  grep -E "Unknown module type|Cannot find file containing module|Cannot find module" "$1" | head -n 5
}

failures=()

check() {
  local name=$1
  shift
  if [ -n "$*" ]; then
    echo "gls $name failed: $*"
    failures+=("$name")
    return 1
  fi
}

verilator_options=(--x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style
  -Wno-SPECIFYIGN --timescale 1ns/1ps --verilate-jobs 1 --output-split 20000
  --output-split-cfuncs 20000 "${combinational[@]}" dv/gls/tak_gls_dff.v "${macros[@]}"
  dv/gls/tak_gls_copy_port.sv)
optimize=(-f "$root/dv/gls/opt.mk" OPT_FAST=-O1 OPT_SLOW=-O0)

verilator_failed() {
  local name=$1 log=$2 rc=$3 missing
  missing=$(unknown_modules "$log")
  check "$name" "$missing" || return 0
  [ "$rc" = 0 ] || { check "$name" "exit $rc, $(grep -m 3 '%Error' "$log")"; return 0; }
  return 1
}

# Each block is verilated alone into a library and a wrapper module that stands in for the part
# above it, so that no process holds more than one part and a repeated part is compiled once.
# Inner parts come first. A block is built again when its command changes or one of its files is
# newer than its library.
wrappers=()
libraries=()
build_blocks() {
  local part dir library command rc
  for part in "${blocks[@]}"; do
    if [ ! -f "$netlist/$part.v" ] || [ "$part" = "$design" ]; then
      check "block $part" "not a linked part with a netlist"
      return 1
    fi
    dir=$out/blocks/$part
    library=$dir/lib$part.a
    command=(verilator --cc --lib-create "$part" --prefix "V$part" --top-module "$part" -Mdir "$dir"
      "${verilator_options[@]}" "${wrappers[@]}" "$netlist/$part.v" "${search[@]}")
    if [ -f "$library" ] && [ "$(cat "$dir/command" 2>/dev/null)" = "${command[*]}" ] &&
      [ -z "$(find "${wrappers[@]}" "$netlist/$part.v" dv/gls/opt.mk -newer "$library")" ]; then
      echo "gls block $part: up to date"
    else
      rm -rf "$dir"
      mkdir -p "$dir"
      step "verilator $part" "$out/verilator_$part.log" "${command[@]}"
      rc=$?
      verilator_failed "verilator $part" "$out/verilator_$part.log" $rc && return 1

      # The shared library of a block is not used, and linking it would cost minutes for the fitter
      step "compile $part" "$out/compile_$part.log" \
        make -C "$dir" -f "V$part.mk" "${optimize[@]}" -j "$jobs" "lib$part.a"
      rc=$?
      [ $rc = 0 ] || { check "compile $part" "exit $rc"; return 1; }
      echo "${command[*]}" >"$dir/command"
    fi
    wrappers+=("$dir/$part.sv")
    libraries=("$library" "${libraries[@]}")
  done
}

# Top-level test in Verilator
top_test() {
  local rc register expect values
  build_blocks || return

  # This step has a cap of its own (GLS_TB_GB). On the one-bank RTL the testbench build took
  # 0.7 GB in gcc and 0.35 GB in Verilator, and both passed under a cap of 1.5 GB. The part builds
  # took Verilator about 70 MB per MB of netlist, so the 10 MB top netlist should add 0.7 GB.
  cap_gb=$testbench_gb step "verilator build" "$out/verilator.log" \
    verilator --binary --timing "${verilator_options[@]}" -DTAK_GLS +incdir+rtl +incdir+dv/model \
    +incdir+dv/top/tak_top "${wrappers[@]}" "$netlist/$design.v" "${search[@]}" \
    dv/top/tak_top/tak_tb_pkg.sv dv/top/tak_top/tb_tak_top.sv dv/gls/tak_gls_reads.sv \
    dv/model/tak_fit_ref.c dv/model/tak_model.c dv/model/tak_dpi.c dv/model/tak_pattern_dpi.c dv/model/tak_check_ref.c \
    dv/gls/tak_gls_copy.c \
    "${libraries[@]}" -CFLAGS "-I$root/dv/model" --top-module tb_tak_top -Mdir "$out/verilator" \
    -o sim --build-jobs "$jobs" -MAKEFLAGS "${optimize[*]}"
  rc=$?
  verilator_failed "verilator build" "$out/verilator.log" $rc && return

  step "run $run seed $seed" "$out/$run.log" \
    "$out/verilator/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" "+seed=$seed" "${plusargs[@]}"
  rc=$?
  grep -E "^(TEST|%Error|%Fatal)" "$out/$run.log" | head -n 5
  if [ $rc != 0 ] || ! grep -q "^TEST PASSED $test\$" "$out/$run.log"; then
    check "run $run" "exit $rc"
  fi

  # Version registers against the register map. Only diag_version must read both.
  for register in ID SIZES; do
    expect=expect_$(echo $register | tr 'A-Z' 'a-z')
    values=$(sed -n "s/^gls read $register //p" "$out/$run.log" | sort -u | tr '\n' ' ')
    echo "gls $register read ${values:-nothing}, expected ${!expect}"
    [ -z "$values" ] && [ "$test" != diag_version ] && continue
    [ "$values" = "${!expect} " ] || check "$register" "read ${values:-nothing}"
  done
}

# Reset from an unknown state in Icarus, with the UDP flops of the library, which start at X.
# Each reset length in GLS_RESET_CYCLES is a run of its own, and the first is the one sampled
# edge that Port reset asks for.
reset_x() {
  local rc missing cycles name
  [ -x dv/gls/reset_x.sh ] || { check "reset from X" "dv/gls/reset_x.sh is missing"; return; }
  printf '%s\n' "${combinational[@]}" "$cells/asap7sc7p5t_SEQ_RVT_TT_220101.v" "${macros[@]}" \
    "$netlist"/*.v +incdir+rtl "${library[@]}" >"$out/netlist.f"
  for cycles in $reset_lengths; do
    name="reset from X, $cycles cycles"
    step "$name" "$out/reset_x_$cycles.log" env BUILD_DIR="$out" dv/gls/reset_x.sh --netlist \
      -GNUM_BANKS=1 -GBANK_PATTERNS=512 "$out/netlist.f" "+reset_cycles=$cycles"
    rc=$?
    missing=$(unknown_modules "$out/reset_x_$cycles.log")
    check "$name" "$missing" || continue
    grep -E "^(PASS|FAIL)" "$out/reset_x_$cycles.log" | head -n 5
    [ $rc = 0 ] || check "$name" "exit $rc"
  done
}

# Combinational cells become assigns of their library function (GLS_ASSIGN), which takes Verilator
# less than half the memory of an inlined cell module
functions=()
[ "$assign" = 1 ] && functions=(--assign "${combinational[@]}")

# The multiplier array of the fitter holds three quarters of its cells in one module. It gets a
# file and block of its own (GLS_SPLIT), which keeps the largest Verilator process near 3.2 GB.
# shellcheck disable=SC2086
python3 dv/gls/link.py "$work" "$netlist" "${parts[@]}" --rtl $rtl_parts --split $split \
  "${functions[@]}" | tee "$out/link.log"
if [ "${PIPESTATUS[0]}" != 0 ]; then
  echo "gls failed: the netlist of $work is not complete"
  exit 1
fi

# Linked parts built on their own (GLS_BLOCKS), by default every part with a netlist below the
# top, each after the modules split from it
if [ -n "${GLS_BLOCKS+set}" ]; then
  read -ra blocks <<<"$GLS_BLOCKS"
else
  blocks=()
  for part in "${parts[@]}"; do
    [ "$part" = "$design" ] || [[ " $rtl_parts " == *" $part "* ]] && continue
    while read -r name; do
      blocks+=("$name")
    done < <(sed -n "s/^gls: \(.*\): split from $part\$/\1/p" "$out/link.log")
    blocks+=("$part")
  done
fi

for name in $steps; do
  case $name in
    test) top_test ;;
    reset_x) reset_x ;;
    *) check "$name" "unknown step" ;;
  esac
done

if [ ${#failures[@]} != 0 ]; then
  echo "gls failed: ${failures[*]}"
  exit 1
fi
echo "gls passed: $steps"
