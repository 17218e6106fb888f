#!/usr/bin/env bash
# Builds and runs the tests of dv/tests.list with Verilator and prints one line per test.
# A test passes when it exits 0 and prints "TEST PASSED". Tests marked known stay in the
# run and are reported, but their failure does not fail the run.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=${TEST_LIST:-$root/dv/tests.list}
filter=${TESTS:-}
jobs=${JOBS:-4}
out=${BUILD:-$root/build}/tests
mkdir -p "$out"

run_one() {
  local name=$1 filelist=$2 top=$3 known=$4
  shift 4
  local dir=$out/$name params=() plusargs=()
  for a in "$@"; do
    case $a in
      -G* | +define+*) params+=("$a") ;;
      +*) plusargs+=("$a") ;;
    esac
  done
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && verilator --binary --timing --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -Irtl -f "$filelist" --top-module "$top" \
    "${params[@]}" --Mdir "$dir/obj" -o sim) >"$dir/build.log" 2>&1
  if [ $? -ne 0 ]; then
    echo "FAIL $name (build, see $dir/build.log)" >"$dir/result"
    return
  fi
  (cd "$dir" && timeout "${TEST_TIMEOUT:-1200}" ./obj/sim +verilator+rand+reset+2 +verilator+seed+1 \
    "${plusargs[@]}") >"$dir/run.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
    echo "PASS $name" >"$dir/result"
  else
    echo "FAIL $name (exit $rc, see $dir/run.log)" >"$dir/result"
  fi
  [ "$known" = known ] && sed -i 's/^FAIL /KNOWN /' "$dir/result"
}
export -f run_one
export root out

grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name rest; do
  if [ -n "$filter" ] && ! echo " $filter " | grep -q " $name "; then continue; fi
  echo "$name $rest"
done >"$out/selected"

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/selected"

pass=0
fail=0
while read -r name rest; do
  r=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL $name (no result)")
  echo "$r"
  case $r in
    PASS*) pass=$((pass + 1)) ;;
    KNOWN*) ;;
    *) fail=$((fail + 1)) ;;
  esac
done <"$out/selected"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
