Top-level verification
======================

The top level is verified by a C++ testbench around a Verilator model of
``tb_top``, which instantiates ``bfs_top`` and the sample core at one build
point. The expected values come from a transaction-level model of the block
(``dv/model/bfs_model.h``) and the scan path model (``dv/model/scan_model.h``),
both written from the interface specification, and from OpenSSL for every
CMAC. The model encodes the key records of the OTP image and decodes them
at boot with its own bounded-distance decoder. Both are checked against
python reedsolo and galois in every run of the suite.

Testbench
---------

The harness advances simulated time in picoseconds. ``clk`` toggles every
1,111 ps (450 MHz) and each half period of ``tck`` is drawn between 9,000 and
11,000 ps, so a TCK edge falls every 4.5 ``clk`` cycles on average and the two
clocks never keep a fixed phase. At each rising edge of ``clk`` every agent
first samples the outputs, then the edge is evaluated, then the agents drive
the inputs for the next cycle.

.. list-table::
   :header-rows: 1

   * - part
     - behaviour
   * - JTAG driver
     - drives TMS and TDI at the falling edge of ``tck`` and samples TDO at
       the rising edge, tracks the sixteen TAP states, runs IR and DR scans,
       Test-Logic-Reset by TMS and ``trst_n`` with TMS held high. A scan can
       stop in Exit1-DR, so a test can hold ``tck`` and place Update-DR on a
       chosen cycle.
   * - OTP model
     - 256 words, bits only set by a program. Read latency 8 (23 on the
       second default run), program latency 32, responses in order. Random
       ``otp_req_ready`` backpressure, error injection on a chosen request.
       Accesses in flight are lost when ``rst_n`` falls, as in a power cut.
   * - entropy model
     - random ``entropy_valid`` with stall windows and scripted words. A
       raised word is held until it is taken.
   * - tester
     - follows ``scan_strobe``, records ``scan_out`` and changes its plain
       scan-in data only in the cycle after a strobe. At each grant it
       computes the session key itself, as OpenSSL CMAC under the scan key
       over the captured nonce and level, drives every ``scan_in`` bit XORed
       with its own keystream and decrypts every ``scan_out`` bit. While the
       pins are closed ``scan_in`` toggles at random.
   * - APB and mission agents
     - one APB access at a time, and mission words to the sample core with
       its results recorded.
   * - fault knobs
     - ``quiesce_ack`` can be withheld, and any chain of the sample core
       can be stuck at one in its middle cell.

Each test builds a new model with ``+verilator+rand+reset+2`` and
``--x-initial unique`` on its own named seed. Resets start high, so that
their first fall reaches every asynchronous reset. A simulator assertion,
an exception or the watchdog (3,000,000 cycles) fails the test.

Checkers
--------

The checkers below run in every cycle of every test.

