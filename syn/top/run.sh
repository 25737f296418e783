#!/bin/sh
# Usage: run.sh [trx|rx2] [Z] [cores] [build folder] [core build folder]
set -e
build=${1:-trx}
z=${2:-64}
cores=${3:-8}
here=$(cd "$(dirname "$0")" && pwd)
work=${4:-$PWD/syn_top_${build}_z${z}}
core=${5:?build folder of btn_core, with the timing model that syn/core/run.sh writes}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
jobs=$(nproc)
[ "$jobs" -gt 3 ] && jobs=3
result=$work/results/asap7/btn_${build}_z${z}/base

# A netlist that is newer than its sources is kept, with its synth.time.
set -- -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  TOP_BUILD="$build" TOP_Z="$z" TOP_CORES="$cores" NUM_CORES="$jobs" "$result/1_2_yosys.v"
if ! make -q "$@" > /dev/null 2>&1; then
  /usr/bin/time -v -o "$work/synth.time" make "$@"
fi

# The STA netlist reader rejects parameters on black-box instances, so they
# are dropped before the cores are linked to their timing model.
perl -0pe 's/\n(\s*btn_core) #\(.*?\n\s*\) /\n$1 /gs' \
  "$result/1_2_yosys.v" > "$work/netlist_sta.v"
lib=$FLOW_HOME/platforms/asap7/lib/NLDM
MACRO_LIBS="$lib/fakeram7_64x256.lib $lib/fakeregfile_64x64.lib $lib/fakeregfile_128x64.lib $core/btn_core.lib" \
  CORE_AREA=$(awk '/^AREA/ {print $2}' "$core/timing.rpt") \
  DESIGN_NAME=btn_$build NETLIST=$work/netlist_sta.v SDC=$here/constraint.sdc \
  /usr/bin/time -v -o "$work/sta.time" \
  sta -no_splash -exit "$here/report.tcl" > "$work/timing.rpt"
sh "$here/../summary.sh" "$work" "btn_$build Z=$z"
