#!/bin/sh
# Usage: run.sh UNIT [Z] [BUILD] [build folder]
set -e
unit=${1:?unit name, for example btn_disp}
z=${2:-64}
build=${3:-1}
here=$(cd "$(dirname "$0")" && pwd)
work=${4:-$PWD/syn_${unit}_z${z}}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
cores=$(nproc)
[ "$cores" -gt 3 ] && cores=3
result=$work/results/asap7/${unit}_z${z}/base

# The flow stops at the Yosys netlist, because OpenROAD cannot read the
# parameterized black boxes that the RAM wrappers leave in it.
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  UNIT="$unit" UNIT_Z="$z" UNIT_BUILD="$build" NUM_CORES="$cores" "$result/1_2_yosys.v"
python3 "$here/bbox.py" "$result/1_2_yosys.v" "$work/netlist.v" "$work/rams.lib"
DESIGN_NAME=$unit NETLIST=$work/netlist.v RAM_LIB=$work/rams.lib SDC=$here/constraint.sdc \
  sta -no_splash -exit "$here/report.tcl" | tee "$work/timing.rpt"
