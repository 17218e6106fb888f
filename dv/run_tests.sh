#!/usr/bin/env bash
# Builds and runs the tests of dv/tests.list with Verilator and prints one line per test.
# Tests that share a file list, top and parameters share one build. A test passes when
# it exits 0 and prints "TEST PASSED". Tests marked known stay in the run and are
# reported, but their failure does not fail the run.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=${TEST_LIST:-$root/dv/tests.list}
filter=${TESTS:-}
jobs=${JOBS:-4}
out=${BUILD:-$root/build}/tests
mkdir -p "$out"

# SELECTION
grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name rest; do
  if [ -n "$filter" ] && ! echo " $filter " | grep -q " $name "; then continue; fi
  echo "$name $rest"
done >"$out/selected"

build_args() {
  local filelist=$1 top=$2
  shift 3
  echo -n "$filelist $top"
  for a in "$@"; do
    case $a in
      -G* | +define+*) echo -n " $a" ;;
    esac
  done
}

key_of() { echo "$1" | md5sum | cut -c1-12; }

# BUILDS
build_one() {
  local key=$1
  shift
  local dir=$out/build_$key filelist=$1 top=$2
  shift 2
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && verilator --binary --timing --assert -j 2 -O2 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -f "$filelist" --top-module "$top" \
    "$@" --Mdir "$dir/obj" -o sim) >"$dir/build.log" 2>&1 && touch "$dir/ok"
}

# RUNS
run_one() {
  local name=$1 filelist=$2 top=$3 known=$4
  shift 4
  local plusargs=() key dir=$out/$name
  for a in "$@"; do
    case $a in
      -G* | +define+*) ;;
      +*) plusargs+=("$a") ;;
    esac
  done
  key=$(key_of "$(build_args "$filelist" "$top" "$known" "$@")")
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -f "$out/build_$key/ok" ]; then
    echo "FAIL $name (build, see $out/build_$key/build.log)" >"$dir/result"
  else
    (cd "$dir" && timeout "${TEST_TIMEOUT:-1200}" "$out/build_$key/obj/sim" +verilator+rand+reset+2 \
      +verilator+seed+1 "${plusargs[@]}") >"$dir/run.log" 2>&1
    local rc=$?
    if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
      echo "PASS $name" >"$dir/result"
    else
      echo "FAIL $name (exit $rc, see $dir/run.log)" >"$dir/result"
    fi
  fi
  if [ "$known" = known ]; then sed -i 's/^FAIL /KNOWN /' "$dir/result"; fi
}
export -f build_one run_one build_args key_of
export root out

while read -r name filelist top known rest; do
  args=$(build_args "$filelist" "$top" "$known" $rest)
  echo "$(key_of "$args") $args"
done <"$out/selected" | sort -u -k1,1 >"$out/builds"

xargs -P "$jobs" -L 1 bash -c 'build_one "$@"' _ <"$out/builds"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/selected"

# SUMMARY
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
