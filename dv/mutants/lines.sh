#!/usr/bin/env bash
# Lists the logic lines of the RTL units that the mutant table dv/mutants/rtl.tsv draws from, one
# "file:line" per line, sorted: assignments (continuous, blocking, non-blocking), if and else-if
# conditions, case items and case selectors; never a comment, a declaration, a port or parameter
# list, a port connection, a generate-if or a lint sink of unused signals. The common cells
# (their own table, dv/mutants/cells.tsv), the packages and the files given as arguments are
# left out.
# Usage: dv/mutants/lines.sh [excluded-file ...]
set -euo pipefail
cd "$(dirname "$0")/../.."
excl=" $* "
for f in $(ls rtl/*/*.sv | sort); do
  case "$f" in rtl/common/* | rtl/pkg/* | rtl/if/* | *_pkg.sv) continue ;; esac
  [[ "$excl" == *" $f "* ]] && continue
  awk -v f="$f" '
    { s = $0; sub(/\/\/.*/, "", s) }
    s ~ /^[ \t]*$/ { next }
    # port and parameter lists end at the first ");" of the module header
    /^[ \t]*module / { hdr = 1 }
    hdr { if (s ~ /\);/) hdr = 0; next }
    s ~ /^[ \t]*\./ { next }
    # generate-if blocks (elaboration) and lint sinks of unused signals
    s ~ /^[ \t]*(end else )?if .*begin *: *g_/ { next }
    s ~ /^[ \t]*assign +unused/ { next }
    s ~ /^[ \t]*(logic|wire|reg|localparam|parameter|input|output|inout|typedef|genvar|integer|int|bit|import|[a-z_]+_t|[a-z_]+::[a-z_]+_t) / { next }
    s ~ /\$(error|fatal|info|warning|bits|clog2)\(/ && s !~ /(<=|[^=!<>]=[^=])/ { next }
    s ~ /^[ \t]*(if|end else if|else if) *\(/ { print f ":" FNR; next }
    s ~ /(unique |priority )?case[z]? *\(/ { print f ":" FNR; next }
    s ~ /^[ \t]*(assign )?[A-Za-z_][A-Za-z0-9_.\[\]: +\-]* *(<=|=)[^=]/ { print f ":" FNR; next }
    s ~ /^[ \t]*[A-Za-z0-9_\x27, ]+ *: *([a-z_]|begin)/ && s !~ /^[ \t]*(default|begin|end)/ { print f ":" FNR; next }
  ' "$f"
done
