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
my (%count, %inside, $module);
open(my $in, '<', $netlist) or die "cells: cannot read $netlist: $!\n";
while (<$in>) {
  if (/^\s*module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_\$]*)/) {
    $module = $1;
    $inside{$module} = {};
  } elsif (defined $module && /^  (\\\S+|[A-Za-z_][A-Za-z0-9_\$]*) +\S.* \($/) {
    $inside{$module}{$1}++;
    $count{$1}++;
  }
}
close($in);
die "cells: no instance found in $netlist\n" unless %count;

my @missing = sort grep { !exists $defined{$_} } keys %count;
if (@missing) {
  print STDERR "cells: no model of ", join(', ', @missing), "\n";
  exit 1;
}

# totals of the hierarchy below the top, the one module that nothing instantiates
my @tops = grep { !exists $count{$_} } keys %inside;
die "cells: ", scalar(@tops), " top modules in $netlist\n" unless @tops == 1;
my (%cells, %seen);
sub expand {
  my ($name, $times) = @_;
  die "cells: $name instantiates itself\n" if $seen{$name}++;
  for my $type (keys %{$inside{$name}}) {
    if (exists $inside{$type}) {
      expand($type, $times * $inside{$name}{$type});
    } else {
      $cells{$type} += $times * $inside{$name}{$type};
    }
  }
  $seen{$name}--;
}
expand($tops[0], 1);

my ($standard, $macros) = (0, 0);
for my $type (keys %cells) {
  if ($type =~ /^fake/) { $macros += $cells{$type} } else { $standard += $cells{$type} }
}
printf "%s: %s with %d standard cells and %d macros in %d modules\n", $netlist, $tops[0],
  $standard, $macros, scalar(keys %inside);
for my $type (sort grep { /^fake/ } keys %cells) {
  printf "  %-24s %d\n", $type, $cells{$type};
}
