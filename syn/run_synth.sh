#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_FOLDER" >&2
  exit 2
fi
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "run_synth: FLOW_HOME does not point to OpenROAD-flow-scripts" >&2
  exit 1
fi

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)

# The flow ignores a parameter override that names no parameter, which would
# make a build without an option a copy of the default.
for option in HasEccLog HasVmin HasRomCam; do
  if ! grep -Eq "parameter .*\b$option\b" "$root/rtl/abr_top.sv"; then
    echo "run_synth: abr_top has no $option parameter" >&2
    exit 1
  fi
done

# The ratio to the tiled macros counts the SRAM macros only. They are the
# shapes that abr_ram tiles, and the ROMs must not share one of them.
macro_shapes() {
  sed -n 's/^ *\(fakeram7_[0-9]*x[0-9]*\) .*/\1/p' "$1" | sort -u
}
sram_macros=$(macro_shapes "$root/rtl/abr_ram.sv")
rom_macros=$(macro_shapes "$root/rtl/abr_rom_ram.sv")
if [ -z "$sram_macros" ] || [ -z "$rom_macros" ]; then
  echo "run_synth: no fakeram7 instance in rtl/abr_ram.sv or rtl/abr_rom_ram.sv" >&2
  exit 1
fi
if comm -12 <(echo "$sram_macros") <(echo "$rom_macros") | grep -q .; then
  echo "run_synth: a ROM uses a macro shape of the SRAMs" >&2
  exit 1
fi

mkdir -p "$1"
build=$(cd "$1" && pwd)

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$build" NUM_CORES="${NUM_CORES:-4}")

# Each build without a later option is synthesized in a folder of its own,
# for its area only.
without_ecc_log="$build/without_ecc_log"
without_vmin="$build/without_vmin"
without_romcam="$build/without_romcam"

synth_without() {
  mkdir -p "$1"
  cd "$1"
  rm -rf results reports logs objects
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$1" \
    NUM_CORES="${NUM_CORES:-4}" TOP_PARAMS="$2 0" synth
}

# SYNTHESIS
cd "$build"
rm -rf results reports logs objects
"${flow[@]}" synth

# TIMING
"${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=abr_sta

# BUILDS WITHOUT THE LATER OPTIONS
synth_without "$without_ecc_log" HasEccLog
synth_without "$without_vmin" HasVmin
synth_without "$without_romcam" HasRomCam

# REPORT
python3 "$root/syn/synth_report.py" \
  --area "$build/reports/asap7/abr_top/base/synth_stat.txt" \
  --area-without-ecc-log "$without_ecc_log/reports/asap7/abr_top/base/synth_stat.txt" \
  --area-without-vmin "$without_vmin/reports/asap7/abr_top/base/synth_stat.txt" \
  --area-without-romcam "$without_romcam/reports/asap7/abr_top/base/synth_stat.txt" \
  --timing "$build/reports/asap7/abr_top/base/abr_sta.rpt" \
  --macro-libs "$FLOW_HOME/platforms/asap7/lib/NLDM" "$build/abr_cam_macro" \
  --served-macros "$(echo $sram_macros)" \
  | tee "$build/synth_summary.txt"
