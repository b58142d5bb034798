#!/usr/bin/env bash
# eqcheck of a routed block against its RTL, with the RAM macros compared at their pins. Only
# exit 0 of eqcheck passes, so an undecided proof fails the block.
set -euo pipefail

block=$1
unit=${block%%.*}
build=large
[[ $block == *.* ]] && build=${block#*.}
root=$(pwd)
dir=$root/build/pnr/$block
eq=$dir/eq
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
routed=$dir/results/asap7/$block/base/6_final.v
rm -rf "$eq"
mkdir -p "$eq/in"

# SOURCES AND PARAMETERS
# The same list as synthesis: no macro models, and only the build parameters that the unit declares.
python3 - "$unit" "rtl/gmd_$build.f" > "$eq/in/sources.f" <<'PY'
import re, sys
unit, top_list = sys.argv[1:]
files, params = [], []
def read(path):
    for line in open(path):
        line = re.sub(r"//.*", "", line).strip()
        if not line:
            continue
        if line.startswith("-G"):
            params.append(line[2:])
        elif line.startswith("-f "):
            read(line[3:].strip())
        elif not line.startswith("rtl/lib/macros/"):
            files.append(line)
read(top_list)
text = "".join(open(f).read() for f in files if f.rsplit("/", 1)[-1] == unit + ".sv")
for param in params:
    name = param.split("=")[0]
    if re.search(r"\bparameter(\s+\w+)*?\s+%s\b" % name, text):
        print("-G " + param)
print("\n".join(files))
PY

# LIBRARIES
libs=()
for group in AO INVBUF OA SIMPLE; do libs+=("$(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)"); done
libs+=("$(ls "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)")
libs+=($(ls "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib | sort))
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done

# REFERENCE AND NETLIST
gatesyn ref --top "$unit" "${lib_args[@]}" --findings "$eq/in/findings.txt" \
  -o "$eq/in/ref.v" -f "$eq/in/sources.f" > "$eq/ref.log" 2>&1
# Taps, fillers and decaps carry no logic and no Liberty function.
grep -v -E '^\s*(TAPCELL|FILLER|DECAP)\w* ' "$routed" > "$eq/in/net.v"
cp -r "$dir/stages" "$eq/in/stages"

# Where the RTL leaves a value open, any value that the netlist took may stand for it.
golden_x=free
grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$eq/in/findings.txt" && golden_x=dont_care
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  echo "liberty_files:"
  for lib in "${libs[@]}"; do echo "  - '$lib'"; done
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  # A block without registers, such as the MMSE word packer, has no clock to name.
  grep -q -E '^\s*input\s+clk;' "$eq/in/ref.v" && echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQ_BUDGET_S:-4800}"
  echo "threads: ${PNR_CORES:-3}"
} > "$eq/job.yaml"

cd "$eq"
if eqcheck --config job.yaml > eqcheck.log 2>&1; then
  echo "$block: eqcheck proved the routed netlist equal to the RTL"
else
  status=$?
  echo "$block: eqcheck failed with exit $status (see $eq/eqcheck.log)"
  exit 1
fi
