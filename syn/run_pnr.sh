#!/usr/bin/env bash
# Lay out each named design with the stock OpenROAD flow on ASAP7 and check the sign-off reports
set -euo pipefail
cd "$(dirname "$0")/.."
# design:utilisation pairs; a block with wide buses is pin-limited, so its core is sized for its pins
designs="${PNR_DESIGNS:-bft_ddr_arb:4}"
build="${BUILD:-build}"
jobs="${PNR_JOBS:-2}"

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
for tool in yosys openroad python3; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool not found" >&2; exit 1; }
done
[ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: no flow Makefile in FLOW_HOME" >&2; exit 1; }

# abc hangs with a long TMPDIR or without a usable terminal type
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm

status=0
for entry in $designs; do
  design=${entry%%:*}
  util=${entry#*:}
  [ "$util" = "$entry" ] && util=40
  work="$PWD/$build/pnr/$design"
  rm -rf "$work"
  mkdir -p "$work"
  start=$SECONDS
  if make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN_NAME="$design" \
      WORK_HOME="$work" FLOW_VARIANT=pnr NUM_CORES="$jobs" SYNTH_HIERARCHICAL=0 CORE_UTILIZATION="$util" \
      > "$work/flow.log" 2>&1; then
    python3 syn/pnr_check.py --design "$design" --work "$work" || status=1
  else
    tail -20 "$work/flow.log" >&2
    echo "pnr: $design FAIL, the flow stopped, see $work/flow.log"
    status=1
  fi
  echo "pnr: $design took $((SECONDS - start)) s"
done
exit $status
