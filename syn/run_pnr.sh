#!/usr/bin/env bash
# Lay out each named design with the stock OpenROAD flow on ASAP7 and check the sign-off reports
set -euo pipefail
cd "$(dirname "$0")/.."
# design:utilisation pairs; a block with wide buses is pin-limited, so its core is sized for its pins
designs="${PNR_DESIGNS:-bft_ddr_arb:4}"
build="${BUILD:-build}"
jobs="${PNR_JOBS:-2}"
# layouts run side by side, each on PNR_JOBS threads
parallel="${PNR_PARALLEL:-1}"

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
for tool in yosys openroad sta python3; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool not found" >&2; exit 1; }
done
[ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: no flow Makefile in FLOW_HOME" >&2; exit 1; }

# abc hangs with a long TMPDIR or without a usable terminal type
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm

layout() {
  local design=${1%%:*}
  local util=${1#*:}
  [ "$util" = "$1" ] && util=40
  local work="$PWD/$build/pnr/$design"
  rm -rf "$work"
  mkdir -p "$work"
  local start=$SECONDS
  local status=0
  if make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN_NAME="$design" \
      WORK_HOME="$work" FLOW_VARIANT=pnr NUM_CORES="$jobs" SYNTH_HIERARCHICAL=0 CORE_UTILIZATION="$util" \
      > "$work/flow.log" 2>&1; then
    python3 syn/pnr_check.py --design "$design" --work "$work" > "$work/check.log" 2>&1 || status=1
    cat "$work/check.log"
  else
    tail -20 "$work/flow.log" >&2
    echo "pnr: $design FAIL, the flow stopped, see $work/flow.log"
    status=1
  fi
  echo "pnr: $design took $((SECONDS - start)) s"
  return $status
}

status=0
running=()
for entry in $designs; do
  if [ "${#running[@]}" -ge "$parallel" ]; then
    wait "${running[0]}" || status=1
    running=("${running[@]:1}")
  fi
  layout "$entry" &
  running+=("$!")
done
for pid in "${running[@]}"; do
  wait "$pid" || status=1
done
exit $status
