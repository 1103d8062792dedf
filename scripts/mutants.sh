#!/usr/bin/env bash
# Mutation testing on one-line RTL faults.
#   scripts/mutants.sh draw COUNT SEED [KIND]   appends COUNT new rows to the table, half in control
#                                              units, or all of one KIND (control or datapath);
#                                              DRAW_CONTROL and DRAW_DATAPATH narrow the files,
#                                              DRAW_SINCE=REV the lines to those added since REV
#   scripts/mutants.sh run [ID ...]             applies each row to a copy of the tree and runs its test
#   scripts/mutants.sh verdict RESULTS          closing check over the output of run
#   scripts/mutants.sh count RESULTS            the same, leaving survivors to judge
#   scripts/mutants.sh judge RESULT             one row's result
#   scripts/mutants.sh relocate                 sets each row's line to where its text now stands
# A row is killed when its test fails after a clean build; a build error is reported, never a kill.
set -u
table=dv/mutants/table.tsv
removed=dv/mutants/removed.tsv
build=${BUILD:-build}/mutants

# fixed operator list: pattern @@ replacement (perl regular expression, applied once per line)
operators=(
  ' == @@ != '
  ' != @@ == '
  ' && @@ || '
  ' \|\| @@ && '
  " 1'b1@@ 1'b0"
  " 1'b0@@ 1'b1"
  ' \+ 1\b@@ + 2'
  ' - 1\b@@ - 2'
  '!\(@@('
  ' < @@ > '
  ' > @@ < '
  ' & @@ | '
  ' \| @@ & '
)

# unit of a file and the test that should catch a fault in it
test_of() {
  case "$1" in
    rtl/common/*) echo unit-common ;;
    rtl/timing/*) echo unit-timing ;;
    rtl/framer/*) echo unit-framer ;;
    rtl/encoder/bz_capture*|rtl/encoder/bz_param_bank*) echo unit-capture ;;
    rtl/encoder/bz_best*) echo unit-best ;;
    rtl/encoder/bz_super*) echo unit-super ;;
    rtl/encoder/bz_conv*) echo unit-conv ;;
    rtl/encoder/bz_dense*|rtl/encoder/bz_scorer*) echo unit-dense ;;
    rtl/encoder/*) echo unit-encoder ;;
    rtl/decoder/bz_dec_dense*) echo unit-dec_dense ;;
    rtl/decoder/bz_dec_tconv*) echo unit-dec_tconv ;;
    rtl/decoder/*) echo unit-decoder ;;
    rtl/store/*) echo unit-store ;;
    rtl/slowctrl/*) echo unit-slowctrl ;;
    rtl/buffer/*|rtl/readout/*) echo unit-readout ;;
    rtl/hist/*) echo unit-hist ;;
    rtl/watchdog/*) echo unit-watchdog ;;
    *) echo top-main ;;
  esac
}

# lines that reach synthesis: nothing under `ifndef SYNTHESIS, the `else of `ifdef SYNTHESIS
# or `ifdef FORMAL, which is where rtl/ keeps its assertions and simulation models
synthesized() {
  awk '
    FNR == 1 { depth = 0 }
    $1 == "`ifdef" || $1 == "`ifndef" { depth++; macro[depth] = $2; defined[depth] = ($1 == "`ifdef"); next }
    $1 == "`elsif" { macro[depth] = $2; defined[depth] = 1; next }
    $1 == "`else" { defined[depth] = !defined[depth]; next }
    $1 == "`endif" { depth--; next }
    {
      hidden = 0
      for (level = 1; level <= depth; level++) {
        if (macro[level] == "SYNTHESIS" && !defined[level]) hidden = 1
        if (macro[level] == "FORMAL" && defined[level]) hidden = 1
      }
      if (!hidden) print FILENAME ":" FNR ":" $0
    }
  ' "$@"
}

# lines that git diff marks as added since a revision, as file:line, every line of a file
# the revision does not hold
added_since() {
  local rev=$1 file
  shift
  for file in "$@"; do
    if git cat-file -e "$rev:$file" 2> /dev/null; then
      git diff -U0 "$rev" -- "$file" | awk -v file="$file" '
        /^@@ / {
          split($3, added, ",")
          first = substr(added[1], 2) + 0
          lines = (added[2] == "") ? 1 : added[2] + 0
          for (n = first; n < first + lines; n++) print file ":" n
        }'
    else
      awk '{ print FILENAME ":" FNR }' "$file"
    fi
  done
}

candidates() {
  # lines of logic only: no comments, declarations or assertions
  synthesized $1 |
    grep -E " == | != | && | \|\| | 1'b[01]| \+ 1\b| - 1\b|!\(| < | > | & | \| " |
    grep -v -E ':[0-9]+:\s*//|assert|assume|cover|property|disable iff|\|->|\|=>|##|\$past|\$rose|\$fell|\$stable|localparam|parameter|\$display|\$error|\$fatal' |
    grep -v -E ':[0-9]+:\s*(logic|input|output|typedef|function|int)\b' |
    if [ -n "${DRAW_SINCE:-}" ]; then
      awk 'NR == FNR { keep[$0] = 1; next }
        { split($0, part, ":"); if ((part[1] ":" part[2]) in keep) print }' <(added_since "$DRAW_SINCE" $1) -
    else
      cat
    fi
}

