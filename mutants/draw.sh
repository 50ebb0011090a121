#!/usr/bin/env bash
# Mutation fault draw
#
#   mutants/draw.sh [-a] [-q quota] [seed]
#
# Without -a the table must not exist yet. With -a and a new seed, more rows are appended
# and lines already in the table are skipped. The quota lists unit:control:data counts; by
# default it draws 30 rows, five a unit, half of them in control logic. A later draw that
# refills the table after rows left it names only the units whose lines changed.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/mutants/table.tsv
append=0
quota=(front:3:2 memory:2:3 slots:3:2 lane:2:3 verifier:3:2 tracker:2:3)
if [[ ${1:-} == -a ]]; then
  append=1
  shift
fi
if [[ ${1:-} == -q ]]; then
  read -r -a quota <<< "$2"
  shift 2
fi
seed=${1:-pupuke-mutants-1}

# Refuse to redraw
if [[ -e $table && $append == 0 ]]; then
  echo "draw: $table exists, later draws only add rows (-a with a new seed)" >&2
  exit 1
fi

# Seeded byte stream, so that every draw can be repeated
stream() { openssl enc -aes-256-ctr -pass pass:"$1" -md sha256 -nosalt < /dev/zero 2> /dev/null; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# List candidate lines with their faults
cd "$root"
echo "draw: listing candidate lines of rtl/core"
perl - rtl/core/ppk_*.sv > "$work/candidates" << 'PERL'
use strict;
use warnings;

sub unit_of {
  my ($file) = @_;
  return 'front'    if $file =~ /ppk_(csr|irq|ring_fetch|desc_check|dispatch)/;
  return 'memory'   if $file =~ /ppk_(axi_mgr|dma|ctx_)/;
  return 'slots'    if $file =~ /ppk_(rsm|result)/;
  return 'lane'     if $file =~ /ppk_(lane|decode|prefilter|history)/;
  return 'verifier' if $file =~ /ppk_(verify|lit_store|store_xbar|fanout|approx)/;
  return 'tracker'  if $file =~ /ppk_track/;
  return '';
}

my $paren = qr/(\((?:[^()]++|(?-1))*\))/;
my $index = qr/\[(?:[^\[\]]|\[[^\]]*\])*\]/;
my $lhs_tail = qr/(?:\s*$index)*\s*<?=\s*$/;
my $lhs   = qr/(?:\{[^}]*\}|[\w.]+(?:\s*$index)*(?:\.\w+(?:\s*$index)*)*)/;

# Split into fixed text and the expression a fault may touch
sub split_line {
  my ($text) = @_;
  return ($1, $2, $3, 'if') if $text =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)$paren(.*)$/;
  return ($1, $2, '', 'assign') if $text =~ /^(\s*(?:\w+\s*:\s*)?(?:assign\s+)?$lhs\s*<?=\s*)(?!=)(.*)$/;
  return ($1, $2, '', 'return') if $text =~ /^(\s*return\s+)(.*)$/;
  return ('', $text, '', 'more');
}

# One candidate per operator that applies, first occurrence only
sub faults {
  my ($pre, $expr, $post, $form) = @_;
  my @out;
  my @ops = (
    [qr/(?<![=!<>])==(?!=)/, '!='], [qr/!=/, '=='],
    [qr/(?<![<])<=/, '<'], [qr/(?<![<])<(?![<=])/, '<='],
    [qr/(?<![>])>=/, '>'], [qr/(?<![>\-])>(?![>=])/, '>='],
    [qr/&&/, '||'], [qr/\|\|/, '&&'], [qr/!(?!=)/, ''],
    [qr/(?<=\s)\+(\s+(?:\d+'[bdh])?1\b)/, '-$1'], [qr/(?<=\s)-(\s+(?:\d+'[bdh])?1\b)/, '+$1'],
    [qr/1'b0/, "1'b1"], [qr/1'b1/, "1'b0"], [qr/(?<![\w'])'0\b/, "'1"], [qr/(?<![\w'])'1\b/, "'0"],
    [qr/(?<![&])&(?![&])/, '|'], [qr/(?<![|\w\s(])\s\|(?![|])/, ' &'],
  );
  for my $op (@ops) {
    my ($from, $to) = @$op;
    my $new = $expr;
    if ($new =~ s/$from/"\"$to\""/ee) { push @out, $pre . $new . $post; }
  }
  my $index = $expr;
  push @out, $pre . $index . $post if $index =~ s/\[(\d+)\]/'[' . ($1 ^ 1) . ']'/e;
  if ($form eq 'if') {
    push @out, $pre . '(!' . substr($expr, 1) . $post;
    push @out, $pre . "(1'b1)" . $post;
  }
  if ($form eq 'assign' && $expr !~ /^'|^\d/ && $expr =~ /;\s*$/ && $pre =~ /(valid|ready|_en|enable|fire)(_[qdn])?$lhs_tail/) {
    push @out, $pre . "1'b1;";
  }
  if (!@out && $form eq 'assign' && $expr =~ /^(.*\S)\s*;\s*$/) {
    push @out, $pre . "~($1);";
  }
  my %seen;
  return grep { $_ ne $pre . $expr . $post && !$seen{$_}++ } @out;
}

