#!/usr/bin/env bash
# Draw mutant lines
#
# Usage: [MUTANT_BLOCK=hdr|enc] dv/mutants/draw.sh [COMMIT] > rows.tsv
#
# Candidate statements of the block's units are shuffled once with a keyed
# random stream, so the same commit and seed always give the same draw. A
# drawn line that no operator matches is skipped and the next one is taken.
# The output rows are appended to the block's mutant table by hand
# (dv/mutants/mutants.tsv, or dv/tests/<block>/mutants.tsv for the HDR and encoder blocks),
# never redrawn over it.
set -euo pipefail

cd "$(dirname "$0")/../.."
commit=$(git rev-parse "${1:-HEAD}")
seed=${MUTANT_SEED:-snoqualmie-mutants-1}
first_id=${MUTANT_FIRST_ID:-1}
export MUTANT_PREFIX=${MUTANT_PREFIX:-m}
block=${MUTANT_BLOCK:-bnn}
if [[ $block == hdr ]]; then
  units="host ctrl dma merge tone window denoise stats"
elif [[ $block == enc ]]; then
  units="host ctrl dma refwin mc intra decide tq cavlc stream"
else
  units="host seq dma wbuf spad array post"
fi

# Give the files of one unit
unit_files() {
  if [[ $block == enc ]]; then
    case $1 in
      host) echo "rtl/enc/sqb_enc_regs.sv rtl/enc/sqb_enc_push_check.sv rtl/common/sqb_frame_queue.sv" ;;
      dma) echo "rtl/enc/sqb_enc_dma_rd.sv rtl/enc/sqb_enc_dma_wr.sv rtl/enc/sqb_enc_srcbuf.sv rtl/enc/sqb_enc_side.sv" ;;
      intra) echo "rtl/enc/sqb_enc_intra.sv rtl/enc/sqb_enc_intra_i4.sv" ;;
      decide) echo "rtl/enc/sqb_enc_decide.sv rtl/enc/sqb_enc_decide_intra.sv rtl/enc/sqb_enc_decide_final.sv" \
        "rtl/enc/sqb_enc_decide_cost.sv rtl/enc/sqb_enc_decide_header.sv" \
        "rtl/enc/sqb_enc_mvpred.sv rtl/enc/sqb_enc_satd.sv rtl/enc/sqb_enc_band.sv rtl/enc/sqb_enc_bitbound.sv" ;;
      tq) echo "rtl/enc/sqb_enc_tq.sv rtl/enc/sqb_enc_tq_fwd.sv rtl/enc/sqb_enc_tq_quant.sv" \
        "rtl/enc/sqb_enc_tq_deq.sv rtl/enc/sqb_enc_tq_inv.sv" ;;
      cavlc) echo "rtl/enc/sqb_enc_cavlc.sv rtl/enc/sqb_enc_cavlc_block.sv rtl/enc/sqb_enc_cavlc_counts.sv" ;;
      *) echo "rtl/enc/sqb_enc_$1.sv" ;;
    esac
    return
  fi
  if [[ $block != hdr ]]; then
    echo "rtl/$1/*.sv"
    return
  fi
  case $1 in
    host) echo "rtl/hdr/sqb_hdr_regs.sv rtl/hdr/sqb_hdr_curves.sv rtl/common/sqb_frame_queue.sv" ;;
    dma) echo "rtl/hdr/sqb_hdr_stream.sv rtl/hdr/sqb_hdr_dma_walk.sv rtl/hdr/sqb_hdr_dma_rd.sv rtl/hdr/sqb_hdr_dma_wr.sv" ;;
    merge) echo "rtl/hdr/sqb_hdr_merge.sv rtl/hdr/sqb_hdr_merge_stage.sv rtl/hdr/sqb_hdr_interp.sv" ;;
    *) echo "rtl/hdr/sqb_hdr_$1.sv" ;;
  esac
}

# Name the unit test that runs a unit's mutants
unit_test() {
  if [[ $block == enc ]]; then
    case $1 in
      host) printf 'enc_top_host\tdv/tests/enc/test_host.py' ;;
      ctrl) printf 'enc_top_errors\tdv/tests/enc/test_errors.py' ;;
      dma | decide) printf 'enc_top_frames\tdv/tests/enc/test_frames.py' ;;
      refwin | mc) printf 'enc_mc\tdv/tests/enc/unit/mc/test_mc.py' ;;
      *) printf 'enc_%s\tdv/tests/enc/unit/%s/test_%s.py' "$1" "$1" "$1" ;;
    esac
    return
  fi
  if [[ $block != hdr ]]; then
    printf '%s\t%s' "$1" "dv/tests/unit/$1/test_$1.py"
    return
  fi
  case $1 in
    tone) printf 'hdr_merge\tdv/tests/hdr/unit/merge/test_merge.py' ;;
    denoise) printf 'hdr_window\tdv/tests/hdr/unit/window/test_window.py' ;;
    *) printf 'hdr_%s\tdv/tests/hdr/unit/%s/test_%s.py' "$1" "$1" "$1" ;;
  esac
}

# Give shuf a reproducible byte stream
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

echo "draw: commit $commit, seed $seed" >&2

# List statements of every unit with their class and mutation
for unit in $units; do
  # shellcheck disable=SC2046
  git grep -n -I --full-name -E '.' "$commit" -- $(unit_files "$unit") |
    perl -ne 'print "'"$unit"'\t$_"'
done | perl "$(dirname "$0")/operators.pl" >"${TMPDIR:-/tmp}/mutant_candidates.$$"

echo "draw: $(wc -l <"${TMPDIR:-/tmp}/mutant_candidates.$$") mutable statements" >&2

# Name each unit's test for the rows
export MUTANT_UNITS="$units"
for unit in $units; do
  export "MUTANT_TEST_$unit=$(unit_test "$unit")"
done

# Shuffle once and pick 15 control and 15 datapath lines across the units
shuf --random-source=<(random_stream) "${TMPDIR:-/tmp}/mutant_candidates.$$" |
  perl -e '
    my $first = shift;
    my %quota = (control => 15, datapath => 15);
    my @units = split / /, $ENV{MUTANT_UNITS};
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
      printf "$ENV{MUTANT_PREFIX}%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n", $id++, $unit, $file, $number, $class,
        $old, $new, $ENV{"MUTANT_TEST_$unit"};
    }
  ' "$first_id"

rm -f "${TMPDIR:-/tmp}/mutant_candidates.$$"
