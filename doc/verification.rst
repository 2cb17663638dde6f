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
     - follows ``scan_strobe``, records ``scan_out`` and changes ``scan_in``
       only in the cycle after a strobe. While the pins are closed
       ``scan_in`` toggles at random.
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
       ``k`` on ``chain_in``, and tick ``k`` carries the compaction of the
       ``chain_out`` seen at shift ``k`` under the pattern's X-mask
   * - full scan
     - ``chain_in`` of each shift is the stitch of the previous tick's
       ``scan_in`` and the current ``chain_out``, ``scan_out`` is the last
       chain of each stitch
   * - pattern shape
     - ticks inside a pattern come ``SHIFT_DIV`` cycles apart, each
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
     - sweep set
   * - ``top-idle``
     - 64
     - 2
     - 64
     - 2
     - 4
     - 12
     - idle expiry and one compressed session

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

LBIST
~~~~~

The expected signature of every seed comes from the model. The sample core
model (``dv/model/core_model.h``) holds the scan cells of
``bfs_sample_core`` in its flat order (cell ``p`` of chain ``j`` at
``p x NUM_CHAINS + j``), the mission flops in the low 303 cells with their
capture function, the filler capture, the four capture groups and the stuck
cell in the middle of each chain. The run model (``dv/model/lbist_model.h``)
drives that core through the run order of the interface specification: seed
load, shift ticks with the phase shifter outputs of the PRPG as
``chain_in``, the MISR fold of the chain outputs before each shift under the
static mask, the launch and capture pulses of groups 0 to 3, the unload and
the compare. The model also applies the seed-table check of a commit into
LBIST.

Two more checkers run in every cycle of the LBIST tests.

.. list-table::
   :header-rows: 1

   * - checker
     - rule
   * - core model
     - the core model, clocked with the inputs that the sample core sees
       (chain inputs, enables, quiesce, mission traffic, stuck cells),
       shows the same ``chain_out``, ``quiesce_ack``, ``mission_ready`` and
       results as the core, from the first ``core_rst_n``
   * - LBIST run order
     - after the grant or apply, exactly ``MAX_CHAIN_LEN + FLUSH_VERIFY``
       flush shifts with a zero ``chain_in``, then every shift of the run
       carries the model's ``chain_in`` (zero in the unload) and sees the
       model's ``chain_out``, ticks inside a pattern and the unload come
       ``SHIFT_DIV`` cycles apart, every capture phase is D dead cycles, the
       launch and capture pulses of groups 0 to 3 with G idle cycles
       between groups, and at least D dead cycles, the run ends with exactly
       ``MAX_CHAIN_LEN + FLUSH_VERIFY`` zero shifts before ``quiesce_req``
       falls, and ``quiesce_req`` stays high throughout. The closed-pins
       checker sees no strobe and a zero ``scan_out``

