#!/bin/sh
# Cells of each module of one unit, with the hierarchy kept: syn/unit_hier.sh MODULE
set -eu

top=${1:?usage: syn/unit_hier.sh MODULE}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

export TMPDIR=/tmp
period=2441
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
work=build/timing
out=$work/$top.hier
mkdir -p "$work/lib" "$out"

. "$(dirname "$0")/unit_libs.sh"
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"

# No optimization crosses a module boundary, so the sum is larger than the flat count
cat >"$out/synth.ys" <<EOS
logger -nowarn "did not match any module"
read_slang -D SYNTHESIS -f rtl/jdb_rx.f --top $top --keep-hierarchy
blackbox jdb_ram_sp* jdb_rf_1r1w*
hierarchy -top $top
synth -top $top -noabc -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge
dfflibmap -liberty $seq_lib $dont_use
opt
abc -D $period -script "$abc_script" -constr $out/abc.constr $lib_args $dont_use
opt_clean -purge
tee -o $out/stat.txt stat $lib_args
EOS
yosys -q -l "$out/synth.log" -s "$out/synth.ys" >/dev/null

# Module and its own cells, without those of its submodules
awk '/^=== /{module = $2} /^ +[0-9]+ +[0-9.E+]+ cells$/{print module, $1}' "$out/stat.txt"
