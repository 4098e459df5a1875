#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

SEED=${SEED:-erdre-mutants-1}
PER_KIND=${PER_KIND:-15}  # live rows of each kind on the drawn files
FILES=${FILES:-}  # design files to draw from, every unit but the package and top level when empty
table=dv/mutants/mutants.tsv

# Repeatable byte stream for shuf, one per purpose.
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# A unit with its own testbench takes that suite. Any other takes the top-level test that drives
# its unit hardest, which the row's author reviews against the drawn line.
first_test() {
  case $(basename "$1" .sv) in
    erd_fifo | erd_sram_sp | erd_sync | erd_reset_sync) echo wrappers ;;
    erd_booth_* | erd_dadda_tree | erd_prefix_add | erd_product_chain) echo booth ;;
    erd_order_table | erd_order_apply | erd_order_reduce | erd_order_resolve | erd_order_images | \
      erd_report_proc | erd_fwd_history | erd_table_banks)
      echo order_table
      ;;
    erd_exposure | erd_exposure_* | erd_bucket_update | erd_position_* | erd_account_state | \
      erd_credit_check | erd_row_sum)
      echo exposure
      ;;
    erd_regs | erd_axil_slave | erd_staging_bank | erd_ref_tables) echo commit ;;
    erd_ref_price | erd_notional_mul | erd_static_checks | erd_check_eval) echo static_checks ;;
    erd_token_buckets | erd_refill_mul) echo buckets ;;
    erd_kill_walker | erd_rate_kill) echo kill ;;
    erd_audit | erd_audit_counters) echo audit_stall ;;
    erd_verdict_wheel | erd_egress_skid) echo skid_backpressure ;;
    *) echo random_full ;;
  esac
}

if [ ! -f "$table" ]; then
  cat > "$table" << 'EOF'
# Deliberate test bugs. Each row is one planted fault that dv/mutants/run.sh applies only to a copy of
# rtl/ and dv/ under the build folder, never to the working tree. The design carries none of them.
# Drawn by dv/mutants/draw.sh. A row leaves this table only if it does not build or its line is gone.
id	file	line	operator	old	new	kind	test
EOF
fi

candidates=$(mktemp)
kept=$(mktemp)
trap 'rm -f "$candidates" "$kept"' EXIT

# MOVED AND VANISHED LINES
# Existing rows keep their fault. A moved line is followed by its exact text, and a row whose line is
# gone becomes a comment, which is the only way a row leaves the table.
while IFS= read -r row; do
  if [[ $row =~ ^m[0-9]+$'\t' ]]; then
    IFS=$'\t' read -r id file line operator old new kind test <<< "$row"
    if [ "$(sed -n "${line}p" "$file" 2> /dev/null)" != "$old" ]; then
      at=$(grep -n -x -F -- "$old" "$file" 2> /dev/null | cut -d : -f 1 || true)
      if [ -z "$at" ]; then
        echo "$id: $file:$line is gone, row removed" >&2
        row="# $id removed, its line is gone: $file:$line"
      elif [ "$(wc -l <<< "$at")" -eq 1 ]; then
        echo "$id: $file:$line moved to line $at" >&2
        row=$(printf '%s\t' "$id" "$file" "$at" "$operator" "$old" "$new" "$kind")$test
      else
        echo "$id: $file:$line is stale and its text is on several lines, left as it is" >&2
      fi
    fi
  fi
  printf '%s\n' "$row"
done < "$table" > "$kept"
cat "$kept" > "$table"

# DRAWN FILES
declare -A drawn
if [ -n "$FILES" ]; then
  for file in $FILES; do
    if ! [[ $file =~ ^rtl/erd_[a-z0-9_]+\.sv$ && -f $file ]]; then
      echo "error: $file is not a design file in rtl/" >&2
      exit 1
    fi
    drawn[$file]=1
  done
else
  for file in rtl/erd_*.sv; do
    case $file in
      rtl/erd_pkg.sv | rtl/erd_gate.sv) continue ;;
    esac
    drawn[$file]=1
  done
fi

for file in rtl/erd_*.sv; do
  [ -n "${drawn[$file]:-}" ] || continue
  awk -v FILE="$file" -f dv/mutants/operators.awk "$file"
done > "$candidates"

# Only rows on the drawn files count towards PER_KIND, so that a later draw on a few files adds
# rows there whatever the rest of the table holds.
declare -A used count
count[control]=0
count[data]=0
while IFS=$'\t' read -r id file line _ _ _ kind _; do
  [[ $id =~ ^m[0-9]+$ ]] || continue
  used[$file:$line]=1
  [ -z "${drawn[$file]:-}" ] || count[$kind]=$((count[$kind] + 1))
done < "$table"
last=$(grep -o '^#\? *m[0-9]*' "$table" | tr -dc '0-9\n' | sort -n | tail -1 || true)
next=$((10#${last:-0} + 1))

# NEW ROWS
# One shuffle of every logic line, then the fault of each line from its applicable operators.
while IFS=$'\t' read -r file line; do
  [ "${count[control]}" -ge "$PER_KIND" ] && [ "${count[data]}" -ge "$PER_KIND" ] && break
  [ -z "${used[$file:$line]:-}" ] || continue
  row=$(awk -F'\t' -v file="$file" -v line="$line" '$1 == file && $2 == line' "$candidates" \
    | shuf -n 1 --random-source=<(stream "$SEED $file $line"))
  IFS=$'\t' read -r _ _ operator kind old new <<< "$row"
  [ "${count[$kind]}" -lt "$PER_KIND" ] || continue
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$operator" "$old" "$new" \
    "$kind" "$(first_test "$file")" >> "$table"
  used[$file:$line]=1
  count[$kind]=$((count[$kind] + 1))
  next=$((next + 1))
done < <(cut -f 1,2 "$candidates" | uniq | shuf --random-source=<(stream "$SEED"))

echo "mutants.tsv: ${count[control]} control, ${count[data]} data"
