#!/bin/sh
# usage: prove.sh UNIT MUTANT_ROOT WORK_DIR
set -e
unit=$1
gate=$(cd "$2" && pwd)
work=$3
root=$(cd "$(dirname "$0")/../.." && pwd)

rm -rf "$work"
mkdir -p "$work"
ln -s "$root" "$work/gold"
ln -s "$gate" "$work/gate"
cd "$work"
exec eqy -j "${JOBS:-4}" -f "$root/dv/equiv/$unit.eqy"
