#!/bin/sh
# Usage: run.sh [trx|rx2] [Z] [cores] [build folder]
set -e
build=${1:-trx}
z=${2:-64}
cores=${3:-8}
here=$(cd "$(dirname "$0")" && pwd)
work=${4:-$PWD/syn_top_${build}_z${z}}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
result=$work/results/asap7/btn_${build}_z${z}/base
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  TOP_BUILD="$build" TOP_Z="$z" TOP_CORES="$cores" NUM_CORES="$(nproc)" \
  "$result/1_2_yosys.v"

# The STA netlist reader rejects parameters on black-box instances, so they
# are dropped before timing. The flow's own database step stops on them too,
# which is why only the netlist target is built above.
perl -0pe 's/\n(\s*btn_(?:core|ram_1r1w|ram_1p)) #\(.*?\n\s*\) /\n$1 /gs' \
  "$result/1_2_yosys.v" > "$work/netlist_sta.v"
DESIGN_NAME=btn_$build NETLIST=$work/netlist_sta.v SDC=$here/constraint.sdc \
  sta -no_splash -exit "$here/report.tcl" | tee "$work/timing.rpt"