.. list-table::
   :header-rows: 1

   * - checker
     - rule
   * - reset values
     - while ``rst_n`` is low: scan pins, ``chain_in``, core enables,
       ``alarm_o``, ``irq_o``, ``pready``, ``entropy_ready`` and
       ``otp_req_valid`` are 0 and ``quiesce_req`` is 1 (from the second
       cycle after power-on, because the simulator applies a reset that
       starts low only at the first edge)
   * - closed pins
     - no ``scan_strobe`` and a zero ``scan_out`` unless the test expects a
       session, no strobe before a verified flush, no strobe once an abort
       has crossed (16 cycles after Update-DR)
   * - verified flush
     - ``quiesce_req`` falls and the first strobe comes only after at
       least ``MAX_CHAIN_LEN + FLUSH_VERIFY`` consecutive shifts with a zero
       ``chain_in``, the last ``FLUSH_VERIFY`` of them with a zero
       ``chain_out``, since any tester shift, capture pulse or ``rst_n``
   * - mission
     - while ``quiesce_req`` is low, ``core_scan_enable`` is 0 and
       ``core_clock_enable`` all ones (the falling cycle is checked by its
       own test)
   * - compressed scan
     - mask and fill ticks carry a zero ``scan_out``. Shift ``k`` of the
       session puts the phase shifter outputs of the ring state before tick
       ``k``, permuted by the butterfly of the pattern, on ``chain_in``, and
       tick ``k`` carries the compaction of the ``chain_out`` seen at shift
       ``k`` under the pattern's X-mask, scrambled
   * - full scan
     - ``chain_in`` of each shift is the stitch of the previous tick's
       ``scan_in`` and the current ``chain_out``, ``scan_out`` is the last
       chain of each stitch
   * - pattern shape
     - ticks inside a pattern come at least ``SHIFT_DIV`` cycles apart, and
       in every later cycle of a longer gap (a withheld tick) ``scan_out`` is
       zero, as it is from the end of a capture phase to the first tick of
       the next pattern. Every shift follows its strobe by the delay of the
       first shift of the session, so a withheld tick shifts no chain. Each
       pattern shifts L (or M x L) times, the capture phase is D dead
       cycles, launch and capture pulses of groups 0 to 3 with G idle cycles
       between groups, and at least D dead cycles
   * - OTP and entropy
     - at most four OTP requests outstanding, no entropy word taken
       without a pending challenge
   * - TAP
     - ``tdo_oe`` high exactly in Shift-IR and Shift-DR, IR capture 0x01,
       RESPONSE capture zero
   * - alarm and interrupt
     - ``alarm_o`` never falls without ``rst_n``, ``irq_o`` stays low
   * - status
     - at the points a test chooses, the STATUS word equals the model in
       every field. ``refusal`` is compared after a refused request only,
       and the transient bits (``boot_busy``, ``transition_busy``, bank
       locks) are not compared

Build points
------------

.. list-table::
   :header-rows: 1

   * - target
     - chains
     - channels
     - ``MAX_CHAIN_LEN``
     - ``RS_T``
     - ``SHIFT_DIV``
     - ``GRANT_IDLE_LOG2``
     - tests
   * - ``top-default``
     - 256
     - 8
     - 1,024
     - 4
     - 4
     - 24
     - all but the idle expiry, then four again with OTP read latency 23
   * - ``top-small``
     - 64
     - 2
     - 64
     - 2
     - 4
     - 24
     - sweep set
   * - ``top-mid``
     - 128
     - 4
     - 256
     - 3
     - 4
     - 24
     - sweep set
   * - ``top-large``
     - 512
     - 16
     - 4,096
     - 8
     - 6
     - 24
     - sweep set and ``abort_in_keystream_stall``
   * - ``top-idle``
     - 64
     - 2
     - 64
     - 2
     - 4
     - 12
     - idle expiry, one compressed session and ``idle_expiry_rekeys``

The sample core has 32 cells per chain at every point. The sweep set is
``compressed_manufacturing``, ``full_returned``, ``abort_phases``,
``flush_two_stuck_chains``, ``rst_mid_shift_compressed``,
``reauthenticate``, ``config_interleave`` and the four record tests.
``top-records`` checks the model's RS encoder against reedsolo for ``RS_T``
2, 3, 4 and 8. At the same points it checks that reedsolo and galois both
decode every corrupted record of ``record_parity_errors`` and
``record_correctable_errors`` to the clean codeword, decode the device record
of ``record_miscorrection`` to its neighbour, and decode neither the scan key
record of ``keystore_error`` nor the test key record of
``record_five_errors``.

