#!/usr/bin/env bash
# =============================================================================
# sim.sh : one Poppy simulation for the test runners
# =============================================================================
# Takes the runners' arguments (-f, --top, --seed, -G, plusargs) as they are.
# Exits 125 when Poppy refuses the sources, so that a build error is never
# taken for a failing test.
status=$(mktemp)
trap 'rm -f "$status"' EXIT

poppy sim --threads 1 "$@" --status "$status" --status-ended
rc=$?

if grep -q '^refused' "$status"; then
  exit 125
fi
exit $rc
