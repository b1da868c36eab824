#!/usr/bin/env bash
# summary.sh WORK_HOME NICKNAME STA_REPORT [route]: cell count, area and macros of a flow run from
# its synthesis report, the port-delay check, the RAM macros by instance, the per-corner slack
# lines, the ten worst paths per corner and check (start, end, slack) and the worst setup path
# per kept block and corner of a syn/sta_corners.tcl report; with a hierarchical report
# (syn/syn.mk SYN_KEEP), the cells, flops, macros and area of each kept block (units of the
# whole top with the parts of each bank, or a unit's own blocks) and of the top's own logic.
# The clocking and constraint checks (CHECKS line) must all be 0, else it exits non-zero (after
# the whole summary): no unclocked register or latch, no register with several clocks, no
# unconstrained endpoint, no generated clock without its source clock, no combinational loop.
# With "route" (a routed result): also the detailed router's violation count, the antenna check,
# and a verdict; it exits non-zero unless the design is routed with no router violation and no
# negative setup or hold slack at any corner (view "all", nothing left out).
# Any report that is missing or cannot be read is an error (exit 1), never a blank figure.
# summary.sh --cells SYNTH_STAT: only the cell count of the top (for make pnr's choice).
set -euo pipefail
cell_count() {
  grep -E '^\s+[0-9]+\s+[0-9.eE+-]+\s+cells$' "$1" | tail -n 1 | awk '{print $1}'
}
if [ "${1:-}" = "--cells" ]; then
  n=$(cell_count "$2" 2> /dev/null || true)
  if [ -z "$n" ]; then
    echo "summary: no cell count in ${2:-}" >&2
    exit 1
  fi
  echo "$n"
  exit 0
fi
work=$1
nick=$2
sta=$3
mode=${4:-synth}
corners=${CORNERS:-WC BC}
rep=$work/reports/asap7/$nick/base
logs=$work/logs/asap7/$nick/base
res=$work/results/asap7/$nick/base
stat=$rep/synth_stat.txt
fail=0

die() {
  echo "summary: $*" >&2
  exit 1
}

[ -s "$stat" ] || die "no synthesis report $stat"
echo "== $nick ($work)"
# Totals of the top module (last block of the report)
cells=$(cell_count "$stat" || true)
area=$(grep -E 'Chip area for (top )?module' "$stat" | tail -n 1 | awk '{print $NF}')
[ -n "$cells" ] || die "no cell count in $stat"
[ -n "$area" ] || die "no chip area in $stat"
echo "cells: $cells   area_um2: $area   (from $stat)"
echo "macros:"
# The totals: the design hierarchy block of a hierarchical report, else the one module
awk '/^=== design hierarchy ===/ { n = NR } { line[NR] = $0 }
  END { for (i = n + 1; i <= NR; i++) print line[i] }' "$stat" \
  | grep -E '^\s+[0-9]+\s+[0-9.eE+-]+\s+fake(ram|regfile)[A-Za-z0-9_]*$' \
  | awk '{printf "  %-22s %5d  area %s\n", $3, $1, $2}' || echo "  none"

