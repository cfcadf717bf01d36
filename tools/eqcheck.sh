#!/usr/bin/env bash
set -euo pipefail

top=$1
filelist=$2
pnrdir=$3
outdir=$4

root=$(cd "$(dirname "$0")/.." && pwd)
budget=${EQCHECK_BUDGET:-1200}
netlist=$pnrdir/results/asap7/$top/base/6_final.v
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
[ -f "$netlist" ] || { echo "no routed netlist $netlist"; exit 5; }

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$outdir"
mkdir -p "$outdir/in"
outdir=$(cd "$outdir" && pwd -P)
cd "$root"

# STAGES
# A second synthesis of the unit writes the stages. It must give the netlist
# that was laid out, or the stages would guide the checker elsewhere.
SYNTH_STAGES=$outdir/in/stages bash tools/synth.sh "$top" "$filelist" "$outdir/in/synth"
if ! cmp -s "$outdir/in/synth/$top.v" "$pnrdir/synth/$top.v"; then
  echo "second synthesis of $top differs from the one laid out"
  exit 5
fi

# REFERENCE AND NETLIST
# The checker is given unpacked copies of the slow-corner cell libraries and
# the register files' own
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$outdir/in/lib"
libs=()
for lib in "$libdir"/asap7sc7p5t_{SIMPLE,INVBUF,AO,OA}_RVT_SS_nldm_2*.lib.gz \
           "$libdir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
           "$libdir"/fakeregfile_{32x46,64x64,128x64}.lib; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$outdir/in/lib/$name" ;;
    *) cp "$lib" "$outdir/in/lib/$name" ;;
  esac
  libs+=("in/lib/$name")
done
# The register files have no function in their libraries, so they are
# compared at their pins
macro_libs=()
for size in 32x46 64x64 128x64; do
  macro_libs+=(--lib "$libdir/fakeregfile_$size.lib")
done
gatesyn ref --top "$top" -o "$outdir/in/ref.v" --findings "$outdir/in/findings.txt" \
  "${macro_libs[@]}" -f "$outdir/in/synth/sources.f"
cp "$netlist" "$outdir/in/net.v"

# Where the RTL leaves a value open (a read past the end of an array, an
# undriven net), the netlist may take any value there
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$outdir/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  first=1
  for lib in "${libs[@]}"; do
    [ $first -eq 1 ] || printf ", "
    printf "'%s'" "$lib"
    first=0
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "threads: 2"
  echo "budget_wall_s: $budget"
} > "$outdir/job.yaml"

cd "$outdir"
status=0
eqcheck --config job.yaml > run.txt 2>&1 || status=$?
tail -5 run.txt
echo "eqcheck exit $status"
exit $status
