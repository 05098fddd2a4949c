#!/usr/bin/env bash
set -euo pipefail

folder=$1
top=$2
netlist=$(readlink -f "$3")

rm -rf "$folder"
mkdir -p "$folder"
cd "$folder"
export TMPDIR=/tmp

params=""
for param in $DSEC_PARAMS; do
  params="$params -G $param"
done
blackboxes=""
box_cells=""
for box in $DSEC_BOXES; do
  blackboxes="$blackboxes --blackboxed-module $box"
  box_cells="$box_cells t:$box"
done

# REFERENCE
# Both sides keep the macros as black boxes, and expose -evert turns each box into
# inputs (its outputs) and outputs (its inputs) named after the instance, so the designs
# are compared at the box pins as well. Memories of the reference are built from flops,
# as in synthesis.
#
# The reference is written twice. In gold every register powers up as 0 and each x is
# fixed (opt -full takes the other input of a select, setundef the rest), which keeps
# most of its registers equal to those of the netlist for the induction. In goldx the x
# are kept, registers without a reset power up as x, and xprop carries them to a mask
# NAME_x on each output. An output bit is compared only where its mask is 0, because
# the RTL leaves the others open and synthesis may give them any value. The inputs of
# the AIGER model are always known, so the assumptions that xprop adds for them are
# deleted.
cat > gold.ys <<SCRIPT
read_liberty -lib $DSEC_BOX_LIBS
read_slang -f $DSEC_FILE_LIST $params --top $top $blackboxes
hierarchy -top $top
proc
flatten
memory -nomap
opt -keepdc
memory_map
opt -keepdc
expose -evert$box_cells
rename $top gold
copy gold goldx
async2sync goldx
dffunmap goldx
xprop -split-outputs -assume-def-inputs -formal goldx
delete t:\$assume
opt_clean goldx
opt -full gold
setundef -zero gold
setundef -init -zero gold
select gold goldx
write_rtlil -selected gold.il
SCRIPT

# NETLIST
# Every register powers up as 0, as in gold. The platform's flops store the complement
# of D, so their state starts as 1, which the netlist reads as 0. Each design is read in
# a Yosys run of its own to keep the peak memory down.
cat > gate.ys <<SCRIPT
read_liberty -ignore_miss_func $DSEC_CELL_LIBS
setattr -set init 1'1 */w:IQN
read_liberty -lib $DSEC_BOX_LIBS
read_verilog $netlist
hierarchy -top $top
flatten
opt_clean
setundef -undriven -zero
setundef -init -zero
expose -evert$box_cells
rename $top gate
select gate
tee -q -o ports.txt portlist gate
write_rtlil -selected gate.il
SCRIPT

# MITER
# The reset is held low for the first two cycles and the outputs are compared only
# after them, each bit where the mask of goldx is 0.
write_miter() {
  local reset=$1
  echo "module proof ("
  awk '$1 == "input" { printf "  input %s \\%s ,\n", (NF == 3) ? $2 : "", $NF }' ports.txt
  echo "  output bad);"
  echo "  reg [1:0] claim_count = 2'd0;"
  echo "  wire claim_on = claim_count[1];"
  echo "  always @(posedge \\${DSEC_CLOCK:-clk} ) if (!claim_on) claim_count <= claim_count + 2'd1;"
  awk '$1 == "output" { width = (NF == 3) ? $2 : ""; k++
    printf "  wire %s gold_%d, mask_%d, gate_%d;\n", width, k, k, k }' ports.txt
  for side in gold goldx gate; do
    echo "  $side u_$side ("
    awk -v reset="$reset" -v side=$side '
      $1 == "input" {
        if ($NF == reset) printf "    .\\%s (\\%s  & claim_on),\n", $NF, $NF
        else printf "    .\\%s (\\%s ),\n", $NF, $NF
      }
      $1 == "output" {
        k++
        if (side == "goldx") printf "    .\\%s_x (mask_%d),\n", $NF, k
        else printf "    .\\%s (%s_%d),\n", $NF, side, k
      }' ports.txt | sed '$ s/,$//'
    echo "  );"
  done
  echo "  assign bad = claim_on & (1'b0"
  awk '$1 == "output" { k++; printf "    | (|((gold_%d ^ gate_%d) & ~mask_%d))\n", k, k, k }' ports.txt
  echo "  );"
  echo "endmodule"
}

# Each step runs under the memory budget, taken on the resident size of all its
# processes, and leaves its time and peak memory in NAME.time.
tree_rss() {
  local pids=$1
  local all=$1
  while [ -n "$pids" ]; do
    pids=$(pgrep -d ' ' -P "${pids// /,}" || true)
    all="$all $pids"
  done
  ps -o rss= -p "$(echo $all | tr ' ' ',')" | awk '{ total += $1 } END { print total + 0 }'
}

run_step() {
  local name=$1
  shift
  /usr/bin/time -f "%e %M" -o "$name.time" "$@" > "$name.out" 2>&1 &
  local pid=$!
  local rss
  while kill -0 $pid 2>/dev/null; do
    rss=$(tree_rss $pid)
    if [ "$rss" -gt $((DSEC_RSS_GB * 1000000)) ]; then
      echo "$name: memory budget of $DSEC_RSS_GB GB ran out" > over.txt
      pkill -P $pid
    fi
    sleep 1
  done
  wait $pid
}

start=$(date +%s)
status=0
for step in gold gate; do
  run_step $step yosys -q -l $step.log $step.ys || { status=5; break; }
done
if [ $status = 0 ]; then
  write_miter "${DSEC_RESET:-}" > proof.v
  cat > proof.ys <<SCRIPT
read_rtlil gold.il
read_rtlil gate.il
read_verilog proof.v
hierarchy -top proof
proc
flatten
async2sync
techmap
opt -fast -keepdc
dffunmap
setundef -zero
aigmap
opt_clean
stat
write_aiger -zinit -ywmap proof.ywmap proof.aig
SCRIPT
  run_step proof yosys -q -l proof.log proof.ys || status=5
fi

# PROOF
if [ $status = 0 ]; then
  run_step abc timeout "$DSEC_WALL_S" yosys-abc -c "read_aiger proof.aig; print_stats; dprove -v; write_cex -a cex.aiw" \
    || true
  if grep -q "Networks are equivalent" abc.out; then
    status=0
  elif grep -q -i "Networks are not equivalent" abc.out; then
    status=1
  else
    status=2
  fi
fi
{ cat over.txt 2>/dev/null; grep -i -E "Networks are|undecided" abc.out 2>/dev/null | tail -1; } \
  > verdict.txt || true

# Time of the whole run, and the peak memory of its largest step
peak=$(cat ./*.time 2>/dev/null | awk 'NF == 2 { if ($2 > peak) peak = $2 } END { print peak + 0 }')
echo "$(($(date +%s) - start)) s, $(awk -v kb="$peak" 'BEGIN { printf "%.1f", kb / 1e6 }') GB" > used.txt
exit $status
