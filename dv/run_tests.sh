#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=${TEST_LIST:-$root/dv/tests.list}
# A relative BUILD is taken from the caller's folder, because builds and runs change folder.
build=${BUILD:-$root/build}
case $build in /*) ;; *) build=$PWD/$build ;; esac
out=$build/tests
export root out

# The build's own make must not take part in the job server of a make that called this
# script, or it waits for a slot that the caller holds.
unset MAKEFLAGS MFLAGS MAKELEVEL

# BUILDS
# The build's own make runs BUILD_THREADS compiler jobs, TOP_BUILD_THREADS for the
# top-level testbench. Every generated file is compiled on its own, at OPT_FAST (-O1),
# because these tests spend far longer in the compiler than in simulation.
# COVERAGE builds every model with line, branch and covergroup coverage, and each run
# then leaves coverage.dat in its folder. A model without coverage writes no file.
# Where ccache is installed it keeps every object, so a rebuild with one changed module,
# such as a mutant, compiles only the files that changed. KEEP_BUILDS reuses a finished
# build, which is safe only while the sources stay as they were.
# The locale is left out of the cache key, because the mutants run with a bare environment.
export CCACHE_DIR=${CCACHE_DIR:-${TMPDIR:-/tmp}/pdsp-ccache}
export CCACHE_SLOPPINESS=pch_defines,time_macros,locale
build_one() {
  local key=$1 filelist=$2 top=$3
  shift 3
  local dir=$out/build_$key threads=${BUILD_THREADS:-2} make_args=(-MAKEFLAGS "OPT_FAST=${OPT_FAST:--O1}")
  case $filelist in dv/top/*) threads=${TOP_BUILD_THREADS:-4} ;; esac
  command -v ccache >/dev/null && make_args+=(-MAKEFLAGS OBJCACHE=ccache)
  [ -n "${COVERAGE:-}" ] && make_args+=(--coverage-line --coverage-user)
  if [ -n "${KEEP_BUILDS:-}" ] && [ -f "$dir/ok" ]; then return; fi
  rm -rf "$dir"
  mkdir -p "$dir"
  { time (cd "$root" && verilator --binary --timing --assert -j "$threads" --output-groups 0 \
    "${make_args[@]}" -O2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    -f "$filelist" --top-module "$top" "$@" --Mdir "$dir/obj" -o sim >"$dir/build.log" 2>&1); } \
    2>"$dir/time" && touch "$dir/ok"
}

# RUNS
# A test passes when it exits 0 and prints "TEST PASSED". Each simulation and the
# channel generator it starts may use TEST_CPU_LIMIT seconds of CPU, and the run may
# take TEST_TIMEOUT seconds of wall time. The CPU limit is the one that should end a
# runaway test, because on a machine shared with other work a healthy test can take
# many times its CPU time on the wall clock. A time-out of either kind is reported
# apart from a failure, because mutants count only failures as kills.
run_one() {
  local name=$1 key=$2 known=$3
  shift 3
  local dir=$out/$name rc cpu=${TEST_CPU_LIMIT:-1200} wall=${TEST_TIMEOUT:-7200}
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ ! -f "$out/build_$key/ok" ]; then
    echo "FAIL $name (build, see $out/build_$key/build.log)" >"$dir/result"
  else
    { time (cd "$dir" && ulimit -S -t "$cpu" && timeout "$wall" "$out/build_$key/obj/sim" \
      +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+coverage.dat "$@" \
      >"$dir/run.log" 2>&1); } 2>"$dir/time"
    rc=$?
    # The shell reports a signal that ended the run ahead of the times, so that line
    # moves to the log.
    sed '$d' "$dir/time" >>"$dir/run.log"
    sed -i '$!d' "$dir/time"
    if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
      echo "PASS $name" >"$dir/result"
    elif [ $rc -eq 124 ]; then
      echo "FAIL $name (time-out after $wall s, see $dir/run.log)" >"$dir/result"
    elif [ $rc -eq 152 ]; then
      echo "FAIL $name (time-out after $cpu CPU s, see $dir/run.log)" >"$dir/result"
    else
      echo "FAIL $name (exit $rc, see $dir/run.log)" >"$dir/result"
    fi
  fi
  # a known failure is reported but does not fail the run
  if [ "$known" = known ]; then sed -i 's/^FAIL /KNOWN /' "$dir/result"; fi
}

# Wall, user and system seconds of each build and run go to its time file.
TIMEFORMAT='%0R %0U %0S'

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
  key=$(echo "$filelist $top ${build[*]}${COVERAGE:+ coverage}" | md5sum | cut -c1-12)
  lanes=$(echo " ${build[*]} " | sed -n 's/.* -GLANES=\([0-9]*\) .*/\1/p')
  weight=${lanes:-16}
  case $filelist in dv/top/*) weight=$((weight + 100000)) ;; esac
  last=$(cut -d' ' -f1 "$out/$name/time" 2>/dev/null)
  [ -n "$last" ] && weight=$last
  known=-
  echo ",$marks," | grep -q ",known," && known=known
  echo "$weight $name $key $known $filelist $top ${build[*]} | ${plusargs[*]}"
done <"$out/selected" | sort -k1,1nr >"$out/order.new"
# The order appears whole, because .ci/run reads it to learn when the unit builds are done.
mv "$out/order.new" "$out/order"

# Each free job slot takes the first test in the order whose build is done, and the next
# build only when no test is ready. make -j is not used for this, because it starts every
# build before it returns to the tests of the first one.
tests=()
builds=()
declare -A build_args=() state=() job=()
while read -r weight name key known filelist top rest; do
  tests+=("$name $key $known ${rest#*|}")
  if [ -z "${build_args[$key]:-}" ]; then
    build_args[$key]="$filelist $top ${rest%%|*}"
    builds+=("$key")
  fi
done <"$out/order"

while [ ${#tests[@]} -gt 0 ] || [ ${#job[@]} -gt 0 ]; do
  while [ ${#job[@]} -lt "${JOBS:-4}" ]; do
    ready=
    for i in "${!tests[@]}"; do
      read -r name key known plusargs <<<"${tests[$i]}"
      [ "${state[$key]:-}" = done ] || continue
      run_one "$name" "$key" "$known" $plusargs &
      job[$!]=run
      unset "tests[$i]"
      ready=1
      break
    done
    [ -n "$ready" ] && continue
    [ ${#builds[@]} -gt 0 ] || break
    key=${builds[0]}
    builds=("${builds[@]:1}")
    build_one "$key" ${build_args[$key]} &
    job[$!]=$key
  done
  [ ${#job[@]} -gt 0 ] || break
  wait -n -p finished
  [ "${job[$finished]}" = run ] || state[${job[$finished]}]=done
  unset "job[$finished]"
done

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
