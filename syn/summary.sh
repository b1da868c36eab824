#!/usr/bin/env bash
# summary.sh WORK_HOME NICKNAME STA_REPORT: cell count, area and macros of a flow run from its
# synthesis report, and the per-corner slack lines of a syn/sta_corners.tcl report.
set -euo pipefail
work=$1
nick=$2
sta=$3
rep=$work/reports/asap7/$nick/base
stat=$rep/synth_stat.txt
if [ ! -s "$stat" ]; then
  echo "summary: no synthesis report $stat" >&2
  exit 1
fi
echo "== $nick ($work)"
# Totals of the top module (last block of the report)
cells=$(grep -E '^\s+[0-9]+\s+[0-9.eE+-]+\s+cells$' "$stat" | tail -n 1 | awk '{print $1}')
area=$(grep -E 'Chip area for (top )?module' "$stat" | tail -n 1 | awk '{print $NF}')
echo "cells: ${cells:-?}   area_um2: ${area:-?}   (from $stat)"
echo "macros:"
grep -E '^\s+[0-9]+\s+[0-9.eE+-]+\s+fake(ram|regfile)[A-Za-z0-9_]*$' "$stat" \
  | awk '{printf "  %-22s %5d  area %s\n", $3, $1, $2}' || echo "  none"
if [ -s "$sta" ]; then
  grep '^SLACK' "$sta" || true
  echo "(timing: $sta)"
else
  echo "timing: no report $sta" >&2
  exit 1
fi
