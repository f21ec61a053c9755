#!/usr/bin/env bash
# usage: tools/mutant_equiv.sh ORIGINAL_TREE MUTANT_TREE OUT_DIR  (unit ery_leaf_stage through its unit wrapper)
set -euo pipefail
orig=$1; mut=$2; out=$3
lib=/opt/orfs/flow/platforms/asap7/lib/NLDM
macros=$(ls $lib/fakeram*.lib $lib/fakeregfile*.lib)
cells="$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
files() { sed "s:^:$1/rtl/:" $1/rtl/ery_pce.f | tr '\n' ' '; }
mkdir -p $out/in && cd $out
gatesyn ref --top ery_leaf_stage_tb -G SIZE=1 -G TREE=1 $(for l in $macros; do echo --lib $l; done) \
  --findings in/ref.findings -o in/ref.v $(files $orig) $orig/dv/unit/ery_leaf_stage_tb.sv > ref.log 2>&1
gatesyn --top ery_leaf_stage_tb -G SIZE=1 -G TREE=1 $(for l in $cells $macros; do echo --lib $l; done) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
  --stages in/st -o in/net.v $(files $mut) $mut/dv/unit/ery_leaf_stage_tb.sv > synth.log 2>&1
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: 'ery_leaf_stage_tb'"
  echo "verilog_design2_top: 'ery_leaf_stage_tb'"
  echo "liberty_files: [$(for l in $cells $macros; do printf "'%s', " $l; done | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/st']"
  echo "budget_wall_s: 600"
} > job.yaml
eqcheck --config job.yaml
