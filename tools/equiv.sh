#!/usr/bin/env bash
# ============================================================================
# equiv.sh : eqcheck of one netlist against its RTL
# ============================================================================
# Usage: equiv.sh TOP FILE_LIST NETLIST STAGES_DIR WORK_DIR
# EQ_PARAMS holds the top's parameters as NAME=VALUE words, as synthesis took them.
# EQ_CONTROL_RULE=off drops the check for pulses on clocks and clears.
# EQ_LABEL names the kind of netlist in the result line.
# Prints one result line and exits 0 only on a proof of equivalence.

set -u

if [ $# -ne 5 ]; then
  echo "usage: equiv.sh TOP FILE_LIST NETLIST STAGES_DIR WORK_DIR" >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5

threads=${EQ_THREADS:-2}
budget=${EQ_BUDGET_S:-1800}
syn_bin=${SYN_BIN:-gatesyn}
eq_bin=${EQ_BIN:-eqcheck}
params=${EQ_PARAMS:-}
control_rule=${EQ_CONTROL_RULE:-on}
label=${EQ_LABEL:-netlist}

fail() {
  echo "FAIL equivalence of $top: $*"
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
[ -s "$netlist" ] || fail "no netlist $netlist"
[ -d "$stages" ] || fail "no stages folder $stages"
[ -s "$file_list" ] || fail "no file list $file_list"
command -v "$eq_bin" > /dev/null || fail "$eq_bin not found"

# ============================================================================
# Libraries
# ============================================================================

# The slow-corner set that synthesis reads, macros last
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macro_libs="$lib_dir/fakeram7_256x256.lib
$lib_dir/fakeram7_256x32.lib
$lib_dir/fakeram7_64x28.lib
$lib_dir/fakeregfile_64x64.lib"

for lib in $cell_libs $macro_libs; do
  [ -s "$lib" ] || fail "no library $lib"
done

# ============================================================================
# Inputs
# ============================================================================

# eqcheck runs in the work folder, with its inputs one folder below it and no
# symbolic link on the way, so the netlist and stages are copied in.
rm -rf "$work"
mkdir -p "$work/in" || fail "cannot create $work"
work=$(cd "$work" && pwd -P)

# Physical cells carry no logic and have no function in the libraries
grep -Ev '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*\s' "$netlist" > "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

sources=$(grep -Ev '^\s*(#|//|$)' "$file_list")
ref_args=""
for lib in $macro_libs; do
  ref_args="$ref_args --lib $lib"
done
for word in $params; do
  ref_args="$ref_args -G $word"
done

# shellcheck disable=SC2086
"$syn_bin" ref --top "$top" -D MLN_ASAP7_MACROS $ref_args --threads "$threads" \
  --findings "$work/in/ref.findings" -o "$work/in/ref.v" $sources > "$work/ref.log" 2>&1 \
  || fail "reference not written, see $work/ref.log"

# ============================================================================
# Job
# ============================================================================

quoted_libs=$(printf "'%s', " $cell_libs $macro_libs)
cat > "$work/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
case $control_rule in
  on) ;;
  off) echo "control_rule: off" >> "$work/job.yaml" ;;
  *) fail "EQ_CONTROL_RULE is $control_rule, not on or off" ;;
esac

# ============================================================================
# Proof
# ============================================================================

start=$(date +%s)
(cd "$work" && "$eq_bin" --config job.yaml > run.log 2>&1)
code=$?
seconds=$(($(date +%s) - start))

verdict=$(grep -o 'Verdict: .*' "$work/run.log" | tail -1)
cells=$(grep -Ec '^\s*[A-Za-z0-9_]+_ASAP7_75t_R\s' "$work/in/net.v")
short=$(echo "$verdict" | sed -n 's/^Verdict: \([A-Z-]* (exit [0-9]*)\).*/\1/p')
note=""
[ "$control_rule" = off ] && note=", control rule off"
echo "$top ($label): $cells cells, ${seconds} s, exit $code, ${short:-no verdict}$note" > "$work/result.txt"
cat "$work/result.txt"

case $code in
  0) ;;
  1) fail "not equivalent, see $work/run.log" ;;
  2) fail "no answer within the budget of ${budget} s, see $work/run.log" ;;
  *) fail "eqcheck exit $code, see $work/run.log" ;;
esac
echo "$verdict" | grep -q '^Verdict: EQUIVALENT (exit 0)' || fail "no EQUIVALENT verdict in $work/run.log"
echo "PASS equivalence of $top"
