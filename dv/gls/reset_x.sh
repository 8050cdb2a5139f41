#!/usr/bin/env bash
# Reset-from-X testbench in Icarus on the file list of a build or of a netlist
#   dv/gls/reset_x.sh [--netlist] [-GNAME=VALUE ...] FILE_LIST [+plusarg ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build_dir=${BUILD_DIR:-$root/build}/reset_x
netlist=0
declare -A params=()
cli_params=()

while [[ $# -gt 0 && $1 == -* ]]; do
  case $1 in
    --netlist) netlist=1 ;;
    -G*=*) cli_params+=("${1#-G}") ;;
    *) echo "reset_x: unknown option $1" >&2; exit 2 ;;
  esac
  shift
done
if [[ $# -lt 1 ]]; then
  echo "usage: $0 [--netlist] [-GNAME=VALUE ...] FILE_LIST [+plusarg ...]" >&2
  exit 2
fi
list=$1
shift
[[ -f $list ]] || { echo "reset_x: no file list $list" >&2; exit 2; }
command -v iverilog >/dev/null && command -v vvp >/dev/null ||
  { echo "FAIL reset_x: iverilog or vvp not found" >&2; exit 1; }

# Icarus command files take no -G, so the parameters go to the testbench on the command line.
name=$(basename "$list" .f)
mkdir -p "$build_dir"
grep -v '^-G' "$list" >"$build_dir/$name.f" || true
while read -r line; do
  params[${line%%=*}]=${line#*=}
done < <(sed -n 's/^-G//p' "$list")
for setting in "${cli_params[@]}"; do
  params[${setting%%=*}]=${setting#*=}
done

args=(-g2012 -s tb_reset_x -o "$build_dir/$name.vvp")
for key in "${!params[@]}"; do
  args+=("-Ptb_reset_x.$key=${params[$key]}")
done
[[ $netlist == 1 ]] && args+=(-DTAK_NETLIST)

cd "$root"
iverilog "${args[@]}" -f "$build_dir/$name.f" dv/gls/tb_reset_x.v

# Traffic and expected words from the reference model, for the build's pattern memory
command -v gcc >/dev/null || { echo "FAIL reset_x: gcc not found" >&2; exit 1; }
vltstd=$(verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
[[ -f $vltstd/svdpi.h ]] || { echo "FAIL reset_x: svdpi.h not found under Verilator" >&2; exit 1; }
traffic=$build_dir/traffic_$name
mkdir -p "$traffic"
gcc -std=c99 -O2 -Wall -Wextra -Werror -Idv/model -I"$vltstd" dv/model/tak_model.c \
  dv/model/tak_fit_ref.c dv/model/tak_check_ref.c dv/gls/reset_x_traffic.c -o "$traffic/generate"
"$traffic/generate" "${params[NUM_BANKS]:-1}" "${params[BANK_PATTERNS]:-512}" "$traffic"

log=$build_dir/$name.log
set +e
vvp -n "$build_dir/$name.vvp" "+traffic=$traffic" "$@" | tee "$log"
status=${PIPESTATUS[0]}
set -e

# A run that stops without its PASS line fails, whatever vvp returned.
if [[ $status -ne 0 ]] || ! grep -q '^PASS tb_reset_x' "$log" || grep -q '^FAIL' "$log"; then
  echo "reset_x $name failed (vvp status $status), log in $log"
  exit 1
fi