The model's decoder is written from the textbook. It computes the syndromes
at alpha^1 to alpha^(2 x ``RS_T``), solves the key equation with the classic
Berlekamp-Massey iteration, searches the ``32 + 2 x RS_T`` positions of the
shortened code, and takes the error values from Forney's formula. A record
decodes only when ``deg Lambda`` is at most ``RS_T`` and equals the number
of roots found inside the shortened length. ``top-records`` compares the
model's decision and decoded word with those of reedsolo and galois for
every corrupted record above and for a sweep on the fixed seed
``seed_decode_sweep``. The sweep holds twelve random records for each count
from 0 to ``2 x RS_T + 2`` byte errors, and six records for each count from
``RS_T + 1`` to ``2 x RS_T`` that lie within ``RS_T`` of another codeword, so
the decoders must agree on miscorrections as well as on failures.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``idcode_and_reset_values``
     - IDCODE, BYPASS length, reset values of the TAP bank, masked
       read-back of written words
   * - ``compressed_manufacturing``, ``compressed_personalized``,
       ``compressed_returned_level2``, ``compressed_returned_level3``,
       ``full_returned``
     - full authentication through the TAP, entry to the scan mode, three
       patterns checked pin for pin, abort to mission within its bound
   * - ``refuse_level2_field``, ``refuse_level3_manufacturing``,
       ``refuse_level3_personalized``, ``refuse_advance_manufacturing``
     - challenge refused with ``REFUSE_NOT_ALLOWED``
   * - ``refuse_full_at_level2``, ``refuse_lbist``,
       ``refuse_compressed_at_level1_field``
     - grant made, the commit check ends the transition in mission with
       ``REFUSE_NOT_ALLOWED`` and the pins stay closed
   * - ``trst_in_challenge_window``
     - ``trst_n`` after the nonce is issued, the response to it fails, a
       new challenge opens a session
   * - ``stale_nonce``
     - response to the first of two nonces fails
   * - ``third_attempt``
     - two wrong responses, the third opens a session
   * - ``entropy_stall``
     - 30,000 stalled cycles, CHALLENGE shows valid = 0 and
       ``nonce_pending``, the nonce follows the stall
   * - ``entropy_repeat``
     - six equal words raise ``entropy_alarm`` and ``alarm``, the nonce
       is drawn from the accepted words
   * - ``nonce_repeat``
     - a second nonce equal to the first is drawn again
   * - ``three_strikes``
     - three failures lock the TAP, ``trst_n`` keeps the lock, ``rst_n``
       clears it
   * - ``lifetime_lock``
     - fifteen logged failures and one more program the lock word, the
       lock holds after boot
   * - ``log_full_at_boot``
     - the last slot is used, then challenges are refused with
       ``REFUSE_LOG_FULL``, also after boot
   * - ``attempt_log_cut``
     - ``rst_n`` in every cycle from the RESPONSE update to the cycle
       after the pass write ends, then the log holds no pass without its
       attempt, no other bit was set and the lifetime count matches the log
   * - ``rst_tck_stopped``
     - RESPONSE update, ``tck`` stopped, ``rst_n`` after 0 to 40 cycles,
       boot, ``tck`` resumed: at most one slot used and at most one failure
   * - ``grant_expiry_trst``, ``grant_expiry_tlr``
     - TAP reset in compressed scan ends the session
   * - ``grant_expiry_idle``
     - tester silent in compressed scan, the grant ends no earlier than
       2^GRANT_IDLE_LOG2 cycles after the last delivered command and
       reaches mission within the abort bound after it
   * - ``abort_phases``
     - CONFIG abort while waiting for the acknowledge (no flush follows),
       in the flush, in mask, fill and shift ticks and at up to 40 points
       before the capture (until an abort falls between a launch and its
       capture pulse), each within ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32``
       cycles of Update-DR plus 16 for the crossing
   * - ``quiesce_timeout``
     - acknowledge withheld, transition refused with ``quiesce_timeout``
   * - ``rst_mid_shift_compressed``, ``rst_mid_shift_full``
     - ``rst_n`` alone in a shift tick, a CHALLENGE update, an APB read
       and entropy valid in the first cycle after release, boot flush before
       ``quiesce_req`` falls, the dropped challenge is not served
   * - ``trst_alone``
     - ``trst_n`` in the middle of a CONFIG scan ends the session, IR
       reads IDCODE
   * - ``reauthenticate``
     - a challenge in a session ends it at its boundary, the new session
       runs with another chain length
   * - ``apply_new_settings``, ``apply_without_grant``
     - apply under a grant reopens without releasing the core, apply
       without a grant is refused with ``REFUSE_NO_GRANT``
   * - ``flush_one_stuck_chain``, ``flush_two_stuck_chains``
     - chain outputs stuck at one (the second pair on one compactor
       channel and one MISR bit): pins closed, ``quiesce_req`` held,
       ``core_clock_enable`` zero, alarm, check vector read at 0xE0, repair
       and abort return to mission
   * - ``challenge_no_gap``
     - CHALLENGE captured straight after the request shows valid = 0
   * - ``config_interleave``
     - CONFIG writes and reads between CHALLENGE and RESPONSE, and at the
       default point a write during the flush refused with
       ``cfg_write_refused``
   * - ``mission_compare``
     - mission results of the sample core after a session equal those of
       a run from reset
   * - ``lifecycle_advance``
     - level 7 in the field programs the returned bit, then a level 3
       challenge opens full scan
   * - ``keystore_error``, ``otp_error_on_attempt``
     - a record with ``RS_T + 1`` byte errors locks the TAP with
       ``keystore_error``, an OTP error on the attempt program raises the
       alarm and locks the TAP
   * - ``record_parity_errors``
     - ``RS_T`` byte errors in the parity bytes of each of the three
       records: boot without ``keystore_error`` or alarm, the device ID in
       CHALLENGE and the lifecycle in STATUS unchanged, a response under
       the original test key opens compressed scan, and the scan checker
       follows the session key of the original scan key
   * - ``record_correctable_errors``
     - as above with ``RS_T`` byte errors at random positions of each
       record, the first in the key bytes (for the device record, one in
       the lifecycle byte with its two low bits changed and one in the
       device ID)
   * - ``record_five_errors``
     - ``RS_T + 1`` byte errors at random positions of the test key
       record, chosen so that reedsolo and galois fail to decode:
       ``keystore_error``, alarm, mode locked, and a challenge refused with
       ``REFUSE_LOCKED``
   * - ``record_miscorrection``
     - ``RS_T + 1`` byte errors in the device record that move it to within
       ``RS_T`` of the codeword whose device ID differs in its last byte
       (0x5A): boot without ``keystore_error``, that device ID in CHALLENGE,
       and a response computed over it opens compressed scan
   * - ``boot_stuck_chain``
     - a chain stuck at boot keeps the core held with the alarm and the
       check vector, a clean boot releases it
   * - ``otp_error_at_boot``
     - an OTP error on a boot read sets ``keystore_error`` and locks the TAP
   * - ``apb_access``
     - every APB access completes in two cycles, non-secure, partial,
       read-only and unmapped accesses raise ``pslverr``
   * - ``response_overrun``
     - two RESPONSEs while the OTP stalls the first: either ``overrun`` and
       one attempt, or two attempts in order
   * - ``slow_flush``
     - with the slow-flush bit in the TAP bank, grant to open takes
       ``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV`` cycles (at most 200
       more), and the abort reaches mission within that flush plus 32
   * - ``quiesce_release_order``
     - ``quiesce_req`` does not fall before the enables reach mission
   * - ``random_sessions_a`` to ``_c``
     - fourteen random steps (sessions in either scan mode with random D
       and G, patterns, aborts, wrong responses, bank writes and reads,
       status checks) with random OTP latency and backpressure

