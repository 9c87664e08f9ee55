#!/usr/bin/env bash
# Draw mutant lines once and append them to the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
count=${1:-30}
seed=${2:-wilberforce}
half=$((count / 2))

# List candidate lines: logic statements of unit RTL with an applicable operator
candidates=$(mktemp)
for file in $(grep -v '^#' rtl/synth.f | grep '^rtl/wf_'); do
  awk -v f="$file" '
    /^[ \t]*\/\// { next }
    /^[ \t]*(input|output|wire|reg|localparam|parameter|module|endmodule|`|integer|genvar)/ { next }
    /(==|!=|&&|\|\|| < | > | \+ | - |1'\''b[01]|~|!| & | \| |<<|>>)/ { print f "\t" NR "\t" $0 }
  ' "$file"
done > "$candidates"

# Split control and datapath lines
control='if \(|case|valid|ready|state|full|empty|done|busy|flush|clear|fill|release|credit|ticket|err|last|first'
grep -P "\t.*(${control})" "$candidates" > "$candidates.control" || true
grep -vP "\t.*(${control})" "$candidates" > "$candidates.data" || true

# Skip lines already in the table
touch "$table"
drawn=$(mktemp)
for kind in control data; do
  cut -f1,2 "$table" | sed 's/\t/:/' > "$drawn"
  awk -F'\t' 'NR==FNR { seen[$0] = 1; next } !(($1 ":" $2) in seen)' "$drawn" \
    "$candidates.$kind" \
    | shuf -n "$half" --random-source=<(yes "$seed-$kind") \
    | perl -F'\t' -lane '
        my ($file, $line, $text) = @F[0, 1, 2];
        my @ops = (["==", "!="], ["!=", "=="], ["&&", "||"], ["||", "&&"],
                   [" < ", " <= "], [" > ", " >= "], [" + ", " - "], [" - ", " + "],
                   ["1'"'"'b1", "1'"'"'b0"], ["1'"'"'b0", "1'"'"'b1"], ["<<", ">>"], [">>", "<<"],
                   [" & ", " | "], [" | ", " & "], ["~", ""], ["!", ""]);
        foreach my $op (@ops) {
          my ($from, $to) = @$op;
          my $at = index($text, $from);
          next if $at < 0;
          next if $from eq "!" && substr($text, $at, 2) eq "!=";
          my $new = substr($text, 0, $at) . $to . substr($text, $at + length($from));
          (my $old_trim = $text) =~ s/^\s+//;
          (my $new_trim = $new) =~ s/^\s+//;
          print join("\t", $file, $line, "'"$kind"'", $old_trim, $new_trim);
          last;
        }' >> "$table"
done
echo "mutant table: $(wc -l < "$table") rows in $table"
rm -f "$candidates" "$candidates.control" "$candidates.data" "$drawn"