for my $file (@ARGV) {
  next if $file =~ /_pkg\.sv$|ppk_top\.sv$/;
  my $unit = unit_of($file) or next;
  open my $in, '<', $file or die "$file: $!";
  my @lines = <$in>;
  close $in;
  chomp @lines;
  my %count;
  $count{$_}++ for @lines;
  for my $number (1 .. @lines) {
    my $text = $lines[$number - 1];
    my $code = $text =~ s{\s*//.*$}{}r;

    # Skip blanks, comments, declarations, port lists, begin/end and instances
    next if $code =~ /^\s*$/ || $count{$text} > 1;
    next if $code =~ /^\s*[.)#(]/;
    next if $code =~ /^\s*(module|endmodule|import|input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|function|endfunction|task|endtask|always\w*|initial|generate|endgenerate|case|casez|unique|priority|endcase|for|begin|end\w*|else)\b(?!\s+if\b)/
        && $code !~ /^\s*end\s+else\s+if\b/;
    next if $code =~ /^\s*(?!assign\b|if\b|return\b)\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,=]/;
    next if $code =~ /^\s*\w+\s+(#\s*\(|u_\w+)/;
    next if $code =~ /^\s*[\w:,\s']+:\s*(begin)?\s*$/;
    next if $code =~ /rst_n|\$(display|error|fatal|warning|info)|\bassert\b/;

    my ($pre, $expr, $post, $form) = split_line($code);
    my @new = faults($pre, $expr, $post, $form);
    next unless @new;
    my $tail = substr($text, length $code);
    @new = map { $_ . $tail } @new;

    # Conditions, compares, enables, handshakes, states and counters are control
    my $control = $form eq 'if' || $expr =~ /==|!=|[<>]=?|&&|\|\||!|\?/
        || $pre =~ /(valid|ready|_en|enable|fire|state|count|cnt|ptr|busy|full|empty|done)(_[qdn])?$lhs_tail/;
    print join("\t", $unit, $control ? 'control' : 'data', $file, $number, $text,
               join("\x1e", @new)), "\n";
  }
}
PERL

# Test of each file
test_of() {
  case $1 in
    *ppk_dispatch*) echo "make -f dv/unit/dispatch/unit.mk dispatch-unit-verilator" ;;
    *ppk_ctx_*) echo "make -f dv/unit/ctx/unit.mk ctx-verilator" ;;
    *ppk_rsm*) echo "make -f dv/unit/rsm/unit.mk verilator" ;;
    *ppk_lane* | *ppk_decode* | *ppk_prefilter* | *ppk_history*)
      echo "make -f dv/unit/lane/unit.mk sim-verilator" ;;
    *ppk_approx*) echo "make -f dv/unit/approx/unit.mk approx-verilator" ;;
    *ppk_verify* | *ppk_lit_store* | *ppk_store_xbar* | *ppk_fanout*)
      echo "make -f dv/unit/verify/unit.mk verify-verilator" ;;
    *ppk_track*) echo "make -f dv/unit/track/unit.mk verilator" ;;
    *) echo "waiting for the top-level tests" ;;
  esac
}

# Drop lines already drawn
if [[ $append == 1 ]]; then
  cut -f2,4 "$table" | tail -n +2 > "$work/drawn"
  awk -F'\t' 'NR == FNR { drawn[$0] = 1; next } !(($3 "\t" $5) in drawn)' \
    "$work/drawn" "$work/candidates" > "$work/left"
  mv "$work/left" "$work/candidates"
  # Number after the highest id in the table, so ids of rows that left are not reused
  next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed 's/^0*//') + 1 ))
else
  printf 'id\tfile\tline\told\tnew\tunit\tkind\ttest\tstatus\n' > "$work/table"
  next_id=1
fi
cut -f1,2 "$work/candidates" | sort | uniq -c | sed 's/^ */draw: /'

# Draw each unit's control and data lines
for entry in "${quota[@]}"; do
  IFS=: read -r unit control data <<< "$entry"
  for kind in control data; do
    count=$control
    [[ $kind == data ]] && count=$data
    [[ $count -gt 0 ]] || continue
    awk -F'\t' -v unit="$unit" -v kind="$kind" '$1 == unit && $2 == kind' "$work/candidates" |
      shuf -n "$count" --random-source=<(stream "$seed/$unit/$kind")
  done
done > "$work/drawn_lines"

# Pick each line's fault and write the rows
id=$next_id
while IFS=$'\t' read -r unit kind file line old faults; do
  new=$(tr '\036' '\n' <<< "$faults" | shuf -n 1 --random-source=<(stream "$seed/$file/$line"))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$file" "$line" "$old" "$new" "$unit" \
    "$kind" "$(test_of "$file")" >> "$work/table"
  echo "draw: M$(printf %02d "$id") $file:$line ($unit, $kind)"
  id=$((id + 1))
done < "$work/drawn_lines"

cat "$work/table" >> "$table"
echo "draw: $((id - next_id)) rows written to $table"
