#!/bin/sh
# Usage: run.sh Z [SLOTS] [build folder] [top]
set -e
z=${1:-16}
slots=${2:-4}
here=$(cd "$(dirname "$0")" && pwd)
work=${3:-$PWD/syn_core_z${z}_s${slots}}
top=${4:-btn_core}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
cores=$(nproc)
[ "$cores" -gt 3 ] && cores=3
result=$work/results/asap7/${top}_z${z}_s${slots}/base

# Run time and peak memory of the synthesis go to synth.time.
/usr/bin/time -v -o "$work/synth.time" \
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  CORE_Z="$z" CORE_SLOTS="$slots" CORE_TOP="$top" NUM_CORES="$cores" "$result/1_2_yosys.v"

MACRO_LIBS="$FLOW_HOME/platforms/asap7/lib/NLDM/fakeram7_64x256.lib" TOP=$top MODEL=$work/$top.lib \
  NETLIST=$result/1_2_yosys.v SDC=$here/constraint.sdc \
  sta -no_splash -exit "$here/report.tcl" > "$work/timing.rpt"
sh "$here/../summary.sh" "$work" "$top Z=$z"
