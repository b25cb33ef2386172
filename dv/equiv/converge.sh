#!/bin/sh
# usage: converge.sh CONFIG MUTANT_ROOT WORK_DIR CYCLES
# Proves a reset-value mutant equivalent without bound, in two bounded checks of the same
# miter. "outputs" compares the ports for CYCLES cycles after reset with the reset input free.
# "state" holds reset released and compares every register at cycle CYCLES. Every register
# of the unit has an asynchronous reset (checked here), so each reset returns both copies to
# the state that the checks start from, and equal registers stay equal until the next reset.
set -e
config=$1
gate=$(cd "$2" && pwd)
work=$3
cycles=$4
root=$(cd "$(dirname "$0")/../.." && pwd)
[ -n "$cycles" ] || { echo "usage: converge.sh CONFIG MUTANT_ROOT WORK_DIR CYCLES"; exit 2; }

# the source list and top of the config's equivalence check
read_line=$(sed -n '/^\[gold\]/,/^\[/p' "$root/dv/equiv/$config.eqy" | grep '^read_slang')
top=$(echo "$read_line" | sed 's/.*--top //')
[ -n "$top" ] || { echo "no read_slang line in $config.eqy"; exit 2; }

rm -rf "$work"
mkdir -p "$work"
ln -s "$root" "$work/gold"
ln -s "$gate" "$work/gate"
cd "$work"

# one copy: registers exposed as ports when asked, then started from one reset cycle
copy_script() {
  side=$1
  expose=$2
  tie=$3
  echo "$read_line" | sed "s@gold/@$side/@g"
  echo "hierarchy -top $top"
  echo "proc"
  echo "flatten"
  # temporaries of register blocks come out as unread registers
  echo "opt_clean"
  # a register without reset would keep a difference across a reset
  echo "select -assert-none t:\$dff t:\$dffe t:\$sdff t:\$sdffe t:\$sdffce t:\$dffsr t:\$dffsre t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$mem_v2 t:\$ff"
  [ "$expose" = yes ] && echo "expose -dff"
  echo "async2sync"
  echo "sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w"
  if [ "$tie" = yes ]; then
    echo "delete -port $top/rst_n"
    echo "cd $top"
    echo "connect -set rst_n 1'b1"
    echo "cd .."
  fi
  echo "rename $top $side"
  echo "design -stash $side"
}

miter() {
  name=$1
  expose=$2
  tie=$3
  {
    copy_script gold "$expose" "$tie"
    copy_script gate "$expose" "$tie"
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter"
    echo "hierarchy -top miter"
    echo "write_rtlil $name.il"
  } > "$name.ys"
  yosys -q -l "$name.yosys.log" "$name.ys" > /dev/null 2>&1 ||
    { grep -m 3 ERROR "$name.yosys.log"; return 1; }
}

check() {
  name=$1
  depth=$2
  skip=$3
  {
    echo "[options]"
    echo "mode bmc"
    echo "depth $depth"
    [ "$skip" -gt 0 ] && echo "skip $skip"
    echo
    echo "[engines]"
    echo "smtbmc yices"
    echo
    echo "[script]"
    echo "read_rtlil $name.il"
    echo
    echo "[files]"
    echo "$name.il"
  } > "$name.sby"
  sby -f "$name.sby" > "$name.sby.log" 2>&1 || true
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$name.sby.log" | tail -1)
  echo "$name: ${status:-no result} (log $work/$name.sby.log)"
  [ "$status" = PASS ]
}

miter outputs no no &
miter state yes yes &
wait
[ -s outputs.il ] && [ -s state.il ] || { echo "FAIL: a miter was not built"; exit 1; }
result=0
check outputs "$cycles" 0 &
first=$!
check state "$((cycles + 1))" "$cycles" || result=1
wait $first || result=1
if [ $result = 0 ]; then
  echo "PASS: equivalent without bound"
else
  echo "FAIL: not proved"
fi
exit $result
