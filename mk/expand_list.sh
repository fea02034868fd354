#!/usr/bin/env bash
# prints the source files of file lists, one a line, nested -f lists followed
set -euo pipefail

expand() {
  local list=$1
  [[ -f $list ]] || { echo "expand_list: missing $list" >&2; exit 1; }
  local word
  local take_list=0
  for word in $(sed -e 's://.*$::' -e 's:#.*$::' "$list"); do
    if ((take_list)); then
      expand "$word"
      take_list=0
    elif [[ $word == -f || $word == -F ]]; then
      take_list=1
    elif [[ $word == -* || $word == +* ]]; then
      continue
    else
      echo "$word"
    fi
  done
}

for item in "$@"; do
  if [[ $item == *.f ]]; then
    expand "$item"
  else
    echo "$item"
  fi
done
