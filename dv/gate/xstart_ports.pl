#!/usr/bin/env perl
# Writes the port part of tb_gate_xstart.v for the top module of a netlist: the declarations, the
# instance, the input values in reset and after it, and the check of the control outputs.
use strict;
use warnings;
use Getopt::Long;

my ($netlist, $top, $rules_file, $out, $cone);
GetOptions('netlist=s' => \$netlist, 'top=s' => \$top, 'rules=s' => \$rules_file, 'out=s' => \$out,
  'cone=s' => \$cone)
  and $netlist and $top and $out
  or die "usage: $0 --netlist FILE --top MODULE [--rules FILE] --out FILE [--cone FILE]\n";

# ports of the top module
open(my $in, '<', $netlist) or die "xstart: cannot read $netlist: $!\n";
my (@order, %width, %direction);
my $inside = 0;
while (<$in>) {
  if (!$inside) {
    $inside = 1 if /^\s*module\s+\Q$top\E\s*\(/;
    next;
  }
  last if /^\s*endmodule\b/;
  if (/^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_]*)\s*;/) {
    die "xstart: $4 is an inout port, which the check does not drive\n" if $1 eq 'inout';
    die "xstart: port $4 is declared twice\n" if exists $width{$4};
    push @order, $4;
    $direction{$4} = $1;
    $width{$4} = defined $2 ? abs($2 - $3) + 1 : 1;
  }
}
close($in);
die "xstart: no module $top with ports in $netlist\n" unless @order;

# roles: clock, reset, idle (0 from time zero), ready (x in reset, 1 after), known (x in reset,
# 0 after), data (x throughout), check (output bits that must be 0 or 1)
my %rules;
sub add_rule {
  my ($port, $bits, $role, $mask, $where) = @_;
  die "$where: the netlist has no port $port\n" unless exists $width{$port};
  die "$where: $port is $width{$port} bits wide in the netlist, not $bits\n"
    unless $width{$port} == $bits;
  my $output = $role eq 'check' || $role eq 'unchecked';
  die "$where: role $role does not suit the $direction{$port} $port\n"
    if $output != ($direction{$port} eq 'output');
  die "$where: unknown role $role\n"
    unless $role =~ /^(clock|reset|idle|ready|known|data|check|unchecked)$/;
  die "$where: $role needs a 1-bit port\n" if $role =~ /^(clock|reset)$/ && $bits != 1;
  $mask = 'all' unless defined $mask;
  die "$where: mask $mask is not hexadecimal\n" unless $mask =~ /^(all|[0-9a-fA-F]+)$/;
  push @{$rules{$port}}, [$role, $mask];
}

