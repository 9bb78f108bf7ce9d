#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh SEED [COUNT_PER_CLASS]
set -euo pipefail
seed=${1:?seed}
per_class=${2:-15}
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv

# CANDIDATE LINES
files=$(ls rtl/*/*.sv | grep -v -e '_pkg\.sv$' -e '_checker\.sv$' -e '^rtl/mem/model/' | LC_ALL=C sort)

candidates=$(perl -e '
  my %test = ();
  my @operators = (
    [eq => " == ", " != "], [ne => " != ", " == "], [lt => " < ", " <= "], [gt => " > ", " >= "],
    [ge => " >= ", " > "], [and => " && ", " || "], [or => " || ", " && "],
    [if_not => sub { s/\bif (\((?:[^()]++|(?1))*\))/if (!$1)/ }],
    [enable => sub {
      s/^((?:assign\s+)?[\w.\[\]]*(?:_en\b|_en_|valid|ready|start|done|busy)\w*(?:\[[^\]]*\])*\s*<?=\s*)(.*(?<![\w\x27])[A-Za-z_].*);/$1!($2);/
    }],
    [mux => sub { s/((\((?:[^()]++|(?2))*\))|[\w.\[\]]+) \? /!$1 ? / }],
    [drop => sub { /\+.*\+/ && s/ \+ [\w.\x27\[\]]+(?=\s*(?:\+|;|\)))// }],
    [add => " + ", " - "], [sub => " - ", " + "], [band => " & ", " | "], [bor => " | ", " & "],
    [xor => " ^ ", " | "], [shl => " << ", " >> "], [shr => " >> ", " << "], [ashr => " >>> ", " >> "],
    [const => sub { s/(\d+\x27s?d)(\d+)/$1 . ($2 + 1)/e }],
    [flip => sub { s/1\x27b([01])/"1\x27b" . (1 - $1)/e }],
    [not => sub { s/[!~](?!=)// }],
  );

  # Widths of ranges and casts are hidden from the operators, because a fault there is most
  # often only a truncation that no value reaches.
  sub hide_widths {
    my $text = shift;
    $text =~ s/(\[[^\[\]]*:[^\[\]]*\])/"#" x length($1)/ge;
    $text =~ s/(\((?:[^()]++|(?1))*\))(?=\x27)/"#" x length($1)/ge;
    return $text;
  }

  sub mutate {
    my ($operator, $code) = @_;
    my ($name, $from, $to) = @$operator;
    if (ref $from) {
      local $_ = $code;
      $from->();
      return $_;
    }
    my $at = index(hide_widths($code), $from);
    return $code if $at < 0;
    substr($code, $at, length $from) = $to;
    return $code;
  }

  my $declaration = qr/^\s*(?:input|output|inout|module|endmodule|import|localparam|parameter|typedef|
    function|endfunction|task|endtask|genvar|logic|wire|reg|bit|int|integer|for|always\w*|`)\b/x;
  my $control = qr/\b(?:if|case[zx]?)\b| [=!]= | [<>] | >= |&&|\|\||=\s*1\x27b[01];|^\s*(?:assign\s+)?[\w.\[\]]*(?:state|_en\b|_en_|enable|valid|ready|start|done|busy|count|cnt)\w*(?:\[[^\]]*\])*\s*<?=\s/;
  for my $file (@ARGV) {
    my ($unit) = $file =~ m{^rtl/(\w+)/};
    open my $in, "<", $file or die "$file: $!";
    while (my $text = <$in>) {
      chomp $text;
      (my $code = $text) =~ s{\s*//.*$}{};
      $code =~ s/^\s+//;
      next if $code eq "" || $code =~ $declaration || $code =~ /^[A-Z][A-Z0-9_]* = /;
      next if $code =~ /rst_n|\$(?:display|error|fatal|warning|info|finish|stop)|\b(?:assert|cover|assume)\b/;
      for my $operator (@operators) {
        my $mutant = mutate($operator, $code);
        next if $mutant eq $code;
        my $class = $code =~ $control ? "control" : "datapath";
        my $target = "unit-" . ($test{$unit} // $unit);
        print join("\t", $file, $., $unit, $class, $operator->[0], $target, $code, $mutant), "\n";
        last;
      }
    }
  }
' $files)

# DRAW
# The stream is fixed by the seed, so the same tree and seed give the same rows. A later draw
# appends to the table and skips lines that already have a row.
if [ ! -e $table ]; then
  cat >$table <<'HEADER'
# Deliberate RTL faults for the mutation check. Each row is applied by dv/mutants/run.sh to a
# copy of the tree and never to the design itself.
# id	file	line	unit	class	operator	test	old	new
HEADER
fi
last=$(awk -F '\t' '!/^#/ { sub(/^M/, "", $1); if ($1 + 0 > last) last = $1 + 0 } END { print last + 0 }' $table)
echo "# draw: dv/mutants/draw.sh $seed $per_class" >>$table

printf '%s\n' "$candidates" | LC_ALL=C sort -t $'\t' -k1,1 -k2,2n |
  shuf --random-source=<(openssl enc -aes-256-ctr -pass "pass:$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null) |
  awk -F '\t' -v OFS='\t' -v per_class="$per_class" -v id="$last" '
    FNR == NR { if (!/^#/) drawn[$2 SUBSEP $8] = 1; next }
    !drawn[$1 SUBSEP $7] && per_unit[$3] < 4 && per_file[$1] < 2 && taken[$4] < per_class {
      per_unit[$3]++; per_file[$1]++; taken[$4]++
      printf "M%02d\t%s\n", ++id, $0
    }' $table - >>$table.new
cat $table.new >>$table
rm -f $table.new