Seed tables are drawn on ``seed_lbist_table``. Chains 5 and 69 (5 and 37 at
the 64-chain point) are removed by the static mask. The
chain length L is the core's 32 cells unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``lbist_core_model``
     - secret load and mission words, a compressed session with four
       patterns and an abort, more mission words, then a run of two seeds.
       The core model follows the core in every cycle
   * - ``lbist_manufacturing``, ``lbist_personalized``, ``lbist_field``,
       ``lbist_returned``
     - level 1 grant with mode LBIST and four seeds: the run passes, STATUS
       read during the run shows ``lbist_running`` and mode LBIST. Under
       the same grant, apply with one wrong signature (seed 1, 2 or 3 by
       lifecycle) and then with a second wrong one on seed 3: every seed
       still runs, ``lbist_first_fail`` names the lowest wrong seed, and
       ``lbist_done``, ``lbist_pass``, mode, owner and level equal the model
   * - ``lbist_stuck_fault``
     - one chain with its middle cell stuck at 0, table of the fault-free
       core, seed 0 with a count of zero: the run fails on the seeds that the
       faulty core model predicts and names the first of them
   * - ``lbist_one_seed``, ``lbist_sixteen_seeds``, ``lbist_count_one``,
       ``lbist_count_zero``
     - one seed of five patterns, sixteen seeds of one to three patterns, a
       single pattern, and a count of zero between two seeds
   * - ``lbist_full_total``
     - sixteen seeds whose counts add up to 2^20, with L = 1, D = 1 and
       G = 0, at the 64-chain point only (``make top-lbist-total``)
   * - ``lbist_refuse_seeds_zero``, ``lbist_refuse_seeds_seventeen``,
       ``lbist_refuse_total_zero``, ``lbist_refuse_total_over``,
       ``lbist_refuse_zero_seed``
     - S = 0, S = 17, counts adding up to 0, counts adding up to
       2^20 + 1, and an all-zero seed 1: the flush runs, the commit ends in
       mission with ``REFUSE_NOT_ALLOWED`` and ``lbist_config_error``, no
       run shift follows. Apply of a valid table under the same grant runs
       and clears ``lbist_config_error``
   * - ``lbist_refuse_access``
     - apply without a grant (``REFUSE_NO_GRANT``), a challenge for level 0,
       and level 1 grants with mode compressed scan and with the undefined
       mode code 5 in the TAP bank (``REFUSE_NOT_ALLOWED``, no
       ``lbist_config_error``)
   * - ``lbist_abort_phases``
     - CONFIG abort in the entry flush, a shift tick, the unload, the exit
       flush, and at update points one cycle apart over the capture phase
       of a pattern: mission within ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32``
       cycles of the delivery (Update-DR plus 16), ``lbist_done`` clear
       unless the run had finished
   * - ``lbist_apb_abort_capture``
     - APB abort placed between the launch and the capture pulse of each
       group in turn: the capture pulse does not follow and the block
       reaches mission within the abort bound
   * - ``lbist_rst_mid_run``, ``lbist_trst_mid_run``
     - ``rst_n`` alone in a run, with an APB read at release: boot flush,
       results and grant cleared, a new run passes. ``trst_n`` in a run ends
       it within the abort bound
   * - ``lbist_challenge_mid_run``
     - a challenge in a run ends it at the next pattern boundary through the
       flush before the nonce is issued

``top-small``, ``top-mid`` and ``top-large`` also run ``lbist_core_model``,
``lbist_manufacturing``, ``lbist_stuck_fault``, ``lbist_count_zero`` and
``lbist_abort_phases``. ``lbist_abort_phases`` prints the phase of each
abort and fails unless the entry flush, shift, unload, capture and exit
flush phases and a launch without its capture for each of the four groups
are hit.

Stuck-at coverage
~~~~~~~~~~~~~~~~~

``make measure-stuck-at`` measures the stuck-at coverage of the sample core
under the patterns of one LBIST run at the top level. The target is outside
``make test`` because of its run time (about 14 minutes, with the fault
simulation on two threads). It prints the configuration of the run,
the number of faults, detected and undetected, and the coverage, and writes the
undetected faults to ``build/faultsim/undetected.txt``.

The sample core is synthesized at its default size (256 chains of 32 cells)
with ``FAULT_INJECTION`` at 0, by the project's synthesis flow into the
slow-corner ASAP7 cells of ``make synth``. The requirement names a Yosys
netlist. The netlist of the project's own flow is used instead, because it is
the one that goes to layout and Kyupy reads it once its cells are described.
The cell descriptions are built from the functions in the Liberty files, and
the gate structure of every cell is compared with its Liberty function over
all input values before use. Kyupy 0.0.6 and its dependencies are installed
into ``build/faultsim/venv`` from ``dv/faultsim/requirements.txt``.

The patterns come from the harness option ``--dump-lbist`` of the default
build point. It opens an LBIST session with a TAP grant at level 1 and
records, at every clock edge while ``quiesce_req`` is high, the scan enable,
the clock enables, ``chain_in``, ``chain_out`` and the mission inputs of the
core. The run uses these settings.

