#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines across the RTL units
# =============================================================================
set -euo pipefail

usage() {
  echo "usage: draw.sh -s SEED [-c CONTROL] [-d DATA] [-o TABLE] [--add]" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/../.." && pwd)
seed=
control=15
data=15
table=$root/dv/mutants/mutants.tsv
add=0

while [[ $# -gt 0 ]]; do
  case $1 in
    -s) seed=$2; shift 2 ;;
    -c) control=$2; shift 2 ;;
    -d) data=$2; shift 2 ;;
    -o) table=$2; shift 2 ;;
    --add) add=1; shift ;;
    *) usage ;;
  esac
done
[[ -n $seed ]] || usage

# A drawn table is never redrawn. A later draw only appends rows.
if [[ -e $table && $add -eq 0 ]]; then
  echo "draw.sh: $table exists, use --add with a new seed to append rows" >&2
  exit 1
fi
if [[ ! -e $table && $add -eq 1 ]]; then
  echo "draw.sh: $table does not exist, nothing to add to" >&2
  exit 1
fi
if [[ $add -eq 1 ]] && grep -q "^# draw seed=$seed " "$table"; then
  echo "draw.sh: seed $seed was already drawn into $table" >&2
  exit 1
fi

table=$(realpath -m "$table")
cd "$root"
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# -----------------------------------------------------------------------------
# Units and their tests
# -----------------------------------------------------------------------------

unit_of() {
  case $1 in
    th_ingress*)                       echo th_ingress ;;
    th_tracker | th_trk_*)             echo th_tracker ;;
    th_slc*)                           echo th_slc ;;
    th_dbuf*)                          echo th_dbuf ;;
    th_atomic*)                        echo th_atomic ;;
    th_secded_*)                       echo th_secded ;;
    th_link_*)                         echo th_link ;;
    th_home* | th_*_route | th_rsp_tx) echo th_home ;;
    *)                                 echo "$1" ;;
  esac
}

# Shared modules are tested by the unit that instantiates them.
bench_of() {
  case $1 in
    th_tag_array) echo tb_th_sf ;;
    th_home)      echo - ;;
    *)            echo "tb_$1" ;;
  esac
}

# A unit test is named in the first column of the list, beside its top module.
# A testbench that is not listed yet is named by its top module.
test_of() {
  local bench name=
  bench=$(bench_of "$1")
  if [[ -f dv/tests/cases/unit_tests.txt ]]; then
    name=$(awk -v bench="$bench" '!/^[[:space:]]*(#|$)/ && $3 == bench { print $1; exit }' \
      dv/tests/cases/unit_tests.txt)
  fi
  if [[ -z $name ]] && compgen -G "dv/unit/*/$bench.sv" >/dev/null; then
    name=$bench
  fi
  echo "${name:-smoke}"
}

# -----------------------------------------------------------------------------
# Candidate lines and the operators that apply to each
# -----------------------------------------------------------------------------

# Output per candidate: file, line, class, operators, text. Lines under
# `ifndef SYNTHESIS, declarations, loop headers, bare port connections and
# reset tests are not candidates, nor are generate conditions, which are
# decided at elaboration. Every branch condition counts as control.
read -r -d '' scan_pl <<'PERL' || true
use strict;
use warnings;
my $control = qr/valid|vld|ready|rdy|state|count|cnt|ptr|pointer|credit|crd|grant|gnt|
  arb|busy|full|empty|pend|stall|retry|lock|wait|pick|sel\b|_sel|select|free|alloc|push|
  pop|fire|done|head|tail|age|hit|match|_en\b|enable|kill|cancel|start|idle|last|first|
  owner|next|req\b|_req|ack|wake|park|replay|mode|order|serve|issue|launch|sweep|take|
  step|plan|link|insert|release|waiter|fsm|avail|_ok\b|flag/xi;
