#!/usr/bin/env bash
# Synthesizes the block at full size to the slow corner of IHP SG13G2 with its SRAM macros.
# usage: synth.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1; filelist=$2; out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
kit=${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}/ihp-sg13g2/libs.ref
mkdir -p "$out"

libs=(--lib "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib")
lefs=(--lef "$kit/sg13g2_stdcell/lef/sg13g2_tech.lef" --lef "$kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef")
for words in 64 256 512 1024 2048; do
  libs+=(--lib "$kit/sg13g2_sram/lib/RM_IHPSG13_1P_${words}x64_c2_bm_bist_slow_1p08V_125C.lib")
  lefs+=(--lef "$kit/sg13g2_sram/lef/RM_IHPSG13_1P_${words}x64_c2_bm_bist.lef")
done

gatesyn --top "$top" "${libs[@]}" "${lefs[@]}" --threads "$(nproc)" \
  --sdc "$root/syn/$top.sdc" --same-polarity \
  -D SYNTHESIS -D MDR_SRAM_MACROS \
  -o "$out/$top.v" -F "$root/$filelist" 2>&1 | tee "$out/synth.log"
