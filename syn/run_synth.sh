#!/usr/bin/env bash
# Usage: syn/run_synth.sh synth|pnr [config.mk ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mode=${1:?usage: syn/run_synth.sh synth|pnr [config.mk ...]}
shift

configs=("$@")
case $mode in
  synth) [ $# -gt 0 ] || configs=("$root/syn/config.mk") ;;
  pnr) [ $# -gt 0 ] || configs=("$root/syn/config_sfx_link_crc16.mk" "$root/syn/config_sfx_out_alloc.mk") ;;
  *) echo "unknown mode $mode" >&2; exit 2 ;;
esac

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
command -v openroad > /dev/null || { echo "openroad not on PATH" >&2; exit 1; }

scripts=$root/build/syn/scripts
mkdir -p "$scripts"

# One flow run at a time in build/syn, because runs share the flow folders.
exec 9> "$root/build/syn/.lock"
flock -n 9 || { echo "another flow run holds build/syn" >&2; exit 1; }

# TIMING SCRIPT
# Runs inside the flow's environment through its run target, so it sees the
# same corners, libraries and results folder as the flow itself.
cat > "$scripts/timing.tcl" <<'TCL'
if {$::env(SFX_STAGE) eq "synth"} {
  # read_liberty.tcl needs the flow's helper procedures, which load.tcl
  # brings in for the layout stages.
  source $::env(SCRIPTS_DIR)/util.tcl
  source $::env(SCRIPTS_DIR)/read_liberty.tcl
  read_db $::env(RESULTS_DIR)/1_synth.odb
  set ::sfx_before_placement 1
  read_sdc $::env(SDC_FILE)
} else {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set report $::env(REPORTS_DIR)/sfx_timing.rpt
proc section {name} {
  set out [open $::report a]
  puts $out "== $name"
  close $out
}

set out [open $report w]
puts $out "design $::env(DESIGN_NAME) stage $::env(SFX_STAGE)"
close $out

foreach {check scene} {max WC min BC} {
  section "$check $scene worst"
  report_checks -scenes $scene -path_delay $check -format end -group_path_count 1 -digits 1 >> $report
  section "$check $scene failing"
  report_checks -scenes $scene -path_delay $check -slack_max 0 -format summary -sort_by_slack \
    -group_path_count 100000 -endpoint_path_count 1 -digits 1 -no_line_splits >> $report
  section "$check $scene paths"
  report_checks -scenes $scene -path_delay $check -group_path_count 3 -digits 1 -no_line_splits >> $report
}

section setup
check_setup -verbose >> $report

if {$::env(SFX_STAGE) ne "synth"} {
  section route
  set out [open $report a]
  puts $out "routed [design_is_routed]"
  close $out
}
section end
TCL

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" "$@"
}

for config in "${configs[@]}"; do
  config=$(realpath "$config")
  reports=$(flow -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
  results=$(flow -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
  [ -n "$reports" ] && [ -n "$results" ] || { echo "$config: no flow folders" >&2; exit 1; }

  rm -f "$reports/sfx_timing.rpt" "$reports/sfx_summary.txt"

  if [ "$mode" = synth ]; then
    flow synth
    SFX_STAGE=synth flow run RUN_SCRIPT="$scripts/timing.tcl" RUN_LOG_NAME_STEM=sfx_timing
    python3 "$root/syn/report_synth.py" synth \
      --stat "$reports/synth_stat.txt" \
      --timing "$reports/sfx_timing.rpt" \
      --memories "$results/mem.json" | tee "$reports/sfx_summary.txt"
  else
    flow finish
    SFX_STAGE=route flow run RUN_SCRIPT="$scripts/timing.tcl" RUN_LOG_NAME_STEM=sfx_timing
    python3 "$root/syn/report_synth.py" pnr \
      --timing "$reports/sfx_timing.rpt" \
      --drc "$reports/5_route_drc.rpt" | tee "$reports/sfx_summary.txt"
  fi
done