.. list-table::
   :header-rows: 1

   * - setting
     - value
   * - seeds in use
     - 1
   * - seed 0
     - 0x5EED0F0A11C0FFEE
   * - pattern count
     - 4,096
   * - chain length L
     - 32, the core chain length
   * - dead cycles D, group gap G
     - 1, 0
   * - static LBIST mask
     - empty
   * - expected signature
     - 0

The expected signature is left at zero, so the run reports seed 0 as failed.
The measurement reads the chains and not the pass bit.

The fault list holds stuck-at-0 and stuck-at-1 on every line of the netlist
as Kyupy reads it: each cell output and primary input stem and each fan-out
branch. On a net with one reader the driving and the driven pin are one
line. The faults are not collapsed. Lines that reach only the clock, set or
reset pins of flops, the outputs of tie cells and cell outputs that drive no
net (the carry output of a full adder used as a three-input XOR) are left
out. The coverage is the detected faults over every fault of the list.

With the full cell set, synthesis connects one net to two pins of the same
input group of a complex cell (``A2`` and ``A3`` of an ``OA332`` in the hold
multiplexer of every scan cell). A stuck-at on one of these pins leaves the
function of the cell unchanged, so no pattern can detect it. The
measurement netlist is therefore synthesized without the AO and OA cells of
two- and three-input groups. The script still proves, from the Liberty
function of the cell, every pin fault that a tie makes redundant, and prints
their number. They stay in the list and count as undetected. A redundant
fault that the simulation detects fails the target.

Each pattern is simulated from the chain contents before its last load
shift, taken from the record. The frames are that shift, every edge of the
capture phase as recorded (dead cycles, then a launch and a capture pulse
for each group in turn), and the first unload shift. The clock enables are
inputs of the hold multiplexers in the netlist, so a pulse clocks only the
flops of its own group. The good machine runs in Kyupy's two-valued
bit-parallel simulator. It must reproduce the recorded load after the last
shift and the recorded unload of every cell of every pattern, otherwise the
target fails. A faulty machine is evaluated over Kyupy's levelized operation
table in words of 64 patterns, only over the fan-out of the fault site and of
the flops whose faulty state differs, with fault dropping after every block
of 256 patterns. A fault is detected when, after the capture phase or after
the first unload shift, a scan cell or a ``chain_out`` port differs from the
good machine in some pattern. Every chain is unmasked, and the MISR is
assumed not to alias.

The earlier load shifts are not simulated with the fault, so a fault in the
shift path counts only through the last load shift and the first unload
shift. The mission outputs of the core are not observed in LBIST, and the
mission inputs cannot act while the core is quiesced, so their faults stay
undetected.

The target fails when a package, the synthesis tool, a Liberty file, the
netlist or the record is missing, when a record line does not parse, when the
record holds another number of captures than 4,096 or a capture sequence
that differs between patterns, and when the good machine differs from the
recorded run.

Cover points
------------

``abort_phases`` prints the phase in which each abort landed and fails
unless the acknowledge wait, flush, mask, fill, shift and capture phases
and one abort between a launch and its capture pulse are all hit. Every
test prints the number of shifts and capture phases checked against the
model.

Results
-------

The suite was run with ``make top-records top-default top-small top-mid
top-large top-idle``, which took 90 seconds on 8 cores with the object
files of an earlier build in place. Every test passed.

.. list-table::
   :header-rows: 1

   * - target
     - passed
     - failed
   * - ``top-records``
     - 774
     - 0
   * - ``top-default``
     - 55, then 4 at read latency 23
     - 0
   * - ``top-small``, ``top-mid``, ``top-large``
     - 11 each
     - 0
   * - ``top-idle``
     - 2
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

The scrambler, LBIST and the APB register block were not exercised beyond
the refusals and APB completion that the specification states for them. The
correcting decoder is also tested by ``unit-rsdec`` and through the
key-store load of ``unit-syndrome``. The tests with corrupted records
check the status, the challenge and the session against the model booted
from the corrupted image.
