# Coverage figures of the design

function fail(text) {
  print "coverage: " text
  bad = 1
}

function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}

function percent(hit, total) {
  return total ? sprintf("%6.2f%%", 100 * hit / total) : "    n/a"
}

# Find the line of an exclusion's anchor text in its file
# An anchor on a function or task header reaches to its end.
function anchor_line(file, text,    line, number, found, count, closing) {
  closing = ""
  if (text ~ /^function[ \t[]/) closing = "endfunction"
  if (text ~ /^task[ \t]/) closing = "endtask"
  anchor_end = 0
  if ((getline line < file) < 0) {
    fail("exclusion names " file ", which cannot be read")
    return 0
  }
  number = 0
  count = 0
  do {
    number++
    if (trim(line) == text) {
      found = number
      count++
      anchor_end = (closing == "") ? number : 0
    } else if (found && !anchor_end && trim(line) == closing) {
      anchor_end = number
    }
  } while ((getline line < file) > 0)
  close(file)
  if (count != 1) {
    fail("exclusion text is found " count " times in " file ": " text)
    return 0
  }
  if (!anchor_end) {
    fail("no " closing " after the exclusion text in " file ": " text)
    return 0
  }
  return found
}

# Close one exclusion entry
function end_exclusion(    line, kinds, count, i) {
  if (ex_file == "") return
  if (ex_reason == "") fail("exclusion without a reason: " ex_file " " ex_text)
  if (ex_skip) {
    ex_file = ""
    return
  }
  line = anchor_line(ex_file, ex_text)
  if (line) {
    exclusions++
    ex_path[exclusions] = ex_file
    ex_first[exclusions] = line
    ex_last[exclusions] = anchor_end
    ex_label[exclusions] = ex_file ":" line " " ex_kinds
    count = split(ex_kinds, kinds, ",")
    for (i = 1; i <= count; i++) ex_want[exclusions, kinds[i]] = 1
  }
  ex_file = ""
}

BEGIN {
  bad = 0
  if (modules != 1 && modules != 2) fail("modules must be 1 or 2, not '" modules "'")
  exclusions = 0
  branch_kinds["if"] = 1
  branch_kinds["elsif"] = 1
  branch_kinds["else"] = 1
  branch_kinds["case"] = 1
  branch_kinds["cond_then"] = 1
  branch_kinds["cond_else"] = 1
}

# Exclusions: file, points and anchor text on one line, then the reason on
# indented lines
FILENAME == ARGV[1] {
  if ($0 ~ /^#/ || $0 ~ /^[ \t]*$/) next
  if ($0 ~ /^[ \t]/) {
    if (ex_file == "") fail("reason without an exclusion: " $0)
    ex_reason = ex_reason " " trim($0)
    next
  }
  end_exclusion()
  ex_text = $0
  ex_scope = ""
  if ($2 ~ /^MODULES=/) {
    ex_scope = substr($2, 9)
    sub(/^[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", ex_text)
    ex_text = $1 " " ex_text
  }
  count = split(ex_text, fields, /[ \t]+/)
  if (count < 3 || fields[1] !~ /^rtl\// || fields[2] !~ /^(\*|[a-z_]+(,[a-z_]+)*)$/ ||
      (ex_scope != "" && ex_scope != 1 && ex_scope != 2)) {
    fail("malformed exclusion: " $0)
    next
  }
  ex_file = fields[1]
  ex_kinds = fields[2]
  sub(/^[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", ex_text)
  ex_text = trim(ex_text)
  ex_reason = ""
  # Drop an entry scoped to the other size once its reason is read
  ex_skip = (ex_scope != "" && ex_scope != modules)
  next
}

# Close one row of the feature table
# The row's Modules cell gives the builds whose runs must hit its cover points.
function end_row(    count, parts, i, sizes) {
  if (!row_open) return
  row_open = 0
  if (!row_names) return
  sizes = ""
  count = split(row_modules, parts, /[^0-9]+/)
  for (i = 1; i <= count; i++) {
    if (parts[i] == "") continue
    if (parts[i] != 1 && parts[i] != 2) {
      fail("the test plan row of " row_first " names module count " parts[i])
      continue
    }
    sizes = sizes " " parts[i]
  }
  if (sizes == "") fail("the test plan row of " row_first " gives no module count")
  count = split(sizes, parts, " ")
  for (name in row_list) {
    for (i = 1; i <= count; i++) build_of[name, parts[i]] = 1
    in_table[name] = 1
  }
  delete row_list
  row_names = 0
}

# Cover points named in the test plan, with the builds of their rows
FILENAME == ARGV[2] {
  if (FNR == 1) end_exclusion()
  if ($0 ~ /^   \* - /) {
    end_row()
    row_open = 1
    row_cell = 1
    row_modules = ""
    row_first = ""
  } else if (row_open && $0 ~ /^     - /) {
    row_cell++
  } else if (row_open && $0 !~ /^[ \t]*$/ && $0 !~ /^      /) {
    end_row()
  }
  if (row_open && row_cell == 2) row_modules = row_modules " " $0
  line = $0
  while (match(line, /``[a-z0-9_]+\.c_[a-z0-9_]+``/)) {
    name = substr(line, RSTART + 2, RLENGTH - 4)
    planned[name] = 1
    if (row_open) {
      row_list[name] = 1
      row_names++
      if (row_first == "") row_first = name
    }
    line = substr(line, RSTART + RLENGTH)
  }
  next
}

# Coverage data
FILENAME == ARGV[3] {
  if (FNR == 1 && $0 ~ /^# SystemC::Coverage/) {
    seen_header = 1
    next
  }
  if (!match($0, /^C '.*' [0-9]+$/)) {
    fail("unreadable data line " FNR ": " $0)
    next
  }
  hits = $NF + 0
  key = substr($0, 4)
  sub(/' [0-9]+$/, "", key)
  delete field
  count = split(key, parts, "\001")
  for (i = 2; i <= count; i++) {
    split(parts[i], pair, "\002")
    field[pair[1]] = pair[2]
  }
  if (field["t"] == "user") {
    page = field["page"]
    sub(/^v_user\//, "", page)
    # Drop the suffix that Verilator gives a module built with other parameter values
    sub(/__[A-Za-z0-9]+$/, "", page)
    name = page "." field["o"]
    user[name] += hits
    next
  }
  if (field["f"] !~ /^rtl\// || (field["t"] != "line" && field["t"] != "branch")) next
  id = field["f"] SUBSEP field["l"] SUBSEP field["n"] SUBSEP field["t"] SUBSEP field["o"]
  if (!(id in point_hits)) {
    point_file[id] = field["f"]
    point_line[id] = field["l"] + 0
    point_kind[id] = field["o"]
    point_span[id] = field["S"]
    files[field["f"]] = 1
  }
  point_hits[id] += hits
  next
}

END {
  if (!seen_header) fail("no coverage data header in " ARGV[3])

  # Apply the exclusions
  for (id in point_hits) {
    for (e = 1; e <= exclusions; e++) {
      if (ex_path[e] != point_file[id] || point_line[id] < ex_first[e] || point_line[id] > ex_last[e]) continue
      if ((e, "*") in ex_want || (e, point_kind[id]) in ex_want) {
        excluded[id] = 1
        ex_used[e]++
      }
    }
  }
  for (e = 1; e <= exclusions; e++) {
    if (!ex_used[e]) fail("exclusion " ex_label[e] " matches no coverage point")
  }

  # Spread the points over the source lines
  # A line counts when a point starts on it or spans it, and it is hit when
  # one of those points was hit, as in the lcov export. Points of the same
  # source are summed over instances and runs.
  for (id in point_hits) {
    file = point_file[id]
    lines_of[file, point_line[id]] = 1
    count = split(point_span[id], spans, ",")
    for (i = 1; i <= count; i++) {
      if (split(spans[i], ends, "-") == 2) {
        for (number = ends[1] + 0; number <= ends[2] + 0; number++) span_of[id, number] = 1
      } else if (spans[i] != "") {
        span_of[id, spans[i] + 0] = 1
      }
    }
    span_of[id, point_line[id]] = 1
  }
  for (span_id in span_of) {
    split(span_id, ids, SUBSEP)
    id = ids[1] SUBSEP ids[2] SUBSEP ids[3] SUBSEP ids[4] SUBSEP ids[5]
    number = ids[6]
    line_id = point_file[id] SUBSEP number
    all_lines[line_id] = 1
    if (point_hits[id] > 0) all_hit[line_id] = 1
    if (!(id in excluded)) {
      kept_lines[line_id] = 1
      if (point_hits[id] > 0) kept_hit[line_id] = 1
    }
  }

  # Check the line count against the lcov export
  info_lines = 0
  info_hit = 0
  while ((getline row < info) > 0) {
    if (row ~ /^SF:/) in_rtl = (row ~ /^SF:rtl\//)
    if (in_rtl && row ~ /^DA:/) {
      info_lines++
      if (row !~ /,0$/) info_hit++
    }
  }
  close(info)
  own_lines = 0
  own_hit = 0
  for (line_id in all_lines) {
    own_lines++
    if (line_id in all_hit) own_hit++
  }
  if (own_lines != info_lines || own_hit != info_hit)
    fail("lines before exclusions " own_hit "/" own_lines " differ from the lcov export " info_hit "/" info_lines)

  # Count per file
  for (line_id in kept_lines) {
    split(line_id, parts, SUBSEP)
    file_lines[parts[1]]++
    if (line_id in kept_hit) file_lines_hit[parts[1]]++
    else gap_line[parts[1], parts[2]] = 1
  }
  excluded_lines = own_lines - length(kept_lines)

  # Count the branches
  # Both arms of every if, the arms of if-else chains and case statements and
  # both results of every ?: are branches.
  excluded_branches = 0
  for (id in point_hits) {
    if (!(point_kind[id] in branch_kinds)) continue
    if (id in excluded) {
      excluded_branches++
      continue
    }
    file_branches[point_file[id]]++
    if (point_hits[id] > 0) file_branches_hit[point_file[id]]++
    else gap_branch[point_file[id], point_line[id], point_kind[id]]++
  }

  # Print the table
  printf "coverage: %-22s %18s %20s\n", "file", "lines", "branches"
  count = asorti(files, names)
  for (i = 1; i <= count; i++) {
    file = names[i]
    # Copy the counts into plain numbers first: GNU Awk 5.2.1 aborts with a
    # double free when an array element that was never set is passed to a
    # function and printed in the same statement.
    f_lines = file_lines[file] + 0
    f_lines_hit = file_lines_hit[file] + 0
    f_branches = file_branches[file] + 0
    f_branches_hit = file_branches_hit[file] + 0
    printf "coverage: %-22s %s %5d/%-5d  %s %5d/%-5d\n", file,
      percent(f_lines_hit, f_lines), f_lines_hit, f_lines,
      percent(f_branches_hit, f_branches), f_branches_hit, f_branches
    lines_total += f_lines
    lines_hit += f_lines_hit
    branches_total += f_branches
    branches_hit += f_branches_hit
  }
  printf "coverage: %-22s %s %5d/%-5d  %s %5d/%-5d\n", "total",
    percent(lines_hit, lines_total), lines_hit, lines_total,
    percent(branches_hit, branches_total), branches_hit, branches_total
  print "coverage: " exclusions " exclusions remove " excluded_lines " lines and " excluded_branches " branches"
  if (!lines_total || 100 * lines_hit < minimum * lines_total)
    fail(sprintf("line coverage %.2f%% is below %d%%", lines_total ? 100 * lines_hit / lines_total : 0, minimum))
  if (!branches_total || 100 * branches_hit < minimum * branches_total)
    fail(sprintf("branch coverage %.2f%% is below %d%%", branches_total ? 100 * branches_hit / branches_total : 0, minimum))

  # Write the gaps
  printf "" > gaps
  for (i = 1; i <= count; i++) {
    file = names[i]
    list = ""
    for (number = 1; number <= 5000; number++) if ((file, number) in gap_line) list = list " " number
    if (list != "") print file " lines:" list >> gaps
    list = ""
    for (number = 1; number <= 5000; number++)
      for (kind in branch_kinds) if ((file, number, kind) in gap_branch) list = list " " number ":" kind
    if (list != "") print file " branches:" list >> gaps
  }
  close(gaps)

  # Check the cover points of the test plan that belong to this build
  end_row()
  planned_count = 0
  other_count = 0
  missed = 0
  for (name in planned) {
    if (!(name in in_table)) {
      fail("cover point " name " is named in the test plan outside the feature table, so it has no build")
      continue
    }
    if (!((name, modules) in build_of)) {
      other_count++
      continue
    }
    planned_count++
    if (!(name in user)) {
      fail("cover point " name " of the test plan is not in the data")
      missed++
    } else if (user[name] == 0) {
      fail("cover point " name " was never hit")
      missed++
    }
  }
  for (name in user) {
    if (!(name in planned)) fail("cover point " name " is not in the test plan")
  }
  if (!planned_count) fail("the test plan names no cover point for MODULES=" modules)
  print "coverage: " planned_count " cover points of the test plan for MODULES=" modules ", " planned_count - missed " hit"
  print "coverage: " other_count " cover points of the test plan belong only to the other build and are not judged"
  exit bad
}
