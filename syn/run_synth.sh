#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
num_siso="${NUM_SISO:-16}"
window_len="${WINDOW_LEN:-32}"
llr_width="${LLR_WIDTH:-6}"
variant="s${num_siso}_w${window_len}_l${llr_width}"

export TMPDIR=/tmp
flow=(make --no-print-directory -f "${FLOW_HOME:?FLOW_HOME is not set}/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  NUM_CORES="${NUM_CORES:-4}"
  NUM_SISO="$num_siso" WINDOW_LEN="$window_len" LLR_WIDTH="$llr_width")

# A fresh run every time, because the flow does not notice a changed file list.
rm -f "$root/build/syn/reports/asap7/htd_turbo_decoder/$variant/htd_sta_wc.rpt"
"${flow[@]}" clean_synth
"${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" RUN_LOG_NAME_STEM=htd_sta

python3 "$root/syn/report.py" synth "$root/build/syn" "$variant"
