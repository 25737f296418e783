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
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  CORE_Z="$z" CORE_SLOTS="$slots" CORE_TOP="$top" NUM_CORES="$(nproc)" synth
result=$work/results/asap7/${top}_z${z}_s${slots}/base
TOP=$top NETLIST=$result/1_2_yosys.v SDC=$result/1_synth.sdc sta -no_splash -exit "$here/report.tcl" | tee "$work/timing.rpt"
