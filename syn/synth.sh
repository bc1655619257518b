#!/usr/bin/env bash
# Hierarchical synthesis for ASAP7 at the slow corner, timed in OpenROAD
# usage: synth.sh TOP FILE_LIST OUT_DIR [DEFINE ...]
set -euo pipefail

# The body is one compound command, so bash has read all of it before a
# long run starts and an edit of this file cannot change a run in progress
{
top=$1
list=$2
out=$3
shift 3
defines=""
for define in "$@"; do defines+=" -D $define"; done
period_ps=${PERIOD_PS:-2220}
jobs=${SYNTH_JOBS:-2}
blocks=${SYNTH_BLOCKS:-$top}
syn_dir=$(cd "$(dirname "$0")" && pwd)
nldm=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
export TMPDIR=/tmp
mkdir -p "$out/lib" "$out/blocks"

# ABC reads plain Liberty only, so unpack the slow-corner RVT cells
libs=()
for group in AO INVBUF OA SIMPLE SEQ; do
  source_lib=$(ls "$nldm"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)
  target="$out/lib/$(basename "${source_lib%.gz}")"
  case "$source_lib" in
    *.gz) gzip -dc "$source_lib" > "$target" ;;
    *) cp "$source_lib" "$target" ;;
  esac
  libs+=("$target")
done
seq_lib=${libs[4]}
liberty_args=""
for lib in "${libs[@]}"; do liberty_args+=" -liberty $lib"; done

# ABC's default script sweeps with SAT (&fraig) and builds choices (&dch).
# Both run for tens of minutes on the RS decoder's XOR trees and the page
# buffer's frame muxes, so we only rewrite and map.
abc_script=$out/abc.script
echo "${SYNTH_ABC:-strash; dc2; &get -n; &nf -D $period_ps; &put}" > "$abc_script"
dont_use=""
for pattern in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do dont_use+=" -dont_use $pattern"; done

stamp() { echo "$(date -u +%H:%M:%S) $*"; }

# Elaborates MODULE flattened, with RAM wrappers and the listed modules as
# black boxes retyped to one type per parameter set
elaborate() {
  local module=$1 dir=$2 boxes=$3 overrides=$4 plan=${5:-}
  local blackboxes="--blackboxed-module rga_ram_1rw --blackboxed-module rga_ram_1r1w"
  for box in $boxes; do blackboxes+=" --blackboxed-module $box"; done
  yosys -q -l "$dir/elaborate.log" -p "
    read_slang --threads 1 -D SYNTHESIS $defines -f $list --top $module $overrides $blackboxes
    write_rtlil $dir/elaborated.il
  "
  python3 "$syn_dir/partition.py" "$dir/elaborated.il" "$dir/design.il" --list "$list" --top "$module" \
    --blocks "$boxes" --merge "${SYNTH_MERGE:-}" --ram-prefix "$dir/rams" ${plan:+--plan $plan}
  python3 "$syn_dir/lef_stub.py" "$dir/rams.lef" "$dir/rams.lib"
}

# Maps one elaborated module to the RVT cells and writes a black box of it
map_module() {
  local module=$1 name=$2 dir=$3 stubs=$4
  yosys -q -l "$dir/yosys.log" -p "
    read_rtlil $dir/design.il
    read_verilog -lib $dir/rams.v $stubs
    hierarchy -check -top $module
    $([ "$module" != "$name" ] && echo "rename $module $name")
    synth -top $name -flatten -noabc $([[ " ${SYNTH_NOFSM:-} " == *" $name "* ]] && echo -nofsm)
    rename -wire -suffix _reg t:\$_*DFF*
    dfflibmap -liberty $seq_lib $dont_use
    abc -D $period_ps -script $abc_script $liberty_args $dont_use
    opt_clean
    setundef -zero
    hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
    tee -q -o $dir/cells.rpt stat $liberty_args
    write_verilog -noattr -noexpr -nohex -nodec $dir/$name.v
  "
  write_stub "$name" "$dir"
}

