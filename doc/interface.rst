Bafoussam-LBIST interface specification
=======================================

Bafoussam-LBIST is the test-access subsystem of a smart-card secure element.
It sits between an IEEE 1149.1 TAP, eight scan pins, the scan chains of the
core, the secure CPU (AMBA APB4), an OTP macro and an entropy source. Test
access is opened by an AES-128-CMAC challenge and response, and every change
of mode, level, key or scan configuration runs through one transition that
waits for a pattern boundary, flushes the chains with zeros and verifies the
flush before anything reaches a pin.

This document is the reference for the ports, registers, protocols and
sequences that verification checks. Numbers given here are normative. The
top level is ``bfs_top`` with one parameter ``CFG`` of type ``bfs_pkg::cfg_t``.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - field
     - default
     - range tested
     - meaning
   * - ``NUM_CHAINS``
     - 256
     - 64 to 512, power of two
     - core scan chains
   * - ``NUM_CHANNELS``
     - 8
     - 2 to 16, divides ``NUM_CHAINS``
     - scan-in and scan-out pins
   * - ``MAX_CHAIN_LEN``
     - 1,024
     - 64 to 4,096
     - longest chain of the core, sets the flush length
   * - ``RS_T``
     - 4
     - 2 to 8
     - byte errors corrected per key record
   * - ``CAPTURE_GROUPS``
     - 4
     - 4
     - capture groups, chain ``j`` is in group ``j mod 4``
   * - ``LBIST_SEEDS``
     - 16
     - 16
     - LBIST seed table entries
   * - ``FLUSH_VERIFY``
     - 64
     - 64
     - V, flush shifts observed by the chain check
   * - ``GRANT_IDLE_LOG2``
     - 24
     - 8 to 24
     - grant idle limit is 2^GRANT_IDLE_LOG2 cycles
   * - ``SHIFT_DIV``
     - 4
     - 4 and 6, and 6 above 12 channels
     - ``clk`` cycles per shift tick
   * - ``ATTEMPT_SLOTS``
     - 64
     - 64
     - slots of the OTP attempt log
   * - ``LIFETIME_FAIL_LIMIT``
     - 16
     - 16
     - lifetime failures that program the permanent lock
   * - ``POWER_FAIL_LIMIT``
     - 3
     - 3
     - failures per power cycle that lock the TAP
   * - ``NUM_CORES``
     - 4
     - 1, 2, 4, 8
     - wrappers on the wrapper serial port (see Core wrappers)

M denotes ``NUM_CHAINS / NUM_CHANNELS``, the compression ratio.

Clocks and resets
-----------------

``clk`` runs at 450 MHz and ``tck`` at up to 50 MHz. They are asynchronous.
Every unit except the TAP controller runs on ``clk``.

``rst_n`` is asynchronous in assertion and released inside the block through
a two-flop synchronizer on ``clk``. ``trst_n`` resets the TAP controller
directly, without a release synchronizer, so the controller follows the
first ``tck`` rising edge after ``trst_n`` rises. The tester holds TMS high
around the release of ``trst_n``, as IEEE 1149.1 requires. The TCK half of
each crossing is reset by ``trst_n`` or by the Test-Logic-Reset state.

A reset of one domain alone has the following effects.

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - ``trst_n`` low, or Test-Logic-Reset
     - IR holds IDCODE and the TCK half of every crossing is cleared. A
       command that was crossing towards the system domain is delivered
       once or not at all. ``trst_n`` also clears the TCK copy of status
       and nonce. The TAP reset level is synchronized into ``clk``, where
       it kills the nonce, expires the grant and aborts a TAP-owned
       session. A RESPONSE delivered before the TAP reset makes no grant.
       It is either dropped without using a slot or, once the
       authenticator has taken it, completes its attempt. Sticky TAP status
       flags (``dropped``, ``overrun``, ``cfg_write_refused``) are cleared,
       and the system side sends a new snapshot once the reset ends.
   * - ``rst_n`` low
     - The TAP controller keeps running. The TCK side sees ``sys_ready``
       low within three ``tck`` edges, drops every later command and shows
       ``sys_ready`` = 0 in STATUS. All system state is cleared, including
       the power-cycle failure count. Boot runs again after release. Until
       the first snapshot after boot reaches the TCK side, the other STATUS
       bits and the CHALLENGE capture show the state from before the reset,
       a nonce marked valid included. A RESPONSE to that nonce fails.

No port accepts a transfer while the logic behind it is in reset or, where
stated, booting. While ``rst_n`` is low: ``pready``, ``entropy_ready``,
``otp_req_valid``, ``scan_out``, ``scan_strobe``, ``chain_in``,
``core_scan_enable``, ``core_clock_enable``, ``irq_o`` and ``alarm_o`` are
0, and ``quiesce_req`` is 1. ``quiesce_req`` is asserted in reset so that a
system reset in the middle of a scan or LBIST session never releases
tester-loaded core state; the boot flush releases it.

Every path between the two clocks ends at one of the crossings below. Each
crossing path is bounded by a maximum delay of 2,222 ps and a minimum delay
of 0, measured from the launching flop to the capturing pin without clock
latency. The bound is one period of ``clk``, the faster destination clock,
so bits launched together reach their synchronizer within one sample of each
other, and a payload has settled long before its request has passed the two
synchronizer flops. The handshake crossings are ``u_cmd_crossing`` (TAP
commands into the system) and ``u_snapshot_crossing`` (the status snapshot
towards the TAP). The constraints pick the crossing flops by instance name,
and a name pattern that matches no cell stops synthesis and layout with an
error.

.. list-table::
   :header-rows: 1

   * - crossing
     - from, to
     - synchronizer
     - constraint
   * - command request
     - ``tck``, ``clk``
     - two flops in ``u_cmd_crossing``
     - maximum and minimum delay
   * - command acknowledge, idle and restart flag
     - ``clk``, ``tck``
     - one three-bit, two-flop synchronizer in ``u_cmd_crossing``
     - maximum and minimum delay
   * - command payload
     - ``tck``, ``clk``
     - none, held stable from the request until the acknowledge is seen
     - maximum and minimum delay
   * - release of the command restart flag by the TAP reset flop
     - ``tck``, ``clk``
     - none, the flag is read only through the synchronizers of both sides
     - maximum and minimum delay (recovery and removal)
   * - assertion of the command restart flag by ``trst_n``
     - ``trst_n``, ``clk``
     - none
     - false path, because the TAP reset flop holds the flag set until the
       first ``tck`` edge after ``trst_n`` rises, so ``trst_n`` never
       releases it
   * - snapshot request
     - ``clk``, ``tck``
     - two flops in ``u_snapshot_crossing``
     - maximum and minimum delay
   * - snapshot acknowledge, idle and restart flag
     - ``tck``, ``clk``
     - one three-bit, two-flop synchronizer in ``u_snapshot_crossing``
     - maximum and minimum delay
   * - snapshot payload
     - ``clk``, ``tck``
     - none, held stable from the request until the acknowledge is seen
     - maximum and minimum delay
   * - release of the snapshot restart flag by the system reset
     - ``clk``, ``tck``
     - none, the flag is read only through the synchronizers of both sides
     - maximum and minimum delay (recovery and removal)
   * - ``sys_ready``
     - ``clk``, ``tck``
     - two flops, ``u_sys_ready_sync``
     - maximum and minimum delay
   * - TAP reset level
     - ``tck``, ``clk``
     - two flops, ``u_tap_reset_sync``
     - maximum and minimum delay

``rst_n`` and ``trst_n`` carry input delays like the other ports, on ``clk``
and ``tck`` respectively. ``rst_n`` reaches only the two flops of its release
synchronizer, and ``trst_n`` only ``tck`` flops apart from the command
restart flag, so the recovery and removal checks of both are timed against
their own clock, as are those of the synchronized system reset and of the
TCK-side reset behind them.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - description
   * - ``clk``
     - in
     - 1
     -
     - system clock
   * - ``rst_n``
     - in
     - 1
     -
     - system reset, active low, asynchronous
   * - ``alarm_o``
     - out
     - 1
     - 0
     - sticky alarm, cleared only by ``rst_n``
   * - ``irq_o``
     - out
     - 1
     - 0
     - interrupt to the secure CPU, level
   * - ``tck``, ``tms``, ``tdi``, ``trst_n``
     - in
     - 1
     -
     - IEEE 1149.1 TAP
   * - ``tdo``
     - out
     - 1
     - 0
     - changes on the falling edge of ``tck``
   * - ``tdo_oe``
     - out
     - 1
     - 0
     - high only in Shift-IR and Shift-DR, changes on the falling edge
   * - ``scan_in``
     - in
     - ``NUM_CHANNELS``
     -
     - tester scan data, sampled at strobed ticks
   * - ``scan_out``
     - out
     - ``NUM_CHANNELS``
     - 0
     - tester scan data, zero unless the pins are open
   * - ``scan_strobe``
     - out
     - 1
     - 0
     - one ``clk`` cycle per shift tick on the pins
   * - ``chain_in``
     - out
     - ``NUM_CHAINS``
     - 0
     - to the scan input of each core chain, registered
   * - ``chain_out``
     - in
     - ``NUM_CHAINS``
     -
     - from the scan output of each core chain, registered on entry
   * - ``core_scan_enable``
     - out
     - 1
     - 0
     - core flops shift when high, capture when low
   * - ``core_clock_enable``
     - out
     - ``4 x NUM_CORES``
     - 0
     - clock enable of capture group ``g`` of core ``k`` at bit ``4k + g``,
       all ones in mission mode (see Power-aware LBIST)
   * - ``quiesce_req``
     - out
     - 1
     - 1
     - asks the core to reach an idle state
   * - ``quiesce_ack``
     - in
     - 1
     -
     - core is idle
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     -
     - APB4
   * - ``paddr``
     - in
     - 12
     -
     - byte address
   * - ``pwdata``
     - in
     - 32
     -
     -
   * - ``pstrb``
     - in
     - 4
     -
     - byte enables of a write
   * - ``pprot``
     - in
     - 3
     -
     - ``pprot[1]`` must be 0 (secure), otherwise ``pslverr``
   * - ``pready``, ``pslverr``
     - out
     - 1
     - 0
     -
   * - ``prdata``
     - out
     - 32
     - 0
     -
   * - ``otp_req_valid``
     - out
     - 1
     - 0
     - OTP request
   * - ``otp_req_ready``
     - in
     - 1
     -
     -
   * - ``otp_req_write``
     - out
     - 1
     - 0
     - 1 programs, 0 reads
   * - ``otp_req_addr``
     - out
     - 9
     - 0
     - word address
   * - ``otp_req_wdata``
     - out
     - 32
     - 0
     - bits to set
   * - ``otp_rsp_valid``
     - in
     - 1
     -
     - one response per request, in order
   * - ``otp_rsp_rdata``
     - in
     - 32
     -
     - read data, zero for a program
   * - ``otp_rsp_error``
     - in
     - 1
     -
     - access failed
   * - ``entropy_valid``
     - in
     - 1
     -
     -
   * - ``entropy_ready``
     - out
     - 1
     - 0
     -
   * - ``entropy_data``
     - in
     - 32
     -
     -
   * - ``wsp_wrstn``, ``wsp_select_wir``, ``wsp_shift``, ``wsp_capture``,
       ``wsp_update``, ``wsp_si``, ``wsp_so``, ``core_wrap_flush``
     -
     -
     -
     - wrapper serial port and override (see Core wrappers)

All inputs except the TAP pins are sampled on the rising edge of ``clk``.
Every output of the ``clk`` domain comes from a flop.

Core integration
~~~~~~~~~~~~~~~~

Cell 0 of chain ``j`` takes ``chain_in[j]``, and its last cell drives
``chain_out[j]``. On a rising ``clk`` edge with ``core_clock_enable[4k + g]``
high, the flops of group ``g`` of core ``k`` shift one cell if
``core_scan_enable`` is high and capture their functional value if it is
low. In mission mode
``core_scan_enable`` is 0 and ``core_clock_enable`` is all ones.

Two rules bind the core. The all-zero scan state is the core's reset state,
so a verified flush leaves it as a reset would. The scan path closes timing
at the full ``clk`` rate, because the flush shifts at that rate.

Quiesce
~~~~~~~

``quiesce_req`` high asks the core to finish its work and stop issuing
traffic. The core answers with ``quiesce_ack`` high and keeps it high while
the request stays high. It drops ``quiesce_ack`` after ``quiesce_req``
falls. The sample core acknowledges within 8 cycles. The block waits for the
acknowledge at most the quiesce limit of the bank that asks for the
transition (the TAP bank for a grant or an apply, the CPU bank for a run),
as that bank holds it when the transition starts, and then refuses the
transition with ``quiesce_timeout``. The boot flush waits at most 64 cycles.
A limit too short for the core therefore fails only the transitions of its
own bank, and a corrected bank is committed by the next transition.

OTP port
~~~~~~~~

A request moves when ``otp_req_valid`` and ``otp_req_ready`` are both high.
Each request gets exactly one response, in request order, as a one-cycle
``otp_rsp_valid`` pulse that the block always accepts. A read returns the
word. A program sets the bits of ``otp_req_wdata`` and never clears a bit,
and its response carries ``rdata`` = 0. The block keeps at most four
requests outstanding. The OTP macro must be reset with ``rst_n``, because a
response that crosses a reset of one side alone would reach the wrong
client. This is an integration rule. The OTP model of the testbench answers a read after a
latency parameter of at least 8 cycles (tests use 8 and 23) and a program
after 32 cycles. ``otp_rsp_error`` on any response is an OTP error.

Entropy port
~~~~~~~~~~~~

A 32-bit word moves when ``entropy_valid`` and ``entropy_ready`` are both
high. The source can stall for any number of cycles, and once it raises
``entropy_valid`` it holds the valid and the word until the word is taken. The block raises
``entropy_ready`` only while it is drawing a nonce or the secret of an
enrollment, and never for both at once.

OTP word map
------------

.. list-table::
   :header-rows: 1

   * - word address
     - content
   * - 0x00 to 0x0F
     - record 0, test key
   * - 0x10 to 0x1F
     - record 1, scan key
   * - 0x20 to 0x2F
     - record 2, device ID and lifecycle
   * - 0x30 to 0x33
     - attempt log, 64 slots of two bits
   * - 0x38
     - lifecycle advance word
   * - 0x39
     - permanent lock word
   * - 0x40 to 0x7F
     - four memory repair slots of 16 words (see Memory BIST and repair)
   * - 0x100 to 0x1FF
     - two PUF slots of 128 words (see PUF device key)

Key records
~~~~~~~~~~~

Each record is a shortened systematic Reed-Solomon codeword of
``32 + 2 x RS_T`` bytes over GF(2^8) with field polynomial
x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and generator roots alpha^1 to
alpha^(2 x RS_T), alpha = 2. Byte 0 of the record is the coefficient of the
highest power. Bytes 0 to 31 are data and the remaining ``2 x RS_T`` bytes
are parity, so the codeword is the data followed by the remainder of
data(x) x^(2T) divided by the generator. This is the layout of reedsolo's
``RSCodec(2T, fcr=1, prim=0x11d, generator=2)``.

Record byte ``b`` is held in word ``base + b / 4``, bits
``[31 - 8 x (b mod 4) -: 8]``, so byte 0 is the most significant byte of the
first word. Pad bytes of the last word are zero and are not read into the
decoder.

.. list-table::
   :header-rows: 1

   * - record
     - data bytes
   * - test key
     - 0 to 15 the key, big-endian (byte 0 is the first key byte of
       FIPS-197), 16 to 31 zero
   * - scan key
     - as the test key
   * - device
     - 0 to 7 the 64-bit device ID, big-endian, byte 8 bits [1:0] the base
       lifecycle, 9 to 31 zero

The decoder corrects up to ``RS_T`` byte errors per record. A record is
uncorrectable when the syndromes are non-zero and the decoder cannot produce
a codeword within distance ``RS_T``, so its decision and corrected word equal
those of any bounded-distance decoder, also for more than ``RS_T`` errors. A
correctable record loads its corrected data bytes, and errors in parity bytes
alone leave the data unchanged. An uncorrectable record loads nothing: its
key reads as zero, or for the device record the device ID reads as zero and
the base lifecycle as manufacturing, while the effective lifecycle still
follows the advance word. An uncorrectable record or an OTP error sets
``keystore_error`` and ``alarm`` and keeps the TAP locked until ``rst_n``.
Keys are never visible at a port or register.

Attempt log
~~~~~~~~~~~

Slot ``s`` (0 to 63) is held in word ``0x30 + s / 16``, bit ``2 x (s mod 16)``
for the attempt and bit ``2 x (s mod 16) + 1`` for the pass. At boot the
block reads the log. The next slot is the lowest slot whose attempt bit is
clear. Lifetime failures are the slots with the attempt bit set and the pass
bit clear. The log is full when every attempt bit is set, and the block then
refuses new challenges with ``REFUSE_LOG_FULL``.

Lifecycle
~~~~~~~~~

The effective lifecycle is the larger of the record's base state and the
advance word: bit 0 set means at least personalized, bit 1 field, bit 2
returned. Programming only sets bits, so the lifecycle only moves forward.
The permanent lock is set when any bit of word 0x39 is set. The block
programs it as 0xFFFF_FFFF. While the permanent lock is set, ``alarm`` is
high, from boot on for a part whose lock word is already programmed. The
power-cycle lock raises no alarm.

.. list-table::
   :header-rows: 1

   * - code
     - lifecycle
     - highest TAP level
   * - 0
     - manufacturing
     - 2
   * - 1
     - personalized
     - 2
   * - 2
     - field
     - 1
   * - 3
     - returned
     - 3

Modes, levels and owners
------------------------

.. list-table::
   :header-rows: 1

   * - code
     - mode
     - needs
   * - 0
     - mission
     -
   * - 1
     - locked
     - test access refused (power lock, permanent lock, key-store error)
   * - 2
     - LBIST
     - level 1 or more, or the CPU as owner
   * - 3
     - compressed scan
     - level 2 or more, TAP owner, lifecycle not field
   * - 4
     - full scan
     - level 3, TAP owner, lifecycle returned
   * - 5
     - memory BIST
     - level 1 or more, or the CPU as owner
   * - 6
     - PUF enrollment
     - level 1 or more, or the CPU as owner

Level 1 opens LBIST, level 2 adds compressed scan and level 3 adds full
scan. The highest level a challenge may request is given by the lifecycle
table, and level 0 is never allowed. Level code 7 requests the lifecycle
advance from field to returned and is accepted only in the field state.

The test resource has one owner: none, TAP or CPU. The TAP owns it from a
grant until the grant ends and the block is back in mission, also between
the sessions of the grant (after an LBIST run, a refused commit or a quiesce
timeout). The CPU owns it from a scheduler start until the scheduler
finishes. A request from the side that does not own the
resource is refused with ``REFUSE_OWNED``, and for the CPU also with the
error interrupt. An APB abort ends the session of either owner, a TAP abort
only the TAP's own. CPU LBIST is open in every lifecycle state and also
while the TAP is locked.

The mode shown in STATUS is locked while the TAP is locked and no session
runs, otherwise the active mode.

TAP
---

The TAP controller implements all sixteen states of IEEE 1149.1. It enters
Test-Logic-Reset on ``trst_n`` low or after five ``tck`` rising edges with
TMS high. The instruction register is 8 bits, captures ``0b00000001`` and is
loaded with IDCODE in Test-Logic-Reset. TDI is sampled on the rising edge of
``tck``. TDO and ``tdo_oe`` change on the falling edge. Data registers
shift least significant bit first.

.. list-table::
   :header-rows: 1

   * - IR
     - register
     - length
     - capture
     - update
   * - 0x01
     - IDCODE
     - 32
     - 0x1BF5_1001
     - none
   * - 0x10
     - CHALLENGE
     - 208
     - nonce snapshot
     - request bit and level
   * - 0x11
     - RESPONSE
     - 128
     - zero
     - response to the live nonce
   * - 0x12
     - STATUS
     - 64
     - status word
     - none
   * - 0x13
     - CONFIG
     - 42
     - configuration read-back
     - configuration command
   * - 0xFF and every other code
     - BYPASS
     - 1
     - 0
     - none

IDCODE carries version 1, part number 0xBF51 and a zero manufacturer code.

CHALLENGE
~~~~~~~~~

Capture:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - nonce valid
   * - 8:1
     - serial
   * - 11:9
     - level of the nonce
   * - 15:12
     - zero
   * - 79:16
     - device ID
   * - 207:80
     - nonce

Until the first nonce after ``rst_n`` is issued, the capture shows valid 0,
serial 0 and a zero nonce, and the level is 0 until the authenticator takes
the first challenge. The device ID is final from the first snapshot after
boot.

Update: bit 0 is the request bit and bits 3:1 the requested level. The
other bits are ignored.

A scan whose update has bit 0 clear only reads. With bit 0 set it sends a
challenge request for the level in bits 3:1, and the TCK side clears its
nonce-valid bit at once, so a CHALLENGE captured right after the request
shows valid = 0. The system side ends a running TAP session first (at the
next pattern boundary, through the flush), then draws the nonce, then pushes
nonce, device ID, level, valid = 1 and the next serial number in one
snapshot. The tester polls CHALLENGE until it reads valid = 1 with a serial
different from the one it saw before the request. The serial counts nonces
issued since ``rst_n`` (8 bits, wrapping) and the first nonce has serial 1.

A challenge is refused (no nonce, ``refusal`` set, valid stays 0) when the
TAP is locked, the CPU owns the resource, the level is not allowed in the
lifecycle or the attempt log is full. Where several hold, ``refusal`` gives
the first of them in this order. Every challenge that the system side takes
kills the live nonce, a refused one included.

RESPONSE
~~~~~~~~

The 128-bit DR holds the CMAC tag read as a big-endian integer: DR bit 127
is the most significant bit of the first tag byte. Every RESPONSE update
that reaches the system domain is one attempt: it uses one attempt slot
whether a nonce is live or not. A RESPONSE that reaches the system domain
while the CPU owns the resource is refused with ``REFUSE_OWNED`` instead. It
uses no slot, and a live nonce stays live for a RESPONSE after the run.

