#!/usr/bin/env bash
# Synthesize a block with the OpenROAD flow on ASAP7 and time it at both corners
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
design="${DESIGN_NAME:-bft_top}"
work="$PWD/build/syn/$design"
mkdir -p "$work"
export TMPDIR=/tmp
make -C "$FLOW_HOME" DESIGN_CONFIG="$PWD/syn/config.mk" DESIGN_NAME="$design" \
  WORK_HOME="$work" FLOW_VARIANT=synth NUM_CORES="$(nproc)" synth 2>&1 | tee "$work/synth.log"
netlist=$(find "$work" -name 1_synth.v -o -name 1_2_yosys.v | head -1)
[ -n "$netlist" ] || { echo "synth: no netlist produced" >&2; exit 1; }
DESIGN_NAME="$design" NETLIST="$netlist" REPO_DIR="$PWD" \
  openroad -exit -no_init syn/sta.tcl 2>&1 | tee "$work/sta.log"
grep -q "^wns" "$work/sta.log" || { echo "synth: timing report missing" >&2; exit 1; }
