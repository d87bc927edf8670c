#!/usr/bin/env bash
# usage: dv/slot.sh PRIORITY COMMAND [ARGUMENT...]
set -u

# The make call leaves one lock file per core in MCS_SLOTS. The command runs while this
# script holds one of them, and the kernel frees the lock when the command and this script
# are gone, whatever way they end. Without the folder the command runs at once.
priority=$1
shift
folder=${MCS_SLOTS:-}
if [ -z "$folder" ] || [ ! -d "$folder" ]; then
  exec "$@"
fi

# A waiter leaves a mark with its priority and process number, and takes no slot while a
# live waiter of a lower number is waiting, so the lowest number starts first.
mark=$folder/wait.$priority.$$
: > "$mark"
trap 'rm -f "$mark"' EXIT

ahead() {
  local file rest level
  for file in "$folder"/wait.*; do
    rest=${file##*/wait.}
    level=${rest%%.*}
    [ "$level" -lt "$priority" ] 2> /dev/null || continue
    [ -d "/proc/${rest#*.}" ] && return 0
    rm -f "$file"
  done
  return 1
}

# pauses through read, so a waiter starts no process for them
exec {pause}<> <(:)
while :; do
  if ! ahead; then
    for lock in "$folder"/slot.*; do
      exec {held}> "$lock"
      flock -n "$held" && break 2
      exec {held}>&-
    done
  fi
  read -r -t "0.$((RANDOM % 5 + 5))" -u "$pause"
done
exec {pause}<&-
rm -f "$mark"

"$@"
