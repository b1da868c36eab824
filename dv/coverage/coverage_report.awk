# coverage_report.awk: summary of a merged Verilator coverage database (make coverage).
#
# Input: the merged coverage.dat (verilator_coverage --write); each record is
#   C '<key>' <count>, the key a list of fields, each <ctrl-A><name><ctrl-B><value>: f (file),
#   l (line), n (column), t (type: line, branch, toggle, user, covergroup), o (comment: block,
#   case, if, else, cond_then, cond_else, or a cover property's label), S (source lines of the
#   point's statements), h (hierarchy or covergroup bin), bin_type (ignore, illegal).
# Variables: min (percent required), excl (exclusions), points (checked test-plan cover points),
#   rtl_files (every .sv under rtl/), built_files (every file read by a coverage model),
#   mixed_files (files read in more than one version by the models), uncovered (file written
#   with every uncovered line range and branch).
# Lines: each source line of a file under rtl/ named in the S field of a line or branch point,
#   hit if any such point counted at least once (in any instance, configuration or test).
# Branches: each branch point (both arms of an if, an implicit else included, and of a ?:),
#   each else-if arm and each case item, identified by file, line, column and arm, merged
#   over instances.
# Exits 1 if total line or branch coverage is below min, a checked cover point is never hit or
#   matches no point, an exclusion is malformed, stale or covers nothing, a module file under
#   rtl/ is built by no model (or its procedural code has no point) and has no exclusion, or a
#   source changed while the models were built.

function trim(s) {
  sub(/^[ \t]+/, "", s)
  sub(/[ \t]+$/, "", s)
  return s
}

function unit_of(f, p) {
  split(f, p, "/")
  return p[2]
}

function pct(h, n) {
  return n ? sprintf("%5.1f%%", 100.0 * h / n) : "   -  "
}

# Index of the exclusion covering line l of file f (a whole range, not a single arm), or 0
function excl_of(f, l, i) {
  for (i = 1; i <= n_ex; i++) {
    if (ex_file[i] == f && ex_arm[i] == "" && (ex_all[i] || (l >= ex_lo[i] && l <= ex_hi[i])))
      return i
  }
  return 0
}

# Index of the exclusion covering the branch arm a at line l of file f, or 0
function excl_of_br(f, l, a, i) {
  for (i = 1; i <= n_ex; i++) {
    if (ex_file[i] != f || (ex_arm[i] != "" && ex_arm[i] != a)) continue
    if (ex_all[i] || (l >= ex_lo[i] && l <= ex_hi[i])) return i
  }
  return 0
}

# Fields of a list line separated by " | " (a pattern or a text may hold a bare "|"); the last
# field takes the rest of the line
function split_bar(ln, a, max, n, p) {
  n = 0
  while (n < max - 1 && (p = index(ln, " | ")) > 0) {
    a[++n] = trim(substr(ln, 1, p - 1))
    ln = substr(ln, p + 3)
  }
  a[++n] = trim(ln)
  return n
}

