#!/bin/sh
# Usage: summary.sh build_folder label
work=$1
label=$2
wall=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$work/synth.time")
peak=$(awk -F': ' '/Maximum resident/ {printf "%.1f GB", $2 / 1048576}' "$work/synth.time")
{
  awk -v label="$label" '/^SLACK/ {print label ": worst slack " $3 " ps on " $2}' "$work/timing.rpt"
  awk -v label="$label" '/^COUNT/ {print label ": " $3 " cells, " $5 " macros" ($6 ? ", " $7 " cores as models" : "")}' "$work/timing.rpt"
  awk -v label="$label" '/^AREA/ {print label ": area " $2 " um2" ($3 ? ", cores included" : "")}' "$work/timing.rpt"
  echo "$label: synthesis $wall (h:mm:ss or m:ss), peak memory $peak"
  if [ -f "$work/sta.time" ]; then
    wall=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$work/sta.time")
    peak=$(awk -F': ' '/Maximum resident/ {printf "%.1f GB", $2 / 1048576}' "$work/sta.time")
    echo "$label: timing $wall, peak memory $peak"
  fi
} | tee "$work/summary.txt"
