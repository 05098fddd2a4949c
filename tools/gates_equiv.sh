#!/usr/bin/env bash
set -euo pipefail

folder=$1
top=$2
netlist=$3
stages=$4

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so the netlist
# and the stages are copied one folder below it.
rm -rf "$folder"
mkdir -p "$folder/in"
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/stages"

# REFERENCE
params=()
for param in $EQUIV_PARAMS; do
  params+=(-G "$param")
done
boxes=()
for box in $EQUIV_BOXES ${EQUIV_MODULE_BOXES:-}; do
  boxes+=(--blackbox "$box")
done
if [ -n "${EQUIV_MODULE_BOXES:-}" ]; then
  boxes+=(--boxes-by-parameters)
fi
gatesyn ref --top "$top" "${params[@]}" "${boxes[@]}" --hierarchical \
  --threads "$EQUIV_THREADS" --findings "$folder/in/findings.txt" \
  -o "$folder/in/ref.v" -f "$EQUIV_FILE_LIST" > "$folder/ref.log" 2>&1

# The stages name the macros without declaring them, and a stage that names an
# undeclared module is not read as a hint. Each stage gets the reference's declarations
# of the boxes that it lacks. A packed stage is packed again as one gzip member, since
# the checker reads no further members.
for stage in "$folder"/in/stages/*.v; do
  [ -e "$stage" ] || continue
  packed=0
  if [ "$(head -c 2 "$stage" | od -An -tx1 | tr -d ' \n')" = 1f8b ]; then
    packed=1
  fi
  if [ $packed = 1 ]; then
    gzip -dc "$stage"
  else
    cat "$stage"
  fi | grep -o '^module [A-Za-z0-9_$]*' | cut -d' ' -f2 | sort -u > "$folder/in/declared.txt"
  awk -v declared="$folder/in/declared.txt" '
    BEGIN { while ((getline name < declared) > 0) known[name] = 1 }
    /^\(\* blackbox \*\)/ { attribute = $0; next }
    /^module / {
      name = $2
      sub(/\(.*/, "", name)
      keep = !(name in known)
      if (keep && attribute != "") print attribute
      attribute = ""
    }
    keep { print }
    /^endmodule/ { keep = 0 }
  ' "$folder/in/ref.v.boxes" > "$folder/in/missing.v"
  if [ -s "$folder/in/missing.v" ]; then
    if [ $packed = 1 ]; then
      { gzip -dc "$stage"; cat "$folder/in/missing.v"; } | gzip -1 > "$stage.new"
      mv "$stage.new" "$stage"
    else
      cat "$folder/in/missing.v" >> "$stage"
    fi
  fi
done
rm -f "$folder/in/declared.txt" "$folder/in/missing.v"

# An x of the RTL (a read past the end of an array, a default that is not given) may be
# any value in the netlist, so the job takes x of the reference as don't care. The
# findings list each such place.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$folder/in/findings.txt"; then
  golden_x=dont_care
fi

# A reset given as NAME=VALUE pairs is held for EQUIV_RESET_CYCLES ticks, and the claim
# then starts after it. Without one every register powers up freely.
reset=""
for pair in ${EQUIV_RESET:-}; do
  reset="$reset${reset:+, }${pair%%=*}: ${pair#*=}"
done
if [ -n "$reset" ]; then
  reset="reset: {$reset}
reset_cycles: ${EQUIV_RESET_CYCLES:-2}"
fi

# A block's reset stage drives the clear pins of its registers, and the checker finds no
# partner in the reference for the stage flop, because the platform's only flop with a
# clear stores the complement of its data. The rule against pulses on clear pins is
# therefore off wherever the netlist holds a stage, as in the layout's job.
control_rule=""
if grep -q 'u_rst_stage' "$folder/in/net.v"; then
  control_rule="control_rule: off"
fi

# JOB
libs=""
for lib in $EQUIV_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
$reset
$control_rule
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $EQUIV_THREADS
budget_wall_s: $EQUIV_WALL_S
budget_rss_gb: $EQUIV_RSS_GB
report_json: 'report.json'
JOB

cd "$folder"
status=0
eqcheck --config job.yaml > equiv.log 2>&1 || status=$?

# Time and peak memory of the proof, for the verdict table
python3 -c '
import json, sys
resources = json.load(open(sys.argv[1]))["resources"]
print("%d s, %.1f GB" % (round(resources["wall_s"]), resources["peak_rss_mb"] / 1000.0))
' report.json > used.txt 2>/dev/null || echo "no report" > used.txt
# The exit code is eqcheck's own, so only 0 passes.
exit $status
