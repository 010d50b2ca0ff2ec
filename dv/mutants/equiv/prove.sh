#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
EQUIV=$ROOT/dv/mutants/equiv
ID=${1:-}
COPY=${2:-}
JOBS=${EQUIV_JOBS:-2}
# The m22 proof takes about 160 to 190 s alone, and make mutants runs it beside
# the other rows' builds, so the limit leaves room for a loaded machine.
LIMIT=600

verdict_fail() {
    echo "NOT EQUIVALENT ${ID:-?}: $*"
    exit 1
}

if [[ -z $ID || -z $COPY ]]; then
    echo "usage: prove.sh <row-id> <mutant-copy-root>"
    verdict_fail "missing argument"
fi
[[ -d $COPY/rtl ]] || verdict_fail "no rtl folder in $COPY"
COPY=$(cd "$COPY" && pwd)

for tool in yosys eqy sby yices-smt2 timeout; do
    command -v "$tool" >/dev/null || verdict_fail "$tool not found"
done

# PROOFS
# The copy may differ from rtl/ only in files that the proof reads.
filter_files=$(grep '^rtl/' "$ROOT/dv/filter/tb.f" | grep -v '^rtl/chk/')
case $ID in
    m22)
        proof=m22_pin_default
        scope=$filter_files
        ;;
    m41)
        proof=m41_abandon_reset
        scope="rtl/sfx_pkg.sv rtl/sfx_filter_aging.sv"
        ;;
    *)
        verdict_fail "no proof for this row"
        ;;
esac
echo "proof $proof"

changed=$(cd "$ROOT" && diff -rq rtl "$COPY/rtl" | sed -n "s#^Files rtl/\([^ ]*\) and .* differ\$#rtl/\1#p")
others=$(cd "$ROOT" && diff -rq rtl "$COPY/rtl" | grep -v '^Files .* differ$')
[[ -z $others ]] || verdict_fail "copy adds or drops files: $(echo "$others" | head -1)"
[[ -n $changed ]] || verdict_fail "copy does not differ from rtl/"
for file in $changed; do
    grep -qx "$file" <<<"$(tr ' ' '\n' <<<"$scope")" || verdict_fail "$file changed outside the proof"
done

BUILD=${EQUIV_BUILD:-$ROOT/build/equiv}/$ID
rm -rf "$BUILD"
mkdir -p "$BUILD"
export TMPDIR=/tmp
start=$(date +%s)

# EQY ON THE SHARER FILTER
run_eqy() {
    local config=$1 partition=$2
    sed "s#^#$ROOT/#" <<<"$filter_files" >"$BUILD/gold.f"
    sed "s#^#$COPY/#" <<<"$filter_files" >"$BUILD/gate.f"
    echo "$EQUIV/sfx_sharer_filter_equiv.sv" | tee -a "$BUILD/gold.f" >>"$BUILD/gate.f"
    cp "$EQUIV/$config" "$BUILD/"
    local code=0
    (cd "$BUILD" && timeout $LIMIT eqy -f -j "$JOBS" -d run "$config" >eqy.log 2>&1) || code=$?
    result=$(sed -n 's/.* DONE (\([A-Z]*\), rc=.*/\1/p' "$BUILD/eqy.log" | tail -1)
    [[ -n $result ]] || result=ERROR
    [[ $result != PASS || $code == 0 ]] || result="ERROR (exit $code)"
    # SAT induction passed a reset value difference on m41, so the partition
    # with the mutated line must have been proved by PDR
    if [[ $result == PASS ]] &&
        ! grep -q "Proved equivalence of partition '$partition' using strategy 'pdr_first'" "$BUILD/eqy.log"; then
        result="ERROR ($partition not proved by PDR)"
    fi
    log=$BUILD/eqy.log
}

# SBY MITER FROM RESET
run_miter() {
    local config=$1 module=$2 miter=$3
    cp "$ROOT/rtl/sfx_pkg.sv" "$EQUIV/$config" "$EQUIV/$miter" "$BUILD/"
    sed "s/^module $module\$/module ${module}_gold/" "$ROOT/rtl/$module.sv" >"$BUILD/${module}_gold.sv"
    sed "s/^module $module\$/module ${module}_gate/" "$COPY/rtl/$module.sv" >"$BUILD/${module}_gate.sv"
    grep -q "^module ${module}_gold\$" "$BUILD/${module}_gold.sv" || verdict_fail "module $module not found in rtl/"
    grep -q "^module ${module}_gate\$" "$BUILD/${module}_gate.sv" || verdict_fail "module $module not found in the copy"
    (cd "$BUILD" && timeout $LIMIT sby -f "$config" -d run >sby.log 2>&1)
    result=$(awk '{print $1; exit}' "$BUILD/run/status" 2>/dev/null || true)
    [[ -n $result ]] || result=ERROR
    log=$BUILD/sby.log
}

case $ID in
    m22) run_eqy sharer_filter.eqy sfx_sharer_filter_equiv.u_filter.u_pin_table.slot_occupied ;;
    m41) run_miter aging.sby sfx_filter_aging sfx_filter_aging_miter.sv ;;
esac

seconds=$(($(date +%s) - start))
echo "result $result after ${seconds}s, log $log"
if [[ $result == PASS ]]; then
    echo "EQUIVALENT $ID"
    exit 0
fi
grep -E "Failed to prove|Could not prove|Assert failed|ERROR" "$log" | head -3
if ((seconds >= LIMIT)); then
    verdict_fail "time-out after ${LIMIT}s"
fi
verdict_fail "$result"
