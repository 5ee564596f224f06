#!/usr/bin/env bash
# Draw a unit's share of the RTL mutants and append it to table.tsv
set -euo pipefail
cd "$(dirname "$0")/../.."

usage() {
  echo "usage: dv/mutants/draw.sh [-n] [-r CLASS | -a CLASS] [-x FILE]... UNIT [TOP_TEST]" >&2
  echo "  -n        print the draw without adding it to the table" >&2
  echo "  -r CLASS  draw one control or datapath row in place of a row whose line is gone" >&2
  echo "  -a CLASS  draw one more row of the class the table has fewer of" >&2
  echo "  -x FILE   leave out a file of the unit whose lines are about to move" >&2
  echo "  TOP_TEST  test from a list in dv/tests, needed when UNIT has no unit testbench" >&2
  exit 2
}

dry_run=0
replace=""
add=""
excluded=()
while [[ ${1:-} == -* ]]; do
  case $1 in
    -n) dry_run=1 && shift ;;
    -r) replace=${2:-} && shift 2 ;;
    -a) add=${2:-} && shift 2 ;;
    -x) [[ -f ${2:-} ]] || usage
        excluded+=("$2") && shift 2 ;;
    *) usage ;;
  esac
done
[[ -z $replace || $replace == control || $replace == datapath ]] || usage
[[ -z $add || $add == control || $add == datapath ]] || usage
[[ -z $replace || -z $add ]] || usage
(($# >= 1 && $# <= 2)) || usage
unit=fl_${1#fl_}
short=${unit#fl_}
table=dv/mutants/table.tsv

# Shares of the 30 mutants, fixed by unit size
declare -A share=(
  [fl_fabric_ingress]=4 [fl_tracker]=4 [fl_home_if]=4 [fl_line_buffer]=3
  [fl_int_alu]=2 [fl_egress]=2 [fl_csr]=1 [fl_fp_datapath]=4
  [fl_acc_manager]=2 [fl_barrier]=2 [fl_monitor]=2
)
[[ -n ${share[$unit]:-} ]] || { echo "unknown unit $unit" >&2; exit 2; }

case $unit in
  fl_fabric_ingress) files=(rtl/fl_fabric_ingress.sv rtl/fl_ingress_*.sv) ;;
  fl_tracker) files=(rtl/fl_tracker.sv rtl/fl_trk_*.sv) ;;
  fl_home_if) files=(rtl/fl_home_*.sv) ;;
  fl_fp_datapath) files=(rtl/fl_fp_*.sv) ;;
  fl_line_buffer) files=(rtl/fl_line_buffer.sv rtl/fl_lb_*.sv) ;;
  fl_acc_manager) files=(rtl/fl_acc_*.sv) ;;
  *) files=(rtl/"$unit".sv) && shopt -s nullglob && files+=(rtl/"$unit"_*.sv) ;;
esac
for file in "${files[@]}"; do
  [[ -f $file ]] || { echo "missing RTL file $file" >&2; exit 1; }
done

# Files left out by -x
kept=()
for file in "${files[@]}"; do
  for gone in "${excluded[@]}"; do
    [[ $file -ef $gone ]] && continue 2
  done
  kept+=("$file")