# Per block: cells, flops, macros and area of every module kept as its own hierarchy (syn/syn.mk
# SYN_KEEP: the units of the whole top and the parts of each bank, or a unit's own blocks), and
# the top's own logic. A block's row counts what it holds, its kept parts included; each part
# follows in its own row (indented), then the block's own logic outside its parts. Instances of
# kept modules are not counted as cells.
awk -v top="$nick" '
  function flush() {
    if (mod == "") return
    order[++nmod] = mod
    mcells[mod] = cells - subs
    mflops[mod] = flops
    mmacros[mod] = macros
    marea[mod] = area
  }
  /^=== design hierarchy ===/ { flush(); mod = ""; done = 1; next }
  done { next }
  /^=== .* ===$/ {
    flush()
    mod = $2
    cells = 0; flops = 0; macros = 0; area = 0; subs = 0
    next
  }
  mod != "" && /^ +[0-9]+ +[0-9.eE+-]+ +cells$/ { cells = $1; next }
  mod != "" && /^ +[0-9]+ +[0-9.eE+-]+ +[^ ]*[$][^ ]*$/ { subs += $1; next }
  mod != "" && /^ +[0-9]+ +[0-9.eE+-]+ +[A-Za-z0-9_]+$/ {
    if ($3 ~ /^(DFF|SDF|ASYNC_DFF)/) flops += $1
    if ($3 ~ /^fake(ram|regfile)/) macros += $1
    next
  }
  mod != "" && /Chip area for module/ { area = $NF; next }
  function row(label, inst, c, f, m, a) {
    printf "  %-22s %-34s %8d %7d %6d %12.1f\n", label, inst, c, f, m, a
  }
  END {
    flush()
    if (nmod < 2) {
      printf "per block: flat (no kept hierarchy): %d flops, %d macros\n", mflops[order[1]], \
        mmacros[order[1]]
      exit
    }
    # Name and instance path (below the top) of each module; the top has no "$"
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      d = index(m, "$")
      if (d == 0) {
        name[m] = "(glue)"; path[m] = ""
      } else {
        name[m] = substr(m, 1, d - 1)
        path[m] = substr(m, d + 1)
        sub(/^[^.]*\./, "", path[m])
      }
    }
    # Parent: the kept block whose path is the longest prefix of this one (the top if none)
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      parent[m] = ""
      if (path[m] == "") continue
      best = -1
      for (j = 1; j <= nmod; j++) {
        o = order[j]
        if (o == m || path[o] == "") continue
        if (index(path[m], path[o] ".") == 1 && length(path[o]) > best) {
          best = length(path[o]); parent[m] = o
        }
      }
      if (parent[m] != "") nkids[parent[m]]++
    }
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      tcells[m] = mcells[m]; tflops[m] = mflops[m]; tmacros[m] = mmacros[m]; tarea[m] = marea[m]
    }
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      for (p = parent[m]; p != ""; p = parent[p]) {
        tcells[p] += mcells[m]; tflops[p] += mflops[m]; tmacros[p] += mmacros[m]
        tarea[p] += marea[m]
      }
    }
    printf "per block (SYN_KEEP hierarchy; own logic of the top = glue):\n"
    printf "  %-22s %-34s %8s %7s %6s %12s\n", "block", "instance", "cells", "flops", \
      "macros", "area_um2"
    tc = 0; tf = 0; tm = 0; ta = 0
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      if (parent[m] != "" || name[m] == "(glue)") continue
      row(name[m], path[m], tcells[m], tflops[m], tmacros[m], tarea[m])
      if (nkids[m] > 0) {
        for (j = 1; j <= nmod; j++) {
          k = order[j]
          if (parent[k] != m) continue
          inst = substr(path[k], length(path[m]) + 2)
          row("  " name[k], "  " inst, tcells[k], tflops[k], tmacros[k], tarea[k])
        }
        row("  (own logic)", "", mcells[m], mflops[m], mmacros[m], marea[m])
      }
    }
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      if (name[m] == "(glue)") row("(glue)", m, mcells[m], mflops[m], mmacros[m], marea[m])
    }
    for (i = 1; i <= nmod; i++) {
      m = order[i]
      tc += mcells[m]; tf += mflops[m]; tm += mmacros[m]; ta += marea[m]
    }
    row("total", "", tc, tf, tm, ta)
  }' "$stat"

[ -s "$sta" ] || die "no timing report $sta"
ports=$(grep '^PORTS ' "$sta" || true)
[ -n "$ports" ] || die "no port-delay check (PORTS line) in $sta"
echo "$ports"
if ! echo "$ports" | grep -q 'inputs_without_delay=0 outputs_without_delay=0'; then
  echo "summary: ports without a delay (list in $sta)" >&2
  fail=1
fi
# Clocking and constraint checks (sta_corners.tcl CHECKS and CHECK lines): exactly one CHECKS
# line with a count for every kind; any count other than 0 is a failure (an unclocked register,
# an unconstrained endpoint, ...), and so is a check_setup warning the report could not place
checks=$(grep '^CHECKS ' "$sta" || true)
[ -n "$checks" ] || die "no clocking and constraint check (CHECKS line) in $sta"
[ "$(echo "$checks" | wc -l)" -eq 1 ] || die "more than one CHECKS line in $sta"
echo "$checks"
check_fail=0
for kind in unclocked multiple_clock unconstrained generated_clock loop unparsed; do
  n=$(echo "$checks" | tr ' ' '\n' | sed -n "s/^$kind=//p")
  [[ "$n" =~ ^[0-9]+$ ]] || die "no count of $kind in the CHECKS line of $sta"
  [ "$n" -eq 0 ] || check_fail=1
done
grep -E '^CHECK kind=exempt_clock_port ' "$sta" \
  | sed 's/^CHECK kind=exempt_clock_port object=/  clock output (no output delay): /' || true
if [ "$check_fail" -ne 0 ]; then
  echo "summary: clocking or constraint check failed (first 20 objects; all in $sta):" >&2
  grep -E '^CHECK kind=' "$sta" | grep -v 'kind=exempt_clock_port' | awk 'NR <= 20' \
    | sed 's/^CHECK /  /' >&2
  echo "checks: FAIL"
  fail=1
else
  echo "checks: every register clocked, every endpoint constrained"
fi
# RAM macros by instance (sta_corners.tcl MACRO lines): per RAM wrapper instance, its macro
# master and count, so that a wrapper's mapping can be checked against its shape
grep -q '^MACROS count=' "$sta" || die "no macro list (MACROS line) in $sta"
echo "macros by instance ($(grep '^MACROS count=' "$sta" | sed 's/^MACROS //')):"
{ grep -E '^MACRO inst=' "$sta" || echo "MACRO none"; } | awk '$2 == "none" { print "  none"; next } {
    inst = substr($2, 6); master = substr($3, 8)
    # the RAM wrapper instance: the path up to the wrapper'"'"'s tile generate blocks
    ram = inst
    sub(/[.\/]g_macros.*$/, "", ram)
    key = ram " " master
    if (!(key in n)) order[++k] = key
    n[key]++
  }
  END { for (i = 1; i <= k; i++) { split(order[i], f, " "); printf "  %-64s %-20s %3d\n", f[1], f[2], n[order[i]] } }'
