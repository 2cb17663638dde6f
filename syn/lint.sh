#!/usr/bin/env bash
# lint every shipped file list with verilator -Wall and slang
set -euo pipefail
cd "$(dirname "$0")/.."
status=0

# Outputs of bfs_top left open, as instance and port: the drop pulse of the snapshot crossing,
# whose destination accepts every transfer, and the authenticator's session key valid flag. The
# keystream takes the key only at the entry flush of a live grant, and no grant is made from a
# verdict that a nonce kill or a cause of expiry has overtaken, so the key is valid whenever it is
# taken. Neither tool names the instance in its message, so each is waived at the line of its own
# connection, and the same port of another instance stays an error.
open_outputs=(u_snapshot_crossing.dst_dropped_o u_auth.session_key_valid_o)
top_source=rtl/bfs_top.sv

# line of the empty connection of a port in an instance of the top
connection_line() {
  awk -v instance="$1" -v port="$2" '
    $0 ~ "(^|[ )])" instance " *[(]$" { inside = 1; next }
    inside && /^ *[)];/ { exit }
    inside && $0 ~ "^ *[.]" port " *[(] *[)],? *$" { print NR }
  ' "$top_source"
}

waivers=$(mktemp --suffix .vlt)
trap 'rm -f "$waivers"' EXIT
echo '`verilator_config' > "$waivers"
expected_open=()
for output in "${open_outputs[@]}"; do
  instance=${output%.*}
  port=${output#*.}
  lines=$(connection_line "$instance" "$port")
  if [ "$(wc -w <<< "$lines")" != 1 ]; then
    echo "lint: no single open connection of $port in $instance of $top_source (lines: ${lines:-none})"
    exit 1
  fi
  echo "lint_off -rule PINCONNECTEMPTY -file \"*$top_source\" -lines $lines" >> "$waivers"
  expected_open+=("$top_source:$lines:$port")
done
expected_open=$(printf '%s\n' "${expected_open[@]}" | sort | paste -s -d ' ')

for list in rtl/*.f; do
  top=$(basename "$list" .f)
  echo "lint $list (top $top)"

  # the waivers for bfs_top name its own unused package entries and its open outputs
  options=()
  if [ "$top" = bfs_top ]; then options=(+define+LINT_BFS_TOP "$waivers"); fi
  if ! verilator --lint-only -Wall --top-module "$top" syn/lint_waivers.vlt "${options[@]}" -f "$list"; then
    echo "verilator lint failed on $list"
    status=1
  fi

  # Slang cannot waive one port, so for bfs_top its warning on open outputs stays a warning and
  # must name exactly the connections waived above, each once.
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
    open_ports=$(sed -n "s/^\([^:]*:[0-9]*\):[0-9]*: warning: output port '\([A-Za-z0-9_]*\)' is explicitly connected to nothing.*/\1:\2/p" \
      <<< "$report" | sort | paste -s -d ' ' || true)
    if [ "$open_ports" != "$expected_open" ]; then
      echo "$report"
      echo "slang: $list leaves open outputs ${open_ports:-none}, where $expected_open are waived"
      status=1
    fi
  fi
done
exit $status
