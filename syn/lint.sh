#!/usr/bin/env bash
# lint every shipped file list with verilator -Wall and slang
set -euo pipefail
cd "$(dirname "$0")/.."
status=0
for list in rtl/*.f; do
  top=$(basename "$list" .f)
  echo "lint $list (top $top)"
  if ! verilator --lint-only -Wall --top-module "$top" syn/lint_waivers.vlt -f "$list"; then
    echo "verilator lint failed on $list"
    status=1
  fi
  # open outputs at the top are the keystream and register-block ports,
  # waived for verilator in syn/lint_waivers.vlt for the same reason
  if ! slang --quiet --top "$top" -Wextra -Wno-empty-output-connection -Werror -f "$list"; then
    echo "slang failed on $list"
    status=1
  fi
done
exit $status
