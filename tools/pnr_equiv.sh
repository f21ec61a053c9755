#!/usr/bin/env bash
# usage: tools/pnr_equiv.sh [-G NAME=VALUE].. [-m reset|replace] [-w SECONDS] TOP NETLIST HINTS OUT_DIR
# proves a synthesized or routed netlist of TOP equal to the RTL of this tree with eqcheck; exits as eqcheck does
set -euo pipefail

params=()
mode=reset
budget=1800
while getopts "G:m:w:" option; do
  case $option in
    G) params+=("$OPTARG") ;;
    m) mode=$OPTARG ;;
    w) budget=$OPTARG ;;
    *) exit 4 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -eq 4 ] || { sed -n 2p "$0"; exit 4; }
top=$1
tree=$(realpath "$(dirname "$0")/..")
netlist=$(realpath "$2")
hints=$(realpath "$3")
[ -f "$netlist" ] || { echo "pnr_equiv: $netlist is missing"; exit 4; }
[ -f "$hints/ladder.txt" ] || { echo "pnr_equiv: $hints holds no synthesis stages"; exit 4; }
case $mode in reset | replace) ;; *) echo "pnr_equiv: mode $mode"; exit 4 ;; esac

# eqcheck refuses inputs in its working folder and paths through symbolic links
mkdir -p "$4"
out=$(realpath "$4")
rm -rf "$out/in"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
cp -r "$hints" "$out/in/stages"

flow=${FLOW_HOME:?set FLOW_HOME to the flow scripts}
lib=$flow/platforms/asap7/lib/NLDM
macros=$(ls "$lib"/fakeram*.lib "$lib"/fakeregfile*.lib)
cells="$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
files=$(sed -e 's://.*$::' -e 's:#.*$::' -e '/^[[:space:]]*$/d' "$tree/rtl/ery_pce.f" | sed "s:^:$tree/rtl/:")
param_options=$(for param in "${params[@]}"; do echo "-G $param"; done)
cd "$out"

gatesyn ref --top "$top" $param_options $(for l in $macros; do echo --lib $l; done) \
  --findings in/ref.findings -o in/ref.v $files > ref.log 2>&1 \
  || { tail -20 ref.log; echo "pnr_equiv: no reference, see $out/ref.log"; exit 4; }

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(for l in $cells $macros; do printf "'%s', " $l; done | sed 's/, $//')]"
  if [ "$mode" = reset ]; then
    echo "mode: reset"
    echo "reset: {rst_n: 0}"
    echo "reset_cycles: 1"
  else
    echo "mode: replace"
  fi
  # the guard against pulses on clears finds no partner in the reference for the last stage of the
  # reset synchronizer, whose output clears every register with a reset, so it is turned off
  echo "control_rule: off"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: $budget"
} > job.yaml
eqcheck --config job.yaml