function read_exclusions(ln, a, b, n, fl, i) {
  while ((getline ln < excl) > 0) {
    ex_line++
    if (ln ~ /^[ \t]*(#|$)/) continue
    n = split_bar(ln, a, 3)
    fl = a[1]
    i = ++n_ex
    ex_text[i] = a[2]
    ex_reason[i] = (n >= 3) ? a[3] : ""
    ex_src[i] = excl ":" ex_line
    if (n < 3 || a[3] == "" || fl !~ /^rtl\/[^:]+:(all|[0-9]+(-[0-9]+)?(:[a-z_]+)?)$/) {
      print "error: " ex_src[i] ": expected 'rtl/<file>:<first>[-<last>][:<arm>] | <text> | " \
            "<reason>'"
      fail = 1
      continue
    }
    split(fl, b, ":")
    ex_file[i] = b[1]
    ex_arm[i] = b[3]
    if (b[2] == "all") {
      ex_all[i] = 1
    } else {
      ex_lo[i] = b[2] + 0
      ex_hi[i] = (index(b[2], "-") ? substr(b[2], index(b[2], "-") + 1) : b[2]) + 0
    }
  }
  close(excl)
}

# The text of an exclusion must stand on its first line, so that it follows the code
function check_exclusions(i, ln, k, found) {
  for (i = 1; i <= n_ex; i++) {
    if (ex_file[i] == "") continue
    if (ex_all[i]) continue
    k = 0
    found = 0
    while ((getline ln < ex_file[i]) > 0) {
      if (++k == ex_lo[i]) {
        found = (index(ln, ex_text[i]) > 0)
        break
      }
    }
    close(ex_file[i])
    if (!found) {
      print "error: " ex_src[i] ": '" ex_text[i] "' is not on line " ex_lo[i] " of " ex_file[i] \
            " (the exclusion is stale)"
      fail = 1
    }
  }
}

function read_points(ln, a, n) {
  while ((getline ln < points) > 0) {
    if (ln ~ /^[ \t]*(#|$)/) continue
    n = split_bar(ln, a, 2)
    if (n < 2 || a[1] == "" || a[2] == "") {
      print "error: " points ": expected '<name> | <pattern>': " ln
      fail = 1
      continue
    }
    cp_name[++n_cp] = a[1]
    cp_pat[n_cp] = a[2]
  }
  close(points)
}

# Lines "a,b-c,..." of an S field, each counted for file f with count c
function add_lines(f, s, c, parts, np, i, r, lo, hi, l) {
  np = split(s, parts, ",")
  for (i = 1; i <= np; i++) {
    if (index(parts[i], "-")) {
      split(parts[i], r, "-")
      lo = r[1] + 0
      hi = r[2] + 0
    } else {
      lo = parts[i] + 0
      hi = lo
    }
    for (l = lo; l <= hi; l++) {
      if (!((f, l) in line_cnt)) {
        line_cnt[f, l] = 0
        nl_file[f]++
        file_line[f, nl_file[f]] = l
      }
      if (c > line_cnt[f, l]) line_cnt[f, l] = c
    }
  }
}

# Module or class file name without folder and extension
function base_of(f, b) {
  b = f
  sub(/.*\//, "", b)
  sub(/\.svh?$/, "", b)
  return b
}

# A covergroup bin or cover property, merged over instances, configurations and tests
function add_fpoint(id, g, c) {
  if (!(id in fp_cnt)) {
    fp_cnt[id] = 0
    fp_list[++n_fp] = id
    fp_group[id] = g
  }
  fp_cnt[id] += c
}

BEGIN {
  SOH = sprintf("%c", 1)
  STX = sprintf("%c", 2)
  fail = 0
  read_exclusions()
  check_exclusions()
  read_points()
}

/^C '/ {
  c = $NF + 0
  key = substr($0, 4)
  key = substr(key, 1, length(key) - length($NF) - 2)
  nf = split(key, fld, SOH)
  delete v
  for (i = 1; i <= nf; i++) {
    p = index(fld[i], STX)
    if (p) v[substr(fld[i], 1, p - 1)] = substr(fld[i], p + 1)
  }
  t = v["t"]
  f = v["f"]
  sub(/^\.\//, "", f)
  if (t == "line" || t == "branch") {
    if (f !~ /^rtl\//) next
    has_pt[f] = 1
    if (v["S"] != "") add_lines(f, v["S"], c)
    if (t == "branch" || v["o"] == "case" || v["o"] == "elsif") {
      b = f SUBSEP v["l"] SUBSEP v["n"] SUBSEP v["o"]
      if (!(b in br_cnt)) {
        br_cnt[b] = 0
        br_list[++n_br] = b
      }
      if (c > br_cnt[b]) br_cnt[b] = c
    }
  } else if (t == "covergroup") {
    if (v["bin_type"] == "ignore" || v["bin_type"] == "illegal") next
    id = v["h"]
    sub(/^__vlAnonCG_/, "", id)
    g = id
    sub(/\..*/, "", g)
    add_fpoint(base_of(f) "." id, base_of(f) "." g, c)
  } else if (t == "user") {
    add_fpoint(base_of(f) "." v["o"] "@" v["l"], base_of(f) " cover properties", c)
  }
}

END {
  # Lines: per unit, excluded apart
  for (f in nl_file) {
    u = unit_of(f)
    units[u] = 1
    for (k = 1; k <= nl_file[f]; k++) {
      l = file_line[f, k]
      e = excl_of(f, l)
      if (e) {
        ex_nl[e]++
        u_xl[u]++
        continue
      }
      u_nl[u]++
      f_nl[f]++
      if (line_cnt[f, l] > 0) {
        u_hl[u]++
        f_hl[f]++
      }
    }
  }
  for (i = 1; i <= n_br; i++) {
    split(br_list[i], bb, SUBSEP)
    u = unit_of(bb[1])
    e = excl_of_br(bb[1], bb[2] + 0, bb[4])
    if (e) {
      ex_nb[e]++
      u_xb[u]++
      continue
    }
    u_nb[u]++
    f_nb[bb[1]]++
    if (br_cnt[br_list[i]] > 0) {
      u_hb[u]++
      f_hb[bb[1]]++
    }
  }
  nu = 0
  for (u in units) ul[++nu] = u
  for (i = 2; i <= nu; i++) {
    for (j = i; j > 1 && ul[j - 1] > ul[j]; j--) {
      s = ul[j]
      ul[j] = ul[j - 1]
      ul[j - 1] = s
    }
  }
  print "== coverage: lines and branches of the files under rtl/ (all tests merged)"
  printf "%-10s %15s %7s %15s %7s %10s\n", "unit", "lines hit", "", "branches hit", "", "excluded"
  for (i = 1; i <= nu; i++) {
    u = ul[i]
    printf "%-10s %7d / %5d %7s %7d / %5d %7s %4d / %3d\n", u, u_hl[u], u_nl[u], \
           pct(u_hl[u], u_nl[u]), u_hb[u], u_nb[u], pct(u_hb[u], u_nb[u]), u_xl[u], u_xb[u]
    th += u_hl[u]; tn += u_nl[u]; tbh += u_hb[u]; tbn += u_nb[u]; txl += u_xl[u]; txb += u_xb[u]
  }
  printf "%-10s %7d / %5d %7s %7d / %5d %7s %4d / %3d\n", "total", th, tn, pct(th, tn), \
         tbh, tbn, pct(tbh, tbn), txl, txb
  print "(excluded: lines / branches not counted, see below)"

  # Module files under rtl/: each must be read by some model (built_files); one that is read
  # but has no point holds no procedural statement (assigns and instances only) unless it has
  # an always block or function, which then was not elaborated
  nrf = split(rtl_files, rf, " ")
  nbf = split(built_files, bf, " ")
  for (i = 1; i <= nbf; i++) built[bf[i]] = 1
  nostmt = ""
  for (i = 1; i <= nrf; i++) {
    f = rf[i]
    if (f in has_pt) continue
    is_mod = 0
    is_proc = 0
    while ((getline ln < f) > 0) {
      if (ln ~ /^[ \t]*module[ \t]/) is_mod = 1
      if (ln ~ /^[ \t]*(always(_ff|_comb|_latch)?|function|task)[ \t(@]/) is_proc = 1
    }
    close(f)
    if (!is_mod) continue
    e = excl_of(f, 0)
    if (e && ex_all[e]) {
      ex_nl[e] = "all"
      continue
    }
    if (!(f in built)) {
      print "error: " f ": no test builds this module"
      fail = 1
    } else if (is_proc) {
      print "error: " f ": built, but its procedural code has no coverage point"
      fail = 1
    } else {
      nostmt = nostmt " " f
    }
  }
  if (nostmt != "") print "note: no statement to cover (assigns and instances only):" nostmt
  # A source edited while the models were built: its points come from more than one version
  nmx = split(mixed_files, mx, " ")
  for (i = 1; i <= nmx; i++) {
    print "error: " mx[i] ": changed during the run (the models read different versions); " \
          "its figures mix them"
    fail = 1
  }

  print "== exclusions (" excl "): " txl " lines and " txb " branches not counted"
  for (i = 1; i <= n_ex; i++) {
    if (ex_file[i] == "") continue
    rng = ex_all[i] ? "all" : (ex_lo[i] (ex_hi[i] != ex_lo[i] ? "-" ex_hi[i] : ""))
    if (ex_arm[i] != "") rng = rng ":" ex_arm[i]
    printf "%s:%s (%s lines, %d branches): %s\n", ex_file[i], rng, ex_nl[i] + 0, ex_nb[i] + 0, \
           ex_reason[i]
    if (ex_nl[i] == 0 && ex_nb[i] == 0) {
      print "error: " ex_src[i] ": the exclusion covers no coverage point"
      fail = 1
    }
  }

  # Uncovered lines: areas of uncovered lines with no hit line between them, per file
  printf "" > uncovered
  na = 0
  for (f in nl_file) {
    n = nl_file[f]
    for (k = 1; k <= n; k++) sl[k] = file_line[f, k]
    for (i = 2; i <= n; i++) {
      for (j = i; j > 1 && sl[j - 1] > sl[j]; j--) {
        s = sl[j]
        sl[j] = sl[j - 1]
        sl[j - 1] = s
      }
    }
    lo = 0
    cnt = 0
    for (k = 1; k <= n + 1; k++) {
      open_area = 0
      if (k <= n) {
        l = sl[k]
        if (excl_of(f, l)) continue
        if (line_cnt[f, l] == 0) {
          if (!lo) lo = l
          hi = l
          cnt++
          continue
        }
      }
      if (lo) {
        na++
        ar_f[na] = f
        ar_lo[na] = lo
        ar_hi[na] = hi
        ar_n[na] = cnt
      }
      lo = 0
      cnt = 0
    }
  }
  print "# Uncovered line areas (file:first-last, uncovered lines in the area)" >> uncovered
  for (i = 1; i <= na; i++) print ar_f[i] ":" ar_lo[i] "-" ar_hi[i] " " ar_n[i] >> uncovered
  print "# Uncovered branches (file:line:column arm)" >> uncovered
  for (i = 1; i <= n_br; i++) {
    split(br_list[i], bb, SUBSEP)
    if (br_cnt[br_list[i]] == 0 && !excl_of_br(bb[1], bb[2] + 0, bb[4]))
      print bb[1] ":" bb[2] ":" bb[3] " " bb[4] >> uncovered
  }
  print "# Per file: lines hit / total, branches hit / total" >> uncovered
  for (f in nl_file) {
    printf "%s %d / %d %d / %d\n", f, f_hl[f], f_nl[f], f_hb[f], f_nb[f] >> uncovered
  }
  close(uncovered)
  print "== largest uncovered areas (uncovered lines, with no covered line between them)"
  for (r = 1; r <= 10 && r <= na; r++) {
    best = 0
    for (i = 1; i <= na; i++) {
      if (ar_used[i]) continue
      if (!best || ar_n[i] > ar_n[best]) best = i
    }
    ar_used[best] = 1
    printf "%2d. %s:%d-%d (%d lines)\n", r, ar_f[best], ar_lo[best], ar_hi[best], ar_n[best]
  }

  # Functional coverage: covergroup bins and cover properties
  print "== covergroup bins and cover properties (ignore bins left out)"
  ng = 0
  for (i = 1; i <= n_fp; i++) {
    g = fp_group[fp_list[i]]
    if (!(g in g_n)) gl[++ng] = g
    g_n[g]++
    if (fp_cnt[fp_list[i]] > 0) g_h[g]++
  }
  for (i = 1; i <= ng; i++) {
    g = gl[i]
    printf "%-28s %4d / %4d hit %s\n", g, g_h[g], g_n[g], pct(g_h[g], g_n[g])
    for (j = 1; j <= n_fp; j++) {
      if (fp_group[fp_list[j]] == g && fp_cnt[fp_list[j]] == 0)
        print "    never hit: " fp_list[j]
    }
  }

  # Checked test-plan cover points: every point matching the pattern hit at least once
  print "== test-plan cover points (" points ")"
  cp_bad = 0
  for (i = 1; i <= n_cp; i++) {
    m = 0
    h = 0
    miss = ""
    for (j = 1; j <= n_fp; j++) {
      if (fp_list[j] !~ cp_pat[i]) continue
      m++
      if (fp_cnt[fp_list[j]] > 0) h++
      else miss = miss " " fp_list[j]
    }
    if (m == 0) {
      printf "MISSING  %s: no point matches '%s'\n", cp_name[i], cp_pat[i]
      cp_bad++
    } else if (h < m) {
      printf "NOT HIT  %s: %d of %d points hit; never hit:%s\n", cp_name[i], h, m, miss
      cp_bad++
    } else {
      printf "HIT      %s (%d points)\n", cp_name[i], m
    }
  }
  if (cp_bad) fail = 1

  lok = (tn > 0 && th * 100 >= min * tn)
  bok = (tbn > 0 && tbh * 100 >= min * tbn)
  printf "coverage: lines %s, branches %s (target %d%% each), " \
         "test-plan cover points %d of %d hit\n", pct(th, tn), pct(tbh, tbn), min, \
         n_cp - cp_bad, n_cp
  if (!lok) print "coverage: FAIL (line coverage below " min "%)"
  if (!bok) print "coverage: FAIL (branch coverage below " min "%)"
  if (cp_bad) print "coverage: FAIL (" cp_bad " test-plan cover points not hit)"
  if (fail || !lok || !bok) exit 1
  print "coverage: PASS"
}