STATUS
~~~~~~

The 64-bit status word. The same word is read over APB at STATUS_LO and
STATUS_HI.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - ``sys_ready``
     - system out of reset and boot finished
   * - 1
     - ``boot_busy``
     - boot load or boot flush running
   * - 2
     - ``alarm``
     - copy of ``alarm_o``
   * - 3
     - ``keystore_error``
     - uncorrectable record, OTP error, or an attempt slot that did not
       read back
   * - 4
     - ``lock_power``
     - three failures since ``rst_n``
   * - 5
     - ``lock_permanent``
     - permanent lock set in OTP
   * - 6
     - ``log_full``
     - every attempt slot used
   * - 7
     - ``entropy_alarm``
     - entropy repetition run seen
   * - 8
     - ``nonce_pending``
     - challenge accepted, nonce not yet issued
   * - 9
     - ``granted``
     - TAP grant live
   * - 10
     - ``transition_busy``
     - transition running
   * - 11
     - ``transition_failed``
     - last flush check found a set bit
   * - 12
     - ``core_held``
     - core kept quiesced after a failed flush towards mission
   * - 13
     - ``tap_bank_locked``
     - TAP bank locked for a pending commit
   * - 14
     - ``cpu_bank_locked``
     - CPU bank locked for a pending commit
   * - 15
     - ``quiesce_timeout``
     - last transition refused for a missing acknowledge
   * - 18:16
     - ``mode``
     - mode code
   * - 20:19
     - ``owner``
     - 0 none, 1 TAP, 2 CPU
   * - 23:21
     - ``level``
     - granted level, 0 without a grant
   * - 25:24
     - ``lifecycle``
     - effective lifecycle
   * - 29:26
     - ``power_fails``
     - failures since ``rst_n``
   * - 34:30
     - ``lifetime_fails``
     - attempts without a pass in the log, saturating at 16
   * - 37:35
     - ``refusal``
     - reason of the last refused TAP request (below)
   * - 38
     - ``dropped``
     - sticky: a command reached the system side while it was not ready
       and was discarded
   * - 39
     - ``overrun``
     - sticky: a command was issued while the previous one was still
       crossing and was dropped
   * - 40
     - ``cfg_write_refused``
     - sticky: a CONFIG write hit a locked bank
   * - 41
     - ``check_failed_chains``
     - the check vector of the last flush is non-zero
   * - 42
     - ``lc_advanced``
     - the TAP advanced the lifecycle to returned since ``rst_n``
   * - 43
     - ``lbist_running``
     - from the first pattern of an LBIST run to its last compare (not in
       its flushes)
   * - 44
     - ``lbist_done``
     - the last LBIST run finished every seed
   * - 45
     - ``lbist_pass``
     - the last finished run matched every signature
   * - 49:46
     - ``lbist_first_fail``
     - lowest failing seed of the last finished run, 0 when it passed
   * - 50
     - ``lbist_config_error``
     - the last LBIST commit was refused for its seed table
   * - 51 to 57
     - memory BIST and repair
     - ``mbist_running``, ``mbist_done``, ``mbist_pass``,
       ``mbist_config_error``, ``repair_dirty``, ``repair_programming``,
       ``repair_fault`` (see Memory BIST and repair)
   * - 58 to 60
     - PUF device key
     - ``puf_fault``, ``puf_key_loaded``, ``puf_enrolling`` (see PUF
       device key)
   * - 61 to 63
     - core wrappers
     - ``wrapper_load_failed``, ``wrapper_check_failed``,
       ``wrapper_config_error`` (see Core wrappers)

Bits 0 and 39 are kept by the TCK side, which also shows ``refusal`` = 1
while ``sys_ready`` is 0, and after a command that it dropped for that
reason until the next command issued while ``sys_ready`` is 1 or a TAP
reset. The other bits come from the
last snapshot and may trail the system state by one crossing.

The system side writes ``refusal`` each time it refuses a TAP request, and
clears it to 0 when it accepts a challenge (a CHALLENGE request that none of
the checks under CHALLENGE refuses) and at ``rst_n``. Nothing else changes
it. A granted or failed RESPONSE, an accepted CONFIG write, read, abort or
apply, a session that opens or ends, a CPU run and a TAP reset leave the
reason of the last refusal in place.

.. list-table::
   :header-rows: 1

   * - refusal
     - meaning
   * - 0
     - none
   * - 1
     - TAP locked or system not ready
   * - 2
     - level or mode not allowed by level, owner or lifecycle
   * - 3
     - the other side owns the resource
   * - 4
     - attempt log full
   * - 5
     - no live grant
   * - 6
     - a transition is running
   * - 7
     - bank locked

CONFIG
~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - update
     - capture
   * - 1:0
     - op: 0 read, 1 write, 2 abort, 3 apply
     - bit 0 read-back valid, bit 1 zero
   * - 9:2
     - word address of the configuration bank
     - address of the read-back word
   * - 41:10
     - write data
     - read-back data

A write sets one word of the TAP bank. A read asks for one word of the TAP
bank, of the memory BIST result words at 0xC0 to 0xC3 and 0xD0 to 0xDF, of the
PUF status word at 0xC4, of the wrapper status word at 0xC5, of the LBIST
cores word at 0xC6, or
of the check vector at addresses 0xE0 onwards, and the word
appears in a later CONFIG capture with its address and valid = 1. It stays
in the capture until the next read-back replaces it. Nothing marks a new
read-back of the same word, so a tester that reads one word twice reads
another word between the two. Abort
ends the TAP session and the grant. Apply starts a transition to the mode
and settings of the TAP bank under the live grant, at the next pattern
boundary. A write to a locked bank is refused and sets
``cfg_write_refused``. Apply without a grant is refused with
``REFUSE_NO_GRANT``.

While the TAP is locked, writes land in the TAP bank and reads are answered
as at any other time. Apply is refused with ``REFUSE_NO_GRANT``, because the
lock has ended the grant, and abort changes nothing (while the CPU owns the
resource it is refused with ``REFUSE_OWNED``). No CONFIG command starts a
transition.

Crossings
~~~~~~~~~

CHALLENGE with the request bit, RESPONSE and CONFIG each send one command
into the system domain through a four-phase request and acknowledge crossing
with the payload held stable. The command leaves on the rising ``tck`` edge
that ends Update-DR, half a period after the falling edge on which IEEE
1149.1 updates a register, so a ``tck`` stopped in Update-DR sends nothing
until its next rising edge. The command is delivered to the system side in
the ``clk`` cycle that starts with the third, fourth or fifth rising ``clk``
edge after that ``tck`` edge (at most 11.1 ns at 450 MHz), whatever the
``tck`` rate, because the request reaches the synchronizer within one
``clk`` period, passes its two flops and is registered once more. The
abort bound of a TAP abort and the grant idle timer count from that
delivery, which no port shows. A command issued while the previous one is
still crossing is dropped and sets ``overrun``. A
command issued while ``sys_ready`` is 0 is dropped at the TCK side and
sets ``refusal`` = 1 there. The system side acknowledges and discards every
request it finds while it is not ready, and after its own reset it delivers
a request only after it has seen the request line low; a discarded command
sets ``dropped``. A system reset in the middle of a transfer therefore
neither replays nor duplicates a command, also when ``tck`` is stopped.
Each delivered command counts as TAP activity for the grant idle timer.

Status, nonce, device ID and configuration read-back cross the other way as
one snapshot, pushed by the system side whenever it changes.

Authentication
--------------

Nonce
~~~~~

The nonce joins two accepted entropy words with the attempt slot of the
next RESPONSE and a count of nonces.

.. list-table::
   :header-rows: 1

   * - bits
     - content
   * - 127:96
     - first accepted entropy word
   * - 95:64
     - second accepted entropy word
   * - 63:56
     - the attempt slot that the next RESPONSE takes (0 to 63)
   * - 55:0
     - number of the nonce since ``rst_n``, 1 for the first

The number counts every nonce that the authenticator issues, also one that
is killed before the CHALLENGE capture shows it valid. The serial of the
CHALLENGE capture is bits 7:0 of the number. A word equal to the word
accepted before it is discarded. Four discarded words in a row raise
``entropy_alarm`` and ``alarm``. The draw goes on and the challenge stays
pending until two words are accepted.

Because of the number, no nonce is issued twice between two falls of
``rst_n``, whatever the entropy source delivers. The number restarts at
``rst_n``, but the slot does not: only a RESPONSE takes a slot, and it
kills the live nonce, so a RESPONSE compared against a nonce spends the
slot written in that nonce in OTP. A nonce against which a RESPONSE was
compared is therefore never issued again, also after any number of resets.
A nonce that no RESPONSE answered can be issued again after ``rst_n`` only
if the source repeats both of its words.

A nonce is live from its issue until a RESPONSE is compared, the system
side takes a new challenge (also one that it refuses), the TAP is reset or
``rst_n`` falls. It is used at most once. Once the system side has seen the
event, every snapshot shows that nonce invalid, and no RESPONSE delivered
after the event is checked against it.

A TAP reset, an accepted challenge or a lifecycle change that reaches the
authenticator while it draws a nonce ends the draw. The words already taken
are dropped, no nonce is issued and the number does not count. This holds
also while a RESPONSE waits for the end of the draw, and that RESPONSE is
then checked against no nonce. A TAP reset also drops a challenge that still
waits for the end of a session. After a TAP reset or a lifecycle change the
tester sends a new challenge.

Messages
~~~~~~~~

The expected response is AES-CMAC (RFC 4493) under the test key over the
25-byte message nonce (16 bytes, big-endian) || device ID (8 bytes,
big-endian) || level (1 byte). The session key is AES-CMAC under the scan
key over the 17-byte message nonce || level. Both are requested right
after the nonce is issued and are ready within 150 cycles.

Response
~~~~~~~~

A RESPONSE runs the following steps.

#. The attempt bit of the next slot is programmed and read back. A slot
   that does not read back, or an OTP error, raises ``alarm`` and locks
   the TAP.
#. If the expected response or the session key of the live nonce is
   not yet ready, the RESPONSE waits for both. The response is then
   compared with the expected value in exactly 8 cycles, whatever the
   data. Without a live nonce the compare fails and nothing is awaited.
#. The nonce is killed.
#. On a pass, the pass bit of the slot is programmed, then the grant is
   made with the level of the nonce and the TAP starts the transition into
   the mode of the TAP bank at once. A pass with level 7 programs bit 2 of
   the lifecycle advance word instead, sets ``lc_advanced`` and makes no
   grant. A TAP reset or a challenge that reaches the system side after
   the RESPONSE also leaves the pass without a grant.
#. On a failure, ``power_fails`` and ``lifetime_fails`` count up. At three
   power-cycle failures the TAP is locked until ``rst_n`` (``trst_n`` does
   not clear it). At sixteen lifetime failures the permanent lock is
   programmed.

A power cut at any point after step 1 leaves the attempt counted as a
failure unless step 4 completed.

Grant
~~~~~

A grant carries the level and the session key. It ends on an abort (CONFIG
or APB), on a TAP reset, on an accepted challenge (a refused one leaves
the grant), on a change of the effective lifecycle, and after 2^GRANT_IDLE_LOG2 ``clk`` cycles without a delivered
TAP command. Shift ticks are not activity, and neither are scans that send
no command (STATUS, IDCODE, or CHALLENGE without the request bit). A tester
keeps a long session, such as a TAP-owned LBIST run, alive with CONFIG
reads. When a grant ends, its session is aborted, except that a challenge
ends an open session at its next pattern boundary. The authenticator then
clears its copy of the session key.

Transition
----------

Every change of mode, level, key or scan configuration runs one sequence.

#. If a session runs, wait for its pattern boundary. An abort does not
   wait.
#. From mission, assert ``quiesce_req`` (within 2 cycles of the grant) and
   wait for ``quiesce_ack`` within the quiesce limit of the requesting bank
   (see Quiesce).
#. Lock the owner's bank. Raise ``core_scan_enable`` and wait the D dead
   cycles of the active configuration, one cycle when D is 0. An entry
   waits at least until the fourth cycle after its request was accepted,
   because the flush decision of the locked bank takes that long to settle,
   so an entry from a held core has at least four dead cycles.
