#!/bin/sh
# Slow-corner timing spot check of one module: syn/unit_timing.sh MODULE [-G NAME=VALUE ...]
set -eu

top=${1:?usage: syn/unit_timing.sh MODULE [-G NAME=VALUE ...]}
shift
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

# Yosys abc stalls on a long TMPDIR
export TMPDIR=/tmp
period=2441
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
work=build/timing
out=$work/$top
mkdir -p "$work/lib" "$out"

. "$(dirname "$0")/unit_libs.sh"

# Synthesis
# ABC sees every flop output through a buffer, as in the flow, so that it buffers
# high-fanout nets.
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"
# The RAM wrappers are cut out into ports, so their read data is launched at the clock
# edge and their address and write data are captured at the next one.
cat >"$out/synth.ys" <<EOF
logger -nowarn "did not match any module"
read_slang -D SYNTHESIS -f rtl/jdb_rx.f --top $top $* --keep-hierarchy
blackbox jdb_ram_sp* jdb_rf_1r1w*
hierarchy -top $top
synth -top $top -flatten -noabc -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v
expose -evert -sep __ t:jdb_ram_sp* t:jdb_rf_1r1w*
chformal -remove
delete t:\$print
opt -purge
rename -wire -suffix _reg
dfflibmap -liberty $seq_lib $dont_use
opt
setundef -zero
abc -D $period -script "$abc_script" -constr $out/abc.constr $lib_args $dont_use
splitnets -ports
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
stat $lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
EOF
yosys -q -l "$out/synth.log" -s "$out/synth.ys" >/dev/null

# Timing
{
  for lib in $libs; do
    echo "read_liberty $lib"
  done
  cat <<EOF
read_verilog $out/netlist.v
link_design $top
create_clock -name core_clock -period $period [get_ports i_clk]
set_input_delay 0 -clock core_clock [delete_from_list [all_inputs] [get_ports i_clk]]
set_output_delay 0 -clock core_clock [delete_from_list [all_outputs] [get_ports -quiet *__i_clk]]
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout} -digits 0
report_worst_slack -max -digits 0
report_tns -digits 0
exit
EOF
} >"$out/sta.tcl"
sta -no_init -no_splash -exit "$out/sta.tcl" >"$out/timing.rpt" 2>&1

# Summary: module, worst slack, total negative slack, cells, flops, area, worst path
awk -v top="$top" '
  FNR == NR && /^ +[0-9]+ +[0-9.E+]+ cells$/ { cells = $1 }
  FNR == NR && / DFF[A-Za-z0-9_]*$/ { flops += $1 }
  FNR == NR && /Chip area for module/ { area = $NF }
  FNR == NR { next }
  /^Startpoint:/ && !start { start = $2 }
  /^Endpoint:/ && !end { end = $2 }
  /^worst slack/ { worst = $NF }
  /^tns/ { tns = $NF }
  END { printf "%s worst_slack %s tns %s cells %s flops %d area %.0f from %s to %s\n", top, worst, tns, cells, flops, area, start, end }
' "$out/synth.log" "$out/timing.rpt"
