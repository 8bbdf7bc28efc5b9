#!/usr/bin/env bash
# =============================================================================
# draw.sh  Draw mutants from the RTL of units into the table
# =============================================================================
set -euo pipefail

usage="usage: draw.sh COUNT SEED UNIT[=PREFIX] [UNIT[=PREFIX]...]"
[ $# -ge 3 ] || { echo "$usage"; exit 1; }
count=$1
seed=$2
shift 2
cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}

# Repeatable random bytes for shuf
random_source() { yes "$1"; }

# Fault operators: name and Perl substitution, tried on the text right of any assignment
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
  'const-inc s/(?<![\w\x27.])(\d+)(?![\w\x27.])/$1+1/e'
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
candidates() {
  local spec unit prefix file
  for spec in "$@"; do
    unit=${spec%%=*}
    prefix=${spec#*=}
    for file in rtl/dgv_"$prefix".sv rtl/dgv_"$prefix"_*.sv; do
      [ -f "$file" ] || continue
      case $file in *_checker.sv|*_if.sv|*_flat.sv|*_pkg.sv) continue ;; esac
      awk -v unit="$unit" -v file="$file" '
        { text = $0; sub(/\/\/.*/, "", text) }
        text ~ /^[ \t]*$/ { next }
        text ~ /(^|[^A-Za-z0-9_])(localparam|parameter|input|output|inout|module|import|typedef|function|task|assert|assume|cover|property|genvar)([^A-Za-z0-9_]|$)/ { next }
        text ~ /^[ \t]*(automatic[ \t]+)?(logic|bit|int|integer|wire|reg|byte|shortint|longint)([^A-Za-z0-9_]|$)/ { next }
        text ~ /^[ \t]*for[ \t]*\(/ { next }
        text ~ /(<=|[^=!<>]=[^=]|(^|[^A-Za-z0-9_])if[ \t]*\(|^[ \t]*[A-Za-z0-9_\x27:, ]+:[^:])/ {
          print unit "\t" file "\t" NR
        }' "$file"
    done
  done
}

available=$(candidates "$@" | wc -l)
[ "$available" -gt 0 ] || { echo "draw.sh: no logic lines in units $*"; exit 1; }

last_id=$(awk -F '\t' '$1 ~ /^[0-9]+$/ { id = $1 } END { print id + 0 }' "$table")
drawn=0
while IFS=$'\t' read -r unit file number; do
  old=$(sed -n "${number}p" "$file")
  test_name=$(awk '!/^[ \t]*(#|$)/ { print $1; exit }' "dv/tests/$unit.list" 2>/dev/null || true)
  [ -n "$test_name" ] || { echo "draw.sh: dv/tests/$unit.list has no test"; exit 1; }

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
  trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<< "$1"; }
  printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\n' "$last_id" "$unit" "$file" "$number" \
    "$(trim "$old")" "$(trim "$new")" "$test_name" new >> "$table"
  drawn=$((drawn + 1))
  [ "$drawn" -lt "$count" ] || break
done < <(candidates "$@" | shuf --random-source=<(random_source "$seed"))

echo "draw.sh: $drawn mutants added to $table from $available lines"