#. Flush: shift zeros into every chain for ``MAX_CHAIN_LEN + FLUSH_VERIFY``
   shifts with ``core_clock_enable`` all ones, one shift per cycle (or one
   per ``SHIFT_DIV`` cycles when the bank's slow-flush bit is set).
   ``scan_in`` is ignored and ``scan_out`` is zero.
#. Check: bit ``j`` of the check vector is the OR of ``chain_out[j]`` over
   the last ``FLUSH_VERIFY`` shifts, each taken in the cycle of its shift
   (the bit that the shift moves out). The vector is final 4 cycles after
   the last shift.
#. If any check bit is set, the transition fails: ``transition_failed`` and
   ``alarm`` are raised, the pins stay closed, the vector is reported and
   the core is held quiesced with ``core_clock_enable`` at zero
   (``core_held``) until the next transition's flush passes or ``rst_n``.
   The check is decided in cycle c, the fourth cycle after the last shift
   (``SHIFT_DIV + 3`` cycles after cycle f of the last shift of a staggered
   flush), or later while the WIR check or, at boot, the repair chain load
   or the PUF reconstruction has not ended. In cycle c + 1 the status
   shows ``transition_failed`` and ``core_held`` and ``transition_busy``
   falls. In cycle c + 2 ``alarm_o`` and ``alarm`` rise and the owner's
   bank is unlocked. The APB status word is registered once more, so an
   access whose setup phase is cycle c + 2 reads the first three changes
   and one from c + 3 on reads all five.
#. Commit: the owner's bank is copied to the active configuration and the
   bank is unlocked. The requested mode is checked again against owner,
   level and lifecycle. A mode that is not allowed ends the transition in
   mission with ``REFUSE_NOT_ALLOWED``.
#. Open: the scan pins open (compressed or full scan), or LBIST starts. To
   mission: ``core_scan_enable`` falls, ``core_clock_enable`` returns to all
   ones and ``quiesce_req`` falls.

Grant to open, from the rise of ``quiesce_req`` to the first
``scan_strobe``, is at most ``MAX_CHAIN_LEN + 200`` cycles with the full-rate
flush. No ``scan_out`` bit is non-zero and no ``scan_strobe`` is given
before the check has passed. An abort from any state (also between a launch
and a capture pulse, during the flush, or while waiting for the
acknowledge) reaches mission within ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32``
cycles. The abort bound is counted from the cycle in which the abort reaches the
system domain (for a TAP abort, the delivery of the CONFIG command). With
the slow-flush bit the flush takes ``SHIFT_DIV`` times as long, grant to
open exceeds its budget, and the abort bound becomes
``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV + 32`` cycles, and a staggered
flush (see Power-aware LBIST) adds at most ``SHIFT_DIV - 1`` cycles to
it. An abort before the acknowledge drops the request and needs no
flush. A transition that starts with the core already quiesced (held after a
failed flush, or in a session) does not wait for the acknowledge, because a
flushed core is in its reset state and its acknowledge flop reads zero
until it runs again.

Boot
~~~~

After ``rst_n`` is released the key store reads the three records, the
attempt log, the advance word, the lock word and the memory repair slots,
and its load ends when all of them are read and decoded. At the same time the
block runs a transition to mission: the core, held quiesced since reset, is
flushed and checked before ``quiesce_req`` first falls. The boot flush starts
when ``quiesce_ack`` rises or after 64 cycles, whichever comes first, so a
core that does not acknowledge is still flushed and checked. ``sys_ready``
rises when the load and the flush have finished. The boot check also waits for the boot load of
the repair chain (see Memory BIST and repair) and for the PUF decision and
its reconstruction (see PUF device key), whether the flush passed or
failed. A failed boot flush keeps the core held.

Scan patterns
-------------

A shift tick comes every ``SHIFT_DIV`` cycles while patterns run. A tick on
the pins is marked by ``scan_strobe``: in that cycle ``scan_out`` holds the
bits of the tick, and ``scan_in`` is sampled at the rising edge that ends
it. The tester keeps ``scan_in`` stable from the cycle after a strobe up to
and including the next strobe cycle. Patterns run back to back from the
open until the session ends, with no idle ticks other than the phases
below and the keystream stalls of the scrambler.

Compressed scan
~~~~~~~~~~~~~~~

A pattern has four phases.

#. Mask, M ticks. At mask tick ``t`` the bit on channel ``c`` becomes
   X-mask bit ``t x NUM_CHANNELS + c``. ``scan_out`` is zero.
#. Fill, F ticks. The ring generator was cleared at the start of the
   pattern and each fill tick steps it with the channel bits injected. The
   core does not shift. ``scan_out`` is zero.
#. Shift, L ticks. Each tick shifts every chain once with the phase
   shifter outputs of the current ring state as ``chain_in``, then steps
   the ring generator with the channel bits injected. ``scan_out`` at that
   tick is the compaction of the chain outputs present before the shift,
   that is the previous pattern's capture response.
#. Capture. ``core_scan_enable`` falls, D dead cycles pass with
   ``core_clock_enable`` zero, then each group ``g`` in turn gets a launch
   pulse and a capture pulse on consecutive cycles, with G idle cycles
   between groups. D dead cycles follow before ``core_scan_enable`` rises.
   The pattern boundary is the end of this phase.

L, F, D and G come from the active configuration. F must be at least
``ceil(64 / NUM_CHANNELS) + 4`` and L at most ``MAX_CHAIN_LEN``. The X-mask
of a pattern applies to the unload of its own shift phase. The first
pattern unloads the flushed chains.

The chains take the channel bits one tick after the pins, because the path
from ``scan_in`` through the registered chain ports to ``scan_out`` is
longer than one tick. The first shift therefore sees the F fill ticks, and
the channel bits of the last shift tick reach no chain.

Ring generator and phase shifter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ring is 64 bits ``r[0..63]`` with characteristic polynomial
p(x) = x^64 + x^4 + x^3 + x + 1. One step is

* ``r'[0] = r[63] ^ inj(0)``
* ``r'[i] = r[i-1] ^ (p_i & r[63]) ^ inj(i)`` for i = 1 to 63,

where ``p_i`` is the coefficient of x^i and ``inj(i)`` is the bit of channel
``c`` when ``i = (64 x c) / NUM_CHANNELS`` (integer division), otherwise 0.

The phase shifter output for chain ``j`` is ``r[a] ^ r[b] ^ r[d]``. The tap
gaps come from the triples (g1, g2, g3) of positive integers with
g1 + g2 + g3 = 64, g1 < g2, g1 < g3 and g2 != g3, listed with g1 rising in
the outer loop and g2 rising in the inner loop. Chain ``j`` takes triple
``j`` of that list (counting from 0), with ``a = (35 x j) mod 64``,
``b = (a + g1) mod 64`` and ``d = (a + g1 + g2) mod 64``. The list has 620
entries, enough for 512 chains.

No two chains have tap sets that are rotations of each other. The ring
moves most bits one place per step, so a chain whose taps were those of
another moved by one place would repeat it one tick later, and the cells of
the two chains in adjacent ticks would form a single equation. The base
multiplier 35 makes the first 64 outputs linearly independent, so the ring
state can be read from one tick in every configuration.

Compactor
~~~~~~~~~

Scan-out channel ``c`` is the XOR of ``chain_out[j] & ~mask[j]`` over every
chain ``j`` with ``j mod NUM_CHANNELS = c``.

Full scan
~~~~~~~~~

The chains are stitched into ``NUM_CHANNELS`` long chains: ``scan_in[c]``
feeds chain ``c``, chain ``c + k x NUM_CHANNELS`` feeds chain
``c + (k+1) x NUM_CHANNELS``, and the last chain of each stitch drives
``scan_out[c]``. A pattern is ``M x L`` shift ticks followed by the capture
phase above. Every tick shifts every chain once. The decompressor, X-mask
and compactor are bypassed.

As in compressed scan, the bit of ``scan_in[c]`` sampled at a tick enters
chain ``c`` at the next tick. It waits in a pipeline flop that is zero when
the pins open and keeps its bit through the capture phase, so the last bit
of a pattern enters chain ``c`` at the first tick of the next pattern.

With D below 2, the first tick of a full-scan pattern comes 3 cycles after
the last capture pulse of the previous one rather than right after the
capture phase, so that the captured bits reach the ``chain_out`` register
before they are unloaded.

Scrambling
~~~~~~~~~~

The scrambler XORs every pin bit with keystream, in both directions, in
compressed and in full scan. The keystream is AES-128-CTR under the session
key of the TAP grant. Counter block ``n`` of stream ``s`` is byte 0 = ``s``,
bytes 1 to 7 zero, bytes 8 to 15 the 64-bit counter ``n`` big-endian.
Keystream bit ``i`` of a stream is bit ``127 - (i mod 128)`` of block
``i / 128`` read as a big-endian integer.

Stream 0 gives ``2 x NUM_CHANNELS`` bits per strobed tick: bit
``2 x NUM_CHANNELS x t + c`` is XORed into ``scan_in[c]`` and bit
``2 x NUM_CHANNELS x t + NUM_CHANNELS + c`` into ``scan_out[c]``, where
``t`` counts the strobed ticks under the key. Mask and fill ticks are
scrambled on ``scan_in`` like shift ticks. Their output half is consumed
and ``scan_out`` stays zero. In full scan every tick is scrambled in both
directions.

Stream 1 gives ``B = (NUM_CHAINS / 2) x log2(NUM_CHAINS)`` bits per
compressed-scan pattern to the butterfly, which permutes the phase shifter
outputs on their way to ``chain_in``. Stage ``s`` swaps chain inputs ``i``
and ``i + 2^s`` for the ``k``-th index ``i`` with bit ``s`` clear (in
increasing order) when bit ``p x B + s x NUM_CHAINS / 2 + k`` is set, where
``p`` counts the compressed-scan patterns started under the key before this
one. Stage 0 is applied first. Full-scan and LBIST patterns use no stream 1
bits, and in full scan the butterfly is bypassed.

The key is taken from the authenticator when the flush of a TAP-owned
transition into a session starts, and its counters and the first pattern's
butterfly control are filled during that flush, so a session opens without
waiting for keystream. The keystream of a grant is one continuous stream.
``t`` and ``p`` start at zero at the first commit under the grant and
continue across every later transition of the same grant (apply of new
settings, a move to LBIST and back, a failed flush). Every keystream block
is produced at most once under a key. When the grant ends and the pins have
closed (abort, TAP reset, new challenge, lifecycle change, idle expiry,
lock), and on ``rst_n``, the key, both counters, the FIFO and the butterfly
control are cleared. A CPU-owned transition takes no key.

A tick is withheld while the keystream cannot cover it: no strobe, no chain
shift and no ring step, and ``scan_out`` stays zero. The first tick of a
compressed-scan pattern is also withheld until the butterfly control of
that pattern is complete. A tester sees only a longer gap between strobes.
No ``scan_out`` bit ever leaves without its keystream bit.

The keystream unit shares the AES engine with the CMAC sequencer, which is
served first. When the keystream is cleared while one of its blocks is in
the engine, that block is discarded when it returns, and no block under a
new key is requested before it has returned. The AES engine clears its round
key and state after each block, and the CMAC sequencer clears its subkeys
and tag after each response, so no key material stays in flops between
uses.

LBIST
~~~~~

An LBIST session opens like a scan session (TAP grant of level 1 or more
with mode LBIST in the TAP bank, or a CPU run), but the scan pins stay
closed. The run uses the active configuration: S seeds in use, seed ``i``,
pattern count ``n(i)``, signature ``i``, the static LBIST mask, and L, D and
G. The PRPG is the 64-bit ring generator without injection, and the chain
inputs are the phase shifter outputs of its state (the taps of the
decompressor).

For each seed ``i`` from 0 to S - 1, in order:

#. The PRPG is loaded with seed ``i`` and the MISR is cleared.
#. ``n(i)`` patterns run. A pattern is L shift ticks at the shift rate and
   then the capture phase of compressed scan (D dead cycles, a launch and a
   capture pulse for each group with G idle cycles between groups, D dead
   cycles). At each tick every chain shifts once with the phase shifter
   outputs of the current PRPG state as ``chain_in``, the bits shifted out
   are folded into the MISR, and the PRPG then steps once.
#. Unload: L more shift ticks with ``chain_in`` zero, folded into the MISR,
   with no capture. The PRPG does not step.
#. The MISR is compared with signature ``i``. A mismatch marks seed ``i``
   failed.

A fold takes the bits present on ``chain_out`` before the shift, masked by
the static LBIST mask (a set bit removes its chain) and by the chains of the
cores left out of the seed (see Power-aware LBIST). MISR bit ``m`` takes the
XOR of every unmasked chain ``j`` with ``j mod 64 = m``, added to one step
of p(x) without injection:
``misr' = (misr << 1) ^ (p & {64{misr[63]}}) ^ fold``. Because every seed
ends with an unload of zeros, each seed's signature depends on its own seed
and count only, provided L is at least the length of the longest core
chain.

After the last seed the run is done. ``lbist_pass`` is set when no seed
failed, and ``lbist_first_fail`` holds the lowest failed seed. Every seed
runs also after a failure. The block then leaves LBIST through the exit
transition on its own (flush, check, release), and the results stay in
STATUS and RESULT until the next run starts or ``rst_n``. A TAP grant stays
live after the run, so the tester can apply again. An abort, a grant expiry
or a new challenge stops a run (the abort at once, the challenge at its
next pattern boundary), leaves ``lbist_done`` clear and returns to mission
through the flush.

Configuration banks
-------------------

The TAP bank (written by CONFIG) and the CPU bank (written over APB) share
one word map. The active configuration is loaded only at a commit and only
from the owner's bank. The owner's bank is locked from acceptance of the
transition request until commit or abort; writes are refused in that time.
The CPU bank is locked already from the COMMAND write that starts a run, and
stays locked until the commit, or until the run is refused or aborted before
it. STATUS shows this lock in ``cpu_bank_locked``.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - reset
   * - 0x00 MODE
     - 2:0 mode, 3 slow flush, 4 stagger
     - requested mode for TAP grants and apply
     - 0
   * - 0x01 SCAN
     - 12:0 chain length L, 23:16 fill F
     -
     - L = ``MAX_CHAIN_LEN``, F = 12
   * - 0x02 TIMING
     - 3:0 dead cycles D, 11:8 group gap G, 23:16 quiesce limit
     -
     - D = 4, G = 2, limit 64
   * - 0x03 LBIST
     - 4:0 seeds in use S (1 to 16)
     -
     - 1
   * - 0x04 MBIST, 0x08 to 0x0F
     - memory BIST settings and programmed elements
     - see Memory BIST and repair
     - 0
   * - 0x05 WRAPPER
     - bits ``3k + 2`` to ``3k``, instruction code of core ``k``
     - see Core wrappers
     - WP_INTEST for every core
   * - 0x06 WEIGHT0, 0x07 WEIGHT1
     - 8-bit weight of each core
     - see Power-aware LBIST
     - 0
   * - 0x10 + 2i, 0x11 + 2i
     - seed ``i``, low and high word
     -
     - 0
   * - 0x30 + i
     - 20:0 pattern count of seed ``i``, 31:24 skip mask
     - skip mask: see Power-aware LBIST
     - 0
   * - 0x40 + 2i, 0x41 + 2i
     - expected signature ``i``, low and high word
     -
     - 0
   * - 0x60 + w
     - static LBIST mask, chains ``32w`` to ``32w + 31``
     -
     - 0
   * - 0x70 SLOTS, 0x71 BUDGET
     - edge slot of each core, budget
     - see Power-aware LBIST
     - ``k mod SHIFT_DIV``, 0x7FF
   * - 0xC0 to 0xC3, 0xD0 to 0xDF (read only)
     - memory BIST results, repair status and fail log
     - see Memory BIST and repair
     - 0
   * - 0xC4 (read only)
     - PUF status word
     - see PUF device key
     - 0
   * - 0xC5 (read only)
     - wrapper status word
     - see Core wrappers
     - bit 18 set
   * - 0xC6 (read only)
     - LBIST cores word
     - see Power-aware LBIST
     - 0
   * - 0xE0 + w (read only)
     - check vector of the last flush, chains ``32w`` to ``32w + 31``
     -
     - 0

Fields beyond the configuration sizes read as zero. A read of an address
outside the map returns zero.

A commit into LBIST checks the seed table of the bank it copies. S outside
1 to 16, a total of ``n(0)`` to ``n(S - 1)`` of zero or above 2^20, or an
all-zero seed among the first S is refused: the transition ends in mission,
``lbist_config_error`` is set, and the TAP sees ``REFUSE_NOT_ALLOWED``
(the CPU sees the error interrupt). A single count of zero is allowed and
runs only the unload and compare of its seed.

APB register map
----------------

An access takes two cycles, setup and access, with ``pready`` high in the
access phase. The only wait states come after ``rst_n``: while the logic
behind the port is in reset (``rst_n`` low and the two cycles of its release
synchronizer) ``pready`` stays low, and an access that is waiting completes
once the reset has ended. The block decodes an access, and decides whether
it is refused, in its setup cycle (for an access left waiting by a reset, in
the first cycle after the reset). A write acts at the end of that cycle, so
its effect is seen from its access phase on, except that a write to the CPU
bank lands one cycle later, at the end of its access phase. The effects of a
write are therefore in place when the next access is decoded.

``pslverr`` is raised, a write has no effect and a read returns zero, for a
non-secure access (``pprot[1]`` = 1), an unmapped address, a write to a
read-only register or word, a write to the CPU bank while it is locked, and
a refused lifecycle advance. An address that is not a multiple of four is
unmapped. ``pstrb`` is honoured on every writable register and bank word: a
byte whose strobe is low keeps its value, and a write with ``pstrb`` zero
changes nothing and is no error. The fields of COMMAND, IRQ_STATUS,
IRQ_ENABLE and LC_ADVANCE all sit in byte 0, so a write to one of them with
``pstrb[0]`` low does nothing and is no error. Reads of the write-only
registers return zero without an error.

ID holds the part name "BFS" in ASCII in bits 31:8 and the release in bits
7:0, the major number in bits 7:4 and the minor number in bits 3:0, so
release 1.4 reads 0x4246_5314.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - content
   * - 0x000
     - ID
     - RO
     - 0x4246_5314
   * - 0x004
     - STATUS_LO
     - RO
     - status word bits 31:0
   * - 0x008
     - STATUS_HI
     - RO
     - status word bits 63:32
   * - 0x00C
     - COMMAND
     - WO
     - bit 0 run (start in-field LBIST), bit 1 abort
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - bit 0 done, bit 1 error, bit 2 alarm, bit 3 abort done
   * - 0x014
     - IRQ_ENABLE
     - RW
     - same bits, reset 0
   * - 0x018
     - RESULT
     - RO
     - bit 0 done, bit 1 pass, bit 2 running, bit 3 config error, 7:4 first
       failing seed, 10:8 ``run_refusal``, 11 ``lbist_budget_error``, 23:16
       ``lbist_fail_cores``
   * - 0x01C
     - LC_ADVANCE
     - WO
     - bits 1:0 lifecycle code ``n``, programs advance bit ``n - 1``
   * - 0x020
     - FAULT
     - RO
     - bit 0 key store, 1 OTP, 2 entropy, 3 flush check, 4 quiesce timeout,
       5 repair fault, 6 PUF fault, 7 wrapper load or WIR check failed
   * - 0x024
     - PUF_STATUS
     - RO
     - PUF status word (see PUF device key)
   * - 0x028
     - WRAPPER_STATUS
     - RO
     - wrapper status word (see Core wrappers)
   * - 0x400 to 0x7BC
     - CPU bank
     - RW, check vector RO
     - configuration word map, word ``w`` at ``0x400 + 4w``

Over APB the status word is the system side's own: bit 0 is ``sys_ready``
of the system domain, ``overrun`` (kept by the TCK side) reads zero, and
``refusal`` is the system side's value. RESULT shows the same LBIST fields
as STATUS, for a run of either owner. Its ``run_refusal`` field belongs to
the runs of the CPU alone (see In-field LBIST), and neither STATUS nor a
CONFIG read-back of the TAP shows it. FAULT bit 0 is set when the boot load
of the key store ended in an error (an uncorrectable record or an OTP error
on a load read). Bit 1 is set by any OTP error, also one after boot, and by
an attempt slot that does not read back. STATUS shows both in
``keystore_error`` as well. Bits 2 to 4 follow
``entropy_alarm``, ``check_failed_chains`` and ``quiesce_timeout``. In the bank window only the words of the configuration
word map are mapped (0x00 to 0x07, 0x08 to 0x0F, the seed, count,
signature and mask words of the configuration sizes, SLOTS and BUDGET, the
memory BIST result words, the PUF status word, the wrapper status word, the
LBIST cores word and the check vector words), and the result, status and check vector words are read only. Bit 5 of FAULT follows
``repair_fault`` and bit 6 ``puf_fault``.

Interrupt
~~~~~~~~~

``irq_o`` is the OR of the IRQ_STATUS bits enabled in IRQ_ENABLE, from a
flop that changes together with them. A status
bit is set by its event and cleared only by writing one to it (or
``rst_n``), and an event in the cycle of the clearing write wins. A status
bit set because a run command found an earlier run or abort of the CPU still
in progress reads back from the access that follows the COMMAND write.

A run refused when it asks for the resource (owned by the TAP, a transition
running or waiting to start, the system not ready, a TAP challenge pending,
or the authenticator drawing a nonce, requesting its CMACs, checking a
RESPONSE or programming the permanent lock) sets the error bit in cycle
``n + 3``, where ``n`` is the access phase of its COMMAND write, and
``irq_o`` is high from that cycle on when the bit is enabled. An access whose setup
phase is cycle ``n + 3`` or later reads the bit, so back-to-back accesses
see it from the second access after the COMMAND write on. When the TAP owns
the resource, STATUS read by such an access shows owner 1 (TAP) for as long
as the TAP keeps it. A COMMAND abort in the access that follows the run
cancels the error with the run.

.. list-table::
   :header-rows: 1

   * - bit
     - event
   * - 0 done
     - a scheduler run has ended in mission after its exit flush passed,
       and the resource is free again
   * - 1 error
     - a run was refused (resource owned, transition running, system not
       ready, a run or abort of the CPU still in progress, seed table or
       MBIST words refused at commit, quiesce timeout) or a flush check of
       its entry or exit failed; for a run that was accepted, the bit is
       set once the resource is free again
   * - 2 alarm
     - ``alarm_o`` rose
   * - 3 abort done
     - an APB abort has reached mission, or found nothing to abort

In-field LBIST
~~~~~~~~~~~~~~

Writing COMMAND with bit 0 set starts a run from the CPU bank. The
scheduler asks for the test resource, and the run proceeds only when no
side owns it and the system is ready, and when no transition runs or waits
to start, no TAP challenge is pending (accepted, with its nonce not yet
issued) and the authenticator is idle. Otherwise it is refused with the
error interrupt. The authenticator is busy while it draws a nonce, while it
requests the CMACs of a new nonce, while it checks a RESPONSE (waiting for
the CMACs included) and while it programs the permanent lock. The CMAC
requests end when the CMAC sequencer takes the second of them. With the
sequencer idle at the issue, the authenticator is busy for 67 cycles after
the cycle in which the last entropy word of the nonce is taken (measured by
``make unit-auth``). A live nonce that waits for its RESPONSE does not
refuse a run. Once accepted the CPU owns the resource: the core is
quiesced, the chains are flushed and checked, the CPU bank is committed,
LBIST runs, the block leaves through the exit flush and releases quiesce,
ownership returns to none, and the done interrupt is raised with the result
in RESULT. The run ends when the engine reports that it no longer runs, and
a memory BIST run when the engine reports that it is done.
The CPU bank's MODE word must select LBIST, MBIST or enrollment (a memory
BIST run or an enrollment then takes the place of LBIST), otherwise the
commit refuses the
run (error interrupt) and the block returns to mission. The core is never
reset. CPU LBIST is open in every lifecycle state and also while the TAP is
locked. A run command while an earlier run or abort of the CPU is still in
progress is refused with the error interrupt and changes nothing else but
``run_refusal``. The earlier run or abort is in progress up to and
including the cycle before its done, error or abort-done bit shows in
IRQ_STATUS, so a run command whose access phase falls in that cycle is
refused (code 6), and the done interrupt of the earlier run and the error
interrupt of the command are raised together. A run command whose access
phase is the cycle in which the bit shows is taken as a new run.

A failure at any step ends the run with the error interrupt and leaves the
block in mission, or with the core held after a failed flush
(``core_held``). The resource returns to none in both cases.

The reason of a refused run is kept in ``run_refusal`` (RESULT bits 10:8,
reset value 0) with the codes of the mode controller. The scheduler writes
the field in every cycle in which it sets the error bit, so an access that
reads the error bit set also reads the new code:

* A run refused when it asks for the resource writes the code that the
  mode controller gives (1, 3 or 6 in the table below).
* A run command that finds an earlier run or abort of the CPU in progress
  writes 6, also when a refusal of the earlier run arrives in the same
  cycle.
* A run that was accepted and then failed writes 0.

The field is cleared to 0 when the mode controller accepts a run. Nothing
else changes it. Writing one to the error bit, an abort, the end of a run
and a run whose refusal is cancelled by an abort in the next access leave
it as it is.

.. list-table::
   :header-rows: 1

   * - ``run_refusal``
     - name
     - the run was refused because
   * - 0
     - ``REFUSE_NONE``
     - no run was refused since the last accepted run or ``rst_n``, or the
       last error came from an accepted run
   * - 1
     - ``REFUSE_LOCKED``
     - the system was not ready (boot load or boot flush)
   * - 3
     - ``REFUSE_OWNED``
     - the TAP owned the resource, or a TAP grant, CHALLENGE or RESPONSE was
       taken in the cycle of the request
   * - 6
     - ``REFUSE_BUSY``
     - a transition was running or waiting to start, an abort was pending, a
       TAP challenge was pending, the authenticator was drawing a nonce,
       requesting its CMACs, checking a RESPONSE or programming the
       permanent lock, or an earlier run or abort of the CPU was in progress

Codes 2, 4, 5 and 7 are never written to ``run_refusal``.

Writing COMMAND with bit 1 set aborts the session of either owner at once
(an abort in the same write as a run wins, and the run is not started). The
block reaches mission within the abort bound, and the abort-done interrupt
is raised then. An aborted run raises no done or error interrupt. A second
abort while the first is still running is ignored.

Lifecycle advance
~~~~~~~~~~~~~~~~~

Writing LC_ADVANCE with code ``n`` (1 personalized, 2 field, 3 returned)
programs bit ``n - 1`` of the OTP advance word through the OTP port. The
write completes at once and the lifecycle changes when the program
completes. A code of zero, a code not above the current effective
lifecycle, a write while ``sys_ready`` is 0, and a write while an earlier
advance is still programming are refused with ``pslverr``. An advance is
programming from its write until its response has returned and STATUS
shows the new lifecycle, or until its response returns with an OTP error.
A lifecycle change ends a live TAP grant and kills the live nonce.

Memory BIST and repair
----------------------

The block tests the secure element's SRAMs at speed, finds the rows to
replace, repairs them for the rest of the power cycle and, on request,
records the repair in OTP so that every later boot applies it before the
core runs. Memory BIST is mode 5 of the mode machine. It is owned, entered,
aborted and left like LBIST: quiesce, entry flush and check, commit, run,
exit flush and release.

Each SRAM has a collar, ``bfs_mbist_collar``, that the integrator places
beside the memory, outside ``bfs_top``. The collar is one 2:1 multiplexer
on the memory inputs in mission. ``bfs_top`` reaches the collars over a
narrow bus on ``clk``: one broadcast command, one return per memory and a
serial repair chain. ``MBIST_BUS_STAGES`` register stages
(``bfs_mbist_stage``) sit on the bus in each direction, placed by the
integrator along the route.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - default
     - range tested
     - meaning
   * - ``NUM_MEMS``
     - 4
     - 1 to 8
     - memories with a collar
   * - ``SPARE_ROWS``
     - 2
     - 1 or 2
     - spare rows of every memory
   * - ``MBIST_BUS_STAGES``
     - 1
     - 0 to 2
     - register stages on the bus in each direction
   * - ``MEM_ADDR_BITS[m]``
     - 12, 10, 8, 11 for memories 0 to 3
     - 6 to 16
     - log2 of the words of memory ``m``, equal to the ``DEPTH`` of its
       collar

``NUM_MEMS x SPARE_ROWS`` is at most 16. Each collar has its own ``DEPTH``
(a power of two, 64 to 65,536 words), ``WIDTH`` (8 to 64 bits) and
``COL_MUX`` (4 or 8 words per physical row). Word address ``a`` lies in
physical row ``a / COL_MUX`` (at most 14 bits) and word column
``a mod COL_MUX``. Bit ``b`` of that word lies in physical column
``b x COL_MUX + a mod COL_MUX``.

Integration rules
~~~~~~~~~~~~~~~~~

Collars and memories run on ``clk`` and are reset by the system reset
``rst_n``. A collar's live repair register, its repair chain stage, its
analysis table and its test select are not on the core's scan chains and are
reset only by ``rst_n``, because every flush shifts zeros through the chains
and zero means no repair. Collar ``m`` takes bit ``m`` of the command's
``select`` and ``step_mask`` fields. The chain runs from the command's
``chain_si`` into collar 0, from each collar's ``chain_o`` to the next
collar's ``chain_i``, and from the last collar's ``chain_o`` back to
``mbist_chain_ret``. The memory applies the repair register: row ``r`` is
replaced by spare ``k`` when entry ``k`` is valid, not retired and holds row
``r``.

Collars and bus stages take the same ``rst_n`` as ``bfs_top``, without a
release synchronizer of their own. ``bfs_top`` holds ``mbist_cmd`` at zero
while ``rst_n`` is low and for at least the two ``clk`` cycles of its own
release synchronizer. While the command is zero every collar flop loads its
reset value, except the status fields of the return register, which are
computed again in every cycle (``spare_free`` rises once the analysis table
has left reset) and which the engine reads only after a run. A collar flop
that leaves reset one edge early or late, or misses its recovery or removal
time, therefore does no harm, and the collar's constraints time no recovery
or removal from ``rst_n``. The integrator must instead deliver the release
of ``rst_n`` to every collar and bus stage no later than one ``clk`` period
(2,222 ps) after it reaches the ``rst_n`` pin of ``bfs_top``.

Every signal of the bus and of the repair chain leaves a flop and is taken
by a flop in the next cycle, with the bus stages as further flops along the
route. The constraint files of ``bfs_top`` and of the collar split that
cycle at the block ports as follows, at the 2,222 ps clock.

.. list-table::
   :header-rows: 1

   * - path
     - leaves its block by
     - wire
     - arrives by
   * - ``mbist_cmd`` to ``cmd_i``
     - 600 ps
     - 200 ps
     - 800 ps
   * - ``ret_o`` to ``mbist_ret``, last ``chain_o`` to ``mbist_chain_ret``
     - 600 ps
     - 200 ps
     - 800 ps
   * - ``chain_o`` to the next collar's ``chain_i``
     - 600 ps
     - 1,200 ps
     - 1,800 ps

Each signal also leaves no earlier than 50 ps after the clock edge, and the
receiving block takes it as arriving no earlier. With bus stages, the last
command stage and the last return stage must meet the arrival times of the
table at the collar and at ``bfs_top``, and the stages split the rest of the
route into segments of one cycle. With ``MBIST_BUS_STAGES`` = 0 the command
runs from the command register of ``bfs_top`` through the collar's range
compare and multiplexer to the memory's setup in one cycle, and a fail runs
from the collar's return flop to the engine in one cycle, so every collar
must then be placed beside the ``mbist`` ports of ``bfs_top``, within 200 ps
of wire. A chain input feeds only the collar's chain stage, so the wire
between collars that follow each other on the chain may take up to 1,200 ps
whatever the number of stages.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - description
   * - ``mbist_cmd``
     - out
     - ``mbist_cmd_t``
     - 0
     - broadcast command, from a flop
   * - ``mbist_ret``
     - in
     - ``NUM_MEMS`` x ``mbist_ret_t``
     -
     - return of memory ``m`` in element ``m``, after the return stages
   * - ``mbist_chain_ret``
     - in
     - 1
     -
     - serial output of the last collar, after the return stages

