#!/usr/bin/env bash
# Synthesize one design (bft_top or a unit top) for ASAP7 and time it at 575 MHz
set -euo pipefail
cd "$(dirname "$0")/.."
design="${DESIGN_NAME:-bft_top}"
build="${BUILD:-build}"
jobs="${SYNTH_JOBS:-2}"

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
# design repair needs OpenROAD, plain timing runs in OpenSTA
timer=sta
[ "${STA_REPAIR:-0}" = 1 ] && timer=openroad
for tool in yosys "$timer" python3; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
[ -f "$FLOW_HOME/Makefile" ] || { echo "synth: no flow Makefile in FLOW_HOME" >&2; exit 1; }

# abc hangs with a long TMPDIR or without a usable terminal type
export TMPDIR=/tmp
export TERM="${TERM:-xterm}"
[ "$TERM" = dumb ] && export TERM=xterm

# bft_top is built bottom-up: unit netlists, the top level's glue, one timing run
if [ "$design" = bft_top ] && [ "${SYNTH_FLOW:-bottomup}" = bottomup ]; then
  exec python3 syn/bottomup.py --top "$design" --build "$build" --jobs "$jobs"
fi

work="$PWD/$build/syn/$design"
rm -rf "$work"
mkdir -p "$work"
make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN_NAME="$design" \
  WORK_HOME="$work" FLOW_VARIANT=synth NUM_CORES="$jobs" synth > "$work/synth.log" 2>&1 ||
  { tail -20 "$work/synth.log" >&2; echo "synth: yosys failed, see $work/synth.log" >&2; exit 1; }

netlist=$(find "$work/results" -name 1_2_yosys.v | head -1)
stat=$(find "$work/reports" -name synth_stat.txt | head -1)
[ -n "$netlist" ] && [ -n "$stat" ] || { echo "synth: no netlist or cell report" >&2; exit 1; }

DESIGN_NAME="$design" NETLIST="$netlist" REPO_DIR="$PWD" STA_REPAIR="${STA_REPAIR:-0}" \
  "$timer" -exit -no_init -no_splash syn/sta.tcl > "$work/sta.log" 2>&1 ||
  { tail -20 "$work/sta.log" >&2; echo "synth: timing failed" >&2; exit 1; }

python3 syn/report.py --design "$design" --stat "$stat" --sta "$work/sta.log" \
  --summary "$work/summary.txt"
