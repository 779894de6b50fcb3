#!/usr/bin/env perl
# =============================================================================
# exclude.pl : list the RTL lines named by the coverage exclusions
# =============================================================================
use strict;
use warnings;

# Output: file, line and reason, one excluded line per row
open(my $rules, '<', $ARGV[0]) or die "$ARGV[0]: $!";
while (my $rule = <$rules>) {
  next if $rule =~ /^\s*(#|$)/;
  chomp $rule;
  my ($pattern, $region, $reason) = split(/\s+/, $rule, 3);
  die "exclude.pl: rule without a reason: $rule\n" unless defined $reason && $reason ne '';
  for my $file (glob $pattern) {
    open(my $fh, '<', $file) or die "$file: $!";
    my $n     = 0;
    my $depth = 0;
    my $inside = 0;
    while (my $line = <$fh>) {
      $n++;
      my $take = 0;
      if ($region eq 'ifndef-SYNTHESIS') {
        if ($depth) {
          $take = 1;
          $depth++ if $line =~ /^\s*`if/;
          $depth-- if $line =~ /^\s*`endif/;
        } elsif ($line =~ /^\s*`ifndef\s+SYNTHESIS\b/) {
          $take  = 1;
          $depth = 1;
        }
      } elsif ($region =~ /^function-(\w+)$/) {
        my $name = $1;
        if ($inside) {
          $take   = 1;
          $inside = 0 if $line =~ /^\s*endfunction\b/;
        } elsif ($line =~ /^\s*function\b.*\b\Q$name\E\s*\(/) {
          $take   = 1;
          $inside = 1;
        }
      } elsif ($region =~ /^(\d+)-(\d+)$/) {
        $take = $n >= $1 && $n <= $2;
      } else {
        die "exclude.pl: unknown region $region\n";
      }
      print "$file\t$n\t$reason\n" if $take;
    }
  }
}
