#!/usr/bin/env bash
# usage: tools/mutant_equiv.sh [-t TOP] [-G NAME=VALUE].. [-s SOURCE].. [-r RESET] [-c] [-b] [-w SECONDS] [-j THREADS] [-M GB] ORIGINAL_TREE MUTANT_TREE OUT_DIR
# without -t the top is ery_leaf_stage_tb at SIZE=1 TREE=1 with its unit wrapper
# a refused mutant exits 3 and a refused reference 4, as the checker does for its own inputs
# -b keeps ery_rst_sync a box in the mutant and the reference and proves the rest from reset with the unchanged
# tree's pnr_equiv.sh, as the top's layout is proved, and then each box's own synthesis alone against ery_rst_sync
set -euo pipefail

top=
params=()
sources=()
reset=
control_rule=on
sync=false
budget=600
threads=$(nproc)
memory=
while getopts "t:G:s:r:cbw:j:M:" option; do
  case $option in
    t) top=$OPTARG ;;
    G) params+=("$OPTARG") ;;
    s) sources+=("$OPTARG") ;;
    r) reset=$OPTARG ;;
    c) control_rule=off ;;
    b) sync=true ;;
    w) budget=$OPTARG ;;
    j) threads=$OPTARG ;;
    M) memory=$OPTARG ;;
    *) exit 4 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -eq 3 ] || { sed -n 2p "$0"; exit 4; }
if [ -z "$top" ]; then
  top=ery_leaf_stage_tb
  [ ${#params[@]} -gt 0 ] || params=(SIZE=1 TREE=1)
  [ ${#sources[@]} -gt 0 ] || sources=(dv/unit/ery_leaf_stage_tb.sv)
fi
if $sync; then
  [ -n "$reset" ] && [ ${#sources[@]} -eq 0 ] && [ $control_rule = on ] \
    || { echo "mutant_equiv: -b needs -r, and takes neither -s nor -c"; exit 4; }
fi
orig=$(realpath "$1")
mut=$(realpath "$2")
mkdir -p "$3/in"
out=$(realpath "$3")

# slow corner cells, macros last
lib=/opt/orfs/flow/platforms/asap7/lib/NLDM
macros=$(ls $lib/fakeram*.lib $lib/fakeregfile*.lib)
cells="$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"

files() {
  sed -e 's://.*$::' -e 's:#.*$::' -e '/^[[:space:]]*$/d' "$1/rtl/ery_pce.f" | sed "s:^:$1/rtl/:"
  for source in "${sources[@]}"; do echo "$1/$source"; done
}
param_options=$(for param in "${params[@]}"; do echo "-G $param"; done)
cd "$out"

# reference from the unchanged tree
gatesyn ref --top $top $param_options $(for l in $macros; do echo --lib $l; done) \
  --findings in/ref.findings -o in/ref.v $(files "$orig") > ref.log 2>&1 \
  || { tail -20 ref.log; echo "mutant_equiv: no reference, see $out/ref.log"; exit 4; }

# mutant netlist. from a named reset, registers without one keep their power-up value, because a
# constant that synthesis chose for it shows at the ports before the register first loads, and the
# reference leaves it free there
power_up=()
[ -z "$reset" ] || power_up=(--reset "$reset" --keep-power-up)
# boxes by parameters take the names that the reference gives them, which the stages must match
! $sync || power_up+=(--blackbox ery_rst_sync --boxes-by-parameters)
gatesyn --top $top $param_options $(for l in $cells $macros; do echo --lib $l; done) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
  "${power_up[@]}" --threads "$threads" --stages in/st -o in/net.v $(files "$mut") > synth.log 2>&1 \
  || { tail -20 synth.log; echo "mutant_equiv: synthesis refused the mutant, see $out/synth.log"; exit 3; }

if $sync; then
  export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
  box_options=()
  for param in "${params[@]}"; do box_options+=(-G "$param"); done
  "$orig/tools/pnr_equiv.sh" "${box_options[@]}" -b ery_rst_sync -a -r "$reset" -w "$budget" -j "$threads" \
    ${memory:+-M "$memory"} "$top" in/net.v in/st boxed

  # each box type, as its comment in the reference names it
  sed -n 's|^// \(ery_rst_sync__[0-9a-f]*\): ery_rst_sync #(\.COPIES(32.h\([0-9a-f]*\)))$|\1 \2|p' \
    boxed/in/ref.v.boxes > boxes.txt
  [ -s boxes.txt ] || { echo "mutant_equiv: no ery_rst_sync box in the reference"; exit 4; }
  while read -r box copies; do
    copies=$((16#$copies))
    gatesyn --top ery_rst_sync -G COPIES=$copies $(for l in $cells $macros; do echo --lib $l; done) \
      --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
      --reset rst_n_in --keep-power-up --threads "$threads" -o "$box.v" $(files "$mut") > "$box.log" 2>&1 \
      || { tail -20 "$box.log"; echo "mutant_equiv: synthesis refused $box, see $out/$box.log"; exit 3; }
    "$orig/tools/pnr_equiv.sh" -G COPIES=$copies -r rst_n_in -w "$budget" -j "$threads" ${memory:+-M "$memory"} \
      ery_rst_sync "$box.v" - "$box" < /dev/null
  done < boxes.txt
  exit
fi

# job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(for l in $cells $macros; do printf "'%s', " $l; done | sed 's/, $//')]"
  # a named reset starts both designs from it, because without one the mutant may power up in a
  # state that the reset never reaches
  if [ -n "$reset" ]; then
    echo "mode: reset"
    echo "reset: {$reset: 0}"
    echo "reset_cycles: 1"
  else
    echo "mode: replace"
  fi
  # -c drops the guard against pulses on clocks and clears, which no register that drives a clear can
  # meet, because none finds a partner of its own in the reference
  [ $control_rule = on ] || echo "control_rule: off"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/st']"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  [ -z "$memory" ] || echo "budget_rss_gb: $memory"
} > job.yaml
eqcheck --config job.yaml
