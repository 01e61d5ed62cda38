#!/bin/sh
# =============================================================================
# gain_sweep.sh: stable gain range per mode of the double-precision model
# =============================================================================

set -e
RUN="$1"
JOBS="${2:-3}"
SWEEP="python3 dv/algo/sweep_algo.py --binary $RUN --jobs $JOBS"
COMMON="--jones 1 --pdl 3 --monitor 4096 --sing 2"

# Acquisition from the centre tap, 100 seeds
$SWEEP --seeds 1:100 --label "cma_qam_centre m10" -- --format 16qam --snr 17 --symbols 100000 \
  $COMMON --count-after 200000 --mu 10 --sing 0
$SWEEP --seeds 1:100 --limit 50000 --label "cma1000_qam m9 centre_det" -- --format 16qam --snr 17 \
  --symbols 100000 $COMMON --count-after 200000 --cma-mu 9 --cma-blocks 1000 --mu 9 --sing 1
$SWEEP --seeds 1:100 --limit 50000 --label "cma1000_qam m9 sum_det" -- --format 16qam --snr 17 \
  --symbols 100000 $COMMON --count-after 200000 --cma-mu 9 --cma-blocks 1000 --mu 9

# Plain CMA, CMA-QAM, DPC and MDDA gains
for m in 6 7 8 9 10 11 12; do
  $SWEEP --seeds 1:40 --label "cma_16qam m$m" -- --format 16qam --snr 17 --symbols 100000 $COMMON \
    --count-after 200000 --mu $m --cma-blocks 100000000
  $SWEEP --seeds 1:40 --label "cma_qpsk m$m" -- --format qpsk --snr 10 --symbols 100000 $COMMON \
    --count-after 200000 --mu $m
  $SWEEP --seeds 1:40 --label "cma_qam m$m" -- --format 16qam --snr 17 --symbols 100000 $COMMON \
    --count-after 200000 --cma-mu 9 --cma-blocks 1000 --mu $m
done
SEQ="--format 16qam --snr 17 --symbols 150000 $COMMON --count-after 80000 --cma-mu 9 --cma-blocks 1000 --mu 9"
for m in 2 3 4 5 6 7 8 10; do
  $SWEEP --seeds 1:30 --label "dpc m$m" -- $SEQ --seq 2 --dpc-mu $m
done
for m in 3 4 5 6 7 8 9 10 11; do
  $SWEEP --seeds 1:30 --label "mdda m$m" -- $SEQ --seq 1 --dpc-mu 6 --dd-mu $m
done
