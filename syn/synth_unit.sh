#!/usr/bin/env bash
# Synthesize one top for ASAP7 at the slow corner and time it in OpenROAD
# usage: synth_unit.sh TOP FILE_LIST OUT_DIR [DEFINE ...]
set -euo pipefail
top=$1
list=$2
out=$3
shift 3
defines=""
for define in "$@"; do defines+=" -D $define"; done
period_ps=${PERIOD_PS:-2220}
syn_dir=$(cd "$(dirname "$0")" && pwd)
nldm=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"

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
dont_use=""
for pattern in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do dont_use+=" -dont_use $pattern"; done

blackboxes="--blackboxed-module rga_ram_1rw --blackboxed-module rga_ram_1r1w"
read_design="read_slang -D SYNTHESIS $defines -f $list --top $top $blackboxes"

# read_slang gives every RAM instance one black box with the first instance's
# widths, so we list the parameter sets and give each its own black box
TMPDIR=/tmp yosys -q -l "$out/rams.log" -p "
  $read_design
  tee -q -o $out/rams.txt dump $top/t:rga_ram_1rw $top/t:rga_ram_1r1w
"
python3 "$syn_dir/ram_stubs.py" "$out/rams.txt" "$out/ram_stubs.v" "$out/ram_types.ys"

# The RAMs are cut out, and their pins become ports of the netlist
TMPDIR=/tmp yosys -q -l "$out/yosys.log" -p "
  $read_design
  read_verilog -lib $out/ram_stubs.v
  script $out/ram_types.ys
  expose -evert -sep __ $top/t:rga_ram_1rw_* $top/t:rga_ram_1r1w_*
  hierarchy -check -top $top
  synth -top $top -flatten
  rename -wire -suffix _reg t:\$_*DFF*
  dfflibmap -liberty $seq_lib $dont_use
  abc -D $period_ps $liberty_args $dont_use
  opt_clean
  setundef -zero
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  tee -q -o $out/cells.rpt stat $liberty_args
  write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
"

SYN_TOP=$top SYN_OUT=$out SYN_LIBS="${libs[*]}" SYN_SDC=$syn_dir/rga_unit.sdc PERIOD_PS=$period_ps \
  openroad -no_init -exit "$syn_dir/time_unit.tcl" > "$out/openroad.log" 2>&1 \
  || { tail -20 "$out/openroad.log"; echo "synth: timing of $top failed"; exit 1; }
cat "$out/summary.txt"