Command fields (``mbist_cmd_t``):

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``select[8]``
     - test select of each memory, a level; the collar registers it
   * - ``op``
     - 0 none, 1 write, 2 read and compare
   * - ``addr[16]``
     - word address; a collar ignores an address at or above its ``DEPTH``
   * - ``background``, ``invert``
     - data of a write and expected data of a read (backgrounds below)
   * - ``run``
     - 0 plain, 1 analysis, 2 verify: how the analysis table takes a fail
       of this read
   * - ``step``, ``step_mask[8]``
     - repair step for the memories in the mask: 1 load, 2 apply, 3 commit,
       4 revert, other codes no step
   * - ``chain_capture``, ``chain_shift``, ``chain_update``, ``chain_si``
     - repair chain strobes and serial input

Return fields (``mbist_ret_t``), each from a flop of the collar:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``fail``
     - the read issued ``mbist_fail_latency`` cycles earlier differed from
       its expected data (a one-cycle pulse)
   * - ``bit_index[6]``, ``multi``
     - lowest differing bit, and more than one bit differs
   * - ``unrepairable``
     - since the last load, a fail found no free spare
   * - ``spare_free``
     - an entry of the analysis table is free
   * - ``pending``
     - an entry is new
   * - ``verify_failed``
     - a verify read failed since the last load or apply

A command that leaves ``mbist_cmd`` in cycle ``t`` reaches the collars in
cycle ``t + S`` (S = ``MBIST_BUS_STAGES``), where a read or write drives the
memory inputs directly. Read data returns one cycle later, the collar
compares and registers it, and the fail reaches ``mbist_ret`` in cycle
``t + 2S + 2`` (``mbist_fail_latency``). A read or write reaches the memory
only while the collar's registered test select is high, that is when the
command of the previous cycle selected it. ``bit_index`` and ``multi`` are
zero while ``fail`` is low. A step, a chain strobe and an
analysis table update take effect at the clock edge that ends the cycle in
which they reach the collar, and the status fields of ``mbist_ret`` reflect
every read and step issued up to cycle ``t`` from cycle ``t + 2S + 6``
(``mbist_settle_latency``) on. The bit shifted out of the last collar by the
chain strobe issued in cycle ``t`` is on ``mbist_chain_ret`` in cycle
``t + 2S``. While ``rst_n`` is low ``mbist_cmd`` is zero.

Backgrounds and operations
~~~~~~~~~~~~~~~~~~~~~~~~~~

For the bit in physical row ``r`` and physical column ``c``:

.. list-table::
   :header-rows: 1

   * - code
     - background
     - bit value
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - ``(r + c) mod 2``
   * - 2
     - row stripe
     - ``r mod 2``
   * - 3
     - column stripe
     - ``c mod 2``

A march operation is w0, w1, r0 or r1. w0 writes the background and w1 its
complement (``invert`` = 1). r0 and r1 read and compare with the background
or its complement.

Algorithms
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - algorithm
     - elements (u up, d down)
   * - 0
     - MATS+ (5N)
     - u(w0); u(r0,w1); d(r1,w0)
   * - 1
     - March C- (10N)
     - u(w0); u(r0,w1); u(r1,w0); d(r0,w1); d(r1,w0); u(r0)
   * - 2
     - March SS (22N)
     - u(w0); u(r0,r0,w0,r0,w1); u(r1,r1,w1,r1,w0); d(r0,r0,w0,r0,w1);
       d(r1,r1,w1,r1,w0); u(r0)
   * - 3
     - programmed
     - elements 0 to count - 1 of the table in the configuration bank

A run executes the algorithm once for each background set in the
background mask, in code order. An element visits every address of the
range once, ascending (up) or descending (down), and issues its operations
on each address in order, one per cycle, to every selected memory in the
same cycle. The range is 0 to ``2^A - 1``, where A is the largest
``MEM_ADDR_BITS`` of the selected memories. At most 2 idle cycles separate
two elements, and two backgrounds. March C- over a 4,096-word memory with
one background takes at most ``10 x 4,096 + 64`` cycles from its first
command to the end of its run.

Every algorithm starts with an element that writes every address before
any read, so mission data, keys in crypto buffers among it, is overwritten
before anything is compared or logged. The fail log holds only the position
of a difference, never data.

Configuration words
~~~~~~~~~~~~~~~~~~~

Both banks gain the words below (layout ``mbist_cfg_t`` and
``mbist_element_t``).

.. list-table::
   :header-rows: 1

   * - word
     - fields
     - reset
   * - 0x04 MBIST
     - 1:0 algorithm, 7:4 background mask (bit ``k`` background ``k``),
       15:8 memory mask (bit ``m`` memory ``m``), 16 repair enable,
       17 program enable, 27:24 programmed element count (1 to 8)
     - 0
   * - 0x08 + e
     - element ``e`` of the programmed table: 2:0 operation count (1 to
       6), 3 down, bits ``5 + 2k : 4 + 2k`` operation ``k`` (0 w0, 1 w1,
       2 r0, 3 r1)
     - 0

Memory mask bits at and above ``NUM_MEMS`` read as zero. A commit into
MBIST checks the words of the bank it copies. A background mask of zero, a
memory mask of zero and, for the programmed algorithm, an element count
outside 1 to 8, an operation count outside 1 to 6 in a used element, or an
element 0 with a read among its first operation-count operations are
refused: the transition ends in mission,
``mbist_config_error`` is set, and the TAP sees ``REFUSE_NOT_ALLOWED`` (the
CPU sees the error interrupt).

Fail log and results
~~~~~~~~~~~~~~~~~~~~

The engine attributes each fail to the read issued ``mbist_fail_latency``
cycles before it, through a delay line of issued command descriptors. The
fail log keeps the first 8 fails of a session, in the order they return and,
within one cycle, in memory order. The fail count adds one for every failing
read of every memory and saturates at 0xFFFF. Log and count are cleared when
a run starts, once per session. The analysis and verify runs of the repair
loop add to the same log, and their entries carry the round and the verify
flag.

.. list-table::
   :header-rows: 1

   * - bits of a log entry (``mbist_log_t``)
     - field
   * - word 0, 15:0
     - address
   * - word 0, 18:16
     - memory
   * - word 0, 22:20
     - element
   * - word 0, 26:24
     - operation, its index within the element
   * - word 0, 27
     - invert of the operation (r1)
   * - word 0, 29:28
     - background
   * - word 1, 5:0
     - lowest failing bit
   * - word 1, 8
     - more than one bit failed
   * - word 1, 13:12
     - repair round
   * - word 1, 14
     - the read belonged to a verify run

Each selected memory ends a run with an outcome: 1 pass (no fail), 2
repaired (a repair was committed in this session), 3 fail (fails without
repair enabled, or unrepairable). Unselected memories show 0. ``mbist_pass``
is set when a run has finished and every selected memory passed or was
repaired.

The results read as configuration words, read only, over CONFIG and in the
APB bank window, and they stay until the next run starts or ``rst_n``:

.. list-table::
   :header-rows: 1

   * - word
     - content
   * - 0xC0 MBIST_RESULT
     - 0 done, 1 pass, 2 running, 3 config error, 11:8 log entries held
   * - 0xC1 MBIST_OUTCOME
     - bits ``2m + 1 : 2m`` outcome of memory ``m``
   * - 0xC2 MBIST_FAIL_COUNT
     - 15:0 fail count
   * - 0xC3 REPAIR_STATUS
     - 2:0 program status, 4 dirty, 5 programming, 6 repair fault, 7 boot
       repair loaded, 9:8 slot loaded at boot, bits ``17 + 2s : 16 + 2s``
       state of slot ``s`` (0 blank, 1 sealed, 2 torn)
   * - 0xD0 + 2e, 0xD1 + 2e
     - fail log entry ``e``, words 0 and 1, zero beyond the entries held

STATUS gains bit 51 ``mbist_running``, 52 ``mbist_done``, 53
``mbist_pass``, 54 ``mbist_config_error``, 55 ``repair_dirty``, 56
``repair_programming`` and 57 ``repair_fault``. FAULT gains bit 5, repair
fault.

Redundancy analysis
~~~~~~~~~~~~~~~~~~~

Each collar has an analysis table of ``SPARE_ROWS`` entries of a state
(free, new, committed, retired) and a row, and keeps a saved copy of its live
repair register. The steps act on the memories in ``step_mask``:

.. list-table::
   :header-rows: 1

   * - step
     - effect
   * - load
     - saved copy from the live register; each table entry from its live
       entry: valid as committed, retired as retired, otherwise free;
       ``unrepairable`` and ``verify_failed`` cleared
   * - apply
     - live register from the table: new and committed entries valid with
       their row, retired entries retired, free entries zero;
       ``verify_failed`` cleared
   * - commit
     - new entries become committed, saved copy from the live register
   * - revert
     - live register from the saved copy, and the table as by a load

A fail of a read with ``run`` = analysis in row ``r``: a new entry on ``r``
covers it; a committed entry on ``r`` has failed, so it is retired and ``r``
takes the lowest free entry; any other fail takes the lowest free entry. A
fail that finds no free entry sets ``unrepairable``. A fail of a read with
``run`` = verify sets ``verify_failed`` and retires a new or committed
entry on its row, if there is one. Retired entries never match a row and are
never reused. Apply writes a retired entry with ``valid`` clear, ``retired``
set and its row kept. Revert clears ``unrepairable`` and ``verify_failed``
as a load does.
The fail is registered before the lookup, and lookup and allocate take two
stages with a bypass, so two fails in one row on consecutive cycles take one
spare. A plain read's fail leaves the table as it is.

A step discards the table updates still in flight in the collar, those of
the reads that reached it in the three cycles before the step, because the
lookup of such a read was made against the table that the step replaces.
Their fails are still returned. The engine waits for the status to settle
before a step, so no update is lost in a session. A step reads the live
register as it was before its clock edge, and when an apply or a revert
meets a chain update, the live register takes the value of the step. A
chain update must not leave two valid entries of one collar on one row.

Repair loop
~~~~~~~~~~~

Without repair enable a session makes one plain run. With it, the engine
loads every selected memory and runs rounds. Each round is an analysis run
of the memories still in the loop, then, for each of them:

#. ``unrepairable``: revert, outcome fail.
#. Round 0 with no fail in the analysis run and no new entry: outcome
   pass, nothing changes.
#. Otherwise apply, and the memory joins the round's verify run.

After the verify run a memory without ``verify_failed`` is committed
(outcome repaired, dirty set). A memory with ``verify_failed`` takes
another round while ``spare_free`` is set and fewer than
``SPARE_ROWS + 1`` rounds have run, otherwise it is reverted (outcome
fail). One unrepairable memory does not stop the others. An abort reverts
every memory still in the loop. Each memory therefore leaves a session with
exactly its old repair or with one that passed a full verify run.

The test selects of the memory mask stay high for the whole run, so the
reads of an analysis or verify run also reach memories that have left the
loop, and the address range stays that of the memory mask. The engine
ignores the returns of those memories: their fails are neither logged nor
counted, and the next load discards what they change in an analysis table.
A memory is in the loop from its load until its commit or revert leaves the
engine, and a memory that passes in round 0 leaves it without a step. The
engine reads the status fields ``mbist_settle_latency`` cycles after the last
command of a run.

The dirty flag is set by every commit, and cleared when a record is sealed
and at ``rst_n``.

Repair chain
~~~~~~~~~~~~

Each collar has a chain stage of ``SPARE_ROWS`` entries of 16 bits
(``repair_entry_t``: 15 valid, 14 retired, 13:0 row), separate from the live
register. Capture copies live to stage, a shift moves the stage one bit
towards ``chain_o`` (``stage = {chain_i, stage[16 x SPARE_ROWS - 1:1]}``,
``chain_o = stage[0]``, entry ``k`` in bits ``16k + 15 : 16k``), and update
copies stage to live. A capture and a shift in one cycle capture. Chain
position 0 is bit 0 of the last collar's stage.
The repair controller shifts a load in from position 0 upwards, so after
``16 x NUM_MEMS x SPARE_ROWS`` shifts the bit shifted in first sits at
position 0, and it reads a capture out in the same order.

OTP repair slots
~~~~~~~~~~~~~~~~

Words 0x40 to 0x7F hold four repair slots of 16 words, slot ``s`` at
``0x40 + 16s``. A slot holds one RS(32 + 2T, 32) record in its first
``record_words`` words, with the code and byte order of the key records,
and a seal word in its last word (``0x4F + 16s``). Record data byte ``2i``
holds bits 15:8 and byte ``2i + 1`` bits 7:0 of entry ``i``, the entry of
spare ``i mod SPARE_ROWS`` of memory ``i / SPARE_ROWS``. Bytes after the
last entry are zero.

A slot is sealed when at least 24 bits of its seal word are set, blank when
all 16 words read zero, and torn otherwise. The block programs the seal as
0xFFFF_FFFF.

At boot, after the key records, the attempt log, the advance word and the
lock word, the key store reads all 64 words of the repair area, slot 0
first, and each slot's seal word before its other words, which follow in
address order. It decodes the highest sealed slot through the key record
decoder. If that record is uncorrectable, ``repair_fault`` and ``alarm`` are
raised and the next lower sealed slot is decoded. The first slot that
decodes is shifted into the chain and updated, so every live register holds
its entries as committed. Where two entries of one memory are valid, not
retired and on one row, which only a miscorrected record can hold, the
higher spare is loaded with its valid bit clear, because a chain update must
not leave such a pair. Without a sealed slot that decodes, the memories run
unrepaired. Neither case locks the TAP. An OTP error on any read keeps its
rule (TAP locked, ``keystore_error``), and the word is taken as it was
returned, as for the key records. ``quiesce_req`` first falls only after the
chain load and the boot flush have both finished, and ``sys_ready`` rises
with it.

The key store decodes every slot record as it is read, which gives the same
outcome in a load time that does not depend on how many sealed slots fail.
The outcome is given in the cycle in which its load ends, as a
one-cycle ``boot_valid`` with ``boot_entries`` and ``boot_slot``, or a
one-cycle ``boot_none``. Entries and slot then hold until ``rst_n``, with
zero entries after ``boot_none``, and ``repair_fault`` is a level from that
cycle on. The slot states are valid from the same cycle and then follow
every program report of the OTP controller. A program that returns without
an error adds its bits. A program whose response carries an error makes its
slot torn whatever its data, and never seals it, because the macro may have
set some of the bits before the error. The next boot classifies such a slot
by what it reads.

Programming
~~~~~~~~~~~

A session with the program enable bit programs after its run, before the
exit flush, and then ends the run. It checks in this order, when
programming starts: the effective lifecycle is returned (status refused),
the dirty flag is clear (status nothing to program), no slot is blank
(status no slot). Otherwise the repair controller captures the chain,
shifts it out without update, encodes the record with ``bfs_rs_encoder``,
and programs the record words of the lowest blank slot in order, each
followed by a read of the same word that must return the programmed value.
The seal is programmed last and read back, and the read must show at least
24 bits set. The status then becomes programmed and sealed, and the dirty
flag clears. A read-back that differs ends with status mismatch, an OTP
error with status OTP error, and an abort with status aborted. In each case
no further program is issued. A slot in which a program has set a bit, or
whose program returned an error, is no longer blank and reads as torn
unless its seal took, so the next program takes the next blank slot. The
repair controller reads and programs only words 0x40 to 0x7F. The OTP
controller never issues a request of that client outside these words. It
takes such a request once none of its requests is outstanding and answers
it with an error response, which sets neither ``otp_error`` nor a program
report. No other client programs a word of the repair area.

The repair controller offers a word's read right after its program, so at
most two of its requests are outstanding. An abort cannot withdraw a request
that is already offered, because a valid/ready request is held until it is
accepted, but no request is offered after the abort. The controller reports
the abort only when every outstanding response has returned. An abort that
arrives after the seal's program was accepted can leave the slot sealed,
and the status is still aborted with the dirty flag set. An abort in the
cycle of the program start issues nothing.

Every program start is answered by exactly one ``program_done``, in the
order of the starts. An aborted session ends at once, while the done of its
start comes only after the drain. With an OTP macro that programs a word
more slowly than the block leaves one session and runs the next, a later
session can therefore reach its program while the drain still runs. The
engine issues a program start only once the done of its previous start has
arrived, whichever session issued it, and a session whose run has ended
waits for that done as part of its program, so every done answers the
session that waits for it. The repair controller takes a start while it is
idle or while an aborted program drains. It holds a start that arrives
during a drain and serves it in the cycle after the drain's done. An abort
before then answers the held start with status aborted, and nothing is
issued for it.

.. list-table::
   :header-rows: 1

   * - program status
     - meaning
   * - 0
     - none since ``rst_n``
   * - 1
     - programmed and sealed
   * - 2
     - nothing to program (dirty clear)
   * - 3
     - no blank slot
   * - 4
     - read-back mismatch
   * - 5
     - OTP error
   * - 6
     - refused in the returned state
   * - 7
     - aborted

Modes, owners and aborts
~~~~~~~~~~~~~~~~~~~~~~~~

Mode 5 (MBIST) needs level 1 or more, or the CPU as owner, in every
lifecycle state, and is open to the CPU while the TAP is locked. The CPU
starts it with COMMAND run when the CPU bank's MODE word selects MBIST. The
TAP may program at level 1. During a run ``core_scan_enable`` is high,
``core_clock_enable`` is zero, the scan pins stay closed and the collars of
the selected memories hold their test select. The selects leave the
engine's command register, so the last one is still on ``mbist_cmd`` in the
cycle after the run ends, while the core is still quiesced and held. At
every other time every test select is low.

The pattern boundary of an MBIST session, where a challenge or a TAP exit
ends it, is the end of the current march element, or the end of the record
while one is programming or waits for a drain (see Programming). The run
then stops as on an abort. The engine ends a session at once when ``run``
falls, so the transition keeps ``run`` high while it waits for the boundary
and lowers it when the engine's boundary pulse or done arrives. Because that pulse comes from a flop, the
first command of the next element still leaves before the engine stops, and
a fail of that command is logged and counted like any other. A run ended at
an element boundary leaves ``mbist_done`` clear, while a record that
finishes programming also finishes the run. An abort stops
the engine at once: no command leaves on ``mbist_cmd`` after the fourth
cycle after the abort reaches the system domain (for an APB abort, the
access phase of the COMMAND write), no further OTP program is issued, every
memory still in the repair loop is reverted, and the return pipeline drain,
the revert and the outstanding OTP responses overlap the exit flush. The
abort bound is unchanged.

A run that finishes raises ``mbist_done`` and, for a CPU run, the done
interrupt once the block is back in mission. A run refused at commit or a
failed flush raises the error interrupt. An aborted run leaves
``mbist_done`` clear.

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - challenge during an MBIST run
     - the run ends at the end of the current element, or of the record
       being programmed, then the block returns to mission through the
       flush and the nonce is drawn
   * - APB or TAP abort during a run or a program
     - the engine stops at once, uncommitted repairs are reverted, no
       further program is issued and a slot being programmed is left torn
   * - lifecycle advance during a CPU run
     - the run continues; programming checks the lifecycle when it starts
   * - lifecycle advance during a TAP run
     - the grant ends and the run is aborted
   * - ``trst_n`` alone during a TAP run
     - the grant expires and the run is aborted
   * - ``rst_n`` alone during a run or a program
     - every collar's test select and repair register are cleared, the
       memories return to mission unrepaired until the boot chain load, and
       a slot being programmed is left torn
   * - program of a session while an aborted session's program still
       waits for its OTP responses
     - the new program waits for the drain, then programs the lowest blank
       slot
   * - repair program, lifecycle advance and attempt-log write on the OTP
       port
     - each client's requests are served in its own order, and the order
       between clients is free
   * - CPU run with MODE MBIST while the TAP owns the resource, or a TAP
       challenge while the CPU owns it
     - refused as for LBIST

Unit interfaces
~~~~~~~~~~~~~~~

``bfs_mbist #(CFG)`` is the engine::

  scan_ctrl_i                                  // mode, run and stop are read
  mbist_cfg_i, table_i[8]                      // active configuration
  table_refused_i                              // sets config_error
  boundary_o                                   // pulse at the end of each element or record
  done_o                                       // run and program finished, until run falls
  status_o                                     // mbist_status_t
  log_o[8]                                     // mbist_log_t
  cmd_o                                        // mbist_cmd_t, chain fields zero, from flops
  ret_i[NUM_MEMS]                              // mbist_ret_t from the port
  dirty_set_o                                  // pulse at a commit
  program_start_o                              // pulse, only when the previous start is answered
  program_done_i                               // pulse from the repair controller, one per start

The engine starts a session when ``scan_ctrl_i`` shows mode MBIST with
``run`` set, and ends it at once on ``stop`` or when ``run`` falls before
``done_o``. ``boundary_o`` is high in the cycle in which the last operation of
an element is on ``cmd_o``, and in the cycle after ``program_done_i``.
``done_o`` and ``program_start_o`` wait ``mbist_settle_latency`` cycles after
the last step of the repair loop, so that it has reached every collar. The
operations that leave after a boundary, before the stop arrives, belong to
the next element and do no harm. A memory whose session ends before its
outcome is decided keeps outcome 0. The algorithm, element count,
backgrounds and memory mask are taken when a run starts, but ``table_i`` is
not copied. Each element of a programmed table is read from it in the
cycles before the element starts, so ``table_i`` must hold from the start of
a run to its end, as the active copy does between commits. ``bfs_mbist``
also takes the type parameters ``ctrl_t``, ``settings_t``, ``element_t`` and
``ret_t``, with the package types as defaults.

