#!/usr/bin/env perl
# Counts the cell instances of a netlist by type and fails when a type has no module in the
# netlist or in the model files given after it.
use strict;
use warnings;

die "usage: $0 NETLIST MODEL_FILE...\n" unless @ARGV >= 2;
my ($netlist, @models) = @ARGV;

my %defined;
for my $file ($netlist, @models) {
  open(my $in, '<', $file) or die "cells: cannot read $file: $!\n";
  while (<$in>) {
    $defined{$1} = $file if /^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_\$]*)/;
  }
  close($in);
}

# yosys writes each instance as a line of type, name and an open parenthesis
my %count;
my %netlist_module;
open(my $in, '<', $netlist) or die "cells: cannot read $netlist: $!\n";
while (<$in>) {
  $count{$1}++ if /^  (\\\S+|[A-Za-z_][A-Za-z0-9_\$]*) +\S.* \($/;
}
close($in);
die "cells: no instance found in $netlist\n" unless %count;

my @missing = sort grep { !exists $defined{$_} } keys %count;
my ($cells, $macros, $kept) = (0, 0, 0);
for my $type (keys %count) {
  next unless exists $defined{$type};
  if ($defined{$type} eq $netlist) {
    $kept += $count{$type};
  } elsif ($type =~ /^fake/) {
    $macros += $count{$type};
  } else {
    $cells += $count{$type};
  }
}
printf "%s: %d standard cells, %d macros, %d instances of kept modules\n", $netlist, $cells,
  $macros, $kept;
for my $type (sort grep { /^fake/ } keys %count) {
  printf "  %-24s %d\n", $type, $count{$type};
}
if (@missing) {
  print STDERR "cells: no model of ", join(', ', @missing), "\n";
  exit 1;
}
