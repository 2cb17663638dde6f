#!/usr/bin/env python3
"""One TAP authentication through OpenOCD against the Verilator model of bfs_top."""

import argparse
import os
import re
import signal
import socket
import subprocess
import sys
import tempfile
import time

import reedsolo
from cryptography.hazmat.primitives.ciphers import algorithms
from cryptography.hazmat.primitives.cmac import CMAC

test_key_openocd = bytes.fromhex("6b1f0e4ad2c93857a0e6c4b219f3d78e")
scan_key_openocd = bytes.fromhex("d34c9a17e05b62f8193da6c07e42b51f")
device_id_openocd = 0x0123_4567_89AB_CDEF
lifecycle_openocd = 0  # manufacturing
level_openocd = 2
mode_compressed = 3
rs_t = 4

IR_IDCODE = 0x01
IR_CHALLENGE = 0x10
IR_RESPONSE = 0x11
IR_STATUS = 0x12
IR_CONFIG = 0x13
IDCODE_EXPECTED = 0x1BF51001
CFG_MODE = 0x00

passed = 0
failed = 0


def check(ok, what):
    global passed, failed
    if ok:
        passed += 1
        print(f"ok   {what}")
    else:
        failed += 1
        print(f"FAIL {what}")


def record_words(data):
    codec = reedsolo.RSCodec(2 * rs_t, fcr=1, prim=0x11D, generator=2)
    codeword = bytes(codec.encode(bytes(data)))
    padded = codeword + bytes(-len(codeword) % 4)
    return [int.from_bytes(padded[i : i + 4], "big") for i in range(0, len(padded), 4)]


def otp_image():
    words = {}
    device = device_id_openocd.to_bytes(8, "big") + bytes([lifecycle_openocd]) + bytes(23)
    for base, data in (
        (0x00, test_key_openocd + bytes(16)),
        (0x10, scan_key_openocd + bytes(16)),
        (0x20, device),
    ):
        for offset, word in enumerate(record_words(data)):
            words[base + offset] = word
    return words


def cmac_cryptography(key, message):
    mac = CMAC(algorithms.AES(key))
    mac.update(message)
    return mac.finalize()


def cmac_openssl(key, message, folder):
    path = os.path.join(folder, "message.bin")
    with open(path, "wb") as file:
        file.write(message)
    result = subprocess.run(
        ["openssl", "mac", "-cipher", "AES-128-CBC", "-macopt", f"hexkey:{key.hex()}", "-in", path, "CMAC"],
        capture_output=True,
        text=True,
        timeout=30,
        check=True,
    )
    return bytes.fromhex(result.stdout.strip())


def free_port():
    with socket.socket(socket.AF_INET, socket.SOCK_STREAM) as probe:
        probe.bind(("127.0.0.1", 0))
        return probe.getsockname()[1]


class TclClient:
    def __init__(self, port, deadline):
        self.deadline = deadline
        while True:
            try:
                self.sock = socket.create_connection(("127.0.0.1", port), timeout=5)
                break
            except OSError:
                if time.monotonic() > deadline:
                    raise
                time.sleep(0.2)
        self.sock.settimeout(60)

    def command(self, text):
        if time.monotonic() > self.deadline:
            raise TimeoutError("time limit reached")
        self.sock.sendall(text.encode() + b"\x1a")
        reply = b""
        while not reply.endswith(b"\x1a"):
            chunk = self.sock.recv(4096)
            if not chunk:
                raise ConnectionError("OpenOCD closed the Tcl connection")
            reply += chunk
        return reply[:-1].decode().strip()

    def scan(self, instruction, length, value):
        self.command(f"irscan bfs.tap {instruction:#x}")
        reply = self.command(f"drscan bfs.tap {length} {value:#x}")
        try:
            return int(reply, 16)
        except ValueError:
            raise RuntimeError(f"drscan gave '{reply}'") from None

    def close(self):
        self.sock.close()


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def poll(client, instruction, length, value, done, attempts):
    for _ in range(attempts):
        captured = client.scan(instruction, length, value)
        if done(captured):
            return captured
    return None


