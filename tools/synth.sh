#!/usr/bin/env bash
# Synthesis of one top against the SG13G2 slow corner, with timing and area reports.
set -euo pipefail

if [ $# -ne 5 ]; then
  echo "usage: $0 OUT_DIR TOP FILE_LIST SDC SG13G2_LIBS_REF" >&2
  exit 2
fi
out=$1
top=$2
list=$3
sdc=$4
libs_ref=$5

if [ ! -d "$libs_ref/sg13g2_stdcell" ]; then
  echo "synth: no SG13G2 cells under '$libs_ref' (set PDK_ROOT)" >&2
  exit 1
fi

# Macros are named by the adapters in the list, so only their libraries are read.
sources=$(grep -v -E '^\s*(//|#|\+|-|$)' "$list")
macros=$(grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $sources | sort -u || true)
macro_libs=""
macro_lefs=""
for macro in $macros; do
  macro_libs="$macro_libs $libs_ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib"
  macro_lefs="$macro_lefs $libs_ref/sg13g2_sram/lef/${macro}.lef"
done

export SYNTH_TOP=$top
export SYNTH_LIST=$list
export SYNTH_SDC=$sdc
export SYNTH_OUT=$out
export SYNTH_STD_LIB=$libs_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
export SYNTH_MACRO_LIBS=$macro_libs
export SYNTH_TECH_LEF=$libs_ref/sg13g2_stdcell/lef/sg13g2_tech.lef
export SYNTH_CELL_LEFS="$libs_ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef $macro_lefs"
export SYNTH_THREADS=${JOBS:-4}

record=$out/synth.run.json
rm -f "$record"
status=0
gatesyn --run-record "$record" tools/synth.tcl >"$out/synth.log" 2>&1 || status=$?
grep -E '^(ERROR|Warning): |FLOW-04[0-2]' "$out/synth.log" | head -40 || true
if [ "$status" -ne 0 ]; then
  echo "synth: failed with status $status, see $out/synth.log" >&2
  exit "$status"
fi
echo "synth: reports in $out (timing.rpt, results.rpt, area.rpt)"