``bfs_mbist_collar #(CFG, INDEX, DEPTH, WIDTH, COL_MUX, cmd_t, ret_t)``::

  cmd_i                                        // after the bus stages
  ret_o                                        // mbist_ret_t, from flops
  chain_i, chain_o                             // repair chain
  func_en_i, func_write_i, func_addr_i, func_wdata_i, func_rdata_o
  mem_en_o, mem_write_o, mem_addr_o, mem_wdata_o, mem_rdata_i  // read latency 1
  repair_o[SPARE_ROWS]                         // live repair register, repair_entry_t

``bfs_mbist_stage #(type data_t)`` is one register stage with
asynchronous reset to zero: ``data_i``, ``data_o``.

``bfs_repair_ctrl #(CFG, entry_t, otp_rsp_t)``::

  boot_valid_i, boot_entries_i[NUM_MEMS x SPARE_ROWS]  // decoded slot, a pulse
  boot_none_i                                  // boot found no slot that decodes
  boot_done_o                                  // chain loaded (or nothing to load), held until rst_n
  program_start_i, program_done_o              // from and to the engine, one done per start, in order
  abort_i                                      // stop at once
  lifecycle_i
  dirty_set_i
  slot_state_i[4]                              // slot_state_e from the key store
  status_o                                     // repair_status_t without boot and slot fields
  chain_capture_o, chain_shift_o, chain_update_o, chain_si_o  // from flops
  chain_ret_i                                  // mbist_chain_ret
  encode_start_o, encode_valid_o, encode_byte_o
  encode_done_i, encode_parity_i[2 x RS_T]
  otp_req_valid_o, otp_req_ready_i, otp_req_o  // client 3 of bfs_otp_ctrl
  otp_rsp_valid_i, otp_rsp_i

``bfs_top`` drives the chain fields of ``mbist_cmd`` from the controller's
flops without a further stage, so a chain strobe on these ports in cycle
``t`` reaches the collars in cycle ``t + S``, and the bit that it shifts out
is on ``chain_ret_i`` in cycle ``t + 2S``. ``boot_done_o`` rises when the
update has reached the collars, ``S + 1`` cycles after the update strobe.
``program_done_o`` pulses in the first cycle in which ``status_o`` shows the
outcome. ``program_start_i`` may be raised while the controller is idle, or
once while an aborted program drains, as Programming states.

``bfs_rs_encoder #(CFG)``::

  start_i                                      // clears the remainder, a byte with it is byte 0
  valid_i, byte_i[8]                           // data bytes 0 to 31, one per cycle
  done_o, parity_o[2 x RS_T]                   // a cycle after byte 31, [0] is record byte 32,
                                               // held until the next start

The key store adds ``slot_state_o[4]``, ``boot_valid_o``,
``boot_entries_o``, ``boot_none_o``, ``repair_fault_o`` and
``boot_slot_o``, and updates the slot states from the OTP controller's
program reports. ``bfs_otp_ctrl`` adds ``client3_`` for the repair
controller.

PUF device key
--------------

The block derives a device-unique 128-bit key from a physically unclonable
function (PUF) and never stores it. The PUF macro's bits are noisy, so a
code-offset fuzzy extractor keeps public helper data in OTP and rebuilds the
same secret at every boot with the key store's RS decoder. CMAC turns the
secret into the device key, which leaves the block only on the device key
port to the secure element's crypto engine. Enrollment, which writes the
helper data once in manufacturing, is mode 6 of the mode machine and is
entered and left like memory BIST.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - default
     - range tested
     - meaning
   * - ``PUF_REPEAT``
     - 11
     - 5 to 11, odd
     - R, copies of each code word in a PUF slot

W denotes ``record_words`` = ceil((32 + 2 x RS_T) / 4), the words of one
record (10 at the default). ``R x W + 4`` must be at most 127, which
elaboration checks, so R is at most 11 up to RS_T 6 and at most 9 at
RS_T 7 and 8.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - reset
     - description
   * - ``puf_req_valid``
     - out
     - 1
     - 0
     - PUF read request
   * - ``puf_req_ready``
     - in
     - 1
     -
     -
   * - ``puf_req_addr``
     - out
     - 7
     - 0
     - PUF word address
   * - ``puf_rsp_valid``
     - in
     - 1
     -
     - one response per request, in order
   * - ``puf_rsp_data``
     - in
     - 32
     -
     - the word as read
   * - ``device_key_o``
     - out
     - 128
     - 0
     - device key K, zero while ``device_key_valid_o`` is low
   * - ``device_key_valid_o``
     - out
     - 1
     - 0
     - K is valid (see Key port)

The PUF macro holds 128 words of 32 bits and is read only. A request moves
when ``puf_req_valid`` and ``puf_req_ready`` are both high, and each request
gets exactly one response, in request order, as a one-cycle
``puf_rsp_valid`` pulse that the block always accepts. The block keeps at
most four requests outstanding. The macro evaluates its cells at every read
(a latch or delay type, not a power-up SRAM array), so two reads of one word
in one power cycle differ by the macro's noise. It must be reset with
``rst_n``, like the OTP macro, because a response that crossed a reset of
one side alone would reach the wrong request. This is an integration rule.
While ``rst_n`` is low ``puf_req_valid`` is 0.

The testbench's PUF model gives each cell a nominal value from a seed and
flips each bit of each read independently with a probability q, with an
optional set of unstable cells that read 0 or 1 at random. Two reads then
differ in a bit with probability 2q(1 - q), so q of about 5.3% gives a 10%
bit error rate between two reads. The model answers after a latency
parameter and can withhold ``puf_req_ready``.

The PUF must deliver at least ``1 - 128 / (R x W x 32)`` bits of
min-entropy per bit (0.964 at the default), because the helper data
discloses up to ``R x W x 32 - 256`` bits about the PUF and the key needs
128 bits of the secret's 256 to stay unknown. The testbench model cannot
measure this. It is a requirement on the macro.

A fourth integration rule joins the three of the core and the collars: the
consumer of the key port loads the key only while ``device_key_valid_o`` is
high. The block's own key register, secret buffer, voter and decoder
buffers are not on the core's scan chains.

OTP word map
~~~~~~~~~~~~

The OTP holds 512 words, and ``otp_req_addr`` is 9 bits wide. Every OTP
address compare of the block uses all nine bits, the copies of the attempt
log, advance and lock words and the client windows included, so word 0x138
is not word 0x38.

.. list-table::
   :header-rows: 1

   * - word of slot ``s``
     - content
   * - 0 to ``R x W - 1``
     - helper words
   * - ``R x W`` to ``R x W + 3``
     - key check value V, bits 127:96 in the first word
   * - ``R x W + 4`` to 126
     - unused, zero
   * - 127
     - seal

Slot ``s`` (0 or 1) occupies words ``0x100 + 0x80 x s`` to
``0x17F + 0x80 x s``. A slot is sealed when at least 24 bits of its seal
word are set, blank when all 128 words read zero, and torn otherwise. The
block programs the seal as 0xFFFF_FFFF.

Fuzzy extractor
~~~~~~~~~~~~~~~

The secret s is 32 bytes. Its codeword c is the RS(32 + 2T, 32) encoding
of s with the code, byte order and word packing of the key records (see Key
records): data bytes 0 to 31 are s, byte 0 the most significant byte of
code word c[0], and the pad bytes of c[W - 1] are zero.

Each code word is held R times. Copy ``r`` of code word ``w`` sits at PUF
word and slot word ``i = r x W + w``, and the helper word is

``h[i] = c[w] XOR p[i]``

where ``p[i]`` is the PUF word ``i`` read at enrollment.

Reconstruction reads, for each code word ``w`` in order and for ``r`` = 0
to R - 1, PUF word ``i = r x W + w`` and helper word ``i`` of the slot. For
each bit it counts the copies in which ``p'[i] XOR h[i]`` is one, and bit
``b`` of the voted code word is 1 when that count is larger than R / 2. The
bytes of the voted code words go to the decoder most significant first,
without the pad bytes, exactly as a key record's bytes do. The decoder
corrects up to RS_T bytes and decides as for a key record. The corrected
data bytes are s. The number of corrected bytes is the number of error
positions found, data and parity bytes alike.

The device key and the key check value are

``K = CMAC(K0, 0x01 || "BFS PUF DEVKEY1" || s)``

``V = AES_K(0^128)``

with the all-zero key K0, the label as its 15 ASCII bytes, and s in byte
order 0 to 31, so the message is exactly three blocks. K is the CMAC tag in
its usual byte order, tag byte 0 in bits 127:120 of ``device_key_o``, and V
is stored with its byte 0 in bits 31:24 of the first V word. V is a function
of K alone and tells nothing about s beyond what K protects.

Reconstruction passes when the record is correctable and V', the key check
value computed from the reconstructed s', equals V as read from the slot.
The comparison takes the same number of cycles whatever the data. An
uncorrectable record or a V mismatch (a miscorrection beyond RS_T, or
altered helper data) fails it.

After each reconstruction or enrollment, passed or not, and on an abort, the
block clears s and s', the entropy capture, the voter's counters, the
decoder's data buffer, the encoder's parity register, K' and V' and every
CMAC and AES intermediate. Only the device key register keeps K.

Reliability
~~~~~~~~~~~

A code bit fails when more than half of its R copies differ between the
enrollment read and the boot read, a code byte fails when any of its 8 bits
fails, and a reconstruction fails when more than RS_T of the 32 + 2T code
bytes fail. With independent bits at a read-to-read bit error rate of 10%,
the probability of a failed reconstruction per boot is:

.. list-table::
   :header-rows: 1

   * - RS_T
     - R = 5
     - R = 7
     - R = 9
     - R = 11
   * - 2
     - 4.3 x 10^-1
     - 4.2 x 10^-2
     - 2.1 x 10^-3
     - 8.9 x 10^-5
   * - 3
     - 2.4 x 10^-1
     - 9.0 x 10^-3
     - 1.6 x 10^-4
     - 2.2 x 10^-6
   * - 4
     - 1.2 x 10^-1
     - 1.7 x 10^-3
     - 9.7 x 10^-6
     - 4.5 x 10^-8
   * - 5
     - 5.8 x 10^-2
     - 2.7 x 10^-4
     - 5.4 x 10^-7
     - 8.5 x 10^-10
   * - 6
     - 2.5 x 10^-2
     - 4.2 x 10^-5
     - 2.8 x 10^-8
     - 1.5 x 10^-11
   * - 7
     - 1.0 x 10^-2
     - 6.0 x 10^-6
     - 1.3 x 10^-9
     - not allowed
   * - 8
     - 4.0 x 10^-3
     - 8.1 x 10^-7
     - 6.0 x 10^-11
     - not allowed

The bound is 10^-6 per boot at a 10% read-to-read rate, at R 11 and RS_T 4
(the default). The highest read-to-read bit error rate at which each point
still meets 10^-6 is:

.. list-table::
   :header-rows: 1

   * - RS_T
     - R = 5
     - R = 7
     - R = 9
     - R = 11
   * - 2
     - 1.9%
     - 3.8%
     - 5.8%
     - 7.6%
   * - 3
     - 2.9%
     - 5.3%
     - 7.6%
     - 9.7%
   * - 4
     - 3.9%
     - 6.6%
     - 9.0%
     - 11.2%
   * - 5
     - 4.7%
     - 7.6%
     - 10.2%
     - 12.5%
   * - 6
     - 5.5%
     - 8.6%
     - 11.2%
     - 13.5%
   * - 7
     - 6.2%
     - 9.4%
     - 12.1%
     - not allowed
   * - 8
     - 6.8%
     - 10.1%
     - 12.8%
     - not allowed

Enrollment seals a slot only when its own reconstruction corrected at most
``floor(RS_T / 2)`` bytes. The check runs in the power cycle of the
enrollment, so it measures read noise at one temperature and voltage only.
A die that passes keeps at least ``RS_T - floor(RS_T / 2)`` bytes of
correction (two at the default) for drift with temperature, voltage and
ageing, which the block cannot measure. A product must characterize its
macro's bit error rate over those conditions against the second table.

Boot
~~~~

After the key records, the attempt log, the advance word, the lock word and
the repair slots, the key store reads the seal words of PUF slot 0 (0x17F)
and slot 1 (0x1FF). When its load ends, the PUF controller decides:

.. list-table::
   :header-rows: 1

   * - seals and lifecycle
     - action
     - outcome
   * - effective lifecycle returned
     - none, the key stays invalid
     - 6 returned
   * - no slot sealed
     - none
     - 1 not enrolled
   * - both slots sealed
     - none, ``puf_fault`` and ``alarm``
     - 5 two sealed
   * - exactly one slot sealed
     - reconstruction of that slot
     - 2 key loaded, 3 uncorrectable, 4 check mismatch or 7 OTP error

A reconstruction that fails (outcomes 3, 4, 5 and 7) raises ``puf_fault``
and ``alarm`` and leaves the key invalid. A failed reconstruction never
locks the TAP by itself, because the test key is not involved. An OTP error
does, by the key store's rule (``keystore_error``, TAP locked), both on a
boot read of a seal word, which is then taken as it was returned, and on a
helper or V read, which also ends the reconstruction with outcome 7.
Reconstruction uses the PUF and OTP ports together, with up to four reads
outstanding on each.

The boot ends, and ``quiesce_req`` first falls and ``sys_ready`` rises, only
when the key store's load, the repair chain load, the PUF decision with its
reconstruction and the boot flush have all finished. At OTP read latency 8
the default boot reconstructs within 1,000 cycles of the release of
``rst_n``, before the boot flush of 1,088 shifts ends, so the first fall of
``quiesce_req`` is not delayed. With a shorter flush (``MAX_CHAIN_LEN`` 64)
or at latency 23, ``quiesce_req`` waits for the reconstruction. The
outcome is held until ``rst_n``, except that an enrollment that passes sets
it to 2 and an advance to returned sets it to 6.

Key port
~~~~~~~~

``device_key_valid_o`` is high in a cycle exactly when all of the following
held in the cycle before it, and ``device_key_o`` then carries K, otherwise
zero:

* a reconstruction or an enrollment has passed since ``rst_n``
  (``puf_key_loaded``),
* the effective lifecycle is not returned,
* the mode is mission or locked,
* no transition runs (``transition_busy`` low), and
* ``quiesce_req`` is low.

Both outputs come from flops of the PUF controller, which register the AND
of these conditions, so the port follows them one cycle later. It drops in
the cycle after a transition starts and returns in the cycle after
``quiesce_req`` falls on every return to mission, also one without a flush
(a quiesce timeout, an abort before the acknowledge, a refused commit),
because nothing was shifted or captured while it was high. A transition starts at least one cycle before
``quiesce_req`` rises, so the port is zero by the cycle in which
``quiesce_req`` rises. It is zero throughout every scan, LBIST, MBIST or
enrollment session, so a consumer whose key flops sit on the core's chains
holds zero there, and the verified flush zeroes those flops before any pin
opens. A core held quiesced after a failed flush never sees the key. An
advance of the effective lifecycle to returned clears the key register and
the port in the cycle after the advance reaches the key store's copy, and
the key stays invalid until ``rst_n``.

Enrollment
~~~~~~~~~~

Enrollment is mode 6. It needs TAP level 1 or more (the TAP writes MODE 6
and applies it under its grant, or requests it in CONFIG before RESPONSE),
or the CPU as owner (COMMAND run with the CPU bank's MODE word at 6). The
commit checks only owner and level, as for memory BIST, so a CPU
enrollment is open while the TAP is locked, like a CPU LBIST run, and the
controller's own checks decide. During the session
``core_scan_enable`` is high, ``core_clock_enable`` is zero and the pins
stay closed. The session ends when the enrollment ends, passed or not, and
the block leaves through the exit flush. That end is the session's pattern
boundary, so a challenge or a TAP exit waits for it. The grant of a TAP
enrollment stays live after the session, as after a memory BIST session.
A CPU enrollment raises the done interrupt once back in mission, whatever its status, and
the error interrupt as for LBIST when its commit is refused or a flush
fails.

The controller runs these steps in order, and the first that fails ends the
enrollment with its status:

#. Checks: the effective lifecycle is manufacturing (else status refused),
   no seal program has been issued since ``rst_n`` (else seal issued), and
   no slot is sealed (else already enrolled).
#. Slot scan: it reads the 128 words of slot 0 and, if that slot is not
   blank, of slot 1, and takes the lowest blank slot. A slot already known
   torn (a program was issued to it since ``rst_n``) is not read again. No
   blank slot ends with status no slot.
#. Secret: it draws eight entropy words into its own capture buffer (never
   the nonce register), the first word in bytes 0 to 3 of s, most
   significant byte first. A word equal to the word accepted before it in
   the same draw is discarded, and words of nonce draws do not count here. Four discarded words in a row raise
   ``entropy_alarm`` and ``alarm`` and end with status entropy failure.
#. Encode: ``bfs_rs_encoder`` computes the parity of s.
#. Helper words: for ``i`` = 0 to ``R x W - 1`` it reads PUF word ``i``,
   programs ``h[i]`` into slot word ``i`` and reads that word back. A read
   back that differs from ``h[i]`` ends with status mismatch.
#. Key: it computes K and V through the CMAC sequencer and the AES engine,
   then programs and reads back the four V words.
#. Check: one reconstruction exactly as at boot, with fresh PUF reads and
   the helper and V words read back from OTP. It fails unless V' equals V
   and the decoder corrected at most ``floor(RS_T / 2)`` bytes. A failure
   ends with status unstable and leaves the slot torn.
#. Seal: the lifecycle must still be manufacturing (else status refused).
   It programs the seal word and reads it back, which must show at least 24
   bits set (else status mismatch). The slot is sealed, K is loaded and
   ``puf_key_loaded`` set, and the status is done. K reaches the port once
   the block is back in mission.

An OTP error response on any request of the enrollment ends it with status
OTP error and keeps the OTP error rule. Programs and their read-backs
overlap, with up to four OTP and four PUF requests outstanding, and every
read-back is compared in request order.

.. list-table::
   :header-rows: 1

   * - status
     - name
     - meaning
   * - 0
     - none
     - no enrollment since ``rst_n``
   * - 1
     - done
     - the slot is sealed and K loaded
   * - 2
     - already enrolled
     - a slot was sealed at the start
   * - 3
     - no slot
     - neither slot is blank
   * - 4
     - refused
     - the effective lifecycle is not manufacturing
   * - 5
     - mismatch
     - a read-back differs from what was programmed
   * - 6
     - OTP error
     - an OTP response carried an error
   * - 7
     - entropy failure
     - four repeated entropy words in a row
   * - 8
     - seal issued
     - a seal program was issued since ``rst_n``
   * - 9
     - unstable
     - the check reconstruction failed or corrected too many bytes
   * - 10
     - aborted
     - the session was aborted

Slot states follow every program that was issued, whatever its response. A
slot to which a program was issued is torn, and one whose seal program
returned without an error and read back with 24 bits or more is sealed.
Once a seal program has been issued, enrollment is refused with status seal
issued until ``rst_n``. The next enrollment after a torn slot takes the
other slot, and a die with both slots torn cannot enroll. Enrollment takes
at most 8,000 cycles from the commit of mode 6 to its end with the OTP
model's 32-cycle programs and read latency 8.

An abort (APB, TAP, grant expiry, TAP reset) stops the enrollment at once.
It reaches the PUF controller within 8 cycles of the cycle in which it
reaches the system domain (for an APB abort, the access phase of the
COMMAND write), and no PUF or OTP request is first offered after that
cycle. At the block's OTP port a request that the controller offered in
time can appear later, by the cycles in which the port held off an earlier
request with ``otp_req_ready`` low, because the OTP controller keeps it
behind that request. A request already offered stays offered until it is accepted, as
valid/ready requires, and an accepted program counts as issued. The
outstanding responses drain during the exit flush, the status is aborted,
and every secret buffer is cleared. The slot shows sealed only when the
seal's read-back was offered before the abort reached the controller and
returns with 24 bits or more set. Otherwise it shows torn, also when the
seal program was accepted before the abort, because its read-back is then
never offered. The macro may hold such a slot sealed, which the next boot
reads, while enrollment stays refused with status seal issued until
``rst_n``. An abort that reaches the block
before the commit of mode 6 (in the quiesce wait or the entry flush) leaves
the enrollment status as it was, because no enrollment started. The abort
bound is unchanged. A reset by ``rst_n`` alone leaves the slot as the OTP
macro holds it.

OTP client
~~~~~~~~~~

The PUF controller is the OTP controller's fifth client (``client4_``). The
OTP controller accepts its requests only inside words 0x100 to 0x1FF, and
its programs only while an enrollment session runs. It takes any other
request of that client once none of that client's requests is outstanding
and answers it with an error response, which sets neither ``otp_error`` nor
a program report. No other client programs a word of the PUF area. The key
store's boot load reads the two seal words through its own client.

Status and registers
~~~~~~~~~~~~~~~~~~~~

STATUS gains bit 58 ``puf_fault`` (a boot reconstruction failed), 59
``puf_key_loaded`` (a reconstruction or enrollment has passed and the key
register holds K, cleared with the register by an advance to returned)
and 60 ``puf_enrolling`` (an enrollment session runs).
FAULT gains bit 6, PUF fault. The PUF status word is read at APB address
0x024 (PUF_STATUS, read only) and as configuration word 0xC4 over CONFIG
and in the APB bank window (read only, no grant needed):

.. list-table::
   :header-rows: 1

   * - bits (``puf_status_t``)
     - field
   * - 2:0
     - outcome: 0 pending, 1 not enrolled, 2 key loaded, 3 uncorrectable,
       4 check mismatch, 5 two sealed, 6 returned, 7 OTP error
   * - 3
     - fault, as ``puf_fault``
   * - 7:4
     - enrollment status
   * - 9:8, 11:10
     - state of slot 0 and slot 1: 0 blank or not yet scanned, 1 sealed,
       2 torn
   * - 12
     - enrolling
   * - 13
     - a seal program was issued since ``rst_n``
   * - 19:16
     - bytes corrected by the last reconstruction that the decoder found
       correctable, at boot or in an enrollment's check
   * - 20
     - ``device_key_valid_o``

