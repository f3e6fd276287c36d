#!/usr/bin/env bash
# =============================================================================
# list_files.sh : source files of file lists, nested lists expanded
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)

# The lists name files relative to the repository. Comments and options other
# than a nested list are dropped, because the flow takes source files only.
expand() {
  local line
  while read -r line; do
    case "$line" in
      "" | //* | "#"*) ;;
      "-f "*) expand "$root/${line#-f }" ;;
      -*) ;;
      *) echo "$root/$line" ;;
    esac
  done < "$1"
}

for list in "$@"; do
  [ -s "$list" ] || { echo "list_files: $list missing" >&2; exit 1; }
  expand "$list"
done