require "$ENV{MUTATE_PL}";
for my $file (@ARGV) {
  open(my $fh, '<', $file) or die "$file: $!";
  my $n = 0;
  my $depth = 0;
  while (my $line = <$fh>) {
    $n++;
    chomp $line;
    if ($line =~ /^\s*`ifndef\s+SYNTHESIS/) { $depth = 1; next; }
    if ($depth) {
      $depth++ if $line =~ /^\s*`if/;
      $depth-- if $line =~ /^\s*`endif/;
      next;
    }
    next if $line =~ /\t/;
    next if $line =~ /\$(error|fatal|warning|info|display)|\bassert\b|\bassume\b|\bcover\b/;
    my ($start, $end, $key, $kind) = region($line);
    next unless defined $start;
    my @ops = grep { defined mutate($line, $_) } operators($kind);
    next unless @ops;
    my $class = ($kind eq 'if' || $key =~ $control) ? 'control' : 'data';
    print join("\t", $file, $n, $class, join(',', @ops), $line), "\n";
  }
}
PERL

# Region of the line that a fault may touch, and the operators themselves.
read -r -d '' mutate_pl <<'PERL' || true
use strict;
use warnings;
my $skip = qr/^(input|output|inout|parameter|localparam|logic|wire|reg|bit|int|integer|
  typedef|import|module|function|task|genvar|for|foreach|always\w*|initial|endmodule|end\w*|
  begin|case|casez|unique|priority|default|else\s*begin|generate)\b/x;
my $lhs = qr/[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?:\.\w+)*/;

sub code_of { my ($l) = @_; $l =~ s{\s*//.*$}{}; return $l; }

sub balanced_end {
  my ($s, $open) = @_;
  my $depth = 0;
  for my $i ($open .. length($s) - 1) {
    my $c = substr($s, $i, 1);
    $depth++ if $c eq '(';
    $depth-- if $c eq ')';
    return $i if $depth == 0;
  }
  return undef;
}

# Returns start, end, key and kind of the mutable region
sub region {
  my ($line) = @_;
  my $code = code_of($line);
  my $body = $code;
  my $lead = 0;
  if ($body =~ /^(\s*(?:[A-Z][A-Z0-9_]*(?:\s*,\s*[A-Z][A-Z0-9_]*)*|default)\s*:\s*)(?!:)/) {
    $lead = length($1);
  } elsif ($body =~ /^(\s*)/) {
    $lead = length($1);
  }
  my $rest = substr($body, $lead);
  if ($rest =~ /^((?:end\s+)?(?:else\s+)?if\s*)\(/) {
    my $open = $lead + length($1);
    my $close = balanced_end($body, $open);
    return unless defined $close;
    my $cond = substr($body, $open + 1, $close - $open - 1);
    return if $cond =~ /^\s*!\s*i_rst_n\s*$/;
    return if substr($body, $close) =~ /^\)\s*begin\s*:/;
    return ($open + 1, $close, $cond, 'if');
  }
  return if $rest =~ $skip;
  my ($head, $key, $expr);
  if ($rest =~ /^(assign\s+($lhs)\s*=\s*)(.*?);?\s*$/) {
    ($head, $key, $expr) = ($1, $2, $3);
  } elsif ($rest =~ /^(return\s+)(.*?);?\s*$/) {
    ($head, $key, $expr) = ($1, $2, $2);
  } elsif ($rest =~ /^(($lhs)\s*(?:<=|=)\s*)(.*?);?\s*$/) {
    ($head, $key, $expr) = ($1, $2, $3);
  } elsif ($rest =~ /^(\.(\w+)\s*\()(.*)\)\s*,?\s*$/) {
    ($head, $key, $expr) = ($1, $2, $3);
    return unless $expr =~ /[!~&|=<>+?-]/;
  } else {
    return;
  }
  return ($lead + length($head), $lead + length($head) + length($expr), $key, 'expr');
}

sub operators {
  my ($kind) = @_;
  my @ops = qw(drop-not and-or eq-ne rel add-sub const drop-term off-by-one);
  unshift @ops, 'invert' if $kind eq 'if';
  return @ops;
}

# First match of a pattern in the region, replaced by a function of the match
sub edit_first {
  my ($r, $re, $fn) = @_;
  return undef unless $r =~ $re;
  my ($s, $e) = ($-[0], $+[0]);
  return substr($r, 0, $s) . $fn->(substr($r, $s, $e - $s)) . substr($r, $e);
}

sub mutate {
  my ($line, $op) = @_;
  my ($start, $end) = region($line);
  return undef unless defined $start;
  my $r = substr($line, $start, $end - $start);
  my %swap = ('&&' => '||', '||' => '&&', '==' => '!=', '!=' => '==',
              '<' => '<=', '<=' => '<', '>' => '>=', '>=' => '>',
              ' + ' => ' - ', ' - ' => ' + ', "1'b1" => "1'b0", "1'b0" => "1'b1",
              "'1" => "'0", "'0" => "'1");
  my $new;
  if ($op eq 'invert') {
    $new = "!($r)";
  } elsif ($op eq 'drop-not') {
    $new = edit_first($r, qr/!(?!=)|~(?![&|^])/, sub { '' });
  } elsif ($op eq 'and-or') {
    $new = edit_first($r, qr/&&|\|\|/, sub { $swap{$_[0]} });
  } elsif ($op eq 'eq-ne') {
    $new = edit_first($r, qr/(?<![=!<>])(?:==|!=)(?!=)/, sub { $swap{$_[0]} });
  } elsif ($op eq 'rel') {
    $new = edit_first($r, qr/(?<![<>=!|-])(?:<=|>=|<|>)(?![<>=])/, sub { $swap{$_[0]} });
  } elsif ($op eq 'add-sub') {
    $new = edit_first($r, qr/ [+-] (?!:)/, sub { $swap{$_[0]} });
  } elsif ($op eq 'const') {
    $new = edit_first($r, qr/1'b[01]|(?<![\w'])'[01](?![\w'])/, sub { $swap{$_[0]} });
  } elsif ($op eq 'drop-term') {
    $new = edit_first($r, qr/ (?:\|\||&&|\||&) [!~]?[A-Za-z_][\w.]*(?:\[[^\]]*\])*(?=[\s),;]|$)/,
      sub { '' });
  } elsif ($op eq 'off-by-one') {
    $new = edit_first($r, qr/(?<![\w'.\$])\d+(?![\w'.])/, sub { $_[0] + 1 });
  }
  return undef unless defined $new && $new ne $r;
  return substr($line, 0, $start) . $new . substr($line, $end);
}
1;
PERL

printf '%s\n' "$mutate_pl" >"$work/mutate.pl"
export MUTATE_PL=$work/mutate.pl

# Packages hold types and constants only
mapfile -t files < <(grep -v '^\s*\(#\|//\|$\)' rtl/th_home.f | grep -v '_pkg\.sv$')
perl -e "$scan_pl" "${files[@]}" >"$work/scan.tsv"

# Lines already in the table are not drawn again
if [[ $add -eq 1 ]]; then
  awk -F'\t' '!/^#/ && $1 != "id" { print $3 "\t" $5 }' "$table" | sort -u >"$work/taken.tsv"
  awk -F'\t' 'NR == FNR { taken[$0] = 1; next } !(($1 "\t" $5) in taken)' \
    "$work/taken.tsv" "$work/scan.tsv" >"$work/free.tsv"
  mv "$work/free.tsv" "$work/scan.tsv"
fi

while IFS=$'\t' read -r file line class ops text; do
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$(unit_of "$(basename "$file" .sv)")" \
    "$file" "$line" "$class" "$ops" "$text"
done <"$work/scan.tsv" >"$work/candidates.tsv"

# -----------------------------------------------------------------------------
# Quotas per unit, in proportion to candidate count
# -----------------------------------------------------------------------------

# Largest remainder, ties broken by unit name
quota() {
  local class=$1 total=$2
  awk -F'\t' -v class="$class" '$4 == class { n[$1]++ } END { for (u in n) print u "\t" n[u] }' \
    "$work/candidates.tsv" | sort |
    awk -F'\t' -v total="$total" '
      { unit[NR] = $1; n[NR] = $2; sum += $2 }
      END {
        given = 0
        for (i = 1; i <= NR; i++) {
          exact = total * n[i] / sum
          q[i] = int(exact)
          rem[i] = exact - q[i]
          given += q[i]
        }
        while (given < total) {
          best = 0
          for (i = 1; i <= NR; i++)
            if (q[i] < n[i] && (best == 0 || rem[i] > rem[best])) best = i
          if (best == 0) break
          q[best]++; rem[best] = -1; given++
        }
        for (i = 1; i <= NR; i++) if (q[i] > 0) print unit[i] "\t" q[i]
      }'
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

: >"$work/drawn.tsv"
for class in control data; do
  total=$control
  [[ $class == data ]] && total=$data
  while IFS=$'\t' read -r unit count; do
    awk -F'\t' -v unit="$unit" -v class="$class" '$1 == unit && $4 == class' \
      "$work/candidates.tsv" |
      shuf -n "$count" --random-source=<(yes "$seed") >>"$work/drawn.tsv"
  done < <(quota "$class" "$total")
done

last=0
if [[ $add -eq 1 ]]; then
  last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > last) last = n }
                     END { print last + 0 }' "$table")
fi

{
  if [[ $add -eq 0 ]]; then
    cat <<'HEAD'
# =============================================================================
# mutants.tsv : one-line RTL faults and the test that catches each
# =============================================================================
# Every row is a deliberate bug, applied by dv/mutants/run.sh only to a copy of
# rtl/ in the build folder and never to the shipped RTL.
HEAD
    printf 'id\tunit\tfile\tline\told\tnew\tclass\ttest\tstatus\n'
  fi
  echo "# draw seed=$seed control=$control data=$data from rtl/th_home.f"

  id=$last
  while IFS=$'\t' read -r unit file line class ops text; do
    id=$((id + 1))
    name=$(printf 'm%02d' "$id")
    op=$(tr ',' '\n' <<<"$ops" | shuf -n 1 --random-source=<(yes "$seed$name"))
    new=$(perl -e 'require $ENV{MUTATE_PL}; print mutate($ARGV[0], $ARGV[1]);' "$text" "$op")
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
      "$name" "$unit" "$file" "$line" "$text" "$new" "$class" "$(test_of "$unit")" pending
  done <"$work/drawn.tsv"
} >>"$table"

echo "draw.sh: $(grep -c $'\tpending$' "$table") pending rows in $table"