At boot a slot whose seal is not set reads 0 until an enrollment's scan or
an issued program shows it torn. No register shows K, s, V or helper data.

Modes, owners and aborts
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - challenge during an enrollment
     - the enrollment runs to its end, then the block returns to mission
       through the flush and the nonce is drawn
   * - APB or TAP abort, grant expiry or ``trst_n`` during an enrollment
     - the enrollment stops at once with status aborted, see Enrollment
   * - lifecycle advance during a CPU enrollment
     - the enrollment continues and the seal step refuses it unless the
       lifecycle is still manufacturing
   * - lifecycle advance during a TAP enrollment
     - the grant ends and the enrollment is aborted
   * - ``rst_n`` alone during a reconstruction or an enrollment
     - everything restarts with the boot, and a slot being programmed is
       left as the OTP macro holds it (torn, unless its seal took)
   * - enrollment and repair record program
     - never together, because each runs in its own session; the RS
       encoder is shared and an assertion checks that the two never use it
       at once
   * - enrollment's CMAC request and an authenticator request
     - the authenticator's is served first; they cannot meet at the top
       level, because a challenge waits for the enrollment's end and a CPU
       run is refused while the authenticator works
   * - enrollment's entropy draw and a nonce draw
     - never together for the same reason; ``entropy_ready`` is the OR of
       the two readies and an assertion checks that they are never both
       high
   * - PUF client requests and other OTP clients
     - each client's requests are served in its own order, and the order
       between clients is free

Unit interfaces
~~~~~~~~~~~~~~~

``bfs_puf_ctrl #(CFG)`` holds the boot reconstruction, the enrollment
sequence, the PUF port master, the OTP client of the PUF area, the slot
states, the key register and the key port. Its secret draw is the unit
``bfs_entropy_draw``, which the authenticator also instances for the nonce,
there with the repetition test running across draws.
``bfs_puf_voter #(CFG)`` holds the per-bit counters and the helper word
XOR. Their ports towards the rest of the block::

  puf_req_valid_o, puf_req_ready_i, puf_req_o, puf_rsp_valid_i, puf_rsp_i
  otp_req_valid_o, otp_req_ready_i, otp_req_o, otp_rsp_valid_i, otp_rsp_i
  keystore_done_i                    // key store load ended, seals valid
  sealed_i[2]                        // seal word of each slot had 24 bits
  lifecycle_i                        // effective lifecycle
  decode_valid_o, decode_byte_o      // PUF record bytes into the decoder
  fix_valid_i, fix_group_i, fix_i[8] // corrections of data bytes 8g to 8g+7
  verdict_valid_i, verdict_failed_i, verdict_corrected_i
  encode_start_o, encode_valid_o, encode_byte_o, encode_clear_o
  encode_done_i, encode_parity_i
  entropy_valid_i, entropy_ready_o, entropy_data_i
  cmac_req_valid_o, cmac_req_ready_i, cmac_req_o
  cmac_rsp_valid_i, cmac_rsp_i
  secret_o[256]                      // s for the conditioning CMAC
  aes_key_o[128]                     // key of the AES key select KEY_PUF
  scan_ctrl_i                        // mode, run and stop are read
  done_o                             // one cycle, the enrollment ended
  key_allowed_i                      // mission or locked, no transition,
                                     // quiesce_req low
  device_key_o, device_key_valid_o
  boot_done_o                        // PUF decision and reconstruction ended
  status_o (puf_status_t), fault_o, key_loaded_o, enrolling_o
  entropy_alarm_o

The key store takes the bytes of a PUF record from ``decode_valid_o`` and
``decode_byte_o`` only after its load has ended. A record is exactly
``32 + 2 x RS_T`` bytes at most one per cycle, and the next record starts
only after the verdict of the last. The bytes enter the syndrome unit
without a register stage, so the PUF controller drives them from flops. The
key store holds no copy of them. It returns the corrections of the four
groups of data bytes on ``fix_``, one group a cycle in order, and the
one-cycle verdict ``G`` cycles after the first correction, where ``G`` is
``ceil((32 + 2 x RS_T) / 8)``. The verdict comes 14 to 51 cycles after the
last byte, depending on RS_T and on the solver's steps. Its count is the
number of error positions found (deg Lambda) and zero for a failed record.
``bfs_keystore`` adds ``puf_sealed_o[2]``, set only by the boot reads and
valid from the end of the load. The decoder chain of the key store is the
unit ``bfs_rs_decoder``, which carries a record tag that tells a PUF record
from the boot records, so a PUF record reaches neither the key registers
nor the repair slots.

``bfs_otp_ctrl`` adds ``client4_``, the lowest of its fixed priorities, and
``puf_program_enable_i``, which ``bfs_top`` drives from the PUF
controller's ``enrolling_o``. A program that is still on offer when an
abort lowers the enable is taken and answered with an error response. It
never reaches the macro, but the controller counts it as issued, so the
slot shows torn.

``bfs_cmac`` adds a second request port (``puf_req_valid_i``,
``puf_req_ready_o``, ``puf_req_i``, ``puf_rsp_valid_o``, ``puf_rsp_o``),
ready only while the authenticator's port has no request, and
``secret_i[256]``, sampled when the request is accepted. Each port takes
only its own messages, and a tag is given only to the port that asked.
Message ``CMAC_MSG_DEVICE_KEY`` is the conditioning CMAC under the key
select ``KEY_PUF``. Its tag comes 87 cycles after the request on an idle
engine and at most 144 cycles after it while the keystream competes.
``CMAC_MSG_KEY_CHECK`` is one AES block of zero under ``KEY_PUF``, whose
output is returned as the tag 23 cycles after the request on an idle
engine. ``bfs_aes_arbiter`` adds ``puf_key_i`` for ``KEY_PUF``, which the
PUF controller holds at zero for the conditioning and at K' until the
check's tag. ``bfs_rs_encoder`` adds ``clear_i``, which zeroes its parity
register. A clear wins over a start or a byte in the same cycle and ends a
running record without ``done``. ``bfs_top`` ORs the encoder inputs of the
repair controller and the PUF controller, whichever is idle driving zero.

The PUF controller shows status aborted from the cycle of the abort, while
the drain still runs, and ``done_o`` does not pulse for an aborted
enrollment. A new session starts only once ``run`` has been low since the
last one. When an abort or an OTP error cuts a PUF record short, the
controller completes it with zero bytes and discards its corrections and
verdict. The key register is loaded with K', which equals K when V' equals
V. A slot scan always reads all 128 words, and the repetition alarm of the
secret's draw stays set until ``rst_n``.

The control units gain these ports:

.. list-table::
   :header-rows: 1

   * - unit
     - port
     - description
   * - ``bfs_mode_ctrl``
     - ``quiesce_req_i``
     - ``quiesce_req`` as driven at the pin
   * - ``bfs_mode_ctrl``
     - ``puf_fault_i``, ``puf_key_loaded_i``, ``puf_enrolling_i``
     - STATUS bits 58 to 60, and ``puf_fault_i`` raises ``alarm``
   * - ``bfs_mode_ctrl``
     - ``key_allowed_o``
     - high in exactly the cycles in which STATUS shows mission or locked
       with ``transition_busy`` low and ``quiesce_req_i`` is low, with no
       register stage
   * - ``bfs_transition_seq``
     - ``enroll_done_i``
     - the PUF controller's ``done_o``, the boundary and end of an
       enrollment session
   * - ``bfs_transition_seq``
     - ``puf_boot_done_i``
     - the PUF controller's ``boot_done_o``, awaited by the boot check
   * - ``bfs_cfg_regs``, ``bfs_apb_regs``
     - ``puf_status_i``
     - the PUF status word for word 0xC4 and PUF_STATUS

``key_allowed_o`` falls in the cycle in which the mode controller raises a
transition request, which is the cycle in which ``transition_busy`` rises,
and at least one cycle before ``quiesce_req`` rises. A done pulse taken by the
sequencer in the same cycle as an exit or challenge ends the session at
once, without a wait for a further boundary.

Core wrappers
-------------

The secure element contains several cores besides the secure CPU. Each
core can be tested alone behind an IEEE 1500-style wrapper
(``bfs_wrapper``) that isolates its functional terminals, and the wiring
between cores is tested through the wrappers' boundary cells. The block
loads every wrapper's instruction through a wrapper serial port as one step
of the transition, while all test data keeps flowing through ``chain_in``
and ``chain_out``. The scrambler, the compactor, LBIST and the verified
flush therefore cover the boundary cells as they cover the core's own
flops.

The wrappers are 1500-style, not compliant. Their wrapper clock is ``clk``
and the strobes of the port are clock enables. The wrapper instruction
register (WIR) is the only serial register. There is no WBY and no serial
data register, because every data path of the block passes the scrambler.

Configuration
~~~~~~~~~~~~~

``CFG`` gains ``NUM_CORES`` (default 4, tested at 1, 2, 4 and 8), the number
of wrappers on the wrapper serial port. The integrator gives each wrapper
a contiguous range of the block's chains. Every range holds a multiple of
4 chains and starts at a chain index that is a multiple of 4, so chain
``i`` of a wrapper is in capture group ``i mod 4``. The testbench splits
``NUM_CHAINS`` evenly, so wrapper ``k`` takes block chains
``k x C`` to ``k x C + C - 1`` with ``C = NUM_CHAINS / NUM_CORES``.

``bfs_wrapper`` has these parameters:

.. list-table::
   :header-rows: 1

   * - parameter
     - meaning
   * - ``CFG``
     - the block's configuration, for the capture groups
   * - ``NUM_CHAINS``
     - wrapper chains C, a multiple of 4
   * - ``NUM_INPUTS``, ``NUM_OUTPUTS``
     - functional input and output terminals of the core, at least 1 each
   * - ``SAFE_VALUE``
     - ``NUM_OUTPUTS`` bits, the value of each functional output while the
       core is isolated
   * - ``SECRET_MASK``
     - ``NUM_INPUTS`` bits, set for an input that may carry a secret

Ports
~~~~~

The block gains these ports. Every output comes from a flop.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - reset
     - description
   * - ``wsp_wrstn``
     - out
     - 0
     - asynchronous reset of every WIR (to WS_BYPASS) and bypass flop,
       active low
   * - ``wsp_select_wir``
     - out
     - 0
     - high from the first strobe of an operation to its last
   * - ``wsp_shift``
     - out
     - 0
     - the WIR shift stages shift one bit on this ``clk`` edge
   * - ``wsp_capture``
     - out
     - 0
     - the shift stages take the update stages
   * - ``wsp_update``
     - out
     - 0
     - the update stages take the shift stages
   * - ``wsp_si``
     - out
     - 0
     - serial data into wrapper 0
   * - ``wsp_so``
     - in
     -
     - serial data from wrapper ``NUM_CORES - 1``
   * - ``core_wrap_flush``
     - out
     - 1
     - the override: every wrapper acts as WP_INTEST and clears its bypass
       flops

A strobe acts only together with ``wsp_select_wir``. The WIRs form one
daisy chain from ``wsp_si`` through wrapper 0 to wrapper ``NUM_CORES - 1``
and back on ``wsp_so``. Each wrapper's serial output is bit 0 of its shift
stage, and a shift moves ``wsp_si`` (or the serial output of the wrapper
before) into bit 2 and bit ``b`` into bit ``b - 1``. A code therefore
enters least significant bit first, and a chain of ``3 x NUM_CORES`` shifts
loads the code of core ``NUM_CORES - 1`` first.

``bfs_wrapper`` ports:

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``clk``
     - in
     - ``clk`` of the block
   * - ``wsp_wrstn``, ``wsp_select_wir``, ``wsp_shift``, ``wsp_capture``,
       ``wsp_update``, ``wsp_si``
     - in
     - from the block, or ``wsp_si`` from the wrapper before
   * - ``wsp_so``
     - out
     - bit 0 of the WIR shift stage
   * - ``core_wrap_flush``
     - in
     - the override
   * - ``scan_enable_i``, ``clock_enable_i[4]``
     - in
     - ``core_scan_enable`` and ``core_clock_enable`` of the block
   * - ``wpi_i[C]``, ``wpo_o[C]``
     - in, out
     - the wrapper's range of ``chain_in`` and ``chain_out``
   * - ``core_scan_enable_o``, ``core_clock_enable_o[4]``
     - out
     - to the core
   * - ``core_chain_in_o[C]``, ``core_chain_out_i[C]``
     - out, in
     - the core's own chains
   * - ``terminal_i[NUM_INPUTS]``, ``core_in_o[NUM_INPUTS]``
     - in, out
     - functional inputs from outside, and as the core sees them
   * - ``core_out_i[NUM_OUTPUTS]``, ``terminal_o[NUM_OUTPUTS]``
     - in, out
     - functional outputs of the core, and as the outside sees them

The wrapper has no reset other than ``wsp_wrstn``. Its boundary cells are
scan cells like the core's flops and are cleared by the flush.

Instructions
~~~~~~~~~~~~

The WIR is 3 bits. Its update stage selects the instruction, except that
the override makes every wrapper act as WP_INTEST.

.. list-table::
   :header-rows: 1

   * - code
     - name
     - core inputs
     - functional outputs
     - wrapper chain i
     - core clock enables
     - WBR clock enables
   * - 0
     - WS_BYPASS (reset)
     - terminals
     - core outputs
     - none, ``wpo_o[i]`` = 0
     - passed
     - zero
   * - 1
     - WP_INTEST
     - input cells
     - ``SAFE_VALUE``
     - ``wpi_i[i]``, input cells, core chain i, output cells, ``wpo_o[i]``
     - passed
     - passed
   * - 2
     - WP_EXTEST
     - input cells
     - output cells
     - ``wpi_i[i]``, input cells, output cells, ``wpo_o[i]``
     - zero
     - passed
   * - 3
     - WS_SAFE
     - input cells
     - ``SAFE_VALUE``
     - ``wpi_i[i]``, bypass flop, ``wpo_o[i]``
     - zero
     - zero
   * - 4 to 7
     - reserved
     - as WS_SAFE
     - as WS_SAFE
     - as WS_SAFE
     - zero
     - zero

``core_scan_enable_o`` is ``scan_enable_i`` in every instruction.
``core_chain_in_o`` is 0 where the core chain is not part of the wrapper
chain.

Input cell ``n`` (0 to ``NUM_INPUTS - 1``) sits on wrapper chain
``n mod C`` and output cell ``n`` on chain ``n mod C``. On chain ``i`` the
order from ``wpi_i[i]`` is: input cells ``i``, ``i + C``, ``i + 2C`` and so
on in rising order, then core chain ``i`` (WP_INTEST only), then output
cells ``i``, ``i + C`` and so on in rising order, the last of them driving
``wpo_o[i]``. A chain that has no boundary cell in WP_EXTEST is empty and
its ``wpo_o[i]`` is 0. The longest wrapper chain, core cells and boundary
cells together, must not exceed ``MAX_CHAIN_LEN``.

Every boundary cell of chain ``i`` is in capture group ``i mod 4``. On a
``clk`` edge with its WBR clock enable high it shifts if ``scan_enable_i``
is high and captures otherwise. In WP_EXTEST an input cell captures its
terminal, or 0 when its input is in ``SECRET_MASK``. In WP_INTEST and under
the override it holds at a capture, so a core under test never records a
terminal driven from outside it, and an LBIST signature depends on the
seed, the count and the core's own logic only, whatever the logic around
core 0 drives during an in-field run. An output cell captures its core
output, except in WP_EXTEST, where it holds at a capture. The values shifted
into the output cells therefore drive the interconnect through both pulses
of a launch-on-capture pair, and the input cells of the next core capture
them. Were the output cells to capture the idle core's outputs at the
launch pulse, the input cells would take those at the capture pulse and an
interconnect wire stuck at 0 or a wired-AND bridge would never be seen.

The bypass flop of chain ``i`` takes ``wpi_i[i]`` on an edge with
``scan_enable_i`` and ``clock_enable_i[i mod 4]`` high while the wrapper
acts as WS_SAFE (a reserved code included), and holds otherwise. It is
cleared while the override is high and by ``wsp_wrstn``. It makes a
WS_SAFE core a one-cell chain, so full-scan stitching passes through it and
the compactor and the MISR see known values.

On a ``clk`` edge with ``wsp_select_wir`` high, ``wsp_shift`` shifts the
shift stage, ``wsp_capture`` loads the shift stage from the update stage,
and ``wsp_update`` loads the update stage from the shift stage. The block
never gives two strobes in one cycle. ``wsp_wrstn`` low clears both stages
at once, whatever the clock. The WIR, its decode and the bypass flops are
on no chain.

Integration
~~~~~~~~~~~

A fifth integration rule binds the core complex. The WIR, its decode and
the bypass flops are on no chain and are reset only by ``wsp_wrstn``. The
boundary cells are on the wrapper chains, and each wrapper chain is at
most ``MAX_CHAIN_LEN`` long. The WIR daisy chain and the strobes close
timing at the full ``clk`` rate, as the scan path does. Test-control
terminals are not wrapped: ``quiesce_req`` and ``quiesce_ack``, the scan and
clock enables, the override, the wrapper serial port, and a memory collar's
command bus, fail return and repair chain, so boot repair and a committed
repair are untouched by the wrappers. The device key port may reach a
wrapped core only through an input in ``SECRET_MASK``. The secure CPU that
masters the APB port and its bus lie outside every wrapper and off the
block's chains, so in-field LBIST never resets the CPU that runs it. Every
session flushes every core, so every core returns to mission in its reset
state.

The override
~~~~~~~~~~~~

``core_wrap_flush`` is high from reset, from the first dead cycle of every
flush (boot, entry, exit, abort and a change inside a session) until the
transition ends, during every instruction load, and while the core is held
after a failed flush or a failed wrapper check. It falls in exactly three
places:

* when the commit check of an LBIST, compressed-scan or full-scan session
  passes, whose instructions passed their read-back;
* when the commit check of a memory BIST or enrollment session passes,
  whose wrappers passed the WIR check in the entry flush and run WS_BYPASS;
* in the cycle in which ``quiesce_req`` falls on a return to mission, after
  the flush and the WIR check passed.

In a session the override is low from cycle ``6N + 10`` of the load
table's count on (34 at 4 cores), five cycles after the commit, or from
cycle 4 without a load. This is before the first cycle of the session in
which ``core_clock_enable`` is non-zero, so the whole session runs under the
new instructions.

Instruction load
~~~~~~~~~~~~~~~~

Each configuration bank holds the WRAPPER word (0x05): bits ``3k + 2`` to
``3k`` hold the code of core ``k`` for ``k < NUM_CORES``. Each field resets
to WP_INTEST, so a configuration that never writes the word tests every core
as before. Bits of cores beyond ``NUM_CORES`` read as zero and ignore
writes.

The owner's bank is locked when the transition starts. After the flush and
its check have passed, and before anything is loaded, the codes of the
locked bank are checked: a session into LBIST, compressed scan or full scan
in which a core's code is WS_BYPASS or reserved is refused with
``wrapper_config_error``. A memory BIST or enrollment session loads no
instruction, and its core clock enables stay at zero.

Otherwise the block loads the locked bank's codes while the pins are
closed and the chains are still. With ``N = NUM_CORES``, ``s(j)`` for
``j = 0`` to ``3N - 1`` is bit ``j mod 3`` of the code of core
``N - 1 - floor(j / 3)``, and cycle 0 is the first cycle of the load:

.. list-table::
   :header-rows: 1

   * - cycles
     - strobe
     - ``wsp_si``
   * - 0 to ``3N - 1``
     - ``wsp_shift``
     - ``s(j)`` in cycle ``j``
   * - ``3N``
     - ``wsp_update``
     - 0
   * - ``3N + 1``
     - ``wsp_capture``
     - 0
   * - ``3N + 2`` to ``6N + 1``
     - ``wsp_shift``
     - ``not s(j)`` in cycle ``3N + 2 + j``

``wsp_select_wir`` is high in cycles 0 to ``6N + 1``. The block samples
``wsp_so`` at the ``clk`` edge that ends each cycle of the read-back, so
read-back bit ``j`` is ``wsp_so`` in cycle ``3N + 2 + j``, and each must
equal ``s(j)``. Shifting the complement in makes a chain that is short by
a wrapper mismatch as well. The load ends in cycle ``6N + 3``, 28 cycles
at 4 cores and 52 at 8.

A mismatch fails the transition like a failed flush: ``wrapper_load_failed``
and ``alarm`` rise, the mismatching cores are reported (bit ``k`` of
``load_cores`` for any mismatching bit of core ``k``), the pins stay closed
and the core is held with the override high. The bit groups localize a
stuck update or capture stage, not a break in the shift path.

After a passed load the commit checks mode, owner, level, lifecycle and the
codes again, and copies exactly the locked bank. Only after it passes does
the override fall, so every wrapper takes its new instruction in one cycle,
and the pins open. A change of the instructions alone inside a session is a
change of scan configuration: pattern boundary, flush, load, commit.

WIR check
~~~~~~~~~

Every flush starts a WIR check in its first shift cycle. It runs at the
full ``clk`` rate, also in a slow flush, and ends long before the flush
does, so the flush length and the abort bound are unchanged:

.. list-table::
   :header-rows: 1

   * - cycle
     - pins
   * - 0
     - ``wsp_wrstn`` = 0
   * - 1
     - ``wsp_capture``
   * - 2 to ``3N + 1``
     - ``wsp_shift`` with ``wsp_si`` = 0

``wsp_select_wir`` is high in cycles 1 to ``3N + 1``. Read-back bit ``j`` is
``wsp_so`` in cycle ``2 + j`` and each must be 0 (WS_BYPASS). The check ends
in cycle ``3N + 3`` (``3N + 4`` cycles). A set bit fails the transition as a
failed flush does: ``wrapper_check_failed`` and ``alarm`` rise,
``check_cores`` reports the cores, and the core is held with the override
high. The transition ends with ``TRANS_WRAPPER_FAILED``, or with
``TRANS_CHECK_FAILED`` when the flush check failed as well. ``wsp_wrstn`` is
also low throughout ``rst_n``, and the boot flush runs the same check, so a
broken reset net is found at every boot.