done
((${#kept[@]})) || { echo "every file of $unit is left out" >&2; exit 2; }
((${#kept[@]} + ${#excluded[@]} == ${#files[@]})) ||
  { echo "a file given to -x is not in $unit" >&2; exit 2; }
files=("${kept[@]}")

# Test that must catch the unit's mutants
if [[ -f dv/unit/$short/files.f ]]; then
  test=unit.$short
else
  test=${2:-}
  [[ -n $test ]] || { echo "$unit has no unit testbench, name a top-level test" >&2; exit 2; }
  cat dv/tests/*_tests.txt | grep -q "^$test " || { echo "$test is in no test list" >&2; exit 2; }
fi

have_rows=0
if [[ -f $table ]] && awk -F'\t' -v u="$unit" '$2 == u { found = 1 } END { exit !found }' "$table"; then
  have_rows=1
fi
if ((have_rows && !${#replace} && !${#add})); then
  echo "$unit already has rows in $table, later draws only add other units, replacements or rows of the smaller class" >&2
  exit 1
fi
if ((!have_rows && (${#replace} || ${#add}))); then
  echo "$unit has no rows to replace or add to" >&2
  exit 1
fi

# A row added to a unit that has rows may only even the split of the table
if [[ -n $add ]]; then
  read -r have_class have_other < <(awk -F'\t' -v c="$add" '
    $1 ~ /^M[0-9]+$/ { if ($5 == c) mine++; else other++ }
    END { print mine + 0, other + 0 }' "$table")
  if ((have_class >= have_other)); then
    echo "the table has $have_class $add rows against $have_other, so no $add row is added" >&2
    exit 1
  fi
fi

# Fault operators as pattern and replacement. A pattern never matches a
# nonblocking assignment, a shift or part of a longer operator.
read -r -d '' operators <<'EOF' || true
(?<![=!<>])==(?!=)	!=
!=(?!=)	==
&&	||
\|\|	&&
(?<![<=])<(?![<=])	<=
(?<![<>=!])>=	>
(?<![<>=-])>(?![>=])	>=
\+ 1'b1	- 1'b1
- 1'b1	+ 1'b1
(?<![\w'])1'b1\b	1'b0
(?<![\w'])1'b0\b	1'b1
~	
!(?!=)	
(?<!&)&(?![&=])	|
(?<!\|)\|(?![|=])	&
\^	&
EOF

# Seeded byte stream for shuf, so that a rerun draws the same lines
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# Candidate lines as file, line, class and text. Comments, port lists,
# declarations and loop headers are skipped, and so is the reset test of a
# flop, because a flipped reset holds the block in reset and any test sees
# it. Conditions and flags named as control are control, statements that
# touch data words are datapath, and the rest (enables, state, pointers,
# counters, selects) are control. A continuation line takes the class of
# its statement.
list_candidates() {
  OPERATORS=$operators perl -ne '
    BEGIN {
      $control = qr/valid|ready|fire|_en\b|enable|state|ptr|count|cnt|hit|returns|poisoned|on_line|take|less|equal|fail|status/;
      $data = qr/data|(?<!on_)line(?!less)|(?<![a-z])sum|byte|bits|operand|addend|result|(?<![a-z])gen(?![a-z])|(?<![a-z])prop(?![a-z])|carry|poison|desc_q\[|issue_desc|value|size|touched|beats|partial|mantissa|exponent|frac/;
      $declaration = qr/^\s*(logic|wire|reg|bit|byte|int|integer|input|output|inout|localparam|parameter|typedef|genvar|import|function|task)\b|^\s*\w+_[te]\s+[\w\[]/;
      $operator = join "|", map { "(?:" . (split /\t/)[0] . ")" } split /\n/, $ENV{OPERATORS};
    }
    if ($ARGV ne $file) { ($file, $number, $block, $header, $open, $skip) = ($ARGV, 0, 0, 0, 0, 0) }
    $number++;
    chomp($text = $_);
    $code = $text;
    if ($block) { if ($code =~ s/^.*?\*\///) { $block = 0 } else { next } }
    $code =~ s/\/\*.*?\*\///g;
    $block = 1 if $code =~ s/\/\*.*//;
    $code =~ s/\/\/.*//;
    next unless $code =~ /\S/;
    if ($code =~ /^\s*module\b/) { $header = 1 }
    if ($header) { $header = 0 if $code =~ /^\s*\)\s*;/; next }

    unless ($open) {
      $skip = ($code =~ $declaration || $code =~ /^\s*for\s*\(/);
      $body = $code;
      $body =~ s/^\s*(\w+\s*:(?!=)\s*)?//;
      if ($body =~ /\b(if|case|while)\s*\(/) {
        $class = "control";
      } elsif ($body =~ /^(?:assign\s+)?([\w.\[\]+:*\x27 -]+?)\s*(?:<=|\|=|=(?!=))/ && $1 =~ $control) {
        $class = "control";
      } else {
        $class = ($body =~ $data) ? "datapath" : "control";
      }
    }
    $open = ($code !~ /(;|\b(begin|end\w*)(\s*:\s*\w+)?|\belse|\bcase\s*\(.*\))\s*$/);
    next if $skip || $code !~ $operator || $code =~ /^\s*if\s*\(\s*!\s*rst_ni\s*\)/;
    ($trimmed = $text) =~ s/^\s+|\s+$//g;
    print "$file\t$number\t$class\t$trimmed\n";' "$@"
}

# First operator that applies, in an order shuffled per line
mutate() {
  local text=$1 seed=$2 pattern replacement
  while IFS=$'\t' read -r pattern replacement; do
    if perl -se 'exit !($text =~ /$pattern/)' -- -text="$text" -pattern="$pattern"; then
      perl -se '$text =~ s/$pattern/$replacement/; print $text' -- \
        -text="$text" -pattern="$pattern" -replacement="$replacement"
      return 0
    fi
  done < <(shuf --random-source=<(random_source "$seed") <<<"$operators")
  return 1
}

candidates=$(list_candidates "${files[@]}")
if grep -q $'\t.*\t.*\t.*\t' <<<"$candidates"; then
  echo "a candidate line contains a tab" >&2
  exit 1
fi

control=$(grep -P '^[^\t]*\t[^\t]*\tcontrol\t' <<<"$candidates" |
  shuf --random-source=<(random_source "$unit/control") || true)
datapath=$(grep -P '^[^\t]*\t[^\t]*\tdatapath\t' <<<"$candidates" |
  shuf --random-source=<(random_source "$unit/datapath") || true)

if [[ -n $replace || -n $add ]]; then
  # A replacement or an added row takes the first line of its pool whose
  # text no row of the unit already has, so a rerun on the same RTL draws
  # the same line. Text alone counts because a split can move a row's line
  # to another file.
  class=${replace:-$add}
  pool=$control
  [[ $class == control ]] || pool=$datapath
  picked=$(awk -F'\t' -v u="$unit" '
    function key(text) { gsub(/[ \t]+/, " ", text); return text }
    FNR == NR { if ($2 == u) taken[key($6)] = 1; next }
    !(key($4) in taken) { print; exit }' "$table" - <<<"$pool")
  [[ -n $picked ]] || { echo "$unit has no $class line left" >&2; exit 1; }
else
  # Half from each pool, the odd one to control. A unit with too few lines in
  # one pool takes the rest from the other, and we say so.
  have_control=$(grep -c . <<<"$control" || true)
  have_datapath=$(grep -c . <<<"$datapath" || true)
  total=${share[$unit]}
  want_control=$(((total + 1) / 2))
  want_datapath=$((total - want_control))
  if ((have_datapath < want_datapath)); then
    want_datapath=$have_datapath
    want_control=$((total - have_datapath))
    echo "note: $unit has $have_datapath datapath lines, $want_control mutants come from control" >&2
  elif ((have_control < want_control)); then
    want_control=$have_control
    want_datapath=$((total - have_control))
    echo "note: $unit has $have_control control lines, $want_datapath mutants come from datapath" >&2
  fi
  ((want_control <= have_control && want_datapath <= have_datapath)) ||
    { echo "$unit has too few candidate lines" >&2; exit 1; }
  picked=$( (head -n "$want_control" <<<"$control"; head -n "$want_datapath" <<<"$datapath") | grep .)
fi

# Rows
if [[ ! -f $table ]]; then
  next_id=1
else
  next_id=$(($(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table") + 1))
fi

rows=""
while IFS=$'\t' read -r file line class text; do
  new=$(mutate "$text" "$unit/$file:$line") || { echo "no operator applies to $file:$line" >&2; exit 1; }
  rows+=$(printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s' "$next_id" "$unit" "$file" "$line" "$class" "$text" "$new" "$test")$'\n'
  next_id=$((next_id + 1))
done <<<"$picked"

printf '%s' "$rows"
if ((!dry_run)); then
  printf '%s' "$rows" >>"$table"
fi
