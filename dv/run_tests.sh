#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=${TEST_LIST:-$root/dv/tests.list}
out=${BUILD:-$root/build}/tests
export root out

# Builds and runs are scheduled by make, and the build's own make must not take part in
# that job server, or it waits for a slot that the scheduled builds hold.
unset MAKEFLAGS MFLAGS MAKELEVEL

# BUILDS
# The build's own make runs BUILD_THREADS compiler jobs. KEEP_BUILDS reuses a finished
# build, which is safe only while the sources stay as they were.
build_one() {
  local key=$1 filelist=$2 top=$3
  shift 3
  local dir=$out/build_$key
  if [ -n "${KEEP_BUILDS:-}" ] && [ -f "$dir/ok" ]; then return; fi
  rm -rf "$dir"
  mkdir -p "$dir"
  { time (cd "$root" && verilator --binary --timing --assert -j "${BUILD_THREADS:-2}" -O2 -Wno-fatal \
    -Wno-lint -Wno-style --x-assign unique --x-initial unique -f "$filelist" --top-module "$top" \
    "$@" --Mdir "$dir/obj" -o sim >"$dir/build.log" 2>&1); } 2>"$dir/time" && touch "$dir/ok"
}

# RUNS
# A test passes when it exits 0 and prints "TEST PASSED". A wall-clock time-out is reported apart from a failure, because mutants count only
# failures as kills.
run_one() {
  local name=$1 key=$2 known=$3
  shift 3
  local dir=$out/$name rc
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -f "$out/build_$key/ok" ]; then
    echo "FAIL $name (build, see $out/build_$key/build.log)" >"$dir/result"
  else
    { time (cd "$dir" && timeout "${TEST_TIMEOUT:-1200}" "$out/build_$key/obj/sim" \
      +verilator+rand+reset+2 +verilator+seed+1 "$@" >"$dir/run.log" 2>&1); } 2>"$dir/time"
    rc=$?
    if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
      echo "PASS $name" >"$dir/result"
    elif [ $rc -eq 124 ]; then
      echo "FAIL $name (time-out after ${TEST_TIMEOUT:-1200} s, see $dir/run.log)" >"$dir/result"
    else
      echo "FAIL $name (exit $rc, see $dir/run.log)" >"$dir/result"
    fi
  fi
  # a known failure is reported but does not fail the run
  if [ "$known" = known ]; then sed -i 's/^FAIL /KNOWN /' "$dir/result"; fi
}

# Wall, user and system seconds of each build and run go to its time file.
TIMEFORMAT='%0R %0U %0S'
case ${1:-} in
  build)
    shift
    build_one "$@"
    exit 0
    ;;
  run)
    shift
    run_one "$@"
    exit 0
    ;;
esac

filter=${TESTS:-}
mark=${MARK:-}
mkdir -p "$out"

# The top-level testbench's channel generator reuses the files of an earlier call with
# the same arguments within this run.
export CHAN_CACHE=$out/chan_cache
rm -rf "$CHAN_CACHE"

# SELECTION
# TESTS names the tests to run, otherwise MARK (for example ci) picks the tests that
# carry it, and without either every line runs.
grep -v '^\s*#' "$list" | grep -v '^\s*$' | while read -r name filelist top marks rest; do
  if [ -n "$filter" ]; then
    echo " $filter " | grep -q " $name " || continue
  elif [ -n "$mark" ]; then
    echo ",$marks," | grep -q ",$mark," || continue
  fi
  echo "$name $filelist $top $marks $rest"
done >"$out/selected"

# SCHEDULE
# Longest first: the time of the last run where there is one, otherwise top-level
# tests ahead of unit tests and wide builds ahead of narrow ones.
while read -r name filelist top marks rest; do
  build=() plusargs=()
  for a in $rest; do
    case $a in
      -G* | +define+*) build+=("$a") ;;
      +*) plusargs+=("$a") ;;
    esac
  done
  key=$(echo "$filelist $top ${build[*]}" | md5sum | cut -c1-12)
  lanes=$(echo " ${build[*]} " | sed -n 's/.* -GLANES=\([0-9]*\) .*/\1/p')
  weight=${lanes:-16}
  case $filelist in dv/top/*) weight=$((weight + 100000)) ;; esac
  last=$(cut -d' ' -f1 "$out/$name/time" 2>/dev/null)
  [ -n "$last" ] && weight=$last
  known=-
  echo ",$marks," | grep -q ",known," && known=known
  echo "$weight $name $key $known $filelist $top ${build[*]} | ${plusargs[*]}"
done <"$out/selected" | sort -k1,1nr >"$out/order"

declare -A built
{
  echo ".PHONY: all"
  echo "all:$(awk '{printf " test-%s", $2}' "$out/order")"
  while read -r weight name key known filelist top rest; do
    if [ -z "${built[$key]:-}" ]; then
      built[$key]=1
      printf '.PHONY: build-%s\nbuild-%s:\n\t@bash %s build %s %s %s %s\n' "$key" "$key" \
        "$root/dv/run_tests.sh" "$key" "$filelist" "$top" "${rest%%|*}"
    fi
    printf '.PHONY: test-%s\ntest-%s: build-%s\n\t@bash %s run %s %s %s %s\n' "$name" "$name" "$key" \
      "$root/dv/run_tests.sh" "$name" "$key" "$known" "${rest#*|}"
  done <"$out/order"
} >"$out/tests.mk"

make --no-print-directory -s -k -j "${JOBS:-4}" -f "$out/tests.mk" all

# SUMMARY
pass=0
fail=0
while read -r name rest; do
  r=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL $name (no result)")
  echo "$r ($(cut -d' ' -f1 "$out/$name/time" 2>/dev/null || echo 0) s)"
  case $r in
    PASS*) pass=$((pass + 1)) ;;
    KNOWN*) ;;
    *) fail=$((fail + 1)) ;;
  esac
done <"$out/selected"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
