#!/usr/bin/env bash
# =============================================================================
# with_slot.sh : run a command in one of the shared run slots
# =============================================================================
# usage: dv/with_slot.sh COMMAND...
# Without RUN_SLOTS the command runs at once. RUN_SLOTS names a folder of slot
# files, and the command then waits for a free slot and holds it while it
# runs, so that the runners of several steps together never run more commands
# than there are slots. A time limit inside COMMAND counts from the start of
# the command, not from the start of the wait.
set -uo pipefail

if [[ -z ${RUN_SLOTS:-} ]]; then
  exec "$@"
fi

slots=("$RUN_SLOTS"/slot.*)
if [[ ! -f ${slots[0]} ]]; then
  echo "with_slot.sh: no slot file in $RUN_SLOTS" >&2
  exit 2
fi

# A command with SLOT_FIRST set leaves a marker while it waits, and the others
# take no slot while a marker is left. Without it the formal proofs, which
# are few, lose most races for a free slot to the many runs of the lists.
marker=""
if [[ -n ${SLOT_FIRST:-} ]]; then
  marker=$RUN_SLOTS/first.$$
  : > "$marker"
  trap 'rm -f "$marker"' EXIT
fi

# flock gives 200 for a slot in use, which no command of the runners returns
busy=200
while :; do
  if [[ -n $marker ]] || ! compgen -G "$RUN_SLOTS/first.*" > /dev/null; then
    for slot in "${slots[@]}"; do
      flock -n -E "$busy" "$slot" bash -c 'rm -f "$0"; exec "$@"' "$marker" "$@"
      rc=$?
      [[ $rc -eq $busy ]] || exit "$rc"
    done
  fi
  sleep 1
done
