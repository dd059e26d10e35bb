#!/usr/bin/env bash
# =============================================================================
# gen_cases.sh : generate Etna-BDT models, images and event files
# =============================================================================
#
# Usage: gen_cases.sh OUTDIR
# OUTDIR/cases.list pairs each model with its event files, one
# "name model.json model.img events.evt" line per pair.

set -euo pipefail

if [ $# -ne 1 ]; then
    echo "usage: $0 OUTDIR" >&2
    exit 2
fi
out=$1
tools=$(cd "$(dirname "$0")" && pwd)
py=${PYTHON:-python3}

# Jobs run side by side, so each keeps NumPy to one thread.
export OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 MKL_NUM_THREADS=1
mkdir -p "$out"

# Jobs run in the background and every one is waited for by its own id, so a
# failed job fails the script.
pids=()
run() {
    "$py" "$@" &
    pids+=($!)
}
wait_all() {
    for pid in "${pids[@]}"; do
        wait "$pid"
    done
    pids=()
}

# -----------------------------------------------------------------------------
# Models: name, features, engines, depth, classes, seed, extra options
# -----------------------------------------------------------------------------
models=(
    "m160d6      64 16 6 4 1"
    "c3_t150     64 16 6 3 8 --trees 150 --events-per-class 1000"
    "f16         16 16 6 4 2"
    "e4          64  4 6 4 3"
    "d4          64 16 4 4 4"
    "d8          64 16 8 4 5"
    "c1          64 16 6 1 6"
    "c2          64 16 6 2 7"
)

for entry in "${models[@]}"; do
    read -r name features engines depth classes seed extra <<< "$entry"
    run "$tools/etn_train.py" --features "$features" --engines "$engines" --depth "$depth" \
        --classes "$classes" --seed "$seed" ${extra:+$extra} --out "$out/$name.json"
done
wait_all

for entry in "${models[@]}"; do
    read -r name features engines depth classes seed extra <<< "$entry"
    run "$tools/etn_pack.py" "$out/$name.json" "$out/$name.img"
done

# -----------------------------------------------------------------------------
# Saturation and loader images
# -----------------------------------------------------------------------------
run "$tools/etn_pack.py" "$out/m160d6.json" "$out/m160d6_max.img" --full-scale max
run "$tools/etn_pack.py" "$out/m160d6.json" "$out/m160d6_min.img" --full-scale min
run "$tools/etn_pack.py" "$out/m160d6.json" "$out/m160d6_badcrc.img" --corrupt-crc
run "$tools/etn_pack.py" "$out/m160d6.json" "$out/m160d6_badmagic.img" --bad-magic
run "$tools/etn_pack.py" "$out/m160d6.json" "$out/m160d6_badlen.img" --bad-length
run "$tools/etn_pack.py" "$out/m160d6.json" "$out/m160d6_badtrees.img" --bad-trees

# -----------------------------------------------------------------------------
# Event files
# -----------------------------------------------------------------------------
events() {
    run "$tools/etn_events.py" "$@"
}

all_ops=ok,ok1,ok2,gap,short,long,late,miss,sofopen,extra,stray
events --features 64 --count 20000 --kind bkg --seed 101 --out "$out/bkg.evt"
events --features 64 --count 5000 --kind sig --seed 102 --out "$out/sig.evt"
events --features 64 --count 5000 --kind mix --seed 103 --inject 0.1 --out "$out/inject.evt"
events --features 64 --count 5000 --kind mix --seed 104 --ties "$out/m160d6.json" --out "$out/ties.evt"
events --features 64 --count 110 --kind mix --seed 105 --ops "$all_ops" --out "$out/ops.evt"

list=$out/cases.list
: > "$list"
for file in bkg sig inject ties ops; do
    echo "m160d6_$file m160d6.json m160d6.img $file.evt" >> "$list"
done

seed=200
for entry in "${models[@]:1}"; do
    read -r name features engines depth classes rest <<< "$entry"
    seed=$((seed + 1))
    events --features "$features" --classes "$classes" --count 3000 --kind mix --seed "$seed" \
        --inject 0.05 --ties "$out/$name.json" --out "$out/$name.evt"
    echo "${name}_mix $name.json $name.img $name.evt" >> "$list"
done
f16_ops=ok,ok1,ok2,ok3,ok4,ok5,ok6,ok7,ok8,gap,short,long,late,miss,sofopen,extra,stray
events --features 16 --count 170 --kind mix --seed 210 --ops "$f16_ops" --out "$out/ops16.evt"
echo "f16_ops f16.json f16.img ops16.evt" >> "$list"
wait_all

# -----------------------------------------------------------------------------
# Scores from the Python image model, for checking ort_check itself
# -----------------------------------------------------------------------------
while read -r name model image evt; do
    run "$tools/etn_model.py" "$out/$image" "$out/$evt" "$out/$name.pyscores"
done < "$list"
wait_all