Scrambler
~~~~~~~~~

The tester restarts its keystream at tick 0 and pattern 0 under the key of
every new grant, and continues both counters across every later transition
of the grant. The tick counter runs over every strobed tick in either scan
mode, the pattern counter over compressed-scan patterns only. The model
computes each keystream block with OpenSSL AES-128 from the counter block of
the specification. Every test that opens a scan session therefore checks the
scrambled pins, the previous tests included. The tests below are added to
the default run, and ``scramble_compressed``, ``scramble_full``,
``keystream_underrun``, ``challenge_rekeys``, ``abort_in_entry_flush``,
``apply_keeps_stream``, ``scramble_random_a`` and
``scramble_extreme_settings`` to the sweep set.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``scramble_compressed``
     - four compressed patterns bit for bit, the butterfly moves chain
       inputs, the tester's tick count equals the strobes
   * - ``scramble_full``
     - two full-scan patterns bit for bit, no butterfly pattern counted
   * - ``scramble_wrong_key``
     - a tester whose scan key differs in one bit, in compressed and in full
       scan: every checked pattern shows a mismatch, counted in the test
   * - ``scramble_extreme_settings``
     - under one grant at level 3: F = 255 with L = 1, then applies to
       L = ``MAX_CHAIN_LEN``, to full scan with L = 1, and to F = 255 with
       L = 2, each checked bit for bit
   * - ``keystream_underrun``
     - compressed sessions with L = 1, 8 and 24 (8 and 40 above 12
       channels), six patterns each checked bit for bit with the stall rules
       of the pattern shape checker, then one session at the shortest L
       whose keystream load is at most 0.9. The load is the cycles of the
       AES blocks a pattern needs, at 20 each, over the cycles of its ticks
       and capture phase. Stall cycles are those inside a pattern plus the
       excess of each gap between patterns over the shortest gap of the
       test. Every L with a load above 1.1 (all short L at the default and
       the large point) must stall
   * - ``challenge_rekeys``
     - a challenge in a session, with entropy always valid, ends it at its
       boundary. The next grant takes a new key and its session is checked
       from tick 0
   * - ``abort_in_entry_flush``, ``trst_in_entry_flush``,
       ``tlr_in_entry_flush``, ``rst_in_entry_flush``
     - twice, a CONFIG abort, ``trst_n``, Test-Logic-Reset or ``rst_n`` 60
       shifts into the entry flush (half of it at the small point), while
       the FIFO and the first butterfly control fill: no strobe, mission
       within the abort bound (for ``rst_n``, a boot and its flush). A third grant then
       opens a session checked from tick 0
   * - ``abort_at_entry_commit``
     - 23 grants, each with a CONFIG abort whose Update-DR comes 44 to 0
       cycles (in steps of 2) before the first strobe of a reference
       session, counted from the rise of ``quiesce_req``. A session that
       opens before the abort arrives is checked from tick 0. Cover points
       for sessions that opened and that did not, then a session of a
       further grant is checked from tick 0
   * - ``rst_mid_session_rekeys``
     - ``rst_n`` in a shift tick of a compressed and of a full-scan session,
       then a session checked from tick 0 under the next key
   * - ``apply_keeps_stream``
     - apply of a longer L with another F, then full scan, then a shorter
       compressed L, all under one grant at level 3: both counters
       continue, the pattern counter over the compressed patterns only
   * - ``failed_flush_keeps_stream``
     - a chain stuck at one when an apply starts: the flush fails with the
       grant kept and the core held, then the repaired chain and a second
       apply open a session whose tick and pattern counters continue
   * - ``refused_mode_then_apply``
     - a level 2 grant with full scan in the TAP bank: the commit refuses
       the mode, then an apply of compressed scan under the same grant opens
       a session checked from tick 0 under the grant's key
   * - ``abort_in_keystream_stall``
     - three times, at L = 1, a CONFIG abort whose update comes 40 to 80
       cycles after the last tick of a pattern, while the first tick of the
       next waits for keystream: mission within the abort bound, no further
       strobe, and a cover point for an abort before the withheld tick. Run
       at the default and the large point only, where L = 1 stalls
   * - ``mission_round_trip_keeps_stream``
     - an apply to mission from a compressed session keeps the grant, and
       an apply back into compressed scan 2,000 cycles later continues both
       counters under the same key
   * - ``lbist_round_trip_keeps_stream``
     - an apply to LBIST (one seed, four patterns) from a compressed
       session and an apply back under the same grant: the run shows its
       capture pulses with the pins closed and leaves to mission, then
       both counters continue. The LBIST result is not checked here
   * - ``idle_expiry_rekeys``
     - at the idle point, a silent tester lets the grant of a compressed
       session expire, then the next grant's session is checked from tick 0
   * - ``entropy_stall_in_session``
     - entropy stalled for 40,000 cycles from the start of a session. A
       challenge ends the session, CHALLENGE shows valid = 0 until the stall
       ends, and the session of the next grant is checked from tick 0
   * - ``scramble_random_a``, ``scramble_random_b``
     - twelve random steps at level 3 (sessions in either mode with random
       L, F, D and G, patterns, applies, aborts, ``trst_n``, a challenge in
       a session) with random OTP and entropy backpressure

