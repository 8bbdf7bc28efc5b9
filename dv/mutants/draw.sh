#!/usr/bin/env bash
# =============================================================================
# draw.sh  Draw mutants from the RTL of units into the table
# =============================================================================
set -euo pipefail

usage="usage: draw.sh [-s] [-c CLASS] COUNT SEED UNIT[=PREFIX[,PREFIX...]][:TEST] ..."
split=0
only=""
while [ $# -gt 0 ]; do
  case $1 in
    -s) split=1 ;;
    -c) only=${2:-}; shift ;;
    *) break ;;
  esac
  shift
done
[ $# -ge 3 ] || { echo "$usage"; exit 1; }
count=$1
seed=$2
shift 2
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}

# Repeatable random bytes for shuf
random_source() { yes "$1"; }

# Fault operators: name and Perl substitution, tried on the text right of any assignment
# const-inc passes over constants inside brackets and in a cast width, because a
# changed part-select bound or cast width fails the simulator's width check.
operators=(
  'eq-ne     s/==/!=/'
  'ne-eq     s/!=/==/'
  'lt-le     s/(?<![<=])<(?![<=])/<=/'
  'gt-ge     s/(?<![->=])>(?![>=])/>=/'
  'ge-gt     s/>=/>/'
  'add-sub   s/(?<![+\x27])\+(?![+:=])/-/'
  'sub-add   s/(?<![-\x27])-(?![-:=>])(?!1[:\]])/+/'
  'and-or    s/&&/||/'
  'or-and    s/\|\|/&&/'
  'band-bor  s/(?<!&)&(?![&=])/|/'
  'bor-band  s/(?<!\|)\|(?![|=])/&/'
  'const-inc s/(\[(?:[^\[\]]++|(?1))*+\])(*SKIP)(*FAIL)|(\((?:[^()]++|(?2))*+\))(?=\x27)(*SKIP)(*FAIL)|(?<![\w\x27.])(\d+)(?![\w\x27.])/$3+1/e'
  'zero-one  s/\x271\x27b0|\x270(?!\w)/$& eq "\x270" ? "\x271" : "1\x27b1"/e'
  'one-zero  s/\x271\x27b1|\x271(?!\w)/$& eq "\x271" ? "\x270" : "1\x27b0"/e'
  'invert-if s/\bif\s*(\((?:[^()]++|(?1))*\))/if (!$1)/'
)

