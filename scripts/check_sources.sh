#!/usr/bin/env bash
# Fails with the list of files that a filelist names but the tree lacks
set -euo pipefail

missing=()
while read -r entry; do
  case $entry in
    -f\ *) "$0" "${entry#-f }" || exit 1 ;;
    +* | '' | \#* | //*) ;;
    *) [[ -f $entry ]] || missing+=("$entry") ;;
  esac
done < "$1"

if [[ ${#missing[@]} -gt 0 ]]; then
  echo "error: $1 names files that do not exist yet:"
  printf '  %s\n' "${missing[@]}"
  exit 1
fi
