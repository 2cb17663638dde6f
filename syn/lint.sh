#!/usr/bin/env bash
# lint every shipped file list with verilator -Wall and slang
set -euo pipefail
cd "$(dirname "$0")/.."
status=0
for list in rtl/*.f; do
  top=$(basename "$list" .f)
  echo "lint $list (top $top)"

  # the waivers for bfs_top name its own unused package entries
  defines=()
  if [ "$top" = bfs_top ]; then defines=(+define+LINT_BFS_TOP); fi
  if ! verilator --lint-only -Wall --top-module "$top" "${defines[@]}" syn/lint_waivers.vlt -f "$list"; then
    echo "verilator lint failed on $list"
    status=1
  fi

  # Slang cannot waive one port, so for bfs_top its warning on open outputs stays a warning and
  # must name exactly the two outputs waived in syn/lint_waivers.vlt, each once.
  slang_options=(--quiet --top "$top" -Wextra -Wempty-output-connection -Werror)
  if [ "$top" != bfs_top ]; then
    if ! slang "${slang_options[@]}" -f "$list"; then
      echo "slang failed on $list"
      status=1
    fi
  elif ! report=$(slang "${slang_options[@]}" -Wno-error=empty-output-connection -f "$list" 2>&1); then
    echo "$report"
    echo "slang failed on $list"
    status=1
  else
    open_ports=$(grep -o "output port '[A-Za-z0-9_]*' is explicitly connected to nothing" <<< "$report" |
      cut -d "'" -f 2 | sort | paste -s -d ' ' || true)
    if [ "$open_ports" != "dst_dropped_o session_key_valid_o" ]; then
      echo "$report"
      echo "slang: $list leaves open outputs ${open_ports:-none}, where dst_dropped_o and session_key_valid_o are waived"
      status=1
    fi
  fi
done
exit $status
