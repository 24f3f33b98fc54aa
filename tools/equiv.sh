#!/bin/sh
# ============================================================================
# equiv.sh : eqcheck of a routed netlist against its RTL
# ============================================================================
# equiv.sh TOP FILELIST NETLIST WORKDIR LIBERTY...
# Exits with eqcheck's own code, so only 0 is a pass.

set -e
top=$1
filelist=$2
netlist=$3
work=$4
shift 4

if [ ! -f "$netlist" ]; then
  echo "$netlist is missing"
  exit 5
fi

# ============================================================================
# Inputs
# ============================================================================
# eqcheck refuses inputs in its own working folder and paths through
# symbolic links, so the inputs sit one folder below a real path.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"

gatesyn ref --top "$top" \
  --blackbox fakeram7_2048x39 --blackbox fakeregfile_128x64 --blackbox fakeregfile_64x64 \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" \
  -f "$filelist" syn/fakeram7_2048x39.v syn/fakeregfile_128x64.v syn/fakeregfile_64x64.v \
  > "$work/ref.log" 2>&1

# An x or undriven net in the reference would let any value pass.
if grep -Eq '^(x|z|undriven|init|full_case|parallel_case|latch|stop) ' "$work/in/findings.txt"; then
  echo "reference findings need review: $work/in/findings.txt"
  exit 4
fi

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