# An entry FILE:FIRST-LAST in DRAW_CONTROL or DRAW_DATAPATH keeps only those lines of the
# file, so that the control and datapath lines of one unit can be drawn apart. Files named
# without a range keep every line.
in_ranges() {
  awk -v spec="$1" '
    BEGIN {
      count = split(spec, entry, " ")
      for (i = 1; i <= count; i++) {
        if (split(entry[i], part, ":") == 2 && split(part[2], bound, "-") == 2) {
          ranges++; file[ranges] = part[1]; first[ranges] = bound[1]; last[ranges] = bound[2]
          ranged[part[1]] = 1
        }
      }
    }
    {
      split($0, part, ":")
      if (!(part[1] in ranged)) { print; next }
      for (i = 1; i <= ranges; i++) {
        if (file[i] == part[1] && part[2] + 0 >= first[i] + 0 && part[2] + 0 <= last[i] + 0) { print; next }
      }
    }'
}

# highest row number ever used, counting rows that left the table
last_number() {
  cat "$table" "$removed" 2> /dev/null | grep -oE '^M[0-9]+' | sed -e 's/^M0*//' | sort -n | tail -n 1
}

draw() {
  local count=$1 seed=$2 only=${3:-} half=$(( $1 / 2 ))
  local control datapath
  # an unknown revision would leave nothing to draw from
  if [ -n "${DRAW_SINCE:-}" ] && ! git rev-parse -q --verify "$DRAW_SINCE^{commit}" > /dev/null; then
    echo "DRAW_SINCE: no commit $DRAW_SINCE" >&2
    return 1
  fi
  local control_spec=${DRAW_CONTROL:-rtl/timing/*.sv rtl/framer/*.sv rtl/store/*.sv rtl/buffer/*.sv rtl/readout/*.sv rtl/slowctrl/*.sv rtl/common/bz_tmr_reg.sv rtl/common/bz_secded_dec.sv}
  local datapath_spec=${DRAW_DATAPATH:-rtl/encoder/*.sv rtl/decoder/*.sv}
  control=$(ls $(sed -e 's/:[0-9-]*//g' <<< "$control_spec") | sort -u)
  datapath=$(ls $(sed -e 's/:[0-9-]*//g' <<< "$datapath_spec") | sort -u)
  mkdir -p "$(dirname "$table")"
  [ -f "$table" ] || printf 'id\tkind\tfile\tline\told\tnew\ttest\n' > "$table"
  for kind in control datapath; do
    local files n next before
    local spec
    if [ "$kind" = control ]; then files=$control; spec=$control_spec; n=$half
    else files=$datapath; spec=$datapath_spec; n=$(( count - half )); fi
    if [ -n "$only" ]; then
      [ "$kind" = "$only" ] && n=$count || n=0
    fi
    next=$(( $(last_number) + 1 ))
    before=$(wc -l < "$table")
    # a line that is already a row, or left the table, is not drawn again
    candidates "$files" | in_ranges "$spec" |
      awk -F'\t' 'NR == FNR { if (FNR > 1) taken[$3 "\t" $5] = 1; next }
        { split($0, part, ":"); text = substr($0, length(part[1]) + length(part[2]) + 3)
          sub(/^[ \t]+/, "", text); if (!((part[1] "\t" text) in taken)) print }' \
        <(cat "$table" "$removed" 2> /dev/null) - |
      shuf -n "$n" --random-source=<(yes "$seed-$kind") | while IFS= read -r hit; do
      local file line text op pattern replacement new
      file=${hit%%:*}
      line=$(cut -d: -f2 <<< "$hit")
      text=$(sed -n "${line}p" "$file")
      # first operator of the fixed list that applies to the line
      for op in "${operators[@]}"; do
        pattern=${op%%@@*}
        replacement=${op#*@@}
        new=$(PATTERN="$pattern" REPLACEMENT="$replacement" perl -pe 's/$ENV{PATTERN}/$ENV{REPLACEMENT}/' <<< "$text")
        [ "$new" != "$text" ] && break
      done
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$kind" "$file" "$line" \
        "$(sed -e 's/^\s*//' <<< "$text")" "$(sed -e 's/^\s*//' <<< "$new")" "$(test_of "$file")" >> "$table"
      next=$(( next + 1 ))
    done
    if [ $(( $(wc -l < "$table") - before )) -lt "$n" ]; then
      echo "$kind: fewer candidate lines than the $n rows asked for" >&2
      return 1
    fi
  done
}

# a copy and its build take a few hundred megabytes, so only the logs stay
keep_logs() {
  find "$1" -mindepth 1 -maxdepth 1 ! -name '*.log' -exec rm -rf {} +
}

run_one() {
  local id=$1 kind file line old new test dir
  IFS=$'\t' read -r id kind file line old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  dir=$build/$id
  rm -rf "$dir" && mkdir -p "$dir"
  git ls-files -co --exclude-standard | grep -v '^build/' | tar -cf - -T - | tar -xf - -C "$dir"
  # a line that moved is found again by its text, taking the match nearest its old place
  if ! grep -qF -- "$old" <(sed -n "${line}p" "$dir/$file"); then
    local nearest
    nearest=$(grep -nF -- "$old" "$dir/$file" | cut -d: -f1 |
      awk -v want="$line" '{ d = $1 - want; if (d < 0) d = -d; if (best == "" || d < best) { best = d; n = $1 } } END { print n }')
    if [ -z "$nearest" ]; then
      echo "$id GONE $file:$line"
      return
    fi
    line=$nearest
  fi
  OLD="$old" NEW="$new" perl -i -pe 'if ($. == '"$line"') { s/\Q$ENV{OLD}\E/$ENV{NEW}/ }' "$dir/$file"
  local target=$test prebuild=""
  case "$test" in top-*) prebuild=top-build ;; esac
  if [ -n "$prebuild" ] && ! make -C "$dir" --no-print-directory "$prebuild" BUILD=build JOBS="${BUILD_JOBS:-2}" UNIT_GROUPS="${BUILD_GROUPS:-8}" COVERAGE=0 TOP_COVERAGE=0 > "$dir/build.log" 2>&1; then
    echo "$id BUILD-ERROR $test"
    keep_logs "$dir"
    return
  fi
  make -C "$dir" --no-print-directory "$target" BUILD=build JOBS="${BUILD_JOBS:-2}" UNIT_GROUPS="${BUILD_GROUPS:-8}" COVERAGE=0 TOP_COVERAGE=0 > "$dir/test.log" 2>&1
  local status=$?
  if [ "$status" -eq 0 ]; then
    echo "$id SURVIVED $test $file:$line"
  elif [ -x "$dir/build/unit/${test#unit-}/Vtb" ] || [ -x "$dir/build/top/Vtb" ]; then
    echo "$id KILLED $test"
  else
    echo "$id BUILD-ERROR $test"
  fi
  keep_logs "$dir"
}

# A row's line becomes the line of its file whose text, without leading blanks, is the row's
# old text, the one nearest the recorded line when it stands more than once. Rows whose text
# is gone keep their line and are listed, and the command fails.
relocate() {
  local moved status
  moved=$(awk -F'\t' -v OFS='\t' '
    function distance(n) { return n > $4 ? n - $4 : $4 - n }
    NR == 1 { print; next }
    {
      if (!($3 in size)) {
        size[$3] = 0
        while ((getline text < $3) > 0) { sub(/^[ \t]+/, "", text); text_of[$3, ++size[$3]] = text }
        close($3)
      }
      best = 0
      for (n = 1; n <= size[$3]; n++)
        if (text_of[$3, n] == $5 && (!best || distance(n) < distance(best))) best = n
      if (best) $4 = best
      else { print $1 " GONE " $3 ":" $4 > "/dev/stderr"; gone = 1 }
      print
    }
    END { exit gone }' "$table")
  status=$?
  [ "$status" -le 1 ] || return "$status"
  printf '%s\n' "$moved" > "$table"
  return $status
}

waivers() {
  sed -e 's/#.*//' dv/mutants/waivers.txt | awk 'NF { print $1 }'
}

case "${1:-}" in
  draw) draw "$2" "$3" "${4:-}" ;;
  relocate) relocate ;;
  run)
    shift
    ids=("$@")
    [ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
    # rows share a compiler cache, so a build compiles only the files its fault changed
    if command -v ccache > /dev/null; then
      mkdir -p "$build"
      export OBJCACHE=ccache
      export CCACHE_DIR=${CCACHE_DIR:-$(cd "$build" && pwd)/ccache}
      export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$(cd "$build" && pwd)}
    fi
    export -f run_one keep_logs
    export table build
    printf '%s\n' "${ids[@]}" | xargs -P "${MUTANT_JOBS:-4}" -I{} bash -c 'run_one {}'
    ;;
  verdict | count)
    # every row killed or waived (at most two waivers); count leaves the survivors to the
    # judge of each row
    waived=$(waivers)
    if [ "$(wc -w <<< "$waived")" -gt 2 ]; then
      echo "more than two waivers"
      exit 1
    fi
    rows=$(tail -n +2 "$table" | wc -l)
    results=$(grep -cE '^M[0-9]+ ' "$2")
    killed=$(grep -c ' KILLED ' "$2")
    survivors=$(awk '$2 == "SURVIVED" { print $1 }' "$2")
    unwaived=$(comm -23 <(sort <<< "$survivors" | sed '/^$/d') <(sort <<< "$waived" | sed '/^$/d'))
    echo "$rows rows, $results run, $killed killed, $(grep -c ' BUILD-ERROR ' "$2") not building," \
      "$(grep -c ' GONE ' "$2") gone, survivors: ${survivors:-none}"
    [ "$results" -eq "$rows" ] || exit 1
    ! grep -qE ' (BUILD-ERROR|GONE) ' "$2" || exit 1
    [ "$1" = count ] || [ -z "$unwaived" ]
    ;;
  judge)
    # one row's result: a survivor passes only with a waiver, and a row that does not build
    # or whose line is gone gives no verdict, so it fails until it leaves the table
    read -r id result _ < "$2" || exit 1
    case "$result" in
      KILLED) ;;
      GONE | BUILD-ERROR) echo "$id gives no verdict: $result"; exit 1 ;;
      SURVIVED) grep -qx "$id" <<< "$(waivers)" || { echo "$id survived without a waiver"; exit 1; } ;;
      *) exit 1 ;;
    esac
    ;;
  *) echo "usage: $0 draw COUNT SEED [KIND] | run [ID ...] | verdict RESULTS | count RESULTS | judge RESULT | relocate"; exit 2 ;;
esac