A commit that is refused after the flush (the codes, the mode check, the
seed or memory BIST table) returns to mission with the override still high:
a WIR check as above (``wsp_wrstn`` low for one cycle, then capture and
shift-out), then the override falls with ``quiesce_req``. A check that
fails there holds the core. The transition answers only when this check has
ended, with the refusal's result on the way to mission and with
``TRANS_WRAPPER_FAILED`` when the core is held. A failed check does not
undo the refusal, so both outcomes are shown: the refusal's own bit
(``lbist_config_error``, ``mbist_config_error`` or
``wrapper_config_error`` in STATUS, and ``lbist_budget_error`` for a budget
refusal) and, for a TAP transition, ``refusal`` = 2
(``REFUSE_NOT_ALLOWED``), together with ``wrapper_check_failed``,
``core_held`` and ``alarm``. A CPU run ends with the error interrupt either
way. Every other return to mission after the flush has passed (an abort
during the load or the commit, a session refused by the mode check) takes
the same WIR check first.

Transitions and aborts
~~~~~~~~~~~~~~~~~~~~~~

The transition of the shipped specification gains two steps. The WIR check
runs inside every flush and adds no cycle to it. After a passed flush and
WIR check, an entry into LBIST, compressed scan or full scan checks the
codes and loads them, then commits. In the cycles of the load table the
steps from the flush check to the commit are:

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - ``-2``
     - the flush check, the WIR check of the flush and the code check have
       passed, and the sequencer requests the load
   * - ``-1``
     - the port controller takes the request
   * - 0 to ``6N + 3``
     - the load, with its response in cycle ``6N + 3``
   * - ``6N + 4``
     - the sequencer acts on the response, which it has registered
   * - ``6N + 5``
     - commit

Without a load the commit comes in cycle ``-1``. Grant to open therefore
grows by ``6N + 6`` cycles (30 at 4 cores, 54 at 8), and the steps after the
commit are unchanged.

An abort stops a load at once: the strobes fall within two cycles of the
abort reaching the transition sequencer. The block then runs a WIR check
and returns to mission, within the abort bound, and the transition ends
with ``TRANS_MISSION``. An abort during the WIR check of an exit or abort
flush, or during the WIR check before a return to mission, does not restart
it and leaves the transition's result as it was. A TAP reset or ``trst_n``
during a load is a TAP abort. ``rst_n`` during a load resets the port:
``wsp_wrstn`` falls at once and the override rises at once, and the boot
flush checks the WIRs again.

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - CONFIG or APB write to the owner's bank during the load
     - refused as a write to a locked bank (``cfg_write_refused``, or
       ``pslverr``), so the committed codes are the loaded ones
   * - abort at any step of the load
     - the load stops, then a WIR check and mission within the abort bound
   * - TAP reset or ``trst_n`` during the load of a TAP session
     - as an abort
   * - ``rst_n`` during the load
     - override high and ``wsp_wrstn`` low at once, then boot with its WIR
       check
   * - challenge during a session with loaded instructions
     - the session ends at its next pattern boundary, the exit flush checks
       the WIRs for WS_BYPASS, then the nonce is drawn

Status and registers
~~~~~~~~~~~~~~~~~~~~

STATUS bit 61 is ``wrapper_load_failed`` (the last load mismatched), bit 62
``wrapper_check_failed`` (the last WIR check read a non-zero bit) and bit 63
``wrapper_config_error`` (the last commit into LBIST, compressed or full
scan was refused for its codes; cleared by the next session that opens).
Bits 61 and 62 follow the result of the last load and the last WIR check.
A refused commit answers the TAP with ``REFUSE_NOT_ALLOWED`` and ends a CPU
run with the error interrupt; a failed load or WIR check ends a CPU run with
the error interrupt. FAULT bit 7 is set while bit 61 or 62 is set.

WRAPPER_STATUS is read-only, at configuration word 0xC5 (CONFIG reads and
the CPU bank window at 0x714) and at APB address 0x028:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - ``load_cores``: core ``k`` mismatched in the last load
   * - 15:8
     - ``check_cores``: core ``k`` read non-zero in the last WIR check
   * - 16
     - ``load_failed``, as STATUS bit 61
   * - 17
     - ``check_failed``, as STATUS bit 62
   * - 18
     - ``flush_override``, the level of ``core_wrap_flush``
   * - 31:19
     - zero

Unit interfaces
~~~~~~~~~~~~~~~

``bfs_wsp_ctrl #(CFG)`` drives the wrapper serial port and the override.
Its ports towards the transition sequencer::

  req_valid_i, req_ready_o, req_i (wsp_req_t)  // WSP_OP_CHECK or WSP_OP_LOAD
  abort_i                // stops a running operation, no response
  rsp_valid_o, rsp_o (wsp_rsp_t)              // one cycle, pass and cores
  isolate_i              // the override rises in the next cycle
  release_i              // the override falls in the next cycle
  scan_busy_i            // scan_ctrl open or run
  wsp_wrstn_o, wsp_select_wir_o, wsp_shift_o, wsp_capture_o, wsp_update_o,
  wsp_si_o, wsp_so_i, core_wrap_flush_o
  status_o (wrapper_status_t)

``req_ready_o`` is high while no operation runs. The pin cycle 0 of an
operation is the cycle after the request is taken, and the response comes in
the operation's last cycle (``3N + 3`` of a check, ``6N + 3`` of a load),
two cycles after its last strobe, because the last bit read back is compared
in the cycle after its sample and the response comes from a flop.
``release_i`` is honoured only when the last response passed and no request,
abort or isolate has come since, and ``isolate_i`` wins over ``release_i``.
A request taken also raises the override in the next cycle, so no operation
runs without it. ``abort_i`` wins over a request in the same cycle.

``bfs_transition_seq`` adds ``wsp_req_valid_o``, ``wsp_req_ready_i``,
``wsp_req_o``, ``wsp_abort_o``, ``wsp_rsp_valid_i``, ``wsp_rsp_i``,
``wsp_isolate_o``, ``wsp_release_o``, and ``bank_mode_i`` and
``bank_wir_codes_i`` (the mode and the WRAPPER word of each bank), read
from the locked bank for the code check and the load, and
``core_wrap_flush_i``, the override, which only its assertions read. It
isolates and aborts the port on the way into every flush, requests the WIR
check in the first cycle of the flush and releases the override in the
cycle it enters a session or mission. ``bfs_cfg_regs``
adds ``bank_mode_o``, ``bank_wir_codes_o`` and ``wrapper_status_i``, and the
active configuration carries ``wir_codes``. ``bfs_mode_ctrl`` adds
``wrapper_status_i`` for STATUS bits 61 and 62, and takes the results
``TRANS_WRAPPER_REFUSED`` (6) and ``TRANS_WRAPPER_FAILED`` (7).
``bfs_apb_regs`` adds ``wrapper_status_i``.


Power-aware LBIST
-----------------

An LBIST run clocks every scan cell of every core at the shift rate, and its
launch and capture pulses clock a quarter of the cells at once. To keep the
switching of one ``clk`` edge under a budget, each seed runs on a chosen set
of cores, the cores of a seed can shift on different edges of the shift tick
and capture one after another, and the commit into LBIST refuses a schedule
whose peak load exceeds the budget. Stagger moves edges in time only, and
the wrappers isolate each core, so a seed's signature is the same with
stagger on and off.

Cores and clock enables
~~~~~~~~~~~~~~~~~~~~~~~

``core_clock_enable`` has ``4 x NUM_CORES`` bits. Bit ``4k + g`` is the
enable of capture group ``g`` of core ``k``, and each wrapper takes its own
four bits. Core ``k`` owns chains ``k x NUM_CHAINS / NUM_CORES`` to
``(k + 1) x NUM_CHAINS / NUM_CORES - 1``. This is an integration rule; a
smaller core leaves chains of its range empty. Every rule of this document
that names ``core_clock_enable`` all ones or zero holds for every core: all
ones in mission and locked, zero in reset, while the core is held, in memory
BIST and enrollment sessions, and in the cycles of a transition that hold
the chains. In compressed and full scan, in a flush that is not staggered
and in LBIST without stagger, core ``k``'s four bits equal the four group
enables of release 1.3, except that a core left out of the running seed has
its bits at zero.

Configuration
~~~~~~~~~~~~~

Both banks hold these fields. They are written, read, locked and committed
like every other bank field. Their reset values make the block run as
release 1.3 did.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - reset
   * - 0x00 MODE
     - 4
     - stagger bit
     - 0
   * - 0x06 WEIGHT0
     - ``8k + 7`` to ``8k``
     - weight of core ``k``, ``k`` = 0 to 3
     - 0
   * - 0x07 WEIGHT1
     - ``8k + 7`` to ``8k``
     - weight of core ``4 + k``, ``k`` = 0 to 3
     - 0
   * - 0x30 + i
     - 31:24
     - skip mask of seed ``i``, bit ``24 + k`` leaves core ``k`` out
     - 0
   * - 0x70 SLOTS
     - ``3k + 2`` to ``3k``
     - edge slot of core ``k``
     - ``k mod SHIFT_DIV``
   * - 0x71 BUDGET
     - 10:0
     - budget, the highest load allowed on one edge
     - 0x7FF
   * - 0xC6 LBIST_CORES (read only)
     - 7:0 ``lbist_fail_cores``, 8 ``lbist_budget_error``
     - results of the last LBIST run or refusal
     - 0

Fields of cores at or above ``NUM_CORES`` read as zero and ignore writes,
in the weight, skip and slot words alike. The edge of core ``k`` is
``e(k) = min(slot(k), SHIFT_DIV - 1)``. The load of an edge is the sum of
the weights of the cores whose scan cells it clocks, that is, of every core
``k`` with any of its four enable bits high in that cycle. The total weight
is the sum of the weights of all ``NUM_CORES`` cores.

Seeds and skip masks
~~~~~~~~~~~~~~~~~~~~

Core ``k`` runs in seed ``i`` when skip bit ``k`` of seed ``i`` is clear. A
core left out of seed ``i`` has its four enable bits at zero through every
pattern of the seed and its unload, and its chains are removed from the
seed's fold as the static LBIST mask removes a chain. Because every seed
ends with an unload of zeros, each seed's signature depends only on its
seed, its count, its skip mask and the static mask. The seed and pattern
order, the compare and ``lbist_first_fail`` are as before.

``lbist_fail_cores`` is the OR, over the seeds whose signature mismatched,
of the cores that ran in them (bit ``k`` for core ``k``). It is written at
each failing seed's compare, so it is final when ``lbist_done`` rises.
``lbist_budget_error`` is set, with ``lbist_config_error``, when the budget
check below refuses a commit. Both clear when a run starts, like the other
LBIST results, and at ``rst_n``. They are read at configuration word 0xC6
(CONFIG reads and the CPU bank window at 0x718) and in RESULT (bits 23:16
and 11). STATUS has no free bit and does not show them.

Stagger
~~~~~~~

