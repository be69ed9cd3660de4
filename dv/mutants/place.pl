#!/usr/bin/env perl
# Place of a mutation row
use strict;
use warnings;

my $usage = "usage: place.pl find FILE CONTEXT OLD | place.pl name FILE LINE..\n";

sub trim { my $text = shift; $text =~ s/^\s+|\s+$//g; return $text; }

# Read a file as trimmed lines
sub read_lines {
  my $file = shift;
  open(my $in, '<', $file) or die "place: cannot read $file\n";
  my @lines = map { chomp; trim($_) } <$in>;
  close($in);
  return @lines;
}

# List the statements that a context reaches, as line numbers
# From every line holding the context, blank lines are skipped and the first
# line holding the old text is taken, up to the next blank line.
sub reach {
  my ($lines, $context, $old) = @_;
  my %found;
  for my $index (0 .. $#$lines) {
    next unless $lines->[$index] eq $context;
    my $next = $index + 1;
    $next++ while $next <= $#$lines && $lines->[$next] eq "";
    while ($next <= $#$lines && $lines->[$next] ne "") {
      if ($lines->[$next] eq $old) { $found{$next + 1} = 1; last; }
      $next++;
    }
  }
  return sort { $a <=> $b } keys %found;
}

# Name one line by the nearest line above it that reaches it alone
# The candidates are the lines of its own step and the last line above the
# blank lines that start the step. A context must differ from the old text
# and must fit in an inline literal and a tab-separated row.
sub name_line {
  my ($lines, $line) = @_;
  my $old = $lines->[$line - 1] // "";
  return undef if $old eq "";
  my $index = $line - 2;
  my $crossed = 0;
  while ($index >= 0) {
    if ($lines->[$index] eq "") {
      last if $crossed;
      $index-- while $index >= 0 && $lines->[$index] eq "";
      last if $index < 0;
      $crossed = 1;
    }
    my $text = $lines->[$index];
    if ($text ne $old && $text !~ /``|^`|`$|\t/) {
      my @found = reach($lines, $text, $old);
      return $text if @found == 1 && $found[0] == $line;
    }
    last if $crossed;
    $index--;
  }
  return undef;
}

my $command = shift // "";
if ($command eq "find") {
  @ARGV == 3 or die $usage;
  my ($file, $context, $old) = @ARGV;
  my @lines = read_lines($file);

  # Find the statement, and say why when it is not found exactly once
  my @found = reach(\@lines, $context, $old);
  if (@found == 1) { print "$found[0]\n"; exit 0; }
  if (!grep { $_ eq $old } @lines) { print "old text not in $file\n"; exit 1; }
  if (!grep { $_ eq $context } @lines) { print "context not in $file\n"; exit 2; }
  if (!@found) { print "old text not below its context in $file\n"; exit 2; }
  print "reached ", scalar(@found), " times in $file (lines ", join(", ", @found), ")\n";
  exit 2;
} elsif ($command eq "name") {
  @ARGV >= 2 or die $usage;
  my ($file, @wanted) = @ARGV;
  my @lines = read_lines($file);

  # Print each line that can be named with its context
  my $missed = 0;
  for my $line (@wanted) {
    my $context = name_line(\@lines, $line);
    if (defined $context) { print "$line\t$context\n"; } else { $missed++; }
  }
  exit($missed ? 1 : 0);
}
die $usage;
