#!/usr/bin/env bash
# RTL mutants
# Usage: mutants.sh draw [count] [seed]   add rows to dv/mutants/table.csv
#        mutants.sh run <id> [test]       run one mutant on a copy of the tree
set -euo pipefail

cd "$(dirname "$0")/.."
table=dv/mutants/table.csv
file_list=rtl/bsk_lsu.f
run_timeout=${MUTANT_TIMEOUT:-900}

# Mutation operators, shared by draw and its applicability check
# shellcheck disable=SC2016
mutate_perl='
my @keywords = qw(if else begin end case casez endcase default assign always posedge negedge
                  or and not for genvar generate endgenerate integer);
my %keyword = map { $_ => 1 } @keywords;

# Split a line into the part that may change and the rest
sub split_line {
  my ($text) = @_;
  my $comment = ($text =~ s{(\s*//.*)$}{}) ? $1 : "";
  if ($text =~ /^(\s*(?:[\w\x27]+\s*:\s*)?(?:assign\s+)?[\w.]+\s*(?:\[[^\]]*\]\s*)*(?:<=|=)(?!=))(.*)$/) {
    return ($1, $2, $comment);
  }
  return ("", $text, $comment);
}

sub invert_condition {
  my ($expr) = @_;
  return undef unless $expr =~ /\bif\s*\(/g;
  my $start = pos($expr);
  my $depth = 1;
  my $i = $start;
  while ($i < length($expr) && $depth > 0) {
    my $c = substr($expr, $i, 1);
    $depth++ if $c eq "(";
    $depth-- if $c eq ")";
    $i++;
  }
  return undef if $depth != 0;
  my $inner = substr($expr, $start, $i - 1 - $start);
  return substr($expr, 0, $start) . "!($inner)" . substr($expr, $i - 1);
}

sub step_constant {
  my ($expr) = @_;
  if ($expr =~ /(\d+)\x27([dDbBhH])([0-9a-fA-F_]+)/) {
    my ($width, $base, $digits) = ($1, lc $2, $3);
    (my $clean = $digits) =~ s/_//g;
    my $value = $base eq "d" ? $clean : $base eq "h" ? hex($clean) : oct("0b$clean");
    my $max = $width >= 32 ? 2**32 - 1 : 2**$width - 1;
    my $next = $value < $max ? $value + 1 : $value - 1;
    my $text = $base eq "d" ? "$next" : $base eq "h" ? sprintf("%x", $next) : sprintf("%b", $next);
    my $old = $&;
    (my $result = $expr) =~ s/\Q$old\E/$width\x27$base$text/;
    return $result;
  }
  if ($expr =~ /(?<![\w\x27.`\[:])(\d+)(?![\w\x27\]:])/) {
    return substr($expr, 0, $-[1]) . ($1 + 1) . substr($expr, $+[1]);
  }
  return undef;
}

sub zero_operand {
  my ($expr) = @_;
  while ($expr =~ /(?<![\w`\x27.\$])([A-Za-z_]\w*)\b(?!\s*([\[(]|<?=(?!=)))/g) {
    next if $keyword{$1};
    my $end = pos($expr);
    my $begin = $end - length($1);
    return substr($expr, 0, $begin) . "1\x27b0" . substr($expr, $end);
  }
  return undef;
}

sub mutate {
  my ($text, $op) = @_;
  my ($head, $expr, $comment) = split_line($text);
  my $new;
  if ($op eq "invert") {
    $new = invert_condition($expr);
  } elsif ($op eq "eq") {
    $new = $expr =~ s/(?<![=!])(==|!=)(?!=)/$1 eq "==" ? "!=" : "=="/er if $expr =~ /(?<![=!])(==|!=)(?!=)/;
  } elsif ($op eq "lt") {
    $new = $expr =~ s/(?<![<>=!])(<=|<)(?![<=])/$1 eq "<" ? "<=" : "<"/er if $expr =~ /(?<![<>=!])(<=|<)(?![<=])/;
  } elsif ($op eq "const") {
    $new = step_constant($expr);
  } elsif ($op eq "zero") {
    $new = zero_operand($expr);
  } elsif ($op eq "andor") {
    $new = $expr =~ s/(&&|\|\|)/$1 eq "&&" ? "||" : "&&"/er if $expr =~ /(&&|\|\|)/;
  }
  return undef unless defined $new && $new ne $expr;
  return $head . $new . $comment;
}
our @operators = qw(invert eq lt const zero andor);
'

# List mutable lines as file, line, kind and operators
list_candidates() {
  perl -e "$mutate_perl"'
    for my $file (@ARGV) {
      open(my $fh, "<", $file) or die "$file: $!";
      my ($in_always, $depth, $seen_begin) = (0, 0, 0);
      while (my $text = <$fh>) {
        chomp $text;
        (my $code = $text) =~ s{//.*}{};
        if ($code =~ /\balways\b/) { ($in_always, $depth, $seen_begin) = (1, 0, 0); }
        my $inside = $in_always;
        my $opens = () = $code =~ /\bbegin\b/g;
        my $closes = () = $code =~ /\bend\b/g;
        $depth += $opens - $closes;
        $seen_begin ||= $opens;
        $in_always = 0 if $in_always && (($seen_begin && $depth <= 0) || (!$seen_begin && $code =~ /;/));
        next if $code =~ /^\s*$/;
        next if $code =~ /^\s*(input|output|inout|wire|reg|localparam|parameter|integer|genvar|module|endmodule|always|`|\.|\)|\/\*|\*)/;
        my @ops = grep { defined mutate($text, $_) } @operators;
        next unless @ops;
        my $control = $inside && $code =~ /\b(\w+_(next|reg)|\w*state\w*)\s*(\[[^\]]*\]\s*)*<?=(?!=)/;
        print join("\t", $file, $., $control ? "control" : "other", join(",", @ops)), "\n";
      }
    }' "$@"
}

# Quote a field for CSV
csv_quote() {
  local text=${1//\"/\"\"}
  printf '"%s"' "$text"
}

draw() {
  local count=${1:-30}
  local seed=${2:-1}
  local files candidates next_id control_count
  mapfile -t files < <(grep -E '^rtl/.*\.v$' "$file_list" | grep -v -E '/bsk_ram_(1p|1r1w)\.v$')
  if [ "${#files[@]}" -eq 0 ]; then
    echo "mutants: no unit files in $file_list" >&2
    exit 1
  fi

  # Start the table with its header
  mkdir -p "$(dirname "$table")"
  if [ ! -f "$table" ]; then
    {
      echo "# Deliberate one-line RTL faults for testing the tests. Never apply them to the tree."
      echo "# Each row is applied to a copy under build/mutants/<id>/ by scripts/mutants.sh run."
      echo "id,file,line,old_text,new_text,test,status"
    } >"$table"
  fi

  # Leave out lines that already have a row
  candidates=$(mktemp)
  list_candidates "${files[@]}" | while IFS=$'\t' read -r file line kind ops; do
    grep -q "^M[0-9]*,$file,$line," "$table" || printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$ops"
  done >"$candidates"
  echo "mutants: $(wc -l <"$candidates") candidate lines in ${#files[@]} files"

  # Draw half from control logic
  control_count=$((count / 2))
  next_id=$(grep -c '^M[0-9]' "$table" || true)
  {
    grep -P '\tcontrol\t' "$candidates" | shuf -n "$control_count" --random-source=<(yes "$seed")
    grep -P '\tother\t' "$candidates" | shuf -n "$((count - control_count))" --random-source=<(yes "$seed")
  } | while IFS=$'\t' read -r file line kind ops; do
    next_id=$((next_id + 1))
    local id op old new
    id=$(printf 'M%03d' "$next_id")
    op=$(tr ',' '\n' <<<"$ops" | shuf -n 1 --random-source=<(yes "$seed$next_id"))
    old=$(sed -n "${line}p" "$file")
    new=$(OLD="$old" OP="$op" perl -e "$mutate_perl"'print mutate($ENV{OLD}, $ENV{OP});')
    echo "$id,$file,$line,$(csv_quote "$old"),$(csv_quote "$new"),,drawn" >>"$table"
    echo "mutants: $id $kind $op $file:$line"
  done
  rm -f "$candidates"
}

# Set the test and status of one row
record() {
  local id=$1 test=$2 status=$3
  perl -i -pe "s/^($id,.*),[^,\n]*,[^,\n]*\$/\$1,$test,$status/" "$table"
  echo "mutants: $id $status${test:+ ($test)}"
}

run() {
  local id=$1
  local test=${2:-}
  local row file line old new copy start result
  row=$(grep "^$id," "$table") || {
    echo "mutants: no row $id" >&2
    exit 1
  }
  file=$(cut -d, -f2 <<<"$row")
  line=$(cut -d, -f3 <<<"$row")
  old=$(ROW="$row" perl -e '$ENV{ROW} =~ /^[^,]*,[^,]*,[^,]*,"((?:[^"]|"")*)","((?:[^"]|"")*)"/; ($_ = $1) =~ s/""/"/g; print;')
  new=$(ROW="$row" perl -e '$ENV{ROW} =~ /^[^,]*,[^,]*,[^,]*,"((?:[^"]|"")*)","((?:[^"]|"")*)"/; ($_ = $2) =~ s/""/"/g; print;')
  if [ -z "$test" ]; then
    test=$(sed -E 's/.*,([^,]*),[^,]*$/\1/' <<<"$row")
  fi
  if [ -z "$test" ]; then
    echo "mutants: name a test for $id" >&2
    exit 1
  fi

  # Copy the tree, never touch the original
  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  rsync -a --exclude /build --exclude /.git ./ "$copy/"
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    record "$id" "" line-gone
    return
  fi
  NEW="$new" perl -i -pe "\$_ = \"\$ENV{NEW}\\n\" if \$. == $line" "$copy/$file"

  # Run the test on the copy
  echo "mutants: $id on $file:$line with $test"
  start=$SECONDS
  (cd "$copy" && TEST_TIMEOUT=$run_timeout make --no-print-directory "run-$test") || true
  result=$(cat "$copy/build/test/$test/status" 2>/dev/null || echo MISSING)

  # A build error or a wall-clock timeout is not a kill
  case $result in
    PASS) record "$id" "" "survived-$test" ;;
    BUILD-FAIL | MISSING) record "$id" "" no-build ;;
    *)
      if grep -q -E '%Fatal|%Error' "$copy/build/test/$test/run.log"; then
        record "$id" "$test" killed
      elif [ $((SECONDS - start)) -ge "$run_timeout" ]; then
        record "$id" "" "timeout-$test"
      else
        record "$id" "" "no-verdict-$test"
      fi
      ;;
  esac
}

case ${1:-} in
  draw) draw "${2:-30}" "${3:-1}" ;;
  run) run "${2:?mutant id}" "${3:-}" ;;
  *)
    echo "usage: $0 draw [count] [seed] | run <id> [test]" >&2
    exit 2
    ;;
esac
