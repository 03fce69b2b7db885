#!/usr/bin/env bash
# RTL mutants
# Usage: mutants.sh draw [count] [seed]   add rows to dv/mutants/table.csv
#        MUTANT_FILES='a.v b.v' limits a draw to a unit's own files
#        mutants.sh run [id...]           run rows on copies of the tree
#        mutants.sh prove [id...]         rerun the proofs of equivalent rows
#        mutants.sh record                write the last results into the table
set -euo pipefail

self=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")
cd "$(dirname "$self")/.."
table=dv/mutants/table.csv
dropped=dv/mutants/dropped.csv
test_map=dv/mutants/tests.txt
known_issues=dv/known_issues.txt
known_survivors=dv/mutants/known_survivors.txt
run_times=dv/coverage/times.txt
file_list=rtl/bsk_lsu.f
work_dir=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-4}
run_timeout=${MUTANT_TIMEOUT:-300}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-3600}
cxx_opt=${MUTANT_OPT:--O0}
max_waived=2
columns="id,file,line,kind,operator,old_text,new_text,test,status,note"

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
    next if $keyword{$1} || $1 =~ /^[A-Z][A-Z0-9_]*$/;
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
# Reset branches and loop headers are left out, because a fault there breaks
# every test at once or does not build.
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
        next if $code =~ /\brst_n\b/ || $code =~ /^\s*for\s*\(/;
        my @ops = grep { defined mutate($text, $_) } @operators;
        next unless @ops;
        my $control = $inside
          && $code =~ /(?:^\s*|\)\s*|\belse\s+)(\w+_(next|reg)|\w*state\w*)\s*(\[[^\]]*\]\s*)*<?=(?!=)/;
        print join("\t", $file, $., $control ? "control" : "other", join(",", @ops)), "\n";
      }
    }' "$@"
}

# Read and write the table
# shellcheck disable=SC2016
table_perl='
our @columns = split /,/, $ENV{COLUMNS_CSV};

