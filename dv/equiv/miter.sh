#!/bin/sh
# usage: miter.sh CONFIG MUTANT_ROOT WORK_DIR
# The same check as prove.sh, on one miter of both copies with the property directed
# reachability engine, for configs whose partitioning fails. It reads the [gold], [gate] and
# [script] sections of dv/equiv/CONFIG.eqy.
set -e
config=$1
gate=$(cd "$2" && pwd)
work=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
file="$root/dv/equiv/$config.eqy"
[ -f "$file" ] || { echo "no config $file"; exit 2; }

section() {
  sed -n "/^\[$1\]/,/^\[/p" "$file" | sed '1d;/^\[/d;/^$/d'
}
top=$(section gold | sed -n 's/.*--top \([A-Za-z0-9_]*\).*/\1/p' | head -1)
[ -n "$top" ] || { echo "no top in the [gold] section of $config.eqy"; exit 2; }

rm -rf "$work"
mkdir -p "$work"
ln -s "$root" "$work/gold"
ln -s "$gate" "$work/gate"
cd "$work"

{
  for side in gold gate; do
    section $side
    section script | grep -v '^rename -hide'
    echo "rename $top $side"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter"
  echo "hierarchy -top miter"
  echo "write_rtlil miter.il"
} > miter.ys
yosys -q -l miter.yosys.log miter.ys > /dev/null 2>&1 || { grep -m 3 ERROR miter.yosys.log; echo "FAIL: the miter was not built"; exit 1; }

cat > miter.sby <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il

[files]
miter.il
SBY
sby -f miter.sby > miter.sby.log 2>&1 || true
status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' miter.sby.log | tail -1)
echo "miter: ${status:-no result} (log $work/miter.sby.log)"
[ "$status" = PASS ] && echo "PASS: equivalent without bound" && exit 0
echo "FAIL: not proved"
exit 1
