#!/usr/bin/env perl
use strict;
use warnings;
use Getopt::Long;

my ($data, $exclusions, $unhit_list, $without, $target) = ('', '', '', '', 90);
GetOptions(
  'data=s'       => \$data,
  'exclusions=s' => \$exclusions,
  'unhit=s'      => \$unhit_list,
  'without=s'    => \$without,
  'target=f'     => \$target,
) or die "coverage: bad option\n";
my @cover_sources = @ARGV;
my $failed = 0;

sub fail {
  print "FAIL: $_[0]\n";
  $failed = 1;
}

sub unit_of {
  my ($file) = @_;
  my ($base) = $file =~ m{([^/]+)\.sv$};
  return $1 if $base =~ /^(hfh_rx_parse|hfh_ram_1r1w|hfh_ram_sp|hfh_reset_sync)/;
  return $1 if $base =~ /^(hfh_[a-z]+)/;
  return $base;
}

sub expand_lines {
  my ($spec) = @_;
  my @lines;
  for my $part (split /,/, $spec) {
    if ($part =~ /^(\d+)-(\d+)$/) {
      push @lines, $1 .. $2;
    } elsif ($part =~ /^(\d+)$/) {
      push @lines, $1;
    } else {
      return;
    }
  }
  return @lines;
}