# Apply one operator to the logic part of a line; prints nothing if it does not apply
mutate() {
  local line=$1 substitution=$2
  LINE=$line perl -e '
    my ($line, $sub) = ($ENV{LINE}, $ARGV[0]);
    my ($lhs, $rhs) = $line =~ /^(\s*(?:assign\s+)?[\w.\[\]:+\x27 -]*?(?:<=|(?<![=!<>])=(?!=))\s*)(.*)$/
      ? ($1, $2) : ("", $line);
    $rhs = $line, $lhs = "" if $line =~ /\bif\s*\(/;
    my $new = $rhs;
    eval "\$new =~ $sub; 1" or exit 1;
    print $lhs . $new if $new ne $rhs;
  ' "$substitution"
}

# Logic lines of the units: assignments, conditions and case items. A unit is
# named by its test suite, and PREFIX picks its files when the names differ.
# A PREFIX ending in .sv picks that one file and not the files named after it.
# Each line is classed as control or datapath from its kind: conditions, case
# labels, single-bit decisions, counters and assignments to a state, handshake,
# address or enable name are control, other assignments datapath.
candidates() {
  local spec unit prefixes prefix file files
  for spec in "$@"; do
    spec=${spec%%:*}
    unit=${spec%%=*}
    prefixes=${spec#*=}
    for prefix in ${prefixes//,/ }; do
      case $prefix in
        *.sv) files=(rtl/dgv_"$prefix") ;;
        *) files=(rtl/dgv_"$prefix".sv rtl/dgv_"$prefix"_*.sv) ;;
      esac
      for file in "${files[@]}"; do
        [ -f "$file" ] || continue
        case $file in *_checker.sv|*_cover.sv|*_if.sv|*_flat.sv|*_pkg.sv) continue ;; esac
        awk -v unit="$unit" -v file="$file" '
          function control_name(name,    parts, count, i) {
            count = split(tolower(name), parts, /[_.]/)
            for (i = 1; i <= count; i++) {
              if (parts[i] ~ /^(state|next|valid|ready|count|counter|cnt|remaining|addr|address|ptr|pointer|index|idx|en|enable|req|request|grant|ack|done|busy|full|empty|last|first|start|stall|flush|clear|pop|push|load|issue|credit|credits|pending|active|phase|front|col|cols|column|row|rows|level|beat|beats|wait|hold|go|fire|move|take|accept|emit|advance|lane|lanes|bank|sel|mask|owned|match|hit|slot|ok|in|out|base|offset|head|tail)$/) {
                return 1
              }
            }
            return 0
          }
          function classify(text,    body, name, base, right, words, count, i) {
            if (text ~ /(^|[^A-Za-z0-9_])if[ \t]*\(/) return "control"
            if (text ~ /^[ \t]*(&&|\|\||[(!])/) return "control"
            body = text
            if (body ~ /^[ \t]*[A-Za-z0-9_\x27:, ]+:[^:]/ && body !~ /(<=|[^=!<>]=[^=])/) return "control"
            sub(/^[ \t]*[A-Za-z0-9_\x27, ]+:[ \t]*/, "", body)
            sub(/^[ \t]*(assign[ \t]+)?/, "", body)
            name = body
            sub(/[ \t]*(\[|<=|=).*/, "", name)
            if (control_name(name)) return "control"
            right = body
            sub(/^[^=]*(<=|=)/, "", right)
            base = name
            sub(/_q$/, "", base)
            if (index(right, base) && right ~ /[-+]/) return "control"
            if (right ~ /[-+*?]/) return "datapath"
            if (right ~ /(==|!=|[<>]|&&|\|\||!)/) return "control"
            gsub(/[0-9]*\x27[sSbBhHdD]?[0-9a-fA-FxXzZ_]*|[A-Za-z_][A-Za-z0-9_]*\x27/, " ", right)
            count = split(right, words, /[^A-Za-z0-9_.]+/)
            for (i = 1; i <= count; i++) {
              if (words[i] != "" && !control_name(words[i])) return "datapath"
            }
            return "control"
          }
          { text = $0; sub(/\/\/.*/, "", text) }
          text ~ /^[ \t]*$/ { next }
          text ~ /(^|[^A-Za-z0-9_])(localparam|parameter|input|output|inout|module|import|typedef|function|task|assert|assume|cover|property|genvar)([^A-Za-z0-9_]|$)/ { next }
          text ~ /^[ \t]*(automatic[ \t]+)?(logic|bit|int|integer|wire|reg|byte|shortint|longint)([^A-Za-z0-9_]|$)/ { next }
          text ~ /^[ \t]*for[ \t]*\(/ { next }
          text ~ /^[ \t]*(assign[ \t]+)?unused_/ { next }
          text ~ /(<=|[^=!<>]=[^=]|(^|[^A-Za-z0-9_])if[ \t]*\(|^[ \t]*[A-Za-z0-9_\x27:, ]+:[^:])/ {
            print unit "\t" file "\t" NR "\t" classify(text)
          }' "$file"
      done
    done
  done
}

# Catching test of a unit: the one named after it, or the first of its list
unit_test() {
  local unit=$1 spec
  shift
  for spec in "$@"; do
    if [ "${spec%%=*}" = "$unit" ] || [ "${spec%%:*}" = "$unit" ]; then
      case $spec in
        *:*)
          echo "${spec##*:}"
          return
          ;;
      esac
    fi
  done
  awk '!/^[ \t]*(#|$)/ { print $1; exit }' "dv/tests/$unit.list" 2>/dev/null || true
}

available=$(candidates "$@" | wc -l)
[ "$available" -gt 0 ] || { echo "draw.sh: no logic lines in units $*"; exit 1; }

last_id=$(awk -F '\t' '$1 ~ /^[0-9]+$/ { id = $1 } END { print id + 0 }' "$table")
trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<< "$1"; }

drawn=0
declare -A taken
units=$(candidates "$@" | cut -f 1 | sort -u | wc -l)
share=$((count / 2))
while IFS=$'\t' read -r unit file number class; do
  # With -s, COUNT rows a unit, half of them control, or all of CLASS with -c
  if [ $split -eq 1 ]; then
    key=$unit/$class
    if [ -n "$only" ]; then
      [ "$class" = "$only" ] && [ "${taken[$key]:-0}" -lt "$count" ] || continue
    else
      [ "${taken[$key]:-0}" -lt "$([ "$class" = control ] && echo $((count - share)) || echo $share)" ] || continue
    fi
  fi
  old=$(sed -n "${number}p" "$file")

  # A line already in the table is not drawn again
  if awk -F '\t' -v file="$file" -v old="$(trim "$old")" '$3 == file && $5 == old { found = 1 } END { exit !found }' "$table"; then
    continue
  fi
  test_name=$(unit_test "$unit" "$@")
  [ -n "$test_name" ] || { echo "draw.sh: dv/tests/$unit.list has no test"; exit 1; }
  grep -q "^$test_name[[:space:]]" "dv/tests/$unit.list" || { echo "draw.sh: $test_name is not in dv/tests/$unit.list"; exit 1; }

  # First operator that applies, starting from a drawn place in the list
  start=$(seq 0 $((${#operators[@]} - 1)) | shuf -n 1 --random-source=<(random_source "$seed:$file:$number"))
  new=""
  for step in $(seq 0 $((${#operators[@]} - 1))); do
    read -r _ substitution <<< "${operators[$(((start + step) % ${#operators[@]}))]}"
    new=$(mutate "$old" "$substitution" || true)
    [ -n "$new" ] && break
  done
  [ -n "$new" ] || continue

  last_id=$((last_id + 1))
  printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\n' "$last_id" "$unit" "$file" "$number" \
    "$(trim "$old")" "$(trim "$new")" "$test_name" new "$class" >> "$table"
  drawn=$((drawn + 1))
  [ $split -eq 1 ] && taken[$key]=$((${taken[$key]:-0} + 1))
  [ "$drawn" -lt "$([ $split -eq 1 ] && echo $((count * units)) || echo "$count")" ] || break
done < <(candidates "$@" | shuf --random-source=<(random_source "$seed"))

echo "draw.sh: $drawn mutants added to $table from $available lines"