The stagger bit of the active configuration staggers the LBIST patterns of
a session. A shift tick takes ``SHIFT_DIV`` cycles. Let ``c`` be the cycle
in which, without stagger, every core's enables are high for the tick
(the tick's first edge). With stagger, core ``k``'s four enables are high in
cycle ``c + e(k)`` instead, so each core shifts once per tick on its own
edge, and with the reset slots at most ``ceil(NUM_CORES / SHIFT_DIV)`` cores
shift on one edge.

* ``chain_in`` holds the bits of the tick from cycle ``c`` through cycle
  ``c + SHIFT_DIV - 1``, so every core takes the bits it would take without
  stagger. Without stagger ``chain_in`` carries the tick's bits in cycle
  ``c`` only, as before.
* The PRPG steps once per tick, after cycle ``c``'s bits were taken.
* The fold of a tick takes the bits present on ``chain_out`` in cycle ``c``,
  before any core's shift of that tick. With and without stagger these are
  the bits before the shift.

The capture phase with stagger runs the cores of the seed one at a time in
rising order: D dead cycles, then for each core of the seed its four groups
in order, each a launch and a capture pulse on consecutive cycles with G
idle cycles between groups and between cores, then D dead cycles. With
``n`` cores in the seed it takes ``2D + n x (8 + 3G) + (n - 1) x G`` cycles.
Without stagger group ``g`` of every core of the seed pulses together, and
the capture phase takes ``2D + 8 + 3G`` cycles as before.

With stagger the last tick of a pattern keeps all its ``SHIFT_DIV`` cycles,
so that every core has shifted before ``core_scan_enable`` falls, and the
capture phase starts in cycle ``c + SHIFT_DIV`` of that tick. An unload
likewise ends ``SHIFT_DIV`` cycles after its last tick's first edge. Without
stagger the capture phase starts in cycle ``c + 1`` as before. A stop ends
the tick at once. No core clock enable is high after the fourth cycle after
the abort reaches the system domain (for an APB abort, the access phase of
the COMMAND write), and the cores whose edges had not come by then do not
shift.

Compressed and full scan patterns ignore the stagger bit and the skip
masks.

Staggered flush
~~~~~~~~~~~~~~~

A flush is staggered when the configuration that decides it has the stagger
bit set or a budget below the total weight. The locked bank decides the
entry flush of a transition toward a session, and the active configuration
every other flush. A flush keeps the decision and the edge slots it started
with, and the block keeps them until it reaches mission or the held core. An
abort flush is staggered, with the kept slots, when the last flush that
started before the abort was staggered, and otherwise when the active
configuration asks for it, with the active slots. So the first staggered run
after ``rst_n``, aborted in its entry flush or at its commit while the
active configuration still holds reset values, is flushed staggered. The
boot flush is never staggered: it runs before any bank can be written, at
the full rate on every core, and lies outside the budget.

A staggered flush runs at the slow rate: ``MAX_CHAIN_LEN + FLUSH_VERIFY``
shifts, one every ``SHIFT_DIV`` cycles, where core ``k`` shifts in cycle
``f + e(k)`` of each shift ``f`` of the slow flush. Every core is flushed,
whatever the skip masks. Bit ``j`` of the check vector is the OR of
``chain_out[j]`` over the last ``FLUSH_VERIFY`` shifts of its core, each
taken in the cycle of that core's shift. The vector is final 4 cycles after
the last core's last shift. The flush therefore takes
``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV`` cycles plus at most
``SHIFT_DIV - 1``, and the abort bound with a staggered flush is that flush
plus 32 cycles. A staggered flush takes the slow-flush bit's exception to
grant to open. The slow-flush bit alone still gives the slow flush of
release 1.3, with every core on the same edge. The WIR reset and check run
inside a staggered flush as inside any other.

Budget check
~~~~~~~~~~~~

At a commit into LBIST the block checks the locked bank together with its
seed table. For each seed ``i < S`` the peak is the largest load of one
shift edge over the cores that run in seed ``i``: with the stagger bit set,
the largest over ``e`` of the sum of the weights of the seed's cores with
``e(k) = e``; with the stagger bit clear, the sum over all its cores. The
flush's peak is the same over every core with the bank's flush decision:
the largest edge sum when the bank's flush is staggered, otherwise the
total weight. The commit is refused when

* the peak of a seed ``i < S`` exceeds the budget,
* the flush's peak exceeds the budget, or
* a seed ``i < S`` leaves every one of the ``NUM_CORES`` cores out.

A peak equal to the budget passes. A refusal is handled as a refused seed
table, at the commit check after the instruction load: the transition
returns to mission through the WIR check,
``lbist_config_error`` and ``lbist_budget_error`` are set, the TAP sees
``REFUSE_NOT_ALLOWED`` and a CPU run ends with the error interrupt. The
check starts when the bank is locked and its result is final within
``S + 4`` cycles, long before the commit, so it adds no cycle to grant to
open. Capture pulses never load an edge more than the peak of their seed,
so an accepted LBIST session never clocks more than the budget on one edge,
through its patterns, its exit flush and its abort flush.

A core whose code is WP_EXTEST is refused in an LBIST session, because its
input cells would capture terminals driven from outside every wrapper. This
refusal is one of the code checks of the locked bank (see Core wrappers):
the transition returns to mission through the WIR check before any load,
``wrapper_config_error`` is set, the TAP sees ``REFUSE_NOT_ALLOWED`` and a
CPU run ends with the error interrupt. WP_EXTEST stays allowed in
compressed and full scan.

Timing and bounds
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - bound
   * - LBIST pattern with stagger
     - L ticks of ``SHIFT_DIV`` cycles, then the capture phase of
       ``2D + n x (8 + 3G) + (n - 1) x G`` cycles
   * - staggered flush
     - ``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV`` plus at most
       ``SHIFT_DIV - 1`` cycles
   * - abort with a staggered flush
     - that flush plus 32 cycles from the abort
   * - grant to open at the banks' reset values
     - unchanged, ``MAX_CHAIN_LEN + 200``
   * - budget check
     - final within ``S + 4`` cycles of the lock

Resets
~~~~~~

``rst_n`` returns both banks and the active configuration to their reset
values and every enable bit to zero, and the boot flush that follows is not
staggered. ``trst_n`` alone ends a TAP session as before, through an abort
flush that is staggered by the rule above. No reset changes a flush that is
already running other than by ending it.

Unit interfaces
~~~~~~~~~~~~~~~

``bfs_pkg`` adds ``STAGGER_BIT`` (4), ``EDGE_SLOT_WIDTH`` (3), ``WEIGHT_WIDTH``
(8), ``BUDGET_WIDTH`` (11), ``SKIP_LSB`` (24), the words ``CFG_WEIGHT_BASE``
(0x06), ``CFG_SLOTS`` (0x70), ``CFG_BUDGET`` (0x71) and
``CFG_LBIST_CORES`` (0xC6), and the function ``core_edge(cfg, slot)``.
``scan_cfg_t`` carries ``stagger``, ``flush_stagger`` (the decision of a
flush from this configuration, registered in the bank), ``slots``,
``weights`` and ``budget``. ``scan_ctrl_t`` carries ``stagger`` and
``slots`` of the running flush, valid while ``flush_shift`` can be high.
``lbist_ctrl_t`` carries ``cores``, the cores that run in the current
seed, valid from the seed's first pattern through its unload.
``lbist_status_t`` carries ``budget_error`` and ``fail_cores``.

``bfs_cfg_regs`` adds ``bank_flush_stagger_o`` and ``bank_slots_o`` (per
bank, for the entry flush), ``lbist_skip_o`` (the active skip masks),
``lbist_budget_ok_o`` (the budget check's result, copied at the commit like
the table check's) and ``lbist_cores_i`` for word 0xC6, and holds
``bfs_budget_check``. ``lbist_table_ok_o`` is low when either check
refused. ``bfs_transition_seq`` adds ``bank_flush_stagger_i`` and
``bank_slots_i``. ``bfs_lbist`` adds ``skip_i`` and
``budget_refused_i``. ``bfs_scan_port`` drives
``core_clock_enable_o[4 x NUM_CORES]``.


Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - CONFIG write and APB write in one cycle
     - both land, each in its own bank
   * - abort and commit in one cycle
     - the abort wins: nothing is committed and the block returns to
       mission through the flush
   * - challenge while a TAP session runs
     - the session ends at its next pattern boundary through the flush,
       then the nonce is drawn
   * - challenge while the CPU owns the resource
     - refused with ``REFUSE_OWNED``
   * - lifecycle advance while a grant is live
     - the grant ends and its session is aborted
   * - TAP abort and APB abort together
     - one abort runs
   * - two CMAC requests
     - served in the order issued, expected response first
   * - OTP requests of the loader, the attempt log and a lifecycle advance
     - each client's requests are served in its own order, the order
       between clients is free, and the loader finishes before the other
       two can issue
   * - RESPONSE while a previous RESPONSE is still being processed
     - a RESPONSE issued while the previous one still crosses is dropped
       with ``overrun``. Otherwise up to three RESPONSEs wait behind the one
       that the authenticator checks (in its request register, the response
       slot and the intake register), and every one is processed in order,
       each as one attempt, or refused as below once the TAP is locked or
       the attempt log is full
   * - TAP command reaching the system side while the intake register still
       holds a waiting command (a fifth RESPONSE while the authenticator
       checks the first and three wait)
     - the new command is discarded and ``refusal`` becomes 6. Four
       RESPONSEs sent while ``otp_req_ready`` holds back the attempt of the
       first are all processed, and a fifth is discarded
   * - RESPONSE sent after a challenge request, before the tester has read
       the new nonce
     - one attempt, checked against the nonce that is live when the
       authenticator takes it (the new one or none), which it kills. The
       compare waits for the CMACs of the new nonce while they are not yet
       ready
   * - challenge taken while an earlier RESPONSE still waits for the
       authenticator
     - the challenge's kill reaches the authenticator first, so the
       RESPONSE is checked against no nonce, fails and counts as one
       attempt
   * - RESPONSE while the TAP is locked or the attempt log is full
     - refused with ``REFUSE_LOCKED`` or ``REFUSE_LOG_FULL``. No slot is
       used and no failure is counted
   * - TAP reset while the authenticator checks a RESPONSE
     - the attempt completes and stays counted, a pass programs its pass
       bit, and no grant is made
   * - challenge while the authenticator checks a RESPONSE
     - the attempt completes as above and makes no grant, then the new
       nonce is drawn
   * - refused challenge while the nonce of an earlier challenge is still
       being drawn
     - the refusal kills nothing, because no nonce is live yet, and the
       earlier challenge's nonce is issued with valid = 1
   * - challenge accepted while the nonce of an earlier challenge is still
       being drawn
     - only the new challenge's nonce is issued, drawn from the words that
       follow, with the next serial
   * - TAP reset or lifecycle change while a RESPONSE waits for the end of
       a nonce draw from a stalled source
     - the draw ends without a nonce and no further word is taken. The
       RESPONSE fails against no nonce and counts as one attempt, or is
       dropped without a slot by the TAP reset before it reaches the
       authenticator. It never sets a pass bit or makes a grant
   * - lifecycle change (APB advance or level 7 pass) while a nonce is live
       or the authenticator checks a RESPONSE
     - the nonce is killed, so a later RESPONSE to it fails and counts as an
       attempt, and a RESPONSE in its check completes as above and makes no
       grant
   * - challenge while the transition into a TAP session has not yet
       opened the pins
     - the pins do not open, the block returns to mission through the
       flush, then the nonce is drawn
   * - lifecycle advance to returned over APB and a passing RESPONSE of
       level 7
     - an APB write accepted before the lifecycle shows returned is still
       programmed, the order of the two programs is free, and the
       lifecycle becomes returned with ``lc_advanced`` set
   * - lifecycle advance during a CPU run
     - the run continues, because CPU LBIST is open in every lifecycle
   * - CONFIG or APB read of the check vector while a flush runs
     - returns the vector as far as the running check has built it, which
       starts from zero in the dead cycles before the flush
   * - TAP grant and CPU run in one cycle
     - the TAP wins, because its attempt is already logged in OTP, and the
       run is refused with the error interrupt and ``run_refusal`` 3
   * - TAP challenge or RESPONSE reaching the system side in the cycle of a
       CPU run
     - the TAP command is taken and the run is refused with the error
       interrupt and ``run_refusal`` 3
   * - CPU run while a TAP challenge is pending, the CMACs of a new nonce
       are requested or a RESPONSE is checked
     - refused with the error interrupt and ``run_refusal`` 6
   * - RESPONSE while the CPU owns the resource
     - refused with ``REFUSE_OWNED``, no attempt is used and the nonce stays
       live
   * - APB abort and TAP grant in one cycle
     - the new session is aborted at once and the abort-done interrupt
       follows it
   * - APB write to the CPU bank while a TAP transition runs, or CONFIG
       write to the TAP bank while a CPU transition runs
     - lands, because only the owner's bank is locked
   * - keystream cleared while one of its AES blocks is in flight
     - the block is discarded on return, and the next key waits for it
   * - CMAC and keystream requests for the AES engine
     - the CMAC request is served first

Unit interfaces
---------------

Units exchange the structs of ``bfs_pkg``. A struct that crosses a unit
boundary is a type parameter of the receiving unit, with the package type as
default. A valid/ready pair moves a transfer when both are high; a response
marked ``valid`` only is a one-cycle pulse that the receiver always takes.
Every unit has ``clk`` and ``rst_n`` (the synchronized system reset) unless
noted. Port names end in ``_i`` or ``_o``.

Crossings
~~~~~~~~~

``bfs_sync_cell #(WIDTH, RESET_VALUE)``: ``clk``, ``rst_n``, ``d_i``,
``q_o``. Two flops, for levels only.

``bfs_reset_sync``: ``clk``, ``rst_n`` (asynchronous in), ``rst_no``
(asserted asynchronously, released after two ``clk`` edges).

``bfs_cdc_handshake #(type payload_t)``::

  src_clk, src_rst_n
  src_valid_i, src_ready_o, src_payload_i     // ready: idle and acknowledge low
  dst_clk, dst_rst_n
  dst_accept_i                                // 0: acknowledge and discard
  dst_valid_o, dst_payload_o                  // one-cycle pulse
  dst_dropped_o                               // one-cycle pulse per discard

TAP
~~~

``bfs_tap`` (``tck`` domain, reset ``trst_n``)::

  tck, trst_n, tms, tdi, tdo, tdo_oe
  tap_reset_o                                 // high in Test-Logic-Reset or trst_n low
  sys_ready_i                                 // already synchronized into tck
  cmd_valid_o, cmd_ready_i, cmd_o             // tap_cmd_t, to the crossing
  snapshot_valid_i, snapshot_i                // tap_snapshot_t, from the crossing

Control
~~~~~~~

``bfs_mode_ctrl`` is the system side of the TAP and the owner of modes,
grant, owner and status::

  tap_cmd_valid_i, tap_cmd_i, tap_cmd_accept_o
  tap_dropped_i
  snapshot_valid_o, snapshot_ready_i, snapshot_o
  tap_reset_i                                 // synchronized
  auth_req_valid_o, auth_req_ready_i, auth_req_o
  auth_kill_o                                 // a nonce kill is queued, registered
  auth_rsp_valid_i, auth_rsp_i
  auth_status_i
  keystore_status_i
  otp_error_i                                 // an OTP error on the pins, locks the TAP
  trans_req_valid_o, trans_req_ready_i, trans_req_o
  trans_rsp_valid_i, trans_rsp_i
  trans_busy_i, boot_done_i, core_held_i, check_failed_i
  bank_locked_i[2]                            // TAP, CPU
  cfg_write_valid_o, cfg_write_addr_o, cfg_write_data_o
  cfg_write_refused_i
  cfg_read_addr_o, cfg_read_data_i            // one cycle read
  check_vector_i[NUM_CHAINS]                  // CONFIG reads from 0xE0 on
  active_mode_i
  lbist_status_i                              // lbist_status_t, shown in bits 43 to 50
  mbist_status_i                              // mbist_status_t, shown in bits 51 to 54
  repair_status_i                             // repair_status_t, bits 55 to 57, alarm on fault
  sys_ready_o, alarm_o
  grant_o                                     // TAP grant live
  status_o                                    // status_t, the system side's word
  cpu_req_valid_i, cpu_req_i                  // trans_req_t from the scheduler
  cpu_rsp_o                                   // cpu_rsp_t, one-cycle pulses

``cpu_rsp_t`` fields: ``accepted`` and ``refused`` (with ``refusal``) answer
an enter request in the cycle after it, ``finished`` carries the ``result``
of every transition that the CPU owns, ``released`` marks the return of the
resource from the CPU to none, and ``abort_done`` ends every abort request.

``bfs_cfg_regs``: the two banks and the active copy. Writes come from
``bfs_mode_ctrl`` (TAP bank) and the register block (CPU bank); the commit
and lock signals come from ``bfs_transition_seq`` only::

  write_valid_i[2], write_addr_i[2], write_data_i[2], write_strobe_i[2]
  write_refused_o[2]
  read_bank_i, read_addr_i, read_data_o        // one cycle read
  cpu_read_addr_i, cpu_read_data_o             // CPU bank, same cycle
  lock_i[2], unlock_i, locked_o[2]
  commit_i, commit_bank_i
  active_o                                     // scan_cfg_t
  bank_flush_slow_o[2]                         // slow-flush bit of each bank
  bank_quiesce_limit_o[2]                      // quiesce limit of each bank
  bank_flush_stagger_o[2], bank_slots_o[2]     // flush decision and edge slots of each bank
  lbist_seed_o, lbist_count_o, lbist_signature_o, lbist_mask_o
  lbist_skip_o[LBIST_SEEDS]                    // skip masks of the active copy
  lbist_table_ok_o                             // seed table and budget of the active copy passed
  lbist_budget_ok_o                            // budget of the active copy passed
  mbist_cfg_o, mbist_table_o[8]                // MBIST and element words of the active copy
  mbist_table_ok_o                             // MBIST words of the active copy passed
  mbist_status_i, repair_status_i, mbist_log_i[8]  // result words 0xC0 on, both read paths
  lbist_cores_i                                // lbist_cores_t, word 0xC6, both read paths

``bank_flush_stagger_o[b]`` is registered and shows a change of a word of
bank ``b`` two cycles after the word changes, so it is final from the
second cycle after the lock pulse ``lock_i[b]``. The active copy takes its
``flush_stagger`` from this flag at the commit. ``bfs_budget_check`` runs
on the locked bank, started by the lock pulse. It checks one seed per cycle
and the flush last, through a three-stage pipeline, so its result is final
in cycle ``S + 4`` after the lock pulse. An S of 0 checks the flush alone,
and an S above 16 is checked as 16.

``bfs_transition_seq``::

  trans_req_valid_i, trans_req_ready_o, trans_req_i
  trans_rsp_valid_o, trans_rsp_o
  busy_o, boot_done_o, core_held_o, check_failed_o
  quiesce_req_o, quiesce_ack_i
  bank_lock_o[2], bank_unlock_o, commit_o, commit_bank_o
  active_i                                     // scan_cfg_t after commit
  bank_flush_slow_i[2]                         // rate of an entry flush, from the owner's bank
  bank_quiesce_limit_i[2]                      // acknowledge wait, from the requesting bank
  scan_ctrl_o                                  // scan_ctrl_t
  scan_stat_i                                  // scan_stat_t
  check_vector_i[NUM_CHAINS]
  lbist_table_ok_i, lbist_done_i               // seed-table check, run finished
  mbist_table_ok_i, mbist_done_i               // MBIST word check, run finished
  mbist_boundary_i                             // the engine's boundary pulse
  repair_loaded_i                              // boot load of the repair chain finished
  key_stage_o, key_commit_o, key_drop_o        // keystream staging

``trans_rsp_t`` fields: ``result``, ``refusal`` and ``mode``. ``refusal``
names the cause of a refused commit (1 mode, 2 seed or memory BIST table,
3 wrapper codes, 0 none) and is kept when the WIR check before mission
fails and ``result`` becomes ``TRANS_WRAPPER_FAILED``. The table refusals of
``bfs_lbist`` and ``bfs_mbist``, ``wrapper_config_error`` and the TAP's
``REFUSE_NOT_ALLOWED`` for a refused commit are taken from ``refusal``.
``scan_ctrl_t`` fields: ``mode`` (active mode), ``open`` (pins open),
``run`` (patterns may start), ``stop`` (end at once, enables low),
``scan_enable`` (``core_scan_enable`` while no pattern runs),
``flush_shift`` (shift every chain with zero input this cycle),
``flush_check`` (this shift falls in the check window), ``flush_clear``
(clear the check vector), ``hold`` (``core_clock_enable`` zero).
``scan_stat_t`` fields: ``at_boundary`` (one-cycle pulse at each pattern
boundary), ``idle`` (no pattern running), ``phase``.

Register block
~~~~~~~~~~~~~~

``bfs_apb_regs`` is the APB slave. It decodes each access in its setup
cycle, registers the response and the CPU bank write, and reads the CPU
bank in the decode cycle::

  psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i
  pready_o, prdata_o, pslverr_o, irq_o
  status_i                                     // status_t from bfs_mode_ctrl
  lbist_status_i                               // lbist_status_t
  keystore_error_i, otp_error_i, alarm_i
  check_vector_i[NUM_CHAINS]
  bank_write_valid_o, bank_write_addr_o, bank_write_data_o, bank_write_strobe_o
  bank_locked_i                                // lock, lock pulse or run hold
  bank_read_addr_o, bank_read_data_i           // same cycle
  run_o, abort_o                               // one-cycle pulses
  run_done_i, run_error_i, abort_done_i        // interrupt causes
  run_refusal_i                                // refusal_e, shown in RESULT
  otp_req_valid_o, otp_req_ready_i, otp_req_o  // client of bfs_otp_ctrl
  otp_rsp_valid_i, otp_rsp_i

``bfs_scheduler`` runs in-field LBIST for the CPU::

  run_i, abort_i
  done_o, error_o, abort_done_o                // one-cycle pulses
  refusal_o                                    // refusal_e, written with error_o
  bank_hold_o                                  // CPU bank held before the lock
  bank_locked_i                                // lock of the CPU bank
  cpu_req_valid_o, cpu_req_o                   // trans_req_t to bfs_mode_ctrl
  cpu_rsp_i                                    // cpu_rsp_t
  lbist_status_i                               // lbist_status_t

Scan path
~~~~~~~~~

``bfs_capture_seq`` and ``bfs_scan_port`` turn ``scan_ctrl_t`` and the
active settings into ticks, phases, pin traffic and core enables, and own
every flop at the block boundary (``scan_in``, ``scan_out``,
``scan_strobe``, ``chain_in``, ``chain_out``, ``core_scan_enable``,
``core_clock_enable``). They drive the datapath units below.
``bfs_scan_port #(CFG, ctrl_t, active_t, lbist_t)`` holds the capture
sequencer::

  scan_ctrl_i                                  // scan_ctrl_t from bfs_transition_seq
  active_i                                     // scan_cfg_t
  scan_stat_o                                  // scan_stat_t
  check_vector_o[NUM_CHAINS]                   // OR of the flush check window
  tick_allow_i                                 // 0 withholds every tick, tied to 1 at the top
  scan_in_i, scan_out_o, scan_strobe_o         // the pins
  chain_in_o, chain_out_i                      // the core chains
  core_scan_enable_o, core_clock_enable_o[4 x NUM_CORES]

For LBIST the scan port adds these ports::

  lbist_ctrl_i                                 // lbist_ctrl_t from bfs_lbist
  lbist_tick_o                                 // lbist_tick_t to bfs_lbist
  lbist_chains_i[NUM_CHAINS]                   // chain input of LBIST shifts
  fold_chains_o[NUM_CHAINS]                    // the chain_out register

``lbist_ctrl_t`` fields: ``go`` (the next pattern may start), ``unload``
(the next pattern is the unload of the seed) and ``cores`` (the cores of the
seed, taken with every pattern start). ``lbist_tick_t`` fields: ``start`` (a
pattern starts, in sequencer time), and in the cycle in which
``fold_chains_o`` holds the chain outputs of the tick's first edge, one cycle
after that edge: ``shift`` (an LBIST shift), ``unload`` (it belongs to the
unload) and ``seed_end`` (last shift of the unload, or the unload itself when
L is zero). The PRPG steps in that cycle, which leaves the two cycles that
its registered outputs need before the next tick takes them, because a tick
takes at least four cycles.

For the keystream the scan port adds ``key_tick_valid_i``,
``key_tick_bits_i``, ``key_tick_take_o``, ``control_i``,
``control_ready_i`` and ``control_advance_o``, which connect to the tick and
control ports of ``bfs_keystream``. It issues a tick in compressed or full
scan only while the keystream offers one, and the first tick of a
compressed pattern only while the next butterfly control is complete. That
tick advances the control.

``bfs_decompressor #(CFG)``::

  clear_i                                      // ring to zero, wins over step
  step_i, inject_i[NUM_CHANNELS]               // one ring step
  chains_o[NUM_CHAINS]                         // phase shifter of the ring state

``bfs_compactor #(CFG)``::

  mask_shift_i, mask_in_i[NUM_CHANNELS]        // mask <= {mask_in, mask[N-1:C]}
  chains_i[NUM_CHAINS]
  channels_o[NUM_CHANNELS]                     // registered, one cycle after chains_i

``bfs_butterfly #(CFG, REGISTER_STAGE)``::

  data_i[NUM_CHAINS]                           // phase shifter outputs
  control_i[B]                                 // bit s x NUM_CHAINS / 2 + k switches k of stage s
  data_o[NUM_CHAINS]                           // one cycle after data_i

The register sits in front of stage ``REGISTER_STAGE`` (half the stages by
default), so the network closes timing at the full clock without moving
``chain_in`` relative to the strobe.

``bfs_scrambler #(CFG)``::

  load_i, key_i[2 x NUM_CHANNELS]              // keystream of a tick, taken when it is issued
  clear_i                                      // pins closed, held bits to zero
  scan_in_i, scan_in_o                         // pin to plain, XOR with key bits 0 to C-1
  out_enable_i, scan_out_i, scan_out_o         // plain to pin, key bits C to 2C-1, zero unless enabled

``bfs_phase_shifter #(CFG)`` is combinational and has no clock::

  ring_i[64]
  chains_o[NUM_CHAINS]                         // taps of the phase shifter table

``bfs_prpg #(CFG)``::

  load_i, seed_i[64]                           // load wins over step
  step_i                                       // ring step without injection
  chains_o[NUM_CHAINS]                         // phase shifter of the PRPG state

``bfs_misr #(CFG)``::

  clear_i                                      // wins over step
  step_i, chains_i[NUM_CHAINS]                 // chain j folds into bit j mod 64
  signature_o[64]

``bfs_lbist #(CFG, ctrl_t, tick_t)`` holds the PRPG and the MISR::

  scan_ctrl_i                                  // mode, run and stop are read
  seeds_i, seed_i[16], count_i[16]             // active configuration
  signature_i[16], mask_i[NUM_CHAINS]
  skip_i[16]                                   // skip mask of each seed, MAX_CORES bits
  pattern_o                                    // lbist_ctrl_t
  tick_i                                       // lbist_tick_t
  chains_o[NUM_CHAINS]                         // registered, to lbist_chains_i
  fold_i[NUM_CHAINS]                           // from fold_chains_o
  table_refused_i                              // sets lbist_config_error
  budget_refused_i                             // sets lbist_budget_error and lbist_config_error
  done_o                                       // every seed compared, until run falls
  status_o                                     // lbist_status_t

Authentication and key store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bfs_auth``::

  req_valid_i, req_ready_o, req_i              // auth_req_t
  rsp_valid_o, rsp_o                           // auth_rsp_t
  status_o                                     // auth_status_t
  entropy_valid_i, entropy_ready_o, entropy_data_i
  cmac_req_valid_o, cmac_req_ready_i, cmac_req_o
  cmac_rsp_valid_i, cmac_rsp_i
  otp_req_valid_o, otp_req_ready_i, otp_req_o  // client of bfs_otp_ctrl
  otp_rsp_valid_i, otp_rsp_i
  keystore_status_i
  log_next_slot_i, log_lifetime_fails_i, log_full_i, lock_permanent_i
  grant_i                                      // session key cleared when it falls
  kill_i                                       // from auth_kill_o, ends a nonce draw
  session_key_o, session_key_valid_o           // valid from a grant to the next request

``bfs_keystore``::

  otp_req_valid_o, otp_req_ready_i, otp_req_o  // client of bfs_otp_ctrl
  otp_rsp_valid_i, otp_rsp_i
  program_valid_i, program_error_i               // program reports of bfs_otp_ctrl
  program_addr_i, program_wdata_i
  status_o                                     // keystore_status_t
  test_key_o, scan_key_o
  log_next_slot_o, log_lifetime_fails_o, log_full_o, lock_permanent_o

The decoder units handle one record at a time, and the syndromes of the
next record accumulate while the solver and the search work on the last::

  bfs_rs_syndrome #(CFG)
    start_i, byte_valid_i, byte_i[8], last_i   // record bytes, first to last
    syndromes_o[2 x RS_T], done_o              // [i] is S(i + 1), done a cycle after the last byte

  bfs_rs_solver #(CFG)
    start_i, syndromes_i[2 x RS_T]
    done_o                                     // at most 5 x RS_T cycles after start_i
    lambda_o[RS_T + 1], omega_o[RS_T]          // held until the next start
    lambda_degree_o, omega_below_o             // deg omega < deg lambda

  bfs_rs_chien #(CFG)
    start_i, lambda_i, omega_i
    valid_o, group_o, last_o                   // group g holds record bytes 8g to 8g + 7
    root_o[8], omega_value_o[8], odd_value_o[8]

  bfs_rs_forney #(CFG)
    start_i, lambda_degree_i, omega_below_i
    valid_i, group_i, last_i, root_i, omega_value_i, odd_value_i
    error_valid_o, error_group_o, error_o[8]   // value XORed into each byte of the group
    decision_valid_o, correctable_o            // root count equals deg lambda, omega below

``bfs_gf_mul`` (``a_i``, ``b_i``, ``product_o``), ``bfs_gf_inv``
(``value_i``, ``inverse_o``, zero maps to zero) and ``bfs_aes_sbox``
(``data_i``, ``data_o``) are combinational and have no clock.

``bfs_otp_ctrl`` has one client port per client (``client0_`` key store,
``client1_`` authenticator, ``client2_`` register block, ``client3_`` repair
controller), the OTP pins and ``otp_error_o``. It keeps at most four
requests outstanding and routes each response back to its client.
``program_valid_o``, ``program_addr_o`` and ``program_wdata_o`` report
every program whose response returns without an error, one cycle after that
response, and ``program_error_o`` with ``program_addr_o`` reports every
program whose response carries an error in the same way. The key store ORs
the reports without an error into its copy of the attempt log, the advance
word and the lock word, so its outputs always equal what a boot would read,
and its repair slot states take both kinds.

Crypto
~~~~~~

``bfs_cmac``::

  req_valid_i, req_ready_o, req_i              // cmac_req_t
  rsp_valid_o, rsp_o                           // cmac_rsp_t
  aes_req_valid_o, aes_req_ready_i, aes_req_o  // aes_req_t
  aes_rsp_valid_i, aes_rsp_i

``bfs_aes_arbiter``: client 0 the CMAC sequencer, client 1 the keystream,
client 0 first. It holds the key inputs ``test_key_i``, ``scan_key_i`` and
``session_key_i`` and selects by ``key_select``. ``session_key_i`` is the
keystream's own copy of the key (``key_o``), not the authenticator's.

``bfs_keystream #(CFG, type rsp_t)``::

  session_key_i                                // from bfs_auth, loaded at stage_i
  stage_i, commit_i, drop_i                    // from bfs_transition_seq
  grant_i, open_i                              // everything cleared while both are low, or on drop_i
  aes_req_valid_o, aes_req_ready_i, aes_req_o  // client 1 of bfs_aes_arbiter, one request at a time
  aes_rsp_valid_i, aes_rsp_i
  key_o                                        // zero while stale blocks are still out
  tick_valid_o, tick_bits_o[2 x NUM_CHANNELS]  // bit j is stream 0 bit 2 x NUM_CHANNELS x t + j
  tick_take_i
  control_o[B], control_ready_o                // current pattern, next pattern complete
  control_advance_i                            // next becomes current

A stage loads the key only when none is held, so later stages under the
same grant leave the stream running. Ticks and control are offered only
after a commit. Stream 0 blocks wait in a FIFO of four. A stream 0 block is
requested first while fewer than R are held, in flight or requested,
otherwise a stream 1 block while the next control is incomplete, otherwise
a stream 0 block while the FIFO has room. R is one before the first tick
under the key, and afterwards 1 + ceil(64 / T) but at most four, where T is
``SHIFT_DIV x 64 / NUM_CHANNELS``, the cycles in which the ticks use up one
block (three at the default, four at 16 channels).

``bfs_aes``::

  in_valid_i, in_ready_o, key_i, block_i
  out_valid_o, out_block_o                     // 20-cycle interval, latency at most 22