sub read_table {
  my ($path) = @_;
  my (@comments, @rows);
  return (\@comments, \@rows) unless -f $path;
  open(my $fh, "<", $path) or die "$path: $!";
  while (my $text = <$fh>) {
    chomp $text;
    if ($text =~ /^#/) { push @comments, $text; next; }
    next if $text =~ /^id,/ || $text =~ /^\s*$/;
    my @fields;
    while ($text =~ /\G("(?:[^"]|"")*"|[^,]*)(,|$)/g) {
      my ($field, $separator) = ($1, $2);
      if ($field =~ s/^"(.*)"$/$1/s) { $field =~ s/""/"/g; }
      push @fields, $field;
      last if $separator eq "";
    }
    my %row;
    @row{@columns} = map { defined $_ ? $_ : "" } @fields[0 .. $#columns];
    push @rows, \%row;
  }
  return (\@comments, \@rows);
}

sub quote {
  my ($text) = @_;
  $text =~ s/"/""/g;
  return "\"$text\"";
}

sub write_table {
  my ($path, $comments, $rows) = @_;
  open(my $fh, ">", "$path.tmp") or die "$path: $!";
  print $fh "$_\n" for @$comments;
  print $fh join(",", @columns), "\n";
  for my $row (@$rows) {
    print $fh join(",", map {
      my $field = $row->{$_};
      /^(old_text|new_text|note)$/ ? quote($field) : $field;
    } @columns), "\n";
  }
  close($fh);
  rename("$path.tmp", $path) or die "$path: $!";
}
'

# Print an endless seeded byte stream for shuf
# A constant stream such as the output of yes makes shuf pick lines close
# together, so the seed starts a pseudo-random generator instead.
random_bytes() {
  SEED=$1 perl -MDigest::MD5=md5 -e 'srand(unpack("N", md5($ENV{SEED}))); $| = 1;
    print pack("C*", map { int(rand(256)) } 1 .. 4096) while 1;' 2>/dev/null || true
}

# Print the test that covers a file
test_of() {
  awk -v file="$1" '$1 == file { print $2 }' "$test_map"
}

# Tell whether a test is listed as known failing
known_failing() {
  grep -Eq "^$1[[:space:]]*:" "$known_issues" 2>/dev/null
}

draw() {
  local count=${1:-30}
  local seed=${2:-1}
  local files=() candidates next_id control_count file
  for file in ${MUTANT_FILES:-$(grep -E '^rtl/.*\.v$' "$file_list")}; do
    if [ -n "$(test_of "$file")" ]; then
      files+=("$file")
    fi
  done
  if [ "${#files[@]}" -eq 0 ]; then
    echo "mutants: no file of $file_list has a test in $test_map" >&2
    exit 1
  fi

  # Start the table with its header
  if [ ! -f "$table" ]; then
    {
      echo "# Deliberate test bugs. Each row is a one-line fault put into the RTL on purpose, to"
      echo "# show that its test catches it. scripts/mutants.sh applies a row only to a copy of"
      echo "# the tree under build/, never to rtl/ itself."
      echo "$columns"
    } >"$table"
  fi

  # Leave out lines that already have a row, here or among the dropped ones
  candidates=$(mktemp)
  COLUMNS_CSV=$columns perl -e "$table_perl"'
    my %used;
    for my $path ($ENV{TABLE}, $ENV{DROPPED}) {
      my (undef, $rows) = read_table($path);
      $used{"$_->{file}\t$_->{old_text}"} = 1 for @$rows;
    }
    while (my $entry = <STDIN>) {
      my ($file, $line) = split /\t/, $entry;
      my $text = `sed -n "${line}p" "$file"`;
      chomp $text;
      print $entry unless $used{"$file\t$text"};
    }' < <(list_candidates "${files[@]}") >"$candidates"
  echo "mutants: $(wc -l <"$candidates") candidate lines in ${#files[@]} files"

  # Number new rows after the highest id ever used
  next_id=$({ cat "$table" "$dropped" 2>/dev/null || true; } | sed -n -E 's/^M0*([0-9]+),.*/\1/p' | sort -n | tail -n 1)
  next_id=${next_id:-0}

  # Draw half from control logic
  control_count=$((count / 2))
  {
    grep -P '\tcontrol\t' "$candidates" | shuf -n "$control_count" --random-source=<(random_bytes "$seed")
    grep -P '\tother\t' "$candidates" | shuf -n "$((count - control_count))" --random-source=<(random_bytes "$seed")
  } | while IFS=$'\t' read -r file line kind ops; do
    next_id=$((next_id + 1))
    local id op old new test
    id=$(printf 'M%03d' "$next_id")
    op=$(tr ',' '\n' <<<"$ops" | shuf -n 1 --random-source=<(random_bytes "$seed$next_id"))
    old=$(sed -n "${line}p" "$file")
    new=$(OLD="$old" OP="$op" perl -e "$mutate_perl"'print mutate($ENV{OLD}, $ENV{OP});')
    test=$(test_of "$file")
    echo "$id,$file,$line,$kind,$op,$(csv_quote "$old"),$(csv_quote "$new"),$test,drawn,\"\""
    echo "mutants: $id $kind $op $file:$line ($test)" >&2
  done >>"$table"
  rm -f "$candidates"
}

# Quote a field for CSV
csv_quote() {
  local text=${1//\"/\"\"}
  printf '"%s"' "$text"
}

# Print the fields of one row, separated by NUL
row_fields() {
  ID=$1 COLUMNS_CSV=$columns perl -e "$table_perl"'
    my (undef, $rows) = read_table($ENV{TABLE});
    my ($row) = grep { $_->{id} eq $ENV{ID} } @$rows;
    exit 1 unless $row;
    print join("\0", map { $row->{$_} } @columns);'
}

# Copy the tree without build/ and .git/ and apply one fault there
# The copy is built from its own directory, so that -Irtl finds the copy of
# every RTL file and never the original. Prints the line it changed, or
# nothing when the old text is gone.
apply_row() {
  local copy=$1 file=$2 line=$3 old=$4 new=$5 at
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -c --exclude=./build --exclude=./.git . | tar -x -C "$copy"

  # Find the line again, nearest to where it was drawn
  at=$(OLD="$old" LINE="$line" perl -ne '
    chomp;
    push @hits, $. if $_ eq $ENV{OLD};
    END {
      my ($best) = sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits;
      print $best // "";
    }' "$copy/$file")
  if [ -n "$at" ]; then
    NEW="$new" AT="$at" perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{AT}' "$copy/$file"
  fi
  echo "$at"
}

# Run one row on its own copy of the tree and leave the result in results/<id>
run_one() {
  local id=$1
  local fields=() file line old new test copy at start result status log
  mapfile -d '' -t fields < <(row_fields "$id") || true
  if [ "${#fields[@]}" -eq 0 ]; then
    echo "mutants: no row $id" >&2
    exit 1
  fi
  file=${fields[1]}
  line=${fields[2]}
  old=${fields[5]}
  new=${fields[6]}
  test=${MUTANT_TEST:-${fields[7]}}
  result=$work_dir/results/$id
  mkdir -p "$work_dir/results"
  rm -f "$result"

  # Stop at a test that is not registered
  if [ -z "$test" ] || ! make -n --no-print-directory "run-$test" >/dev/null 2>&1; then
    echo "$id no-test ${test:--} 0" >"$result"
    echo "mutants: $id has no registered test (${test:-none})" >&2
    return
  fi

  # Copy the tree and apply the fault
  copy=$work_dir/$id
  at=$(apply_row "$copy" "$file" "$line" "$old" "$new")
  if [ -z "$at" ]; then
    echo "$id line-gone $test 0" >"$result"
    echo "mutants: $id line-gone ($file:$line)"
    return
  fi

  # Run the test on the copy
  # The C++ compiler runs without optimization by default, because the build
  # takes most of the time of a row and the simulations are short.
  echo "mutants: $id start $file:$at with $test"
  start=$SECONDS
  (cd "$copy" && TEST_TIMEOUT=$run_timeout make --no-print-directory "run-$test" \
    OPT_FAST="$cxx_opt" OPT_GLOBAL="$cxx_opt") >"$copy/make.log" 2>&1 || true
  status=$(cat "$copy/build/test/$test/status" 2>/dev/null || echo MISSING)
  log=$copy/build/test/$test/run.log

  # Count a failure message or the watchdog as a kill, never a build error or timeout
  case $status in
    PASS) status=survived ;;
    BUILD-FAIL | MISSING) status=no-build ;;
    *)
      if grep -Eq '%(Fatal|Error)' "$log"; then
        status=killed
      elif [ "$(($(date +%s) - $(stat -c %Y "$copy/build/test/$test/build.log")))" -ge "$run_timeout" ]; then
        status=timeout
      else
        status=no-verdict
      fi
      ;;
  esac
  echo "$id $status $test $((SECONDS - start))" >"$result"
  echo "mutants: $id $status ($test, $((SECONDS - start)) s)"

  # Keep the logs, drop the simulator
  rm -rf "$copy/build/test/_build"
}

# List the rows that run by default
active_rows() {
  COLUMNS_CSV=$columns perl -e "$table_perl"'
    my (undef, $rows) = read_table($ENV{TABLE});
    for my $row (@$rows) {
      next if $row->{status} =~ /^(waived|equivalent)$/;
      print "$row->{id}\t$row->{test}\n";
    }' | while IFS=$'\t' read -r id test; do
    if known_failing "$test"; then
      echo "mutants: $id skipped, $test is known failing" >&2
    else
      echo "$id $test"
    fi
  done
}

# Put the rows of the longest tests first, so that the slowest builds do not come last
# A row weighs the build and run seconds of its test in dv/coverage/times.txt.
# A test without a recorded time goes first, because it may be long.
order_rows() {
  local id test build
  local -A weight=()
  while read -r id test; do
    if [ -z "${weight[$test]:-}" ]; then
      build=$(make -n --no-print-directory "run-$test" </dev/null 2>/dev/null |
        sed -n "s/.*TEST_BUILD='\([^']*\)'.*/\1/p" | head -n 1)
      weight[$test]=$(awk -v test="$test" -v build="${build:-$test}" '
        $1 == "build" && $2 == build { seconds += $3; found_build = 1 }
        $1 == "test" && $2 == test { seconds += $3; found_test = 1 }
        END { print (found_build && found_test) ? seconds : 999999 }' "$run_times" 2>/dev/null ||
        echo 999999)
    fi
    echo "${weight[$test]} $id"
  done | sort -k1,1nr -k2,2 | cut -d' ' -f2
}

run() {
  local ids=("$@") id failed=0 listed=0 waived equivalent start result status test seconds
  if [ "${#ids[@]}" -eq 0 ]; then
    check_proofs || exit 1
    mapfile -t ids < <(active_rows | order_rows)

    # Check that ordering kept every active row
    # A command in the ordering loop that reads standard input would swallow
    # the rows behind it.
    local active
    active=$(active_rows 2>/dev/null | wc -l)
    if [ "${#ids[@]}" -ne "$active" ]; then
      echo "mutants: FAIL, ${#ids[@]} rows ordered of $active active rows" >&2
      exit 1
    fi
  fi
  if [ "${#ids[@]}" -eq 0 ]; then
    echo "mutants: no row to run" >&2
    exit 1
  fi

  # Run the rows in one make job pool, in the order given
  # The C++ compile of each row takes its jobs from the same pool, so the last
  # rows get the cores that the finished ones leave. Every copy compiles through
  # one object cache, which saves the Verilator runtime objects. Rows of one
  # test are not held back for the cache, because a one-line fault changes most
  # of the C++ of a large unit (two l1d_unit rows after the first hit 9 of 101
  # objects).
  echo "mutants: ${#ids[@]} rows, $jobs jobs, $run_timeout s limit each"
  start=$SECONDS
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  local pool
  pool=$(mktemp)
  {
    echo ".PHONY: ${ids[*]}"
    for id in "${ids[@]}"; do
      printf '%s:\n\t@%q run-one %s\n' "$id" "$self" "$id"
    done
  } >"$pool"
  make --no-print-directory -k -j"$jobs" -f "$pool" "${ids[@]}" || true
  rm -f "$pool"

  # Summarize
  echo
  printf '%-6s %-12s %-18s %s\n' id result test seconds
  for id in "${ids[@]}"; do
    result=$(cat "$work_dir/results/$id" 2>/dev/null || echo "$id missing - 0")
    read -r _ status test seconds <<<"$result"
    printf '%-6s %-12s %-18s %s\n' "$id" "$status" "$test" "$seconds"
    if [ "$status" = survived ] && grep -Eq "^$id[[:space:]]*:" "$known_survivors" 2>/dev/null; then
      listed=$((listed + 1))
    elif [ "$status" != killed ]; then
      failed=$((failed + 1))
    fi
  done
  waived=$(grep -c -E ',waived,' "$table" || true)
  equivalent=$(grep -c -E ',equivalent,' "$table" || true)
  echo "mutants: $((${#ids[@]} - failed - listed)) of ${#ids[@]} killed, $listed listed survivors, $equivalent proved equivalent, $waived waived, $((SECONDS - start)) s"
  if [ "$waived" -gt "$max_waived" ]; then
    echo "mutants: $waived rows are waived, at most $max_waived may be" >&2
    exit 1
  fi
  if [ "$failed" -gt 0 ]; then
    echo "mutants: $failed rows not killed" >&2
    exit 1
  fi
}

# List the equivalent rows with the proof that each note names
equivalent_rows() {
  COLUMNS_CSV=$columns perl -e "$table_perl"'
    my (undef, $rows) = read_table($ENV{TABLE});
    for my $row (@$rows) {
      next unless $row->{status} eq "equivalent";
      my ($proof) = $row->{note} =~ m{(dv/mutants/eqy/[\w.]+\.(?:eqy|sby))};
      print "$row->{id}\t", $proof // "", "\n";
    }'
}

# Check that every equivalent row names a committed proof
# The proofs are not rerun here, because some of them run far longer than
# all the rows together. scripts/mutants.sh prove reruns them.
check_proofs() {
  local id proof missing=0
  while IFS=$'\t' read -r id proof; do
    if [ -z "$proof" ] || [ ! -f "$proof" ]; then
      echo "mutants: $id is marked equivalent but names no committed proof (${proof:-none})" >&2
      missing=$((missing + 1))
    else
      echo "mutants: $id equivalent, proved by $proof"
    fi
  done < <(equivalent_rows)
  [ "$missing" -eq 0 ]
}

# Rerun the proofs of equivalent rows on copies of the tree
# Every proof script reads the faulty file from build/mutants/<id>/, so the
# copy goes there whatever MUTANT_DIR says. A proof passes only when the tool
# ends with status 0 and every one of its tasks reports PASS.
prove() {
  local ids=("$@") id proof fields=() copy at log start verdict failed=0
  local proofs
  proofs=$(equivalent_rows)
  if [ "${#ids[@]}" -eq 0 ]; then
    mapfile -t ids < <(cut -f1 <<<"$proofs" | sed '/^$/d')
  fi
  if [ "${#ids[@]}" -eq 0 ]; then
    echo "mutants: no equivalent row to prove" >&2
    exit 1
  fi
  echo "mutants: ${#ids[@]} proofs, $jobs eqy jobs, $proof_timeout s limit each"

  for id in "${ids[@]}"; do
    proof=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' <<<"$proofs")
    if [ -z "$proof" ] || [ ! -f "$proof" ]; then
      echo "mutants: $id FAIL, no committed proof (${proof:-none})"
      failed=$((failed + 1))
      continue
    fi

    # Apply the row
    fields=()
    mapfile -d '' -t fields < <(row_fields "$id") || true
    copy=build/mutants/$id
    at=$(apply_row "$copy" "${fields[1]}" "${fields[2]}" "${fields[5]}" "${fields[6]}")
    if [ -z "$at" ]; then
      echo "mutants: $id FAIL, line-gone (${fields[1]}:${fields[2]})"
      failed=$((failed + 1))
      continue
    fi

    # Run the proof from the repository root
    log=$copy/proof.log
    echo "mutants: $id start ${fields[1]}:$at with $proof"
    start=$SECONDS
    verdict=FAIL
    case $proof in
      *.eqy) timeout "$proof_timeout" eqy -f -j "$jobs" -d "$copy/eqy" "$proof" >"$log" 2>&1 && verdict=PASS ;;
      *.sby) timeout "$proof_timeout" sby -f --prefix "$copy/sby" "$proof" >"$log" 2>&1 && verdict=PASS ;;
    esac
    if ! grep -q 'DONE (PASS' "$log" || grep -Eq 'DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)' "$log"; then
      verdict=FAIL
    fi
    echo "mutants: $id $verdict ($proof, $((SECONDS - start)) s, $log)"
    [ "$verdict" = PASS ] || failed=$((failed + 1))
  done

  if [ "$failed" -gt 0 ]; then
    echo "mutants: $failed of ${#ids[@]} proofs did not pass" >&2
    exit 1
  fi
  echo "mutants: ${#ids[@]} of ${#ids[@]} proofs passed"
}

