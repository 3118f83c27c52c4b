#!/usr/bin/env bash
# Draws one-line mutant sites for a unit and appends them to the mutant table
set -euo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
random_source=dv/tests/cases/mutant_random.bin
total=30

# Unit top modules
declare -A unit_tops=(
  [predictor]="obl_bypass_pred"
  [rename]="obl_bypass_rename obl_ssn_alloc"
  [load_pipe]="obl_load_pipe"
  [commit_pipe]="obl_commit_pipe"
  [store_buffer]="obl_store_buffer"
  [svw]="obl_svw"
  [verify]="obl_verify"
)
units="predictor rename load_pipe commit_pipe store_buffer svw verify"

# A unit owns the files below its top modules, less packages and the shared wrappers.
unit_files() {
  local top files=""
  for top in ${unit_tops[$1]}; do
    files+=$(slang -q --top "$top" -f rtl/obl_rtl.f --depfile-trim --Mmodule /dev/stdout)$'\n' ||
      { echo "$top does not elaborate" >&2; return 1; }
  done
  grep -v -E '^$|_pkg\.sv$|/obl_ram_[a-z_]*\.sv$|/obl_reset_sync\.sv$' <<< "$files" | awk '!seen[$0]++'
}

logic_lines() {
  sed -e 's|//.*||' "$@" | grep -c '[^[:space:]]'
}

if [ "${1:-}" = split ]; then
  split_file=$(mktemp)
  trap 'rm -f "$split_file"' EXIT
  for unit in $units; do
    files=$(unit_files "$unit") || exit 1
    echo "$unit $(logic_lines $files)"
  done > "$split_file"
  awk -v total=$total '
    { unit[NR] = $1; lines[NR] = $2; sum += $2 }
    END {
      for (i = 1; i <= NR; i++) { share[i] = int(total * lines[i] / sum); rest[i] = total * lines[i] / sum - share[i]; given += share[i] }
      for (; given < total; given++) { best = 0; for (i = 1; i <= NR; i++) if (best == 0 || rest[i] > rest[best]) best = i; share[best]++; rest[best] = -1 }
      for (i = 1; i <= NR; i++) printf "%s %d lines, %d mutants\n", unit[i], lines[i], share[i]
    }' "$split_file"
  exit 0
fi

