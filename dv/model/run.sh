#!/usr/bin/env bash
# Checks the protocol and pipeline models with rumur in every configuration.
set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
SRC=$ROOT/dv/model
OUT=${MODEL_BUILD:-$ROOT/build/model}
ONLY=${1:-}              # run the configurations whose name contains this text
TIMEOUT=300              # seconds per configuration
MEMORY_KB=4194304        # 4 GiB address space per verifier
THREADS=2

mkdir -p "$OUT"
command -v rumur >/dev/null || { echo "FAIL rumur not found (apt-get install rumur)"; exit 1; }
command -v cc >/dev/null || { echo "FAIL cc not found"; exit 1; }

# CONFIGURATIONS
# name: constant=value pairs applied to the committed source
PROTOCOL=(
  "duo-1addr    REMOTES=1 LINES=1 CACHES=2 HOME_CACHE=true OUT_ENTRIES=2 IN_ENTRIES=1 UPGRADES=true WRITEBACKS=true HOME_WRITEBACKS=true"
  "duo-2addr    REMOTES=1 LINES=2 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=1 UPGRADES=false WRITEBACKS=true HOME_WRITEBACKS=false"
  "quad-1addr   REMOTES=2 LINES=1 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=2 UPGRADES=false WRITEBACKS=true HOME_WRITEBACKS=false"
  "quad-2addr   REMOTES=2 LINES=2 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=2 UPGRADES=false WRITEBACKS=false SILENT_EVICTS=false HOME_WRITEBACKS=false SHARED_READS=false COVER_CANCEL_PROXY=true COVER_CANCEL_HELD=true"
  "quad-2addr-evict REMOTES=2 LINES=2 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=2 UPGRADES=false WRITEBACKS=false SILENT_EVICTS=true HOME_WRITEBACKS=false ONE_LINE=true READ_LIMIT=4"
  "quad-2addr-wb REMOTES=2 LINES=2 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=2 SHARED_READS=false UPGRADES=false WRITEBACKS=true SILENT_EVICTS=false HOME_WRITEBACKS=false ONE_LINE=true REMOTE_STORES=false"
  "quad-2addr-wb-evict REMOTES=2 LINES=2 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=2 OWN_READS=false UPGRADES=false WRITEBACKS=true SILENT_EVICTS=true HOME_WRITEBACKS=false ONE_LINE=true STORE_LIMIT=1 READ_LIMIT=4 COVER_CANCEL_PROXY=true COVER_WB_EVICT=true"
  "duo-evsnoop  REMOTES=1 LINES=2 CACHES=1 HOME_CACHE=true OUT_ENTRIES=1 IN_ENTRIES=1 UPGRADES=false WRITEBACKS=false SILENT_EVICTS=false HOME_WRITEBACKS=false COVER_EVICT_SNOOP=true COVER_CANCEL_LOCAL=true"
  "duo-dr7      REMOTES=1 LINES=3 CACHES=1 HOME_CACHE=true OUT_ENTRIES=1 IN_ENTRIES=1 SHARED_READS=false UPGRADES=false WRITEBACKS=false SILENT_EVICTS=false HOME_WRITEBACKS=false COVER_DR7=true COVER_EVICT_SNOOP=true COVER_CANCEL_LOCAL=true"
  "quad-3addr-held REMOTES=2 LINES=3 CACHES=1 HOME_CACHE=false OUT_ENTRIES=1 IN_ENTRIES=2 UPGRADES=false WRITEBACKS=false SILENT_EVICTS=false HOME_WRITEBACKS=false SHARED_READS=false READ_LIMIT=4 COVER_ALL_HELD=true"
)
PIPELINE=(
  "inbound      INBOUND=true"
  "outbound     INBOUND=false"
)

# Rules as first written, expected to fail with the given message. A protocol
# case names the configuration it is checked in.
EXPECTED_FAIL=(
  "pipeline inbound-move-not-bypassed|joined the wake list of an entry that is not active|s/^  if o != NIL \& o = mvf then o := mvt; end;\$//"
  "protocol quad-3addr-held-any-entry quad-3addr-held|deadlock|s/^  return evict\[v\].st = E_FREE \& (!cancel\[v\].owed | cancel\[v\].line = a);\$/  return evict[v].st = E_FREE;/"
)

configure() {
  local source=$1 target=$2; shift 2
  local script=()
  for pair in "$@"; do
    script+=(-e "s/^  ${pair%%=*}: [^;]*;/  ${pair%%=*}: ${pair#*=};/")
  done
  sed "${script[@]}" "$source" > "$target"
  for pair in "$@"; do
    grep -q "^  ${pair%%=*}: ${pair#*=};" "$target" || { echo "constant ${pair%%=*} not found"; return 1; }
  done
}

