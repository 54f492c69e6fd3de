#!/usr/bin/env bash
# Draw mutant lines
#
# Usage: dv/mutants/draw.sh [COMMIT] > rows.tsv
#
# Candidate statements of the seven units are shuffled once with a keyed
# random stream, so the same commit and seed always give the same draw. A
# drawn line that no operator matches is skipped and the next one is taken.
# The output rows are appended to dv/mutants/mutants.tsv by hand, never
# redrawn over it.
set -euo pipefail

cd "$(dirname "$0")/../.."
commit=$(git rev-parse "${1:-HEAD}")
seed=${MUTANT_SEED:-snoqualmie-mutants-1}
first_id=${MUTANT_FIRST_ID:-1}
units="host seq dma wbuf spad array post"

# Give shuf a reproducible byte stream
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

echo "draw: commit $commit, seed $seed" >&2

# List statements of every unit with their class and mutation
for unit in $units; do
  git grep -n -I --full-name -E '.' "$commit" -- "rtl/$unit/*.sv" |
    perl -ne 'print "'"$unit"'\t$_"'
done | perl "$(dirname "$0")/operators.pl" >"${TMPDIR:-/tmp}/mutant_candidates.$$"

echo "draw: $(wc -l <"${TMPDIR:-/tmp}/mutant_candidates.$$") mutable statements" >&2

# Shuffle once and pick 15 control and 15 datapath lines across the units
shuf --random-source=<(random_stream) "${TMPDIR:-/tmp}/mutant_candidates.$$" |
  perl -e '
    my $first = shift;
    my %quota = (control => 15, datapath => 15);
    my @units = qw(host seq dma wbuf spad array post);
    my @lines = <STDIN>;
    my (%taken, %per_unit, @rows);
    # Spread each class over the units first, then fill any shortfall
    for my $cap (2, 3, 15) {
      for my $line (@lines) {
        my ($unit, $class) = split /\t/, $line;
        next if $taken{$line} or $quota{$class} == 0;
        next if ($per_unit{"$unit/$class"} // 0) >= $cap;
        $taken{$line} = 1;
        $per_unit{"$unit/$class"}++;
        $quota{$class}--;
        push @rows, $line;
      }
    }
    my $id = $first;
    for my $line (@rows) {
      chomp $line;
      my ($unit, $class, $file, $number, $old, $new) = split /\t/, $line;
      printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", $id++, $unit, $file, $number, $class,
        $old, $new, $unit, "dv/tests/unit/$unit/test_$unit.py";
    }
  ' "$first_id"

rm -f "${TMPDIR:-/tmp}/mutant_candidates.$$"