[ $# -eq 3 ] || { echo "usage: $0 split | $0 UNIT COUNT SUITE/TEST:SEED" >&2; exit 2; }
unit=$1
count=$2
test_run=$3
[ -n "${unit_tops[$unit]:-}" ] || { echo "unknown unit $unit" >&2; exit 2; }
[ -f "$table" ] || { echo "$table is missing" >&2; exit 1; }
[ -f "$random_source" ] || { echo "$random_source is missing" >&2; exit 1; }

# Sites
# Every logic line gets the first operator of the fixed list that applies to it,
# with part-selects and the target of an assignment left alone. Lines that name
# a condition, a handshake or pipeline state count as control logic.
sites=$(mktemp)
trap 'rm -f "$sites"' EXIT
files=$(unit_files "$unit") || exit 1
for file in $files; do
  perl -ne '
    chomp; my $line = $_; (my $code = $line) =~ s{\s*//.*}{};
    next if $code !~ /\S/;
    next if $code =~ /^\s*(logic|input|output|inout|localparam|parameter|typedef|import|module|endmodule|function|endfunction|package|endpackage|genvar|for|generate|endgenerate|\.|\)|`|\$)/;
    my ($head, $expr) = ("", $code);
    if ($code !~ /^\s*(if|else|end|case|unique|priority|return)\b/ && $code =~ /^(.*?[^=!<>]\s*(?:<=|=)(?!=))(.*)$/) {
      ($head, $expr) = ($1, $2);
    }
    # Hide part-selects so that operators inside brackets are never picked.
    my $masked = $expr; 1 while $masked =~ s/\[([^\[\]]*)\]/"{" . ("#" x length($1)) . "}"/e;
    my @ops = (
      [qr/==/, "!="], [qr/!=/, "=="], [qr/&&/, "||"], [qr/\|\|/, "&&"],
      ["ternary"],
      [qr/(?<![<>=!])>=/, ">"], [qr/(?<![<>=!])<=/, "<"], [qr/(?<![<>=!-])>(?![>=])/, ">="], [qr/(?<![<=])<(?![<=])/, "<="],
      [qr/(?<![+])\+(?![+:=])/, "-"], [qr/(?<![-])-(?![->:=])/, "+"],
      [qr/(?<![&])&(?![&=])/, "|"], [qr/(?<![|])\|(?![|=])/, "&"],
      [qr/~/, ""], [qr/!(?!=)/, ""],
      ["constant"], ["condition"],
    );
    my $new;
    for my $op (@ops) {
      my $kind = $op->[0];
      if ($kind eq "ternary") {
        next unless $masked =~ /^([^?]*\?\s*)([^?:]+?)(\s*:\s*)([^?:;]+?)(\s*;\s*)$/;
        my @at = ($-[2], $+[2], $-[4], $+[4]);
        my ($a, $b) = (substr($expr, $at[0], $at[1] - $at[0]), substr($expr, $at[2], $at[3] - $at[2]));
        $new = substr($expr, 0, $at[0]) . $b . substr($expr, $at[1], $at[2] - $at[1]) . $a . substr($expr, $at[3]);
      } elsif ($kind eq "constant") {
        next unless $masked =~ /(?<![\w\x27#])(\d+\x27[bdh])?(\d+)(?![\w\x27#]|\s*\{)/;
        my ($from, $to, $prefix, $value) = ($-[0], $+[0], $1 // "", $2);
        $new = substr($expr, 0, $from) . $prefix . ($prefix =~ /b$/ ? ($value eq "1" ? "0" : "1") : $value + 1) . substr($expr, $to);
      } elsif ($kind eq "condition") {
        next unless $head eq "" && $expr =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$/;
        $new = "$1(1\x27b0)" . ($3 // "");
      } else {
        next unless $masked =~ $kind;
        $new = substr($expr, 0, $-[0]) . $op->[1] . substr($expr, $+[0]);
      }
      last;
    }
    next unless defined $new;
    my $control = $code =~ /\b(if|case)\b|\?|valid|ready|fire|stall|flush|squash|hold|kill|full|empty|state|enable|_en\b|grant|busy|pending|wait|count|head|tail|ptr|alloc|retire|drain/ ? "control" : "data";
    (my $old = $line) =~ s/^\s+//; (my $mutated = $head . $new . substr($line, length($code))) =~ s/^\s+//;
    print join("\t", $control, $ARGV, $., $old, $mutated), "\n";
  ' "$file"
done > "$sites"

# Control rows make up half of the whole table, so this draw tops them up.
rows=$(awk '!/^#/' "$table" | wc -l)
control_rows=$(awk -F'\t' '!/^#/ && $3 == "control"' "$table" | wc -l)
want_control=$(( (rows + count + 1) / 2 - control_rows ))
[ $want_control -ge 0 ] || want_control=0
[ $want_control -le "$count" ] || want_control=$count

fresh() {
  awk -F'\t' -v kind="$1" 'NR == FNR { if (!/^#/) taken[$4 "\t" $6] = 1; next }
    $1 == kind && !taken[$2 "\t" $4]' "$table" "$sites" | shuf --random-source="$random_source"
}
control_sites=$(fresh control)
data_sites=$(fresh data)
control_count=$(grep -c . <<< "$control_sites" || true)
data_count=$(grep -c . <<< "$data_sites" || true)
[ $((count - want_control)) -le "$data_count" ] || want_control=$((count - data_count))
[ "$want_control" -le "$control_count" ] || want_control=$control_count
drawn=$( { awk -v n=$want_control 'NR <= n' <<< "$control_sites"; awk -v n=$((count - want_control)) 'NR <= n' <<< "$data_sites"; } | grep .)
[ "$(grep -c . <<< "$drawn")" -eq "$count" ] || { echo "not enough sites in $unit" >&2; exit 1; }

last_id=$(awk -F'\t' '!/^#/ && $1 ~ /^[0-9]+$/ { if ($1 > id) id = $1 } END { print id + 0 }' "$table")
awk -F'\t' -v OFS='\t' -v unit="$unit" -v test="$test_run" -v id="$last_id" \
  '{ print ++id, unit, $1, $2, $3, $4, $5, test, "" }' <<< "$drawn" >> "$table"
echo "added $count $unit rows to $table"