# verify <model file> <name> <deadlock mode>, sets RESULT, STATES, SECONDS_TAKEN, LOG
verify() {
  local model=$1 name=$2 deadlock=$3
  LOG=$OUT/$name.log
  STATES=-
  SECONDS_TAKEN=-
  if ! rumur --threads "$THREADS" --deadlock-detection "$deadlock" --pack-state off \
       --output "$OUT/$name.c" "$model" > "$LOG" 2>&1; then
    RESULT="rumur error"; return
  fi
  if ! cc -O2 -mcx16 -o "$OUT/$name" "$OUT/$name.c" -lpthread >> "$LOG" 2>&1; then
    RESULT="compile error"; return
  fi
  local start end rc
  start=$(date +%s.%N)
  ( ulimit -v "$MEMORY_KB"; timeout "$TIMEOUT" "$OUT/$name" ) > "$LOG.run" 2>&1
  rc=$?
  end=$(date +%s.%N)
  SECONDS_TAKEN=$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.1f", b - a }')
  STATES=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, [0-9]* rules fired.*/\1/p' "$LOG.run" | tail -1)
  [ -n "$STATES" ] || STATES=-
  if [ $rc -eq 124 ]; then
    RESULT="timeout"
  elif [ $rc -eq 0 ] && grep -q "No error found" "$LOG.run" && [ "$STATES" != - ]; then
    RESULT="pass"
  elif grep -q 'not hit' "$LOG.run"; then
    RESULT="fail: $(grep -m1 'not hit' "$LOG.run" | sed 's/^[[:space:]]*//')"
  else
    RESULT="fail: $(grep -A2 'error trace for the error' "$LOG.run" | sed -n 3p | sed 's/^[[:space:]]*//')"
    [ "$RESULT" = "fail: " ] && RESULT="fail (exit $rc)"
  fi
}

status=0
ran=0
printf "%-10s %-30s %12s %9s  %s\n" model configuration states seconds result

for line in "${PROTOCOL[@]}"; do
  read -r name pairs <<< "$line"
  [[ $name == *"$ONLY"* ]] || continue
  ran=$((ran + 1))
  configure "$SRC/protocol.m" "$OUT/protocol-$name.m" $pairs || { status=1; continue; }
  verify "$OUT/protocol-$name.m" "protocol-$name" stuck
  printf "%-10s %-30s %12s %9s  %s\n" protocol "$name" "$STATES" "$SECONDS_TAKEN" "$RESULT"
  [ "$RESULT" = pass ] || status=1
done

for line in "${PIPELINE[@]}"; do
  read -r name pairs <<< "$line"
  [[ $name == *"$ONLY"* ]] || continue
  ran=$((ran + 1))
  configure "$SRC/pipeline.m" "$OUT/pipeline-$name.m" $pairs || { status=1; continue; }
  verify "$OUT/pipeline-$name.m" "pipeline-$name" stuttering
  printf "%-10s %-30s %12s %9s  %s\n" pipeline "$name" "$STATES" "$SECONDS_TAKEN" "$RESULT"
  [ "$RESULT" = pass ] || status=1
done

# the checks must still find the counterexamples of the memo as written
for line in "${EXPECTED_FAIL[@]}"; do
  IFS='|' read -r head expect edit <<< "$line"
  read -r model name base <<< "$head"
  [[ $name == *"$ONLY"* ]] || continue
  ran=$((ran + 1))
  source=$SRC/$model.m
  deadlock=stuttering
  if [ -n "$base" ]; then
    pairs=
    for config in "${PROTOCOL[@]}"; do
      read -r config_name config_pairs <<< "$config"
      [ "$config_name" = "$base" ] && pairs=$config_pairs
    done
    source=$OUT/$model-$name-base.m
    deadlock=stuck
    if [ -z "$pairs" ] || ! configure "$SRC/$model.m" "$source" $pairs; then
      printf "%-10s %-30s %12s %9s  %s\n" "$model" "$name" - - "configuration $base not found"
      status=1; continue
    fi
  fi
  sed "$edit" "$source" > "$OUT/$model-$name.m"
  if cmp -s "$source" "$OUT/$model-$name.m"; then
    printf "%-10s %-30s %12s %9s  %s\n" "$model" "$name" - - "edit did not apply"
    status=1; continue
  fi
  verify "$OUT/$model-$name.m" "$model-$name" "$deadlock"
  if [[ $RESULT == "fail: "*"$expect"* ]]; then
    RESULT="counterexample reproduced"
  else
    RESULT="expected '$expect', got: $RESULT"
    status=1
  fi
  printf "%-10s %-30s %12s %9s  %s\n" "$model" "$name" "$STATES" "$SECONDS_TAKEN" "$RESULT"
done

[ "$ran" -gt 0 ] || { echo "FAIL no configuration matches '$ONLY'"; exit 1; }
exit $status
