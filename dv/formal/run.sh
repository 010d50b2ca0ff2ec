#!/usr/bin/env bash
# Runs every formal proof, the planted faults that each must catch, and the
# concurrent checker in Verilator. Exits non-zero unless all of them behave.
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
FORMAL=$ROOT/dv/formal
BUILD=${FORMAL_BUILD:-$ROOT/build/formal}
ENGINE="smtbmc yices"
mkdir -p "$BUILD"

failures=0

# PROOFS
# name, sby file, task, kind, depth (the depth must match the sby file).
# doc/formal.rst gives the reason for each depth.
proofs=(
    "link_order sfx_link.sby order bmc 14"
    "link_credit sfx_link.sby credit bmc 14"
    "link_replay_limit sfx_link.sby limit bmc 21"
    "link_cover sfx_link.sby cover cover 18"
    "out_cam sfx_out_track.sby cam4 bmc 10"
    "fabric_credit sfx_fabric_port.sby credit bmc 12"
)

# PLANTED FAULTS
# Deliberate test bugs, applied to a copy of one RTL file under the build
# folder: name, sby file, proof task, file, text, replacement.
mutants=(
    "order_skip|sfx_link.sby|order|sfx_link_rx.sv|in_distance == '0;|in_distance <= SEQ_W'(1);"
    "credit_duplicate|sfx_link.sby|credit|sfx_link_rx.sv|peer_credit_valid <= in_order|peer_credit_valid <= in_good \&\& in_sequenced"
    "limit_off_by_one|sfx_link.sby|limit|sfx_link_tx_replay.sv|> REPLAY_COUNT_W'(replay_limit);|> REPLAY_COUNT_W'(replay_limit) + 1'b1;"
    "cam_no_bypass|sfx_out_track.sby|cam4|sfx_out_alloc.sv|s2_same_line <= s1_valid && s1_same_line;|s2_same_line <= 1'b0;"
    "drop_keeps_credit|sfx_fabric_port.sby|credit|sfx_fabric_port.sv|.slot_freed(dat_valid && dat_ready),|.slot_freed(dat_valid \&\& dat_ready \&\& !dat_drop),"
)

status_of() {
    if [[ -f $1/status ]]; then
        awk '{print $1; exit}' "$1/status"
    else
        echo ERROR
    fi
}

run_sby() {
    local sby=$1 task=$2 dir=$3
    rm -rf "$dir"
    (cd "$FORMAL" && timeout 300 sby -f "$sby" -d "$dir" "$task" >"$dir.log" 2>&1) || true
    status_of "$dir"
}

for entry in "${proofs[@]}"; do
    read -r name sby task kind depth <<<"$entry"
    start=$(date +%s)
    result=$(run_sby "$FORMAL/$sby" "$task" "$BUILD/$name")
    seconds=$(($(date +%s) - start))
    if [[ $kind == bmc ]]; then
        scope="bounded depth $depth"
    else
        scope="cover depth $depth"
    fi
    printf '%-28s %-6s %-16s %-20s %4ds\n' "$name" "$result" "$ENGINE" "$scope" "$seconds"
    [[ $result == PASS ]] || failures=$((failures + 1))
done

# KNOWN ISSUES
# Listed on every run and not counted as failures.
printf '%-28s %-6s %s\n' "link_progress" "KNOWN" \
    "not run: bound above the 128-cycle replay time-out, depth about 20 reachable"

for entry in "${mutants[@]}"; do
    IFS='|' read -r name sby task file text replacement <<<"$entry"
    dir=$BUILD/mutants/$name
    rm -rf "$dir"
    mkdir -p "$dir"
    cp "$ROOT/rtl/$file" "$dir/$file"
    sed -i "s/$text/$replacement/" "$dir/$file"
    if cmp -s "$ROOT/rtl/$file" "$dir/$file"; then
        printf '%-28s %-6s %s\n' "mutant_$name" "ERROR" "text not found in rtl/$file"
        failures=$((failures + 1))
        continue
    fi
    sed "s#^../../rtl/$file\$#$dir/$file#" "$FORMAL/$sby" >"$dir/$sby"
    start=$(date +%s)
    result=$(run_sby "$dir/$sby" "$task" "$dir/run")
    seconds=$(($(date +%s) - start))
    # A planted fault passes this script only when the proof finds it.
    if [[ $result == FAIL ]]; then
        verdict=CAUGHT
    else
        verdict="MISSED($result)"
        failures=$((failures + 1))
    fi
    printf '%-28s %-6s %-16s %-20s %4ds\n' "mutant_$name" "$verdict" "$ENGINE" "proof $task" "$seconds"
done

# CONCURRENT CHECKER IN VERILATOR
sim=$BUILD/sim
mkdir -p "$sim"
start=$(date +%s)
result=PASS
if ! (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_link_pair -Mdir "$sim/obj_link" -o tb_link_pair \
    -f "$FORMAL/tb_link_pair.f" >"$sim/build.log" 2>&1); then
    result=ERROR
else
    for seed in 1 2 3 4; do
        if ! "$sim/obj_link/tb_link_pair" +seed=$seed >"$sim/seed$seed.log" 2>&1 ||
            ! grep -q '^PASS' "$sim/seed$seed.log"; then
            result=FAIL
        fi
    done
fi
seconds=$(($(date +%s) - start))
printf '%-28s %-6s %-16s %-20s %4ds\n' "link_sva_verilator" "$result" "verilator" "4 seeds" "$seconds"
[[ $result == PASS ]] || failures=$((failures + 1))

if ((failures > 0)); then
    echo "formal: $failures failed"
    exit 1
fi
echo "formal: all passed"