A CMAC request and a keystream request cannot meet at the AES engine at the
top level. The CMAC sequencer runs only between the issue of a nonce and the
response, and a challenge ends a running session, which clears the
keystream, before its nonce is drawn. The keystream block in flight at that
clear returns long before the exit flush ends. The CMAC unit test drives
keystream requests against CMAC requests on the shared engine.

``make measure-keystream-stalls`` runs one grant at the default and the
large point and applies a series of chain lengths within it. For each L it
skips three patterns and averages the next four. A withheld tick inside a
pattern counts the cycles past its due time, and the boundary gap, from the
last strobe of a pattern to the first of the next, counts beyond the
shortest gap seen at that point. It prints the stall cycles per pattern and
the shortest L from which no longer L stalls.

.. list-table::
   :header-rows: 1

   * - point
     - L
     - ticks a pattern
     - withheld inside
     - first-tick wait
     - stall cycles a pattern
   * - default
     - 1
     - 45
     - 0
     - 71
     - 71
   * - default
     - 24
     - 68
     - 0
     - 39
     - 39
   * - default
     - 40
     - 84
     - 0
     - 18.8
     - 18.8
   * - default
     - 48 to 200
     - 92 to 244
     - 0
     - 0
     - 0
   * - large
     - 8
     - 48
     - 0
     - 295
     - 295
   * - large
     - 200
     - 240
     - 0
     - 103
     - 103
   * - large
     - 250
     - 290
     - 0
     - 53
     - 53
   * - large
     - 300 to 4,000
     - 340 to 4,040
     - 1
     - 0
     - 1

