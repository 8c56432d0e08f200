#!/usr/bin/env bash
# Generate, compile and run the Murphi models into the build folder given
set -euo pipefail

if [[ $# -ne 1 ]]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=$1
threads=${MODEL_THREADS:-2}
time_limit=${MODEL_TIME_LIMIT:-600}
mkdir -p "$build_dir"

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL: $tool not found" >&2
    exit 1
  fi
done

# The protocol model runs in four configurations, each with its own set of
# environment events, to keep every run under five minutes on two cores.
# Columns: FRAME_LOSS ACK_LOSS LINK_FAULTS DRAIN STALL TEARDOWN
configs=(
  "retransmit true true false false false false"
  "link_drain false false true true false false"
  "zero_window false true false false true false"
  "freeze false false false true false true"
)

make_config() {
  local out=$1
  shift
  sed -e "s/^  FRAME_LOSS: .*;/  FRAME_LOSS: $1;/" \
      -e "s/^  ACK_LOSS: .*;/  ACK_LOSS: $2;/" \
      -e "s/^  LINK_FAULTS: .*;/  LINK_FAULTS: $3;/" \
      -e "s/^  DRAIN: .*;/  DRAIN: $4;/" \
      -e "s/^  STALL: .*;/  STALL: $5;/" \
      -e "s/^  TEARDOWN: .*;/  TEARDOWN: $6;/" \
      "$model_dir/gft_protocol.m" >"$out"
  if [[ $(grep -cE '^  (FRAME_LOSS|ACK_LOSS|LINK_FAULTS|DRAIN|STALL|TEARDOWN): (true|false);' "$out") -ne 6 ]]; then
    echo "FAIL: could not set the configuration of $out" >&2
    return 1
  fi
}

run_one() {
  local name=$1 source=$2
  shift 2
  local log="$build_dir/$name.log"
  local start end status

  echo "== $name"
  if ! rumur --threads "$threads" --colour off "$@" \
      --output "$build_dir/$name.c" "$source"; then
    echo "FAIL: $name does not generate"
    return 1
  fi
  if ! cc -std=gnu11 -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" \
      -lpthread; then
    echo "FAIL: $name does not compile"
    return 1
  fi

  start=$(date +%s)
  status=0
  timeout "$time_limit" "$build_dir/$name" >"$log" 2>&1 || status=$?
  end=$(date +%s)

  grep -E 'cover .* hit|not hit|[0-9]+ states, ' "$log" || true
  echo "$name: exit $status after $((end - start)) s"
  if [[ $status -ne 0 ]] || ! grep -q 'No error found' "$log"; then
    echo "FAIL: $name (see $log)"
    return 1
  fi
  echo "PASS: $name"
}

failed=0
for config in "${configs[@]}"; do
  read -r name flags <<<"$config"
  # shellcheck disable=SC2086
  make_config "$build_dir/gft_protocol_$name.m" $flags || { failed=1; continue; }
  run_one "gft_protocol_$name" "$build_dir/gft_protocol_$name.m" || failed=1
done
run_one gft_pipeline "$model_dir/gft_pipeline.m" || failed=1

# The feed route model runs with one server answer and with two. A finished
# exchange leaves nothing to do, so deadlock is left to its liveness property.
for answers in 1 2; do
  name=gft_feed_routes_answers_$answers
  sed -e "s/^  ANSWERS: .*;/  ANSWERS: $answers;/" \
      "$model_dir/gft_feed_routes.m" >"$build_dir/$name.m"
  if ! grep -qE "^  ANSWERS: $answers;" "$build_dir/$name.m"; then
    echo "FAIL: could not set the configuration of $name"
    failed=1
    continue
  fi
  run_one "$name" "$build_dir/$name.m" --deadlock-detection off || failed=1
done

# The feed decision pipeline, cycle by cycle, with its interlock and bypass,
# in three configurations to keep each run under five minutes: stored pulses
# late behind the line's next verdict, store refusals, and all five request
# shapes.
# Columns: LATE_PULSES SHAPES REFUSALS
pipeline_configs=(
  "late true 3 false"
  "refusals false 3 true"
  "shapes false 5 false"
)
for config in "${pipeline_configs[@]}"; do
  read -r name late shapes refusals <<<"$config"
  out="$build_dir/gft_feed_pipeline_$name.m"
  sed -e "s/^  LATE_PULSES: .*;/  LATE_PULSES: $late;/" \
      -e "s/^  SHAPES: .*;/  SHAPES: $shapes;/" \
      -e "s/^  REFUSALS: .*;/  REFUSALS: $refusals;/" \
      "$model_dir/gft_feed_pipeline.m" >"$out"
  if [[ $(grep -cE '^  (LATE_PULSES: (true|false)|SHAPES: [0-9]+|REFUSALS: (true|false));' "$out") -ne 3 ]]; then
    echo "FAIL: could not set the configuration of $out"
    failed=1
    continue
  fi
  run_one "gft_feed_pipeline_$name" "$out" --pack-state off || failed=1
done

if [[ $failed -ne 0 ]]; then
  echo "FAIL: one or more models"
else
  echo "PASS: all models"
fi
exit $failed
