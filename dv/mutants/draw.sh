#!/usr/bin/env bash
# Draw mutant lines and append them to the mutant table
set -euo pipefail
cd "$(dirname "$0")/../.."

# The NPU's table by default; MUTANT_DIR selects another block's folder
mutant_dir=${MUTANT_DIR:-dv/mutants}
table=$mutant_dir/mutants.tsv
want=${1:-30}
seed=${2:-wilberforce}
if [ "$mutant_dir" = dv/mutants ]; then
  file_list=rtl/synth.f
  file_prefix=rtl/wf_
else
  file_list=rtl/rdr/synth.f
  file_prefix=rtl/rdr/wf_rdr_
  # Generated constant tables are not hand-written logic
  skip_files='wf_rdr_twiddle.v|wf_rdr_log2.v'
fi
rdr_top_case=${RDR_MUTANT_CASE:-frame_basic}

# Count the live rows of each kind, whose old text is still in its file
live_control=0
live_data=0
if [ -s "$table" ]; then
  while IFS=$'\t' read -r id file line kind old new test; do
    if python3 dv/mutants/apply.py "$file" "$line" "$old" > /dev/null; then
      if [ "$kind" = control ]; then live_control=$((live_control + 1)); else live_data=$((live_data + 1)); fi
    else
      echo "mutant table: row $id has lost its line in $file"
    fi
  done < <(tail -n +2 "$table")
fi
need_control=$(((want + 1) / 2 - live_control))
need_data=$((want / 2 - live_data))
[ "$need_control" -gt 0 ] || need_control=0
[ "$need_data" -gt 0 ] || need_data=0
echo "mutant table: $live_control control and $live_data data rows live, drawing $need_control and $need_data"
if [ $((need_control + need_data)) -eq 0 ]; then
  exit 0
fi

# List candidate lines: logic statements of unit RTL with an applicable operator
candidates=$(mktemp)
for file in $(grep -v '^#' "$file_list" | grep "^$file_prefix" | grep -Ev "${skip_files:-^$}"); do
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

# Start the table with its header
[ -s "$table" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
last_id=$(tail -n +2 "$table" | cut -f1 | sort -n | tail -1)
next_id=$((${last_id:-0} + 1))
drawn=$(mktemp)
rows=$(mktemp)
for kind in control data; do
  need=need_$kind
  # Leave out lines already in the table, matched by file and by text with
  # blanks collapsed as the runner compares them
  tail -n +2 "$table" | awk -F'\t' '{ text = $5; gsub(/[ \t]+/, " ", text);
    sub(/^ /, "", text); sub(/ $/, "", text); print $2 "\t" text }' > "$drawn"
  # Keep the seen list non-empty, since awk reads an empty first file as the second
  echo "(none)" >> "$drawn"
  awk -F'\t' 'NR==FNR { seen[$0] = 1; next }
    { text = $3; gsub(/[ \t]+/, " ", text); sub(/^ /, "", text); sub(/ $/, "", text)
      if (!(($1 "\t" text) in seen)) print }' "$drawn" \
    "$candidates.$kind" \
    | shuf -n "${!need}" --random-source=<(yes "$seed-$kind-$next_id") \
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
        }' >> "$rows"
done

# Number the rows and name the test that must catch each one
while IFS=$'\t' read -r file line kind old new; do
  case $(basename "$file") in
    wf_rdr_fft*) test=rdr-unit-fft ;;
    wf_rdr_cfar*) test=rdr-unit-cfar ;;
    wf_rdr_*) test=rdr-top:$rdr_top_case ;;
    wf_tenc*) test=unit-tenc ;;
    wf_spad* | wf_sram*) test=unit-spad ;;
    wf_pe* | wf_hist* | wf_addtree* | wf_clk_gate*) test=unit-pe ;;
    wf_post*) test=unit-post ;;
    wf_opf*) test=unit-opf ;;
    wf_dma* | wf_fifo*) test=unit-dma ;;
    wf_cmd* | wf_regs* | wf_reset_sync*) test=unit-cmd ;;
    *) test=top:conv3x3_s1_pad1_int8 ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$table"
  next_id=$((next_id + 1))
done < "$rows"
echo "mutant table: $(($(wc -l < "$table") - 1)) rows in $table"
rm -f "$candidates" "$candidates.control" "$candidates.data" "$drawn" "$rows"
