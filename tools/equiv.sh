#!/bin/sh
# ============================================================================
# equiv.sh : eqcheck of a routed netlist against its RTL
# ============================================================================
# equiv.sh TOP FILELIST NETLIST STAGES WORKDIR LIBERTY...
# STAGES is the folder that synthesis wrote with SYNTH_STAGES=1. The script
# exits with eqcheck's own code, so only 0 is a pass.

set -e
top=$1
filelist=$2
netlist=$3
stages=$4
work=$5
shift 5

for input in "$netlist" "$stages/ladder.txt"; do
  if [ ! -f "$input" ]; then
    echo "$input is missing"
    exit 5
  fi
done

# ============================================================================
# Inputs
# ============================================================================
# eqcheck refuses inputs in its own working folder and paths through
# symbolic links, so the inputs sit one folder below a real path.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

gatesyn ref --top "$top" \
  --blackbox fakeram7_2048x39 --blackbox fakeregfile_128x64 --blackbox fakeregfile_64x64 \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" \
  -f "$filelist" syn/fakeram7_2048x39.v syn/fakeregfile_128x64.v syn/fakeregfile_64x64.v \
  > "$work/ref.log" 2>&1

# Start values, latches and case pragmas would change what the reference
# means, so they stop the check. An x or undriven net stays free under
# golden_x: free, where the netlist must agree whatever value it holds.
if grep -Eq '^(init|latch|full_case|parallel_case|stop) ' "$work/in/findings.txt"; then
  echo "reference findings need review: $work/in/findings.txt"
  exit 4
fi
echo "reference x and undriven findings: $(grep -Ec '^(x|z|undriven) ' "$work/in/findings.txt")"

# ============================================================================
# Job
# ============================================================================
libraries=""
for library in "$@"; do
  libraries="$libraries${libraries:+, }'$library'"
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 1
hints: ['in/stages']
threads: ${EQUIV_THREADS:-2}
budget_wall_s: ${EQUIV_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# ============================================================================
# Check
# ============================================================================
cd "$work"
set +e
eqcheck --config job.yaml > run.log 2>&1
code=$?
grep 'Verdict' run.log | tail -1
exit $code
