# Slow-corner libraries and light mapping script of the unit scripts, sourced with lib_dir and
# work set
# RVT cells at the SS corner
seq_lib=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
libs=$seq_lib
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
  OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  lib=$work/lib/asap7sc7p5t_$name.lib
  if [ ! -f "$lib" ]; then
    gunzip -c "$lib_dir/asap7sc7p5t_$name.lib.gz" >"$lib.$$"
    mv "$lib.$$" "$lib"
  fi
  libs="$libs $lib"
done

lib_args=""
for lib in $libs; do
  lib_args="$lib_args -liberty $lib"
done
# Light mapping script, because the default one runs for many minutes on a unit
abc_script="+strash;&get,-n;&dch,-f;&nf,{D};&put;buffer,-c,-p;topo;stime,-c;upsize,-c,{D};dnsize,-c,{D}"
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
