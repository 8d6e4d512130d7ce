#!/usr/bin/env bash
# usage: pg_openocd_run.sh LOG OPENOCD_SCRIPT SIMULATION_COMMAND...
set -u

log=$1
script=$2
shift 2
base=${log%.log}
settings=$base.settings.tcl
expected=$base.expected.txt
openocd_log=$base.openocd.log
connect_limit=${OPENOCD_CONNECT_LIMIT:-1500}
session_limit=${OPENOCD_SESSION_LIMIT:-900}
finish_limit=${OPENOCD_FINISH_LIMIT:-300}

rm -f "$settings" "$settings.part" "$expected" "$openocd_log"
: > "$log"

if ! command -v openocd > /dev/null; then
  echo "FAIL: openocd not found, the test cannot run" >> "$log"
  echo "FAIL: openocd not found, the test cannot run"
  exit 1
fi

# both children end with this script, also when make stops it
simulation=""
openocd=""
stop_children() {
  [ -n "$openocd" ] && kill "$openocd" 2> /dev/null
  [ -n "$simulation" ] && kill "$simulation" 2> /dev/null
}
trap stop_children EXIT
trap 'echo "FAIL: stopped by a signal" >> "$log"; exit 1' INT TERM

"$@" +OPENOCD_SETTINGS="$settings" +OPENOCD_EXPECTED="$expected" >> "$log" 2>&1 &
simulation=$!

# the settings file appears once the socket listens
waited=0
while [ ! -f "$settings" ]; do
  if ! kill -0 "$simulation" 2> /dev/null; then
    wait "$simulation"
    echo "FAIL: the simulation ended before it opened the socket (exit $?)" >> "$log"
    simulation=""
    exit 1
  fi
  if [ "$waited" -ge "$connect_limit" ]; then
    echo "FAIL: time-out, no socket after $connect_limit s" >> "$log"
    exit 1
  fi
  sleep 1
  waited=$((waited + 1))
done

timeout "$session_limit" openocd -f "$settings" -f "$script" > "$openocd_log" 2>&1 &
openocd=$!
wait "$openocd"
openocd_status=$?
openocd=""
[ "$openocd_status" -ne 124 ] || echo "FAIL: time-out, OpenOCD still ran after $session_limit s" >> "$log"

# the simulation ends by itself after OpenOCD's quit, or after its idle limit
waited=0
while kill -0 "$simulation" 2> /dev/null && [ "$waited" -lt "$finish_limit" ]; do
  sleep 1
  waited=$((waited + 1))
done
if kill -0 "$simulation" 2> /dev/null; then
  kill "$simulation" 2> /dev/null
  echo "FAIL: time-out, the simulation still ran $finish_limit s after OpenOCD ended" >> "$log"
fi
wait "$simulation"
simulation_status=$?
simulation=""

{
  echo "openocd exit $openocd_status, simulation exit $simulation_status"
  echo "--- openocd"
  cat "$openocd_log"
  echo "--- expected"
  cat "$expected" 2> /dev/null || echo "FAIL: no expected lines from the testbench"
} >> "$log"

status=0
[ "$openocd_status" -eq 0 ] || { echo "FAIL: openocd exit $openocd_status" >> "$log"; status=1; }
[ "$simulation_status" -eq 0 ] || { echo "FAIL: simulation exit $simulation_status" >> "$log"; status=1; }
if [ ! -s "$expected" ]; then
  status=1
elif ! grep '^pg ' "$openocd_log" | diff "$expected" - >> "$log"; then
  echo "FAIL: OpenOCD's lines differ from the expected lines (diff above: < expected, > OpenOCD)" >> "$log"
  status=1
else
  echo "OpenOCD's lines equal the $(wc -l < "$expected") expected lines" >> "$log"
fi
exit $status