for c in $corners; do
  grep -q "^SLACK view=all corner=$c " "$sta" || die "no slack line for corner $c in $sta"
done
grep -E '^(SLACK|CLOCK|VIOLATIONS) ' "$sta"
# The ten worst paths per corner and check (sta_corners.tcl PATH lines), per view
for c in $corners; do
  for k in setup hold; do
    grep -q "^PATH view=all corner=$c check=$k " "$sta" \
      || die "no worst-path lines for corner $c $k in $sta"
  done
done
for v in $(grep -E '^PATH ' "$sta" | awk '{print $2}' | sed 's/^view=//' | awk '!seen[$0]++'); do
  for c in $corners; do
    for k in setup hold; do
      echo "worst $k paths, view=$v corner=$c (slack ps, start, end):"
      grep -E "^PATH view=$v corner=$c check=$k " "$sta" | awk '{
          slack = ""; start = ""; end = ""
          for (i = 6; i <= NF; i++) {
            if ($i ~ /^slack_ps=/) slack = substr($i, 10)
            else if ($i ~ /^start=/) start = substr($i, 7)
            else if ($i ~ /^end=/) end = substr($i, 5)
            else if ($i == "none") start = "(no path)"
          }
          printf "  %2s %9s  %s -> %s\n", substr($5, 6), slack, start, end
        }'
    done
  done
done
# Worst setup path per kept block and corner (sta_corners.tcl UNIT lines): block, slack, start,
# end; the data view (before placement) leaves out the unbuffered reset trees
for c in $corners; do
  grep -q "^UNIT view=all corner=$c " "$sta" \
    || die "no per-block slack lines (UNIT) for corner $c in $sta"
done
for v in $(grep -E '^UNIT ' "$sta" | awk '{print $2}' | sed 's/^view=//' | awk '!seen[$0]++'); do
  for c in $corners; do
    echo "worst setup path per block, view=$v corner=$c (block, slack ps, start -> end):"
    grep -E "^UNIT view=$v corner=$c " "$sta" | awk '{
        slack = ""; start = ""; end = ""; block = substr($4, 7)
        for (i = 5; i <= NF; i++) {
          if ($i ~ /^setup_slack_ps=/) slack = substr($i, 16)
          else if ($i ~ /^start=/) start = substr($i, 7)
          else if ($i ~ /^end=/) end = substr($i, 5)
          else if ($i == "none") start = "(no path)"
        }
        printf "  %-40s %9s  %s -> %s\n", block, slack, start, end
      }'
  done
done
echo "(timing: $sta)"

# Negative worst setup or hold slack in view "all" at any corner
negative=$(awk '/^SLACK view=all / {
    for (i = 1; i <= NF; i++) {
      split($i, kv, "=")
      if ((kv[1] == "setup_wns_ps" || kv[1] == "hold_wns_ps") && kv[2] + 0 < 0) print $3, $i
    }
  }' "$sta")
if [ -n "$negative" ]; then
  echo "timing: NOT MET:"
  echo "$negative" | sed 's/^/  /'
else
  echo "timing: met at every corner (view all)"
fi

if [ "$mode" = "route" ]; then
  [ -s "$res/6_final.odb" ] || die "no routed result $res/6_final.odb"
  route_log=$logs/5_2_route.log
  [ -s "$route_log" ] || die "no detailed-route log $route_log"
  drc=$(grep -E 'Number of violations = [0-9]+' "$route_log" | tail -n 1 \
    | sed -E 's/.*Number of violations = ([0-9]+).*/\1/')
  [ -n "$drc" ] || die "no violation count in $route_log"
  echo "router violations: $drc   (from $route_log; details $rep/5_route_drc.rpt)"
  if grep -q 'Design has unrouted nets' "$route_log"; then
    echo "routing: unrouted nets" >&2
    fail=1
  fi
  # The timing report must be of the routed result with extracted parasitics
  head -n 1 "$sta" | grep -qE '6_final\.odb parasitics=extract$' \
    || die "timing report $sta is not of 6_final.odb with extracted parasitics"
  # The router's antenna check after the last detailed-route pass (reported, not a verdict)
  ant=$(grep -E 'ANT-0002|Found [0-9]+ net violations' "$route_log" | tail -n 1 || true)
  [ -n "$ant" ] || die "no antenna check result in $route_log"
  echo "antenna check: $ant"
  [ "$drc" -eq 0 ] || fail=1
  [ -z "$negative" ] || fail=1
  if [ "$fail" -ne 0 ]; then
    echo "layout: FAIL"
    exit 1
  fi
  echo "layout: PASS (routed, no router violation, no negative slack at $corners)"
fi
exit "$fail"