# exclusions
my (@line_rules, %bin_rules);
open my $ex, '<', $exclusions or die "coverage: cannot read $exclusions\n";
while (<$ex>) {
  chomp;
  next if /^\s*(#|$)/;
  if (/^(rtl\/\S+\.sv)\s+(\d+)(?:-(\d+))?\s+(\S.*)$/) {
    push @line_rules, { text => $_, file => $1, first => $2, last => $3 // $2, used => 0 };
  } elsif (/^cover\s+(\S+)\s+(\S.*)$/) {
    $bin_rules{$1} = { text => $_, used => 0 };
  } else {
    fail("$exclusions line $.: neither a line range nor a cover bin with a reason");
  }
}
close $ex;

# cover bins known to stay unhit, each with its reason
my %known_unhit;
if ($unhit_list) {
  open my $list, '<', $unhit_list or die "coverage: cannot read $unhit_list\n";
  while (<$list>) {
    chomp;
    next if /^\s*(#|$)/;
    if (/^(\S+)\s+(\S.*)$/) {
      $known_unhit{$1} = $2;
    } else {
      fail("$unhit_list line $.: a cover bin without a reason");
    }
  }
  close $list;
}

sub excluded_line {
  my ($file, $line) = @_;
  for my $rule (@line_rules) {
    if ($rule->{file} eq $file && $line >= $rule->{first} && $line <= $rule->{last}) {
      $rule->{used} = 1;
      return 1;
    }
  }
  return 0;
}

# coverage points
my (%line_hits, %branch_hits, %bin_hits, %groups_seen);
open my $in, '<', $data or die "coverage: cannot read $data\n";
my $points = 0;
while (<$in>) {
  chomp;
  next if /^# SystemC::Coverage-3$/;
  unless (/^C '(.*)' (\d+)$/) {
    fail("$data line $.: unparsed line");
    next;
  }
  my ($key, $count) = ($1, $2);
  my %field;
  for my $pair (split /\x01/, $key) {
    next if $pair eq '';
    my ($name, $value) = split /\x02/, $pair, 2;
    $field{$name} = $value // '';
  }
  $points++;
  my $type = $field{t} // '';
  my $file = $field{f} // '';

  if ($type eq 'covergroup') {
    my ($group) = ($field{page} // '') =~ m{^v_covergroup/(\S+)$};
    my $bin = $field{h} // '';
    unless (defined $group && $bin ne '') {
      fail("$data line $.: covergroup point without a name");
      next;
    }
    $groups_seen{$group} = 1;
    $bin_hits{$bin} += $count;
    next;
  }

  next unless $type eq 'line' || $type eq 'branch';
  $file =~ s{^.*?/(rtl/)}{$1};
  next unless $file =~ m{^rtl/[^/]+\.sv$};
  my $first = $field{l};
  unless (defined $first && $first =~ /^\d+$/) {
    fail("$data line $.: coverage point without a line");
    next;
  }

  my @lines = expand_lines($field{S} // $first);
  unless (@lines) {
    fail("$data line $.: unparsed line span '$field{S}'");
    next;
  }
  if ($type eq 'line') {
    for my $line (@lines) {
      next if excluded_line($file, $line);
      $line_hits{$file}{$line} += $count;
    }
  }
  my $kind = $field{o} // '';
  if ($type eq 'branch' || $kind ne 'block') {
    next if excluded_line($file, $first);
    my $column = $field{n} // 0;
    $branch_hits{$file}{"$first:$column:$kind"} += $count;
  }
}
close $in;
fail("$data holds no coverage point") if $points == 0;
fail("$data holds no line of rtl/") unless %line_hits;

# lines and branches by unit and file
my (%unit_total, @low_files);
for my $file (sort keys %line_hits) {
  my $unit = unit_of($file);
  my @lines = values %{ $line_hits{$file} };
  my @branches = values %{ $branch_hits{$file} // {} };
  my %sum = (
    lines         => scalar @lines,
    lines_hit     => scalar(grep { $_ > 0 } @lines),
    branches      => scalar @branches,
    branches_hit  => scalar(grep { $_ > 0 } @branches),
  );
  for my $name (keys %sum) {
    $unit_total{$unit}{$name} += $sum{$name};
    $unit_total{'all'}{$name} += $sum{$name};
  }
  my $line_percent = 100 * $sum{lines_hit} / $sum{lines};
  my $branch_percent = $sum{branches} ? 100 * $sum{branches_hit} / $sum{branches} : 100;
  if ($line_percent < $target || $branch_percent < $target) {
    push @low_files, sprintf '%-28s lines %5.1f%%  branches %5.1f%%', $file, $line_percent,
      $branch_percent;
  }
}

sub percent {
  my ($hit, $total) = @_;
  return $total ? sprintf('%5.1f%%', 100 * $hit / $total) : '    - ';
}

print "line and branch coverage of rtl/, target $target%\n\n";
printf "%-16s %15s %8s %17s %8s\n", 'unit', 'lines', '', 'branches', '';
for my $unit ((sort grep { $_ ne 'all' } keys %unit_total), 'all') {
  my $sum = $unit_total{$unit};
  printf "%-16s %7d of %5d %8s %9d of %5d %8s\n", $unit, $sum->{lines_hit}, $sum->{lines},
    percent($sum->{lines_hit}, $sum->{lines}), $sum->{branches_hit}, $sum->{branches},
    percent($sum->{branches_hit}, $sum->{branches});
}

print "\nfiles below target:\n";
print @low_files ? map { "  $_\n" } @low_files : "  none\n";

my $all = $unit_total{'all'};
if ($all && $all->{lines}) {
  my $line_percent = 100 * $all->{lines_hit} / $all->{lines};
  my $branch_percent = $all->{branches} ? 100 * $all->{branches_hit} / $all->{branches} : 0;
  fail(sprintf 'line coverage %.1f%% is below %s%%', $line_percent, $target)
    if $line_percent < $target;
  fail(sprintf 'branch coverage %.1f%% is below %s%%', $branch_percent, $target)
    if $branch_percent < $target;
}

# cover points
my %groups_declared;
for my $source (@cover_sources) {
  open my $sv, '<', $source or die "coverage: cannot read $source\n";
  while (<$sv>) {
    $groups_declared{$1} = $source if /^\s*covergroup\s+(\w+)/;
  }
  close $sv;
}
my (@unhit, @known);
for my $bin (sort keys %bin_hits) {
  $bin_rules{$bin}{used} = 1 if $bin_rules{$bin};
  next if $bin_hits{$bin} > 0 || $bin_rules{$bin};
  if (exists $known_unhit{$bin}) {
    push @known, $bin;
  } else {
    push @unhit, $bin;
  }
}
my $bins = keys %bin_hits;
printf "\ncover points: %d bins in %d covergroups, %d never hit, %d of them listed in %s\n", $bins,
  scalar(keys %groups_seen), @unhit + @known, scalar @known, $unhit_list || 'no list';
print "  never hit: $_\n" for @unhit;
print "  never hit, listed: $_\n" for @known;
for my $bin (sort keys %known_unhit) {
  if (!exists $bin_hits{$bin}) {
    fail("listed unhit bin $bin is in no coverage data");
  } elsif ($bin_hits{$bin} > 0) {
    fail("listed unhit bin $bin was hit, so its line must go");
  }
}
for my $group (sort keys %groups_declared) {
  fail("covergroup $group of $groups_declared{$group} is in no coverage data")
    unless $groups_seen{$group};
}
fail(scalar(@unhit) . ' cover bins were never hit and are not listed') if @unhit;

# every exclusion must still match, so the list stays true to the design
my $excluded_lines = grep { $_->{used} } @line_rules;
my $excluded_bins = grep { $_->{used} } values %bin_rules;
printf "\nexclusions applied: %d line ranges, %d cover bins\n", $excluded_lines, $excluded_bins;
for my $rule (@line_rules, values %bin_rules) {
  fail("exclusion matches nothing: $rule->{text}") unless $rule->{used};
}

# tests that left no data
if ($without) {
  open my $list, '<', $without or die "coverage: cannot read $without\n";
  my @tests = <$list>;
  close $list;
  print "\ntests that did not pass and left no coverage data:\n";
  print @tests ? map { "  $_" } @tests : "  none\n";
}

print "\ncoverage: ", ($failed ? 'FAILED' : 'passed'), "\n";
exit $failed;