def authenticate(client, folder):
    idcode = client.scan(IR_IDCODE, 32, 0)
    check(idcode == IDCODE_EXPECTED, f"IDCODE {idcode:#010x}")

    status = poll(client, IR_STATUS, 64, 0, lambda s: field(s, 0, 0) == 1, 200)
    check(status is not None, "sys_ready after boot")
    if status is None:
        return
    check(field(status, 3, 2) == 0, "no alarm and no key-store error after boot")

    before = client.scan(IR_CHALLENGE, 208, 0)
    serial_before = field(before, 8, 1)
    client.scan(IR_CHALLENGE, 208, 1 | (level_openocd << 1))
    challenge = poll(
        client,
        IR_CHALLENGE,
        208,
        0,
        lambda c: field(c, 0, 0) == 1 and field(c, 8, 1) != serial_before,
        200,
    )
    check(challenge is not None, "CHALLENGE valid with a new serial")
    if challenge is None:
        return
    nonce = field(challenge, 207, 80)
    device_id = field(challenge, 79, 16)
    check(device_id == device_id_openocd, f"device ID {device_id:#018x}")
    check(field(challenge, 11, 9) == level_openocd, "level of the nonce")
    check(field(challenge, 15, 12) == 0, "CHALLENGE bits 15:12 zero")

    # TAP bank MODE word, then a read-back of it
    client.scan(IR_CONFIG, 42, 1 | (CFG_MODE << 2) | (mode_compressed << 10))
    client.scan(IR_CONFIG, 42, 0 | (CFG_MODE << 2))
    readback = poll(
        client, IR_CONFIG, 42, 0 | (CFG_MODE << 2), lambda c: field(c, 0, 0) == 1, 50
    )
    check(
        readback is not None and field(readback, 9, 2) == CFG_MODE and field(readback, 41, 10) == mode_compressed,
        "CONFIG read-back of the MODE word",
    )

    message = nonce.to_bytes(16, "big") + device_id_openocd.to_bytes(8, "big") + bytes([level_openocd])
    tag = cmac_cryptography(test_key_openocd, message)
    check(cmac_openssl(test_key_openocd, message, folder) == tag, "CMAC of cryptography and openssl mac agree")
    client.scan(IR_RESPONSE, 128, int.from_bytes(tag, "big"))

    status = poll(client, IR_STATUS, 64, 0, lambda s: field(s, 9, 9) == 1 or field(s, 29, 26) != 0, 200)
    check(status is not None and field(status, 9, 9) == 1, "granted")
    if status is None:
        return
    check(field(status, 23, 21) == level_openocd, f"granted level {field(status, 23, 21)}")
    check(field(status, 20, 19) == 1, f"owner TAP (owner {field(status, 20, 19)})")
    check(field(status, 29, 26) == 0 and field(status, 34, 30) == 0, "no failure counted")

    status = poll(client, IR_STATUS, 64, 0, lambda s: field(s, 18, 16) == mode_compressed, 200)
    check(status is not None, "compressed scan mode after the flush")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="Verilator model with the remote_bitbang server")
    parser.add_argument("--config", default=os.path.join(os.path.dirname(__file__), "bfs.cfg"))
    parser.add_argument("--work", required=True, help="scratch folder in the build tree")
    parser.add_argument("--limit", type=int, default=240, help="seconds for the whole run")
    args = parser.parse_args()

    deadline = time.monotonic() + args.limit
    os.makedirs(args.work, exist_ok=True)
    image = os.path.join(args.work, "otp.hex")
    with open(image, "w") as file:
        for address, word in sorted(otp_image().items()):
            file.write(f"{address:02x} {word:08x}\n")

    port_file = os.path.join(args.work, "port")
    if os.path.exists(port_file):
        os.remove(port_file)
    sim_log = open(os.path.join(args.work, "sim.log"), "w")
    sim = subprocess.Popen(
        [args.sim, "--otp", image, "--port-file", port_file, "--limit", str(args.limit)],
        stdout=sim_log,
        stderr=subprocess.STDOUT,
    )
    openocd = None
    try:
        while not os.path.exists(port_file) or not open(port_file).read().strip():
            if sim.poll() is not None or time.monotonic() > deadline:
                raise RuntimeError("the simulation did not open its port")
            time.sleep(0.1)
        bitbang_port = int(open(port_file).read())
        tcl_port = free_port()
        openocd_log = open(os.path.join(args.work, "openocd.log"), "w")
        openocd = subprocess.Popen(
            [
                "openocd",
                "-f",
                args.config,
                "-c",
                f"remote_bitbang port {bitbang_port}",
                "-c",
                "bindto 127.0.0.1",
                "-c",
                f"tcl_port {tcl_port}",
            ],
            stdout=openocd_log,
            stderr=subprocess.STDOUT,
        )
        client = TclClient(tcl_port, deadline)
        with tempfile.TemporaryDirectory(dir=args.work) as folder:
            authenticate(client, folder)
        try:
            client.command("shutdown")
        except (ConnectionError, OSError):
            pass
        client.close()
        openocd.wait(timeout=max(1, deadline - time.monotonic()))
        sim.wait(timeout=max(1, deadline - time.monotonic()))
    except Exception as error:  # every failure of the run is a failed check
        check(False, f"run: {type(error).__name__}: {error}")
    finally:
        for process in (openocd, sim):
            if process is not None and process.poll() is None:
                process.send_signal(signal.SIGTERM)
                try:
                    process.wait(timeout=5)
                except subprocess.TimeoutExpired:
                    process.kill()
        sim_log.close()

    with open(os.path.join(args.work, "sim.log")) as file:
        sim_lines = file.read().splitlines()
    closing = [m for m in (re.fullmatch(r"(\d+) passed, (\d+) failed", line) for line in sim_lines) if m]
    for line in sim_lines:
        if line.startswith("FAIL"):
            print(f"simulation: {line}")
    check(
        bool(closing) and int(closing[-1].group(2)) == 0 and sim.returncode == 0,
        "simulation closing line",
    )

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
