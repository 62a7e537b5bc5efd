#!/usr/bin/env bash
# Draws mutant lines for one unit and appends their rows to mutants.tsv.
# usage: draw.sh UNIT COUNT SEED TEST [SINCE]
# With SINCE (a git revision), only lines added or changed since that revision are
# drawn.
# Half the rows come from control lines (conditions, state and handshake updates),
# half from the rest. Each drawn line gets the first operator of operators.txt that
# applies to it. Existing rows are never changed; a line already in the table is
# not drawn again.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
count=$2
seed=$3
test=$4
since=${5:-}
table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.txt

[ -f "$table" ] || printf 'id\tunit\tfile\tline\toperator\told\tnew\ttest\n' >"$table"

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

# candidate lines: code lines with an applicable operator, outside comments,
# declarations, assertions, reset branches and generate loops
for file in rtl/"$unit"/*.sv; do
  changed=""
  if [ -n "$since" ]; then
    # new-side line numbers of every hunk since the base revision
    changed=$(git diff -U0 "$since" -- "$file" | awk '
      /^@@/ {
        split($3, range, ",")
        start = substr(range[1], 2) + 0
        count = (length(range) > 1) ? range[2] + 0 : 1
        for (n = start; n < start + count; n++) printf "%d,", n
      }')
    git cat-file -e "$since:$file" 2>/dev/null || changed=all
    [ -n "$changed" ] || continue
  fi
  awk -v file="$file" -v changed=",$changed" '
    changed != "," && changed != ",all" && index(changed, "," NR ",") == 0 { next }
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(logic|localparam|parameter|typedef|import|module|input|output|function|endfunction|endmodule)/ { next }
    /assert|\$error|\$fatal/ { next }
    /rst_n|genvar|^[[:space:]]*for[[:space:]]*\(/ { next }
    { printf "%s\t%d\t%s\n", file, NR, $0 }' "$file"
done | while IFS=$'\t' read -r file number text; do
  while IFS=$'\t' read -r name old new; do
    case "$name" in \#*|"") continue ;; esac
    if [[ "$text" == *"$old"* ]]; then
      if [[ "$text" =~ (if|case|valid|ready|state|_q[[:space:]]*\<=|\?) ]]; then
        kind=control
      else
        kind=data
      fi
      printf '%s\t%s\t%s\t%s\n' "$kind" "$file" "$number" "$name"
      break
    fi
  done <"$operators"
done >"$candidates"

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

next_id=$(awk -F'\t' 'NR > 1 { if ($1 + 0 > max) max = $1 + 0 } END { print max + 1 }' "$table")
control_count=$(((count + 1) / 2))
data_count=$((count - control_count))

for kind in control data; do
  want=$control_count
  [ "$kind" = data ] && want=$data_count
  { grep -P "^$kind\t" "$candidates" || true; } |
    shuf --random-source=<(random_source "$seed-$unit-$kind") |
    while IFS=$'\t' read -r _ file number name; do
      [ "$want" -gt 0 ] || break
      if awk -F'\t' -v f="$file" -v n="$number" '$3 == f && $4 == n { found = 1 } END { exit !found }' "$table"; then
        continue
      fi
      text=$(sed -n "${number}p" "$file")
      old=$(awk -F'\t' -v n="$name" '$1 == n { print $2 }' "$operators")
      new=$(awk -F'\t' -v n="$name" '$1 == n { print $3 }' "$operators")
      mutated=${text/"$old"/"$new"}
      printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$number" "$name" \
        "$text" "$mutated" "$test" >>"$table"
      next_id=$((next_id + 1))
      want=$((want - 1))
    done
  next_id=$(awk -F'\t' 'NR > 1 { if ($1 + 0 > max) max = $1 + 0 } END { print max + 1 }' "$table")
done
