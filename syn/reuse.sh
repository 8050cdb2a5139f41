#!/usr/bin/env bash
# Copy finished synthesis parts from another work folder: reuse.sh FROM WORK PART...
set -euo pipefail
from=$1
work=$2
shift 2

for part in "$@"; do
  netlist=results/asap7/$part/base/1_2_yosys.v
  if [ -f "$work/$netlist" ] || [ ! -f "$from/$netlist" ]; then
    continue
  fi
  for kind in results logs reports objects; do
    if [ -d "$from/$kind/asap7/$part" ]; then
      mkdir -p "$work/$kind/asap7"
      cp -r "$from/$kind/asap7/$part" "$work/$kind/asap7/"
    fi
  done

  # The copies must be newer than the sources of this tree, or the flow synthesizes again.
  # Prerequisites are touched before their targets.
  find "$work"/{results,logs,reports,objects}/asap7/"$part" -type f -name 'clock_period.txt' -exec touch {} +
  sleep 1
  find "$work"/{results,logs,reports,objects}/asap7/"$part" -type f -name '1_1_*' -exec touch {} +
  sleep 1
  find "$work"/{results,logs,reports,objects}/asap7/"$part" -type f ! -name 'clock_period.txt' ! -name '1_1_*' -exec touch {} +
  echo "reuse: $part from $from"
done
