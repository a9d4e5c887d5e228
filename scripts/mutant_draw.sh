#!/usr/bin/env bash
# ============================================================================
# mutant_draw.sh : append randomly drawn one-line RTL faults
# ============================================================================
# Usage: scripts/mutant_draw.sh COUNT TEST FILE...
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 COUNT TEST FILE..." >&2
  exit 1
fi
count=$1
test_name=$2
shift 2
table=${MUTANT_TABLE:-dv/mutants.tsv}
seed=${MUTANT_SEED:-paita-lsr}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

if ! grep -qE "^${test_name}[[:space:]]" dv/tests.list; then
  echo "mutant_draw: test $test_name is not in dv/tests.list" >&2
  exit 1
fi
if [ ! -f "$table" ]; then
  printf 'id\tfile\tline\told\tnew\ttest\twaiver\n' > "$table"
fi

# ============================================================================
# Candidate lines
# ============================================================================
# A line is control logic when it sits inside an always_ff block or holds a
# condition. Declarations, loop headers and lines already drawn are skipped.
for file in "$@"; do
  if [ ! -f "$file" ]; then
    echo "mutant_draw: $file is missing" >&2
    exit 1
  fi
  perl -ne '
    BEGIN { $depth = -1; }
    chomp;
    my $code = $_;
    $code =~ s{//.*$}{};
    if ($code =~ /\balways_ff\b/) { $depth = 0; }
    my $in_ff = $depth >= 0;
    if ($in_ff) {
      my $opens  = () = $code =~ /\bbegin\b/g;
      my $closes = () = $code =~ /\bend\b/g;
      $depth += $opens - $closes;
      $depth = -1 if $depth <= 0 && $code !~ /\balways_ff\b/;
    }
    next if $code =~ /^\s*$/;
    next if $code =~ /^\s*(module|endmodule|input|output|inout|logic|wire|localparam|parameter|typedef|function|endfunction|for|`)/;
    next if $code =~ /\b(genvar|always_ff|always_comb)\b/;
    my $kind = ($in_ff || $code =~ /\b(if|case|else)\b/) ? "control" : "data";
    $code =~ s/^\s+//;
    $code =~ s/\s+$//;
    print "$ARGV\t$.\t$kind\t$code\n";
  ' "$file"
done > "$work/lines"

# ============================================================================
# Fault operators
# ============================================================================
# Each operator is a name and a Perl substitution applied once to the line.
operators=(
  "eq_to_ne:s/==/!=/"
  "ne_to_eq:s/!=/==/"
  "and_to_or:s/&&/||/"
  "or_to_and:s/\\|\\|/&&/"
  "plus_to_minus:s/ \\+ / - /"
  "minus_to_plus:s/ - / + /"
  "lt_to_le:s/ < / <= /"
  "gt_to_ge:s/ > / >= /"
  "ge_to_gt:s/ >= / > /"
  "one_to_zero:s/1'b1/1'b0/"
  "zero_to_one:s/1'b0/1'b1/"
  "drop_not:s/!(?!=)//"
  "drop_tilde:s/~//"
  "bitand_to_bitor:s/ & / | /"
  "invert_if:s/\\bif \\((.*)\\)( begin)?\$/if (!(\$1))\$2/"
)

mutate() {
  local text=$1
  local rule=$2
  TEXT="$text" perl -e '$_ = $ENV{TEXT}; '"$rule"'; print;'
}

awk -F'\t' 'NR > 1 { print $2 "\t" $3 }' "$table" > "$work/drawn"
: > "$work/control"
: > "$work/data"
while IFS=$'\t' read -r file line kind text; do
  if grep -qxF "$file"$'\t'"$line" "$work/drawn"; then
    continue
  fi
  for operator in "${operators[@]}"; do
    if [ "$(mutate "$text" "${operator#*:}")" != "$text" ]; then
      printf '%s\t%s\t%s\n' "$file" "$line" "$text" >> "$work/$kind"
      break
    fi
  done
done < "$work/lines"

# ============================================================================
# Draw
# ============================================================================
control_count=$(((count + 1) / 2))
data_count=$((count - control_count))
control_available=$(wc -l < "$work/control")
data_available=$(wc -l < "$work/data")
if [ "$control_available" -lt "$control_count" ]; then
  data_count=$((data_count + control_count - control_available))
  control_count=$control_available
fi
if [ "$data_available" -lt "$data_count" ]; then
  control_count=$((control_count + data_count - data_available))
  data_count=$data_available
fi
{
  shuf -n "$control_count" --random-source=<(yes "$seed-control") "$work/control"
  shuf -n "$data_count" --random-source=<(yes "$seed-data") "$work/data"
} > "$work/drawn_lines"

last_id=$(awk -F'\t' 'NR > 1 { sub(/^m/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")
while IFS=$'\t' read -r file line text; do
  applicable=()
  for operator in "${operators[@]}"; do
    if [ "$(mutate "$text" "${operator#*:}")" != "$text" ]; then
      applicable+=("$operator")
    fi
  done
  chosen=$(printf '%s\n' "${applicable[@]}" | shuf -n 1 --random-source=<(yes "$seed-$file-$line"))
  new_text=$(mutate "$text" "${chosen#*:}")
  last_id=$((last_id + 1))
  id=$(printf 'm%03d' "$last_id")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$file" "$line" "$text" "$new_text" "$test_name" >> "$table"
  printf 'mutant_draw: %s %s:%s %s\n' "$id" "$file" "$line" "${chosen%%:*}"
done < "$work/drawn_lines"
