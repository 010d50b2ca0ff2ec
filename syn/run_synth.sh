#!/usr/bin/env bash
# Usage: syn/run_synth.sh synth|pnr [config.mk ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

# LAYOUT UNITS
# Every unit of the duo and the quad-only units, smallest first. Units above
# 40,000 cells at full size take reduced entry or set counts in their config.
pnr_units=(
  sfx_link_crc16
  sfx_phy_beat
  sfx_power_mgr
  sfx_out_alloc
  sfx_link_switch
  sfx_cfg
  sfx_link_tx
  sfx_link_rx
  sfx_fabric_port
  sfx_out_tracker
  sfx_sharer_filter
  sfx_in_tracker
  sfx_export_snoop
  sfx_link_quad
)

write_timing_script() {
  cat > "$1" <<'TCL'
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

# SETUP AND HOLD AT BOTH CORNERS
foreach {check scene} {max WC max BC min WC min BC} {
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

# ROUTING AND SIZE
if {$::env(SFX_STAGE) ne "synth"} {
  section route
  set out [open $report a]
  puts $out "routed [design_is_routed]"
  close $out

  section size
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set cells 0
  set cell_area 0.0
  set macros 0
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    if {[$master isBlock]} {
      incr macros
      set macro_area [expr {$macro_area + $area}]
    } elseif {![$master isFiller] && ![string match TAPCELL* [$master getName]]} {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
  }
  set out [open $report a]
  puts $out "cells $cells area [format %.1f $cell_area]"
  puts $out "macros $macros area [format %.1f $macro_area]"
  close $out
}
section end
TCL
}

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" "$@"
}

run_config() {
  local reports results
  reports=$(flow -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
  results=$(flow -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
  [ -n "$reports" ] && [ -n "$results" ] || { echo "$config: no flow folders" >&2; return 1; }

  # Every run starts from the RTL, so no stage of an earlier run is reused.
  flow clean_all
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
      --stat "$reports/synth_stat.txt" \
      --timing "$reports/sfx_timing.rpt" \
      --drc "$reports/5_route_drc.rpt" | tee "$reports/sfx_summary.txt"
  fi
}

main() {
  mode=${1:?usage: syn/run_synth.sh synth|pnr [config.mk ...]}
  shift
  # The unit configs read this to take their reduced layout sizes.
  export SFX_FLOW_MODE=$mode

  configs=("$@")
  case $mode in
    synth) [ $# -gt 0 ] || configs=("$root/syn/config.mk") ;;
    pnr)
      if [ $# -eq 0 ]; then
        configs=()
        for unit in "${pnr_units[@]}"; do
          configs+=("$root/syn/config_$unit.mk")
        done
      fi
      ;;
    *) echo "unknown mode $mode" >&2; return 2 ;;
  esac

  : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
  command -v openroad > /dev/null || { echo "openroad not on PATH" >&2; return 1; }

  scripts=$root/build/syn/scripts
  mkdir -p "$scripts"

  # One flow run at a time in build/syn, because runs share the flow folders.
  exec 9> "$root/build/syn/.lock"
  flock -n 9 || { echo "another flow run holds build/syn" >&2; return 1; }

  write_timing_script "$scripts/timing.tcl"

  # Every config is run even after one fails, and the exit status is that of
  # the whole list.
  local failed=() status
  for config in "${configs[@]}"; do
    config=$(realpath "$config")
    set +e
    (set -e; run_config)
    status=$?
    set -e
    [ $status -eq 0 ] || failed+=("$(basename "$config")")
  done
  if [ ${#failed[@]} -gt 0 ]; then
    echo "failed: ${failed[*]}" >&2
    return 1
  fi
}

# The whole script is read before it runs, so it can be edited during a run.
main "$@"; exit $?
