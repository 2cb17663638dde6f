#!/usr/bin/env python3

import argparse
import re
import sys


def find_instance(text, name):
    """Return the span of the cell instance whose escaped name is name."""
    match = re.search(r"^\s*(\w+)\s+\\" + re.escape(name) + r"\s+\((.*?)\);", text, re.M | re.S)
    if not match:
        sys.exit(f"plant: no instance {name} in the netlist")
    return match


def pin_net(body, pin):
    match = re.search(r"\." + pin + r"\(([^()]*)\)", body)
    if not match:
        sys.exit(f"plant: no pin {pin}")
    return match.group(1).strip()


def strobe_without_reset(text):
    """The scan_strobe register becomes a flop without asynchronous reset."""
    match = find_instance(text, "u_scan_port.scan_strobe_o$_DFF_PN0_")
    if match.group(1) != "DFFASRHQNx1_ASAP7_75t_R":
        sys.exit(f"plant: scan_strobe register is a {match.group(1)}")
    body = match.group(2)
    cell = (f"  DFFHQNx1_ASAP7_75t_R \\u_scan_port.scan_strobe_o$_DFF_PN0_  (\n"
            f"    .QN({pin_net(body, 'QN')}),\n"
            f"    .CLK({pin_net(body, 'CLK')}),\n"
            f"    .D({pin_net(body, 'D')})\n"
            f"  );")
    return text[:match.start()] + cell + text[match.end():]


def compactor_inverted(text):
    """Channel 3 of the compactor registers the complement of its XOR."""
    match = find_instance(text, "u_scan_port.u_compactor.channels_o[3]$_DFF_PN0_")
    body = match.group(2)
    data = pin_net(body, "D")
    new_body = body.replace(f".D({data})", f".D(~{data})", 1)
    start, end = match.span(2)
    return text[:start] + new_body + text[end:]


PROBES = {
    "strobe_without_reset": strobe_without_reset,
    "compactor_inverted": compactor_inverted,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--probe", required=True, choices=sorted(PROBES))
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.netlist) as source:
        text = source.read()
    changed = PROBES[args.probe](text)
    if changed == text:
        sys.exit("plant: the netlist is unchanged")
    with open(args.out, "w") as out:
        out.write(changed)


if __name__ == "__main__":
    main()
