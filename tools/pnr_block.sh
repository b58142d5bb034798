#!/usr/bin/env bash
# Layout of one block: gatesyn with stages, the OpenROAD flow on laypnr, then eqcheck of the
# routed netlist against the RTL. A block is UNIT or UNIT.BUILD (large by default).
set -euo pipefail

block=$1
unit=${block%%.*}
build=large
[[ $block == *.* ]] && build=${block#*.}
root=$(pwd)
dir=$root/build/pnr/$block
cores=${PNR_CORES:-3}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
mkdir -p "$dir"

# SYNTHESIS
if [[ ! -s $dir/synth/$unit.v ]]; then
  rm -rf "$dir/stages"
  SYNTH_THREADS=$cores SYNTH_STAGES=$dir/stages \
    gatesyn tools/synth.tcl "$unit" "$dir/synth" "$build" > "$dir/synth.log" 2>&1
fi

# LAYOUT
make -f "$flow_home/Makefile" \
  DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$dir" FLOW_HOME="$flow_home" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
  PNR_HOME="$root" PNR_UNIT="$unit" PNR_BLOCK="$block" PNR_NETLIST="$dir/synth/$unit.v" \
  > "$dir/flow.log" 2>&1

# EQUIVALENCE
bash tools/eqcheck_block.sh "$block"