# Black box of a mapped netlist for the level above: its header and port
# declarations, which Yosys writes ahead of the first cell
write_stub() {
  local name=$1 dir=$2
  awk '/^module /{header=1} header{print; if (/\);/) {header=0; body=1}; next}
    body && /\(/{exit} body && /^ *(input|output|inout) /{print} END{print "endmodule"}' \
    "$dir/$name.v" > "$dir/$name.stub.v"
}

# Liberty and LEF of a block for the level above, from its port figures
write_model() {
  local name=$1 dir=$2
  python3 "$syn_dir/model.py" "$name" "$dir/$name.ports" "$dir/$name.lib"
  python3 "$syn_dir/lef_stub.py" "$dir/$name.lef" "$dir/$name.lib"
}

# Buffers and times one netlist, and writes its timing model when asked
time_module() {
  local name=$1 dir=$2 model=$3 macro_libs=$4 macro_lefs=$5
  SYN_TOP=$name SYN_OUT=$dir SYN_LIBS="$libs_list $macro_libs" SYN_MACRO_LEFS="$macro_lefs" \
    SYN_SDC=$syn_dir/rga_unit.sdc SYN_MODEL=$model PERIOD_PS=$period_ps \
    openroad -no_init -exit "$syn_dir/time_unit.tcl" > "$dir/openroad.log" 2>&1 \
    || { tail -20 "$dir/openroad.log"; echo "synth: timing of $name failed"; return 1; }
}

run_block() {
  set -e
  local name=$1 dir=$out/blocks/$1 module overrides
  module=$(python3 -c "import json,sys; print(next(b['module'] for b in json.load(open(sys.argv[1]))['blocks'] if b['name'] == sys.argv[2]))" "$out/plan.json" "$name")
  overrides=$(python3 -c "import json,sys; print(' '.join(f'-G {k}={v}' for b in json.load(open(sys.argv[1]))['blocks'] if b['name'] == sys.argv[2] for k, v in b['parameters'].items()))" "$out/plan.json" "$name")
  mkdir -p "$dir"

  # SYNTH_REUSE names blocks (or "all") whose last result is kept unchecked,
  # so the glue can be timed while a unit is being edited
  if [[ " ${SYNTH_REUSE:-} " == *" $name "* || "${SYNTH_REUSE:-}" == all ]] \
    && [ -f "$dir/summary.txt" ] && [ -f "$dir/$name.ports" ]; then
    stamp "reused $name"
    write_stub "$name" "$dir"
    write_model "$name" "$dir"
    return 0
  fi
  stamp "elaborate $name"
  elaborate "$module" "$dir" "" "$overrides"

  # A block whose elaborated design has not changed keeps its last result
  if cmp -s "$dir/design.il" "$dir/done.il" && [ -f "$dir/summary.txt" ] && [ -f "$dir/$name.ports" ]; then
    stamp "unchanged $name"
    write_stub "$name" "$dir"
    write_model "$name" "$dir"
    return 0
  fi
  rm -f "$dir/done.il" "$dir/summary.txt"
  stamp "map $name"
  map_module "$module" "$name" "$dir" ""
  stamp "time $name"
  time_module "$name" "$dir" "$dir/$name.ports" "$dir/rams.lib" "$dir/rams.lef"
  write_model "$name" "$dir"
  cp "$dir/design.il" "$dir/done.il"
  stamp "done $name"
}
libs_list="${libs[*]}"
export -f run_block elaborate map_module write_stub write_model time_module stamp
export out list defines syn_dir seq_lib liberty_args dont_use period_ps abc_script libs_list

# A unit on its own is one block. Above the blocks, the design is elaborated
# with them as black boxes, and each distinct parameter set is one block.
stamp "plan $top"
if [[ " $blocks " == *" $top "* ]]; then
  printf '{"top": "%s", "glue": false, "blocks": [{"name": "%s", "module": "%s", "parameters": {}, "instances": 1}]}\n' \
    "$top" "$top" "$top" > "$out/plan.json"
  glue=0
else
  elaborate "$top" "$out" "$blocks" "" "$out/plan.json"
  glue=1
fi
block_names=$(python3 -c "import json,sys; print(' '.join(b['name'] for b in sorted(json.load(open(sys.argv[1]))['blocks'], key=lambda b: -b['instances'])))" "$out/plan.json")

# Blocks run side by side, at most SYNTH_JOBS at a time
status=0
printf '%s\n' $block_names | xargs -r -P "$jobs" -I {} bash -c 'run_block {}' || status=1

# The glue above the blocks is timed against their timing models
if [ "$glue" = 1 ]; then
  block_stubs=""
  block_libs=""
  block_lefs=""
  for name in $block_names; do
    block_stubs+=" $out/blocks/$name/$name.stub.v"
    block_libs+=" $out/blocks/$name/$name.lib"
    block_lefs+=" $out/blocks/$name/$name.lef"
  done
  stamp "map $top"
  rm -f "$out/summary.txt"
  map_module "$top" "$top" "$out" "$block_stubs"
  stamp "time $top"
  time_module "$top" "$out" "" "$out/rams.lib $block_libs" "$out/rams.lef $block_lefs" || status=1
fi

python3 "$syn_dir/report.py" "$out" > "$out/report.txt" || status=1
cat "$out/report.txt"
exit $status
}
