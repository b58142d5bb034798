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
# Layout synthesis takes the area recovery margin from SYNTH_AIM, which make pnr sets to that of
# synth-unit, and keeps none when the script runs alone without it. gatesyn runs again
# whenever the margin changed or a source, the synthesis constraints or the script is newer than
# the last run, since an old netlist with the same function would pass eqcheck against the new RTL.
aim=${SYNTH_AIM-}
stamp=$dir/synth.stamp
if [[ ! -s $dir/synth/$unit.v || "$(cat "$stamp" 2>/dev/null)" != "aim $aim" ||
      -n $(find rtl syn/gmd.sdc tools/synth.tcl -newer "$stamp" -print -quit) ]]; then
  rm -rf "$dir/synth" "$dir/stages" "$stamp"
  SYNTH_THREADS=$cores SYNTH_AIM=$aim SYNTH_STAGES=$dir/stages \
    gatesyn tools/synth.tcl "$unit" "$dir/synth" "$build" > "$dir/synth.log" 2>&1
  echo "aim $aim" > "$stamp"
fi

# LAYOUT
make -f "$flow_home/Makefile" \
  DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$dir" FLOW_HOME="$flow_home" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
  PNR_HOME="$root" PNR_UNIT="$unit" PNR_BLOCK="$block" PNR_NETLIST="$dir/synth/$unit.v" \
  > "$dir/flow.log" 2>&1

# EQUIVALENCE
bash tools/eqcheck_block.sh "$block"
