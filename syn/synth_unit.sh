#!/usr/bin/env bash
# Synthesize one top on ASAP7 (slow corner) with Yosys and time it with OpenSTA
set -euo pipefail
top=$1
list=$2
out=$3
period_ps=${PERIOD_PS:-2220}
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
mkdir -p "$out/lib"

# ABC reads plain Liberty only, so unpack the slow-corner RVT cells
libs=()
for group in AO INVBUF OA SIMPLE; do
  source_lib=$(ls "$platform"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib* | head -n 1)
  target="$out/lib/$(basename "${source_lib%.gz}")"
  case "$source_lib" in
    *.gz) gzip -dc "$source_lib" > "$target" ;;
    *) cp "$source_lib" "$target" ;;
  esac
  libs+=("$target")
done
seq_lib=$(ls "$platform"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib | head -n 1)
libs+=("$seq_lib")

liberty_args=""
for lib in "${libs[@]}"; do liberty_args+=" -liberty $lib"; done

TMPDIR=/tmp yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS -f $list --top $top
  hierarchy -top $top
  blackbox rga_ram_1rw* rga_ram_1r1w*
  synth -top $top -flatten
  dfflibmap -liberty $seq_lib
  abc -D $period_ps $liberty_args
  opt_clean -purge
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  tee -o $out/area.rpt stat $liberty_args
  write_verilog -noattr $out/$top.v
"

{
  for lib in "${libs[@]}"; do echo "read_liberty $lib"; done
  echo "read_verilog $out/$top.v"
  echo "link_design $top"
  echo "create_clock -name clk -period $period_ps [get_ports clk]"
  echo "set_false_path -from [get_ports rst_n]"
  echo "report_checks -path_delay max -group_path_count 10 -fields {slew cap} -digits 1"
  echo "report_worst_slack -max -digits 1"
  echo "report_tns -digits 1"
  echo "exit"
} > "$out/sta.tcl"
sta -no_init -exit "$out/sta.tcl" > "$out/timing.rpt" 2>&1 || sta "$out/sta.tcl" > "$out/timing.rpt" 2>&1
grep -E "^worst slack|^tns" "$out/timing.rpt" || { echo "synth: no slack in $out/timing.rpt"; exit 1; }
grep -E "Chip area" "$out/area.rpt" || true
