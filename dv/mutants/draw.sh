#!/usr/bin/env bash
# Draw planted RTL faults into the mutation table
set -euo pipefail

# Read the options
# A table named with --table is a scratch table for trying the runner. The
# table of the project is drawn once, and later draws only add rows to it.
# --since COMMIT keeps only the lines that differ from COMMIT in the working
# tree, and --files "rtl/a.v rtl/b.v" keeps only those files.
table=dv/mutants/table.rst
since=""
files=""
while test $# -gt 0; do
  case $1 in
    --table) table=${2:?table path}; shift 2 ;;
    --since) since=${2:?commit}; shift 2 ;;
    --files) files=${2:?file list}; shift 2 ;;
    --*) echo "draw: unknown option $1"; exit 2 ;;
    *) break ;;
  esac
done
count=${1:-30}
seed=${2:-1}
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

test -d rtl || { echo "draw: run from the repository root"; exit 1; }
if test -n "$since"; then
  git rev-parse --verify --quiet "$since^{commit}" > /dev/null || { echo "draw: $since is not a commit"; exit 1; }
fi

# List candidate lines as file, line, kind and text
# A line is control when it is an if condition, or when the name it assigns,
# without a _reg or _next ending, has a last word (after its last underscore)
# of state, valid, ready, count, cnt, ptr, req, ack, nak, busy, flag, pending,
# hold, en, done, full, empty or timer. Every other single-line assignment is datapath. Lines with comments
# or declarations are never drawn.
mapfile -t sources < <(ls rtl/*.v | grep -v -e '^rtl/lk_ram_1p\.v$' -e '^rtl/lk_sync\.v$')
if test -n "$files"; then
  for file in $files; do
    printf '%s\n' "${sources[@]}" | grep -qx -- "$file" || { echo "draw: $file is not a drawable RTL file"; exit 1; }
  done
  mapfile -t sources < <(printf '%s\n' $files | sort -u)
fi
test ${#sources[@]} -gt 0 || { echo "draw: no RTL files"; exit 1; }
perl -ne '
  BEGIN { $ctl = qr/(^|_)(state|valid|ready|count|cnt|ptr|req|ack|nak|busy|flag|pending|hold|en|done|full|empty|timer)$/; }
  my $line = ++$lines{$ARGV};
  chomp; my $t = $_; $t =~ s/^\s+|\s+$//g;
  next if $t eq "" or $t =~ m{//|/\*|``|^`|`$|\t};
  my $kind;
  if ($t =~ /^(end\s+)?(else\s+)?if\s*\(.*\)\s*(begin)?$/) { $kind = "control"; }
  elsif ($t =~ /^(assign\s+)?([A-Za-z_]\w*)(\[[^\]]*\])?\s*(<=|=)\s*[^=].*;$/) {
    my $name = $2; next if $name =~ /^(wire|reg|logic|integer|localparam|parameter|genvar|input|output)$/;
    $name =~ s/_(reg|next)$//;
    $kind = ($name =~ $ctl) ? "control" : "datapath";
  } else { next; }
  print "$ARGV\t$line\t$kind\t$t\n";
' "${sources[@]}" > "$work/lines"

# Keep the lines that differ from the given commit
# The line numbers are those of the working tree, read from the new side of
# each hunk of a diff without context.
if test -n "$since"; then
  git diff --no-color --no-ext-diff --no-renames --src-prefix=a/ --dst-prefix=b/ -U0 "$since" -- "${sources[@]}" | perl -ne '
    if (/^\+\+\+ b\/(.*)$/) { $file = $1; next; }
    if (/^@@ -\S+ \+(\d+)(?:,(\d+))? @@/) {
      my ($first, $size) = ($1, defined $2 ? $2 : 1);
      print "$file:", $first + $_, "\n" for 0 .. $size - 1;
    }
  ' > "$work/changed"
  awk -F'\t' 'NR == FNR { changed[$0] = 1; next } ($1 ":" $2) in changed' "$work/changed" "$work/lines" > "$work/kept"
  echo "draw: $(wc -l < "$work/kept") of $(wc -l < "$work/lines") lines differ from $since"
  mv "$work/kept" "$work/lines"
fi

# Name each line by its context
# A line that no context reaches alone cannot be named by a row, so it is no
# candidate. The context goes last, after the text.
: > "$work/candidates"
for file in "${sources[@]}"; do
  awk -F'\t' -v file="$file" '$1 == file { print $2 }' "$work/lines" > "$work/wanted"
  test -s "$work/wanted" || continue
  xargs perl dv/mutants/place.pl name "$file" < "$work/wanted" > "$work/named" || true
  awk -F'\t' -v file="$file" 'NR == FNR { context[$1] = $2; next } $1 == file && ($2 in context) { print $0 "\t" context[$2] }' \
    "$work/named" "$work/lines" >> "$work/candidates"
done
echo "draw: $(wc -l < "$work/candidates") of $(wc -l < "$work/lines") lines can be named by a context"

# Drop lines that the table already holds
# A row takes the line that its place finds, and also every line of its file
# with its old text, so that no two rows share a text. New ids follow the
# highest id in the table.
if test -f "$table"; then
  awk '
    function flush() { if (n == 9) printf "%s\t%s\n", f[2], f[6]; n = 0 }
    /^   \* - / { flush(); n = 1; f[1] = substr($0, 8); next }
    n > 0 && /^     -( |$)/ { n++; f[n] = substr($0, 8); next }
    END { flush() }
  ' "$table" | sed -e 's/``//g' | tail -n +2 > "$work/rows"
  : > "$work/taken"
  while IFS=$'\t' read -r place old; do
    file=${place%% below *}
    printf '%s\t%s\n' "$file" "$old" >> "$work/taken"
    test -f "$file" || continue
    if line=$(perl dv/mutants/place.pl find "$file" "${place#* below }" "$old"); then
      echo "$file:$line" >> "$work/taken"
    fi
  done < "$work/rows"
  awk -F'\t' 'NR == FNR { taken[$0] = 1; next } !(($1 ":" $2) in taken) && !(($1 "\t" $4) in taken)' \
    "$work/taken" "$work/candidates" > "$work/free"
  next_id=$(( $(sed -n 's/^   \* - \([0-9][0-9]*\)$/\1/p' "$table" | sort -n | tail -n 1) + 1 ))
else
  cp "$work/candidates" "$work/free"
  next_id=1
fi

# Draw half of the lines from each kind
random_source() {
  SALT="$seed $1" perl -e '$s = 0; $s = ($s * 131 + ord) % 4294967291 for split //, $ENV{SALT}; srand($s); print pack("N", int(rand(4294967296))) while 1'
}
control=$(( count / 2 ))
datapath=$(( count - control ))
awk -F'\t' '$3 == "control"' "$work/free" | shuf -n "$control" --random-source=<(random_source control) > "$work/drawn" || true
awk -F'\t' '$3 == "datapath"' "$work/free" | shuf -n "$datapath" --random-source=<(random_source datapath) >> "$work/drawn" || true
drawn=$(wc -l < "$work/drawn")
echo "draw: $(wc -l < "$work/candidates") candidate lines, $drawn drawn (seed $seed)"
test "$drawn" -eq "$count" || { echo "draw: only $drawn of $count lines could be drawn"; exit 1; }

# Apply one operator of the fixed list to a line
# Operators: invert (condition), eq_ne, and_or, const (off by one), drop_term,
# and stuck0 or stuck1 (assignment right-hand side) where no other applies.
mutate() {
  OPERATOR=$1 TEXT=$2 perl -e '
    my ($op, $t) = ($ENV{OPERATOR}, $ENV{TEXT});
    if ($op eq "list") {
      my @ops;
      push @ops, "invert" if $t =~ /^(end\s+)?(else\s+)?if\s*\(/;
      push @ops, "eq_ne" if $t =~ /(?<![=!<>])(==|!=)(?!=)/;
      push @ops, "and_or" if $t =~ /&&|\|\||(?<![&|~^(])[&|](?![&|=])/;
      push @ops, "const" if $t =~ /\d+\x27[bdh][0-9a-fA-F_]+/;
      push @ops, "drop_term" if $t =~ /\s*(&&|\|\|)\s*[!~]?[A-Za-z_]\w*(\[[^\]]*\])?/;
      push @ops, "stuck0", "stuck1" if !@ops && $t !~ /^(end\s+)?(else\s+)?if\s*\(/;
      print join("\n", @ops), "\n"; exit;
    }
    if ($op eq "invert") { $t =~ s/^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*(?:begin)?)$/$1(!($2))$3/; }
    elsif ($op eq "eq_ne") { $t =~ s/(?<![=!<>])(==|!=)(?!=)/$1 eq "==" ? "!=" : "=="/e; }
    elsif ($op eq "and_or") {
      $t =~ s/&&|\|\|/$& eq "&&" ? "||" : "&&"/e
        or $t =~ s/(?<![&|~^(])([&|])(?![&|=])/$1 eq "&" ? "|" : "&"/e;
    }
    elsif ($op eq "const") {
      $t =~ s{(\d+)\x27([bdh])([0-9a-fA-F_]+)}{
        my ($w, $b, $v) = ($1, $2, $3); $v =~ s/_//g;
        my $n = $b eq "d" ? $v : $b eq "h" ? hex($v) : oct("0b$v");
        my $m = ($w < 32 && $n + 1 >= 2 ** $w) ? $n - 1 : $n + 1;
        $w . "\x27" . $b . ($b eq "d" ? $m : $b eq "h" ? sprintf("%x", $m) : sprintf("%0${w}b", $m));
      }e;
    }
    elsif ($op eq "drop_term") { $t =~ s/\s*(&&|\|\|)\s*[!~]?[A-Za-z_]\w*(\[[^\]]*\])?//; }
    elsif ($op eq "stuck0") { $t =~ s/(<=|=)\s*[^=].*;$/$1 0;/; }
    elsif ($op eq "stuck1") { $t =~ s/(<=|=)\s*[^=].*;$/$1 ~0;/; }
    print "$t\n";
  '
}

# Write the header of a new table
if ! test -f "$table"; then
  cat > "$table" <<'EOF'
Mutation table
==============

These are deliberate test bugs. ``dv/mutants/run.sh`` applies each row to a
copy of the tree in a scratch folder and runs the named test there. No row
is ever applied to the tree itself, and the product has no switch for them.
A row is caught when its test prints TEST FAILED (its own check or the
cycle watchdog of the testbench) or exits with code 1 (an assertion,
``$error`` or ``$fatal``). A build error, a wall-clock time-out, a crash or a
run without a verdict is not a catch.

The rows were drawn by ``dv/mutants/draw.sh`` with ``shuf`` across
``rtl/*.v`` without the RAM and synchronizer wrappers. Half of them are
control lines: if conditions, and assignments to a name whose last word,
without a ``_reg`` or ``_next`` ending, is state, valid, ready, count, cnt,
ptr, req, ack, nak, busy, flag, pending, hold, en, done, full, empty or timer.
The other half are datapath assignments. Each fault comes from a fixed list
of operators: ``invert`` (negate an if condition), ``eq_ne`` (swap ``==`` and
``!=``), ``and_or`` (swap ``&&`` and ``||``, or ``&`` and ``|``), ``const``
(a sized constant off by one), ``drop_term`` (remove one term of a logical
expression), and ``stuck0`` or ``stuck1`` (an assignment stuck at all zeros
or all ones, used only where no other operator applies).

A row leaves the table only if it does not build or its line is gone. Later
draws only add rows. The test column names the test that catches the fault
(``unit-rx 2`` for a unit testbench and seed, ``std_errors 1`` for a
top-level test and seed), or says ``equivalent`` with the proof or
``waived`` with the reason. At most two rows are waived. The modules column
gives the size of the build that the test runs on. It is 1 for a test of
``dv/tests/list.txt`` and for a one-module unit testbench, and 2 for a test
of ``dv/tests/list_m2.txt``, which the runner runs with ``MODULES=2``, and
for a two-module unit testbench (``unit-rx2``). A unit testbench whose file
list ends in ``_m2.f`` is a two-module one, and a row whose size disagrees
with its testbench is not decided. A row gets its size together with its
test.

Places
------

A row names its statement by file, by one line of context above it and by its old text,
never by line number (``rtl/lk_sb.v`` below ``if (rst) begin`` with
``out_valid_reg <= 1'b0;``). From every line that holds the context, the statement is the
first line that holds the old text, after any blank lines and before the next blank line.
Lines are compared without leading and trailing white space. The context is the nearest
line above the drawn line that reaches it and no other line: a line of the same step, or
the last line above the blank lines that open the step.

The runner finds the statement of every selected row before any test runs, equivalent and
waived rows included. A row whose context reaches no statement or more than one, or whose
line, indentation aside, does not hold the old text exactly, is not decided and fails the
run. A row whose old text is nowhere in its file has lost its line.

When a statement moves unchanged to another file or below other lines, its row follows it
with a new place, and nothing else in the row changes. The unit column keeps the unit whose
tests select the row. ``dv/mutants/place.pl name FILE LINE`` prints the line and its
context, and the place becomes ``FILE`` below that context, which is one line of the table.
A statement whose text has changed has lost its line. Because the search ends at a blank
line and not at the end of the statement's block, a row whose statement is deleted takes
the next line of the step with the same text, if there is one. Such a row must be removed
by hand.

Rows
----

.. list-table::
   :header-rows: 1

   * - id
     - place
     - unit
     - kind
     - operator
     - old
     - new
     - modules
     - test
EOF
fi

# Pick each fault and add its row
id=$next_id
while IFS=$'\t' read -r file line kind text context; do
  operator=$(mutate list "$text" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  new=$(mutate "$operator" "$text")
  test "$new" != "$text" || { echo "draw: $operator leaves $file:$line unchanged"; exit 1; }
  unit=$(basename "$file" .v)
  printf '   * - %s\n     - ``%s`` below ``%s``\n     - %s\n     - %s\n     - %s\n     - ``%s``\n     - ``%s``\n     -\n     -\n' \
    "$id" "$file" "$context" "$unit" "$kind" "$operator" "$text" "$new" >> "$table"
  echo "draw: $id $file:$line $kind $operator"
  id=$((id + 1))
done < "$work/drawn"
echo "draw: $table has $((id - 1)) rows"