At the default point no tick is withheld from L = 48 (92 ticks a pattern),
against about 110 ticks in the keystream budget of the architecture. Below
that the stalls fall only on the first tick of each pattern, which waits for
its butterfly control. At 16 channels with ``SHIFT_DIV`` 6 one tick early in
the mask phase of every pattern is withheld for one cycle at every L up to
4,000, so no L free of stalls was found there.

``make measure-grant-to-open`` gives the same figures with the scrambler as
in the results below (147, 339, 1,107 and 4,179 cycles), with the FIFO and
the first butterfly control filled during the flush. The first pattern has
no withheld tick, except one cycle at the large point.

Cover points
------------

``abort_phases`` prints the phase in which each abort landed and fails
unless the acknowledge wait, flush, mask, fill, shift and capture phases
and one abort between a launch and its capture pulse are all hit. Every
test prints the number of shifts and capture phases checked against the
model.

Results
-------

The suite was run with ``make top-default top-small top-mid top-large
top-idle`` with the scrambler in the design. ``top-records`` was not run
again, and its figure is from the design before the scrambler.
``lbist_round_trip_keeps_stream`` fails because LBIST is refused at its
commit until it is built.

.. list-table::
   :header-rows: 1

   * - target
     - passed
     - failed
   * - ``top-records``
     - 774
     - 0
   * - ``top-default``
     - 75, then 4 at read latency 23
     - 1
   * - ``top-small``, ``top-mid``
     - 19 each
     - 0
   * - ``top-large``
     - 20
     - 0
   * - ``top-idle``
     - 3
     - 0

``make measure-grant-to-open`` measures the cycles from the rise of
``quiesce_req`` to the first ``scan_strobe`` with the full-rate flush.

.. list-table::
   :header-rows: 1

   * - ``MAX_CHAIN_LEN``
     - cycles
     - limit
   * - 64
     - 147
     - 264
   * - 256
     - 339
     - 456
   * - 1,024
     - 1,107
     - 1,224
   * - 4,096
     - 4,179
     - 4,296

LBIST and the APB register block were not exercised beyond
the refusals and APB completion that the specification states for them. The
correcting decoder is also tested by ``unit-rsdec`` and through the
key-store load of ``unit-syndrome``. The tests with corrupted records
check the status, the challenge and the session against the model booted
from the corrupted image.
