#!/bin/bash
# usage: mutant_eqcheck.sh ROW replace|reset FOLDER LIBERTY...
set -u
row=$1
mode=$2
work=$3
shift 3
libs=("$@")
wall=${MUTANT_EQ_WALL:-900}

rm -rf "$work"
mkdir -p "$work/in"
# the mutated copy, and the settings of the row's proof
python3 - "$row" "$work" > "$work/settings" <<'PYTHON' || exit 5
import sys
from pathlib import Path
sys.path.insert(0, "dv/mutants")
import mutants
row_id, work = sys.argv[1], Path(sys.argv[2]).resolve()
row = next(row for row in mutants.read_table() if row["id"] == row_id)
top, parameters, cut, options = mutants.proofs()[row_id]
if not mutants.apply(row, work / "tree"):
    raise SystemExit(f"{row_id}: the line is gone")
words = [top] + [f"-G{pair}" for pair in parameters] + [f"--blackbox {module}" for module in cut]
words += [f"-D{option[len('define='):]}" for option in options if option.startswith("define=")]
print(" ".join(words))
PYTHON
read -r top settings < "$work/settings"
read -ra settings <<< "$settings"
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done

# parameterized black boxes are named by their values in both designs
gatesyn ref --top "$top" "${settings[@]}" --boxes-by-parameters -I rtl/include \
  --findings "$work/ref.findings" rtl/*/*.v -o "$work/in/ref.v" > "$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; exit 4; }
gatesyn --top "$top" "${lib_args[@]}" --period 2500 --threads 1 "${settings[@]}" --boxes-by-parameters \
  -I "$work/tree/rtl/include" "$work"/tree/rtl/*/*.v -o "$work/in/net.v" > "$work/synth.log" 2>&1 \
  || { tail -20 "$work/synth.log"; exit 4; }

quoted=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${quoted%, }]"
  echo "mode: $mode"
  if [ "$mode" = reset ]; then
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: 1"
  fi
  echo "golden_x: dont_care"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  # a second clock leaves the glitch and crossing guards off
  grep -q 'input.*\bjtag_tck\b' "$work/in/ref.v" && echo "control_rule: off"
  echo "threads: 1"
  echo "budget_wall_s: $wall"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$work/job.yaml"
# only exit 0 is a proof
cd "$work" && /usr/bin/time -f 'elapsed %e s' eqcheck --config job.yaml > result.txt 2>&1
status=$?
grep -h 'Verdict\|^elapsed' result.txt
echo "$row eqcheck mode $mode: exit $status"
exit $status
