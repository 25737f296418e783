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
result() {
  echo "$1/results/asap7/${2}_z${z}_s${slots}/base/1_2_yosys.v"
}

# MODULES
# The heavy modules of btn_core are synthesized first, one at a time, each in
# a folder of its own.
netlists=""
if [ "$top" = btn_core ]; then
  for module in $(cat "$here/modules"); do
    sh "$here/run.sh" "$z" "$slots" "$work/$module" "$module"
    netlists="$netlists $(result "$work/$module" "$module")"
  done
fi

# SYNTHESIS
# Run time and peak memory go to synth.time. A netlist that is newer than its
# sources is kept, and so is the synth.time of the run that wrote it.
set -- -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" WORK_HOME="$work" \
  CORE_Z="$z" CORE_SLOTS="$slots" CORE_TOP="$top" NUM_CORES="$cores" "$(result "$work" "$top")"
if ! make -q "$@" > /dev/null 2>&1; then
  /usr/bin/time -v -o "$work/synth.time" make "$@"
fi

# LINKED TIMING
# A module's report is kept while its netlist is unchanged. The STA reader
# rejects parameters on instances of black boxes, so they are dropped before
# the module netlists are linked in. Only the whole core gets a port timing
# model, for the top run.
if [ "$top" != btn_core ] && [ "$work/summary.txt" -nt "$(result "$work" "$top")" ]; then
  exit 0
fi
perl -0pe 's/\n(\s*btn_\w+) #\(.*?\n\s*\) /\n$1 /gs' "$(result "$work" "$top")" > "$work/netlist_sta.v"
if [ "$top" = btn_core ]; then
  export MODEL="$work/$top.lib"
fi
MACRO_LIBS="$FLOW_HOME/platforms/asap7/lib/NLDM/fakeram7_64x256.lib" TOP=$top \
  NETLIST="$work/netlist_sta.v$netlists" SDC=$here/constraint.sdc \
  /usr/bin/time -v -o "$work/sta.time" \
  sta -no_splash -exit "$here/report.tcl" > "$work/timing.rpt"
sh "$here/../summary.sh" "$work" "$top Z=$z"