# Write the last results into the table
# Rows that did not build or whose line is gone move to the dropped list.
record() {
  COLUMNS_CSV=$columns RESULTS=$work_dir/results perl -e "$table_perl"'
    my ($comments, $rows) = read_table($ENV{TABLE});
    my ($dropped_comments, $dropped) = read_table($ENV{DROPPED});
    @$dropped_comments = ("# Rows that left the mutant table because they did not build or their line is gone.")
      unless @$dropped_comments;
    my @kept;
    for my $row (@$rows) {
      my $path = "$ENV{RESULTS}/$row->{id}";
      if (open(my $fh, "<", $path)) {
        my ($id, $status, $test) = split " ", scalar <$fh>;
        if ($status =~ /^(no-build|line-gone)$/) {
          $row->{status} = $status;
          push @$dropped, $row;
          print "mutants: $row->{id} leaves the table ($status)\n";
          next;
        }
        $row->{test} = $test if $status eq "killed";
        $row->{status} = $status;
        print "mutants: $row->{id} $status\n";
      }
      push @kept, $row;
    }
    write_table($ENV{TABLE}, $comments, \@kept);
    write_table($ENV{DROPPED}, $dropped_comments, $dropped) if @$dropped;'
}

export TABLE=$table DROPPED=$dropped
case ${1:-} in
  draw) draw "${2:-30}" "${3:-1}" ;;
  run)
    shift
    run "$@"
    ;;
  run-one) run_one "${2:?mutant id}" ;;
  prove)
    shift
    prove "$@"
    ;;
  record) record ;;
  *)
    echo "usage: $0 draw [count] [seed] | run [id...] | prove [id...] | record" >&2
    exit 2
    ;;
esac