if ($rules_file) {
  open(my $rules, '<', $rules_file) or die "xstart: cannot read $rules_file: $!\n";
  while (<$rules>) {
    next if /^\s*(#|$)/;
    my @fields = split;
    die "$rules_file:$.: expected PORT WIDTH ROLE [MASK]\n" unless @fields == 3 || @fields == 4;
    add_rule(@fields[0 .. 2], $fields[3], "$rules_file:$.");
  }
  close($rules);
  for my $port (@order) {
    die "xstart: $rules_file gives no role to port $port of the netlist\n"
      unless exists $rules{$port};
  }
} else {
  # a unit's neighbors are reset with it, so its inputs are known after reset
  for my $port (@order) {
    my $role = $direction{$port} eq 'input'
      ? ($port eq 'clk_i' ? 'clock' : $port eq 'rst_ni' ? 'reset' : 'known')
      : ($width{$port} == 1 || $port =~ /(valid|ready|irq)/ ? 'check' : 'unchecked');
    add_rule($port, $width{$port}, $role, undef, 'xstart');
  }
}

my @clock = grep { $rules{$_}[0][0] eq 'clock' } @order;
my @reset = grep { $rules{$_}[0][0] eq 'reset' } @order;
die "xstart: exactly one clock and one reset input are needed\n" unless @clock == 1 && @reset == 1;

sub literal {
  my ($port, $mask) = @_;
  return "{$width{$port}\{1'b1}}" if $mask eq 'all';
  return "$width{$port}'h$mask";
}

my (@declare, @connect, @in_reset, @after_reset, @check, @show);
for my $port (@order) {
  my $range = $width{$port} > 1 ? sprintf('[%d:0] ', $width{$port} - 1) : '';
  my @roles = @{$rules{$port}};
  if ($roles[0][0] eq 'clock') {
    push @connect, ".$port(clk)";
    next;
  }
  if ($roles[0][0] eq 'reset') {
    push @connect, ".$port(rst_n)";
    next;
  }
  push @connect, ".$port($port)";
  if ($direction{$port} eq 'input') {
    push @declare, "reg $range$port;";
    push @in_reset, "$port = {$width{$port}\{1'bx}};";
    for my $rule (@roles) {
      my ($role, $mask) = @$rule;
      my $bits = literal($port, $mask);
      push @in_reset, "$port = $port & ~$bits;" if $role eq 'idle';
      push @after_reset, "$port = $port | $bits;" if $role eq 'ready';
      push @after_reset, "$port = $port & ~$bits;" if $role eq 'known';
    }
    push @show, "\$display(\"  in  %-20s %0d bits, %s\", \"$port\", $width{$port}, \""
      . join(', ', map { "$_->[0] $_->[1]" } @roles) . "\");";
  } else {
    push @declare, "wire $range$port;";
    for my $rule (@roles) {
      my ($role, $mask) = @$rule;
      next unless $role eq 'check';
      my $bits = literal($port, $mask);
      push @check, "if (^($port & $bits) === 1'bx) begin",
        "  \$display(\"%0s: %s has x or z in its control bits, %b\", phase, \"$port\", $port & $bits);",
        "  unknown = unknown + 1;", "end";
    }
    push @show, "\$display(\"  out %-20s %0d bits, %s\", \"$port\", $width{$port}, \""
      . join(', ', map { "$_->[0] $_->[1]" } @roles) . "\");";
  }
}
die "xstart: no output of $top is checked\n" unless @check;

open(my $vh, '>', $out) or die "xstart: cannot write $out: $!\n";
print $vh "// generated by dv/gate/xstart_ports.pl from $netlist, do not edit\n";
print $vh map { "$_\n" } @declare;
print $vh "\n$top dut (\n", join(",\n", map { "    $_" } @connect), "\n);\n";
print $vh "\ntask drive_in_reset;\n  begin\n", (map { "    $_\n" } @in_reset), "  end\nendtask\n";
print $vh "\ntask drive_after_reset;\n  begin\n", (map { "    $_\n" } @after_reset),
  "  end\nendtask\n";
print $vh "\ntask check_outputs(input [8*16:1] phase);\n  begin\n", (map { "    $_\n" } @check),
  "  end\nendtask\n";
print $vh "\ntask show_ports;\n  begin\n", (map { "    $_\n" } @show), "  end\nendtask\n";
close($vh) or die "xstart: cannot write $out: $!\n";

# checked bits of a port, lowest first
sub checked_bits {
  my ($port) = @_;
  my %bits;
  for my $rule (@{$rules{$port}}) {
    my ($role, $mask) = @$rule;
    next unless $role eq 'check';
    if ($mask eq 'all') {
      $bits{$_} = 1 for 0 .. $width{$port} - 1;
      next;
    }
    my @nibbles = reverse split //, $mask;
    for my $digit (0 .. $#nibbles) {
      for my $bit (0 .. 3) {
        my $index = 4 * $digit + $bit;
        next unless hex($nibbles[$digit]) & (1 << $bit);
        die "xstart: mask $mask sets bit $index of the $width{$port}-bit $port\n"
          if $index >= $width{$port};
        $bits{$index} = 1;
      }
    }
  }
  return sort { $a <=> $b } keys %bits;
}

# The wrapper drives only the checked output bits from the netlist, so that cutting the flattened
# wrapper to the fan-in of its outputs keeps exactly the cells the check can observe.
if ($cone) {
  my (@cone_declare, @cone_connect, @cone_assign);
  for my $port (@order) {
    my $range = $width{$port} > 1 ? sprintf('[%d:0] ', $width{$port} - 1) : '';
    if ($direction{$port} eq 'input') {
      push @cone_declare, "input $range$port;";
      push @cone_connect, ".$port($port)";
      next;
    }
    push @cone_declare, "output $range$port;", "wire $range${port}_netlist;";
    push @cone_connect, ".$port(${port}_netlist)";
    my @bits = checked_bits($port);
    while (@bits) {
      my $low = shift @bits;
      my $high = $low;
      $high = shift @bits while @bits && $bits[0] == $high + 1;
      my $select = $width{$port} == 1 ? '' : $low == $high ? "[$low]" : "[$high:$low]";
      push @cone_assign, "assign $port$select = ${port}_netlist$select;";
    }
  }
  open(my $wrapper, '>', $cone) or die "xstart: cannot write $cone: $!\n";
  print $wrapper "// generated by dv/gate/xstart_ports.pl from $netlist, do not edit\n";
  print $wrapper "module ${top}_cone(", join(', ', @order), ");\n";
  print $wrapper map { "  $_\n" } @cone_declare;
  print $wrapper "  $top netlist (\n", join(",\n", map { "    $_" } @cone_connect), "\n  );\n";
  print $wrapper map { "  $_\n" } @cone_assign;
  print $wrapper "endmodule\n";
  close($wrapper) or die "xstart: cannot write $cone: $!\n";
}
