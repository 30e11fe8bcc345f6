#!/usr/bin/env bash
# =============================================================================
# sim.sh : one Poppy simulation for the test runners
# =============================================================================
# Takes the runners' arguments (-f, --top, --seed, -G, plusargs) as they are.
# The modules named in RANDOM_START begin from a random state drawn from the
# test's seed. Exits 125 when Poppy refuses the sources, so that a build error
# is never taken for a failing test.
status=$(mktemp)
trap 'rm -f "$status"' EXIT

seed=1
previous=
for arg in "$@"; do
  [ "$previous" = --seed ] && seed=$arg
  previous=$arg
done

random_start=()
for module in ${RANDOM_START:-}; do
  random_start+=(--two-state-module "$module")
done
if [ ${#random_start[@]} -gt 0 ]; then
  random_start=(--two-state="random:$seed" "${random_start[@]}")
fi

poppy sim --threads 1 "$@" "${random_start[@]}" --status "$status" --status-ended
rc=$?

if grep -q '^refused' "$status"; then
  exit 125
fi
exit $rc
