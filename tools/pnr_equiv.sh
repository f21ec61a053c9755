#!/usr/bin/env bash
# usage: tools/pnr_equiv.sh [-G NAME=VALUE].. [-n MODULE] [-b MODULE].. [-m reset|replace] [-w SECONDS] [-M GB] [-j THREADS] [-a] [-r RESET] TOP NETLIST HINTS OUT_DIR
# proves a synthesized or routed netlist equal to the RTL module TOP of this tree with eqcheck; exits as eqcheck does.
# -n names the netlist's module where it is not TOP, -b an RTL module that the netlist holds as instances of
# layouts of their own, and HINTS is the folder of synthesis stages, - for none, or unit to make them by a
# synthesis of TOP alone. -a lets clears come from the pins of a box, and -r names the reset input where it
# is not rst_n.
set -euo pipefail

params=()
boxes=()
module=
mode=reset
budget=1800
memory=
threads=2
controls=plain
reset=rst_n
while getopts "G:n:b:m:w:M:j:ar:" option; do
  case $option in
    G) params+=("$OPTARG") ;;
    n) module=$OPTARG ;;
    b) boxes+=("$OPTARG") ;;
    m) mode=$OPTARG ;;
    w) budget=$OPTARG ;;
    M) memory=$OPTARG ;;
    j) threads=$OPTARG ;;
    a) controls=any ;;
    r) reset=$OPTARG ;;
    *) exit 4 ;;
  esac
done
shift $((OPTIND - 1))
[ $# -eq 4 ] || { sed -n 2p "$0"; exit 4; }
top=$1
module=${module:-$top}
tree=$(realpath "$(dirname "$0")/..")
netlist=$(realpath "$2")
[ -f "$netlist" ] || { echo "pnr_equiv: $netlist is missing"; exit 4; }
hints=
case $3 in
  - | unit) ;;
  *)
    hints=$(realpath "$3")
    [ -f "$hints/ladder.txt" ] || { echo "pnr_equiv: $hints holds no synthesis stages"; exit 4; }
    ;;
esac
case $mode in reset | replace) ;; *) echo "pnr_equiv: mode $mode"; exit 4 ;; esac

# eqcheck refuses inputs in its working folder and paths through symbolic links
mkdir -p "$4"
out=$(realpath "$4")
rm -rf "$out/in"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
[ -z "$hints" ] || cp -r "$hints" "$out/in/stages"

flow=${FLOW_HOME:?set FLOW_HOME to the flow scripts}
lib=$flow/platforms/asap7/lib/NLDM
macros=$(ls "$lib"/fakeram*.lib "$lib"/fakeregfile*.lib)
cells="$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz $lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  $lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
files=$(sed -e 's://.*$::' -e 's:#.*$::' -e '/^[[:space:]]*$/d' "$tree/rtl/ery_pce.f" | sed "s:^:$tree/rtl/:")
ref_options=()
for param in "${params[@]}"; do ref_options+=(-G "$param"); done
for box in "${boxes[@]}"; do ref_options+=(--blackbox "$box"); done
[ ${#boxes[@]} -eq 0 ] || ref_options+=(--boxes-by-parameters)
cd "$out"

gatesyn ref --top "$top" "${ref_options[@]}" $(for l in $macros; do echo --lib $l; done) \
  --findings in/ref.findings -o in/ref.v $files > ref.log 2>&1 \
  || { tail -20 ref.log; echo "pnr_equiv: no reference, see $out/ref.log"; exit 4; }

# the stages of a synthesis of the unit alone guide the search through a unit that was laid out apart;
# the check believes nothing in them
if [ "$3" = unit ]; then
  gatesyn --top "$top" "${ref_options[@]}" $(for l in $cells $macros; do echo --lib $l; done) \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' --same-polarity \
    --reset "$reset" --keep-power-up --sdc "$tree/syn/ery_pce.sdc" --threads "$threads" --stages in/stages -o hints.v $files \
    > hints.log 2>&1 \
    || { tail -20 hints.log; echo "pnr_equiv: no stages, see $out/hints.log"; exit 4; }
  hints=in/stages
fi

# the netlist's instances of kept modules take the names of the reference's boxes, matched by instance
if [ ${#boxes[@]} -gt 0 ]; then
  python3 - in/ref.v in/net.v <<'END' || { echo "pnr_equiv: the netlist's boxes do not match the reference"; exit 4; }
import re
import sys

instance = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\()", re.M)
golden = {match.group(4).strip(): match.group(2) for match in instance.finditer(open(sys.argv[1]).read())}
boxes = set(re.findall(r"^module\s+(\S+?)\s*\(", open(sys.argv[1] + ".boxes").read(), re.M))
golden = {name: module for name, module in golden.items() if module in boxes}
text = open(sys.argv[2]).read()
found = set()


def rename(match):
    name = match.group(4).strip()
    if name not in golden or not match.group(2).startswith(golden[name].rsplit("__", 1)[0]):
        return match.group(0)
    found.add(name)
    return match.group(1) + golden[name] + match.group(3) + match.group(4) + match.group(5)


text = instance.sub(rename, text)
missing = sorted(set(golden) - found)
if missing:
    sys.exit("no instance in the netlist for the boxes " + ", ".join(missing))
open(sys.argv[2], "w").write(text)
END
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$module'"
  echo "liberty_files: [$(for l in $cells $macros; do printf "'%s', " $l; done | sed 's/, $//')]"
  # from reset, registers without one must keep their power-up value in synthesis (see tools/README.rst)
  if [ "$mode" = reset ]; then
    echo "mode: reset"
    echo "reset: {$reset: 0}"
    echo "reset_cycles: 1"
  else
    echo "mode: replace"
  fi
  # plain controls refuse a netlist whose clears do not come straight from an input or from the last stage
  # of a synchronizer, or whose clocks pass more than buffers and clock gates. A clear from a box pin is
  # neither, so -a drops them, and the control rule still looks for pulses that the reference lacks.
  echo "control_rule: on"
  echo "controls: $controls"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  [ -z "$hints" ] || echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  [ -z "$memory" ] || echo "budget_rss_gb: $memory"
} > job.yaml
eqcheck --config job.yaml
