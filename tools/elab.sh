#!/usr/bin/env bash
# usage: tools/elab.sh TOP REPORT MACRO_LIST FILE_LIST...
set -euo pipefail

top=$1
report=$2
macros=$3
shift 3

if ! command -v gatesyn > /dev/null; then
  echo "elab: gatesyn is not on PATH" >&2
  exit 1
fi

# macro models are trusted and stay black boxes
boxes=()
for model in $("$(dirname "$0")/../mk/expand_list.sh" "$macros"); do
  boxes+=(--ours "$model")
  name=$(basename "$model" .sv)
  if [[ $name != kb_* ]]; then
    boxes+=(--blackbox "$name")
  fi
done

sources=()
for list in "$@"; do
  if [[ $list == *.f ]]; then
    sources+=(-f "$list")
  else
    sources+=("$list")
  fi
done

mkdir -p "$(dirname "$report")"
if ! gatesyn lint --top "$top" --rules chip --no-latches "${boxes[@]}" "${sources[@]}" \
  > "$report" 2>&1; then
  cat "$report"
  echo "elab: $top refused" >&2
  exit 1
fi
if grep -q '^ERROR' "$report"; then
  cat "$report"
  exit 1
fi
grep -E '^(Warning|ERROR)' "$report" || true
echo "elab: $top clean"
