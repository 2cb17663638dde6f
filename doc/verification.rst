Top-level verification
======================

The top level is verified by a C++ testbench around a Verilator model of
``tb_top``, which instantiates ``bfs_top``, the core complex of wrapped
sample cores and the testbench memories at one build point. The expected
values come from a transaction-level model of the block
(``dv/model/bfs_model.h``), the scan path model (``dv/model/scan_model.h``)
and the complex model (``dv/model/complex_model.h``), all written from the
interface specification, and from OpenSSL for every CMAC. The model
encodes the key records of the OTP image and decodes them at boot with its
own bounded-distance decoder. Both are checked against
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
     - one APB access at a time, and mission words to core 0 of the core
       complex with the results of the last core recorded.
   * - fault knobs
     - ``quiesce_ack`` can be withheld, the middle cell of any block chain
       can be stuck at 0 or 1, and the core complex takes the faults of its
       own table below.

Each test builds a new model with ``+verilator+rand+reset+2`` and
``--x-initial unique`` on its own named seed. Resets start high, so that
their first fall reaches every asynchronous reset. A reset synchronizer
whose flops start at 0 gives the flops behind it no falling edge, so they
would keep their start state until the first ``clk`` edge. The harness
therefore gives one ``clk`` edge with the resets low before any agent reads
a port. Without it, a port seen in its start state changes the agents'
random draws (the tester draws new scan-in bits after a ``scan_strobe``),
and with them the ``tck`` jitter and the OTP ready pattern of the rest of
the test, so the same test could take a different number of cycles in each
simulator or on the netlist. A simulator assertion, an exception or the
watchdog (3,000,000 cycles) fails the test.

Each test prints its result with its seed and cycle count, and a run of the
harness fails when a test fails. Every run also takes the tests named in
``dv/tb/known_failures.txt`` (``--known-failure``), one a line with its
reason, each of which also stands in the README's known issues. A listed
test still runs and prints its result, marked as a known failure. Its failure
leaves the run passing and its pass fails the run, so a test that was fixed
must be taken off the list. A name on the list or after ``--test`` that is no
test of the harness fails the run before any test starts.

With ``--list`` the harness prints the names of the tests that it would run,
one a line, and runs none of them. Every ``--test`` list that a make target
passes to a top-level model is declared with ``$(call top_list,...)``
together with the points whose models run it. ``make top-test-names``, which
is part of ``make test``, runs each list with ``--list`` and the known
failures on the model of each of its points. A misspelled name therefore
fails ``make test`` also when it stands in a list that only a measurement,
the second simulator or the gate-level run uses.

Checkers
--------

The checkers below run in every cycle of every test.

.. list-table::
   :header-rows: 1

   * - checker
     - rule
   * - reset values
     - while ``rst_n`` is low: scan pins, ``chain_in``, core enables,
       ``alarm_o``, ``irq_o``, ``pready``, ``entropy_ready``,
       ``otp_req_valid`` and ``mbist_cmd`` are 0 and ``quiesce_req`` is 1,
       from the first cycle after power-on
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
     - ``alarm_o`` never falls without ``rst_n``. ``irq_o`` stays low while
       every bit of IRQ_ENABLE is clear, except in the APB tests, which
       compare it with the register model
   * - status
     - at the points a test chooses, the STATUS word equals the model in
       every field, over the TAP and over APB. ``refusal`` is compared after
       a refused request only (and after every step of
       ``refusal_until_challenge``), and the transient bits (``boot_busy``,
       ``transition_busy``, bank locks) are not compared. Bits 58 to 60 come
       from the PUF model. Bits 61 and 62 follow the result that the WIR
       chain model gives for the last load and the last WIR check that ran
       to their end, and bit 63 the model's code check of the last commit
       into LBIST, compressed or full scan, cleared by every session that
       opens
   * - wrapper serial port
     - while ``rst_n`` is low the port is at rest (``wsp_wrstn`` low, no
       select or strobe, ``wsp_si`` low) and ``core_wrap_flush`` is 1.
       ``wsp_so`` equals a model of the WIR daisy chain, with the test's
       faults, in each cycle in which the model knows it. At most one of
       ``wsp_shift``, ``wsp_capture`` and ``wsp_update`` is high, only with
       ``wsp_select_wir`` and never in a ``scan_strobe`` cycle. A WIR check
       is one cycle of ``wsp_wrstn`` low, a capture and ``3N`` shifts with
       ``wsp_si`` low (N cores). A load is ``3N`` shifts of the codes, an
       update, a capture and ``3N`` shifts of the complement of the codes,
       ``6N + 2`` cycles in all, with the chains and pins still. The
       checker records each operation with its read-back and the cores
       whose bits differ
   * - override
     - no port operation while ``core_wrap_flush`` is low, and while it is
       high the scan pins are closed and ``quiesce_req`` is high. A rise is
       followed by a WIR check within 64 cycles. A fall comes only after a
       passed load or WIR check since the rise, never during an operation:
       into a session after a load, with every wrapper decoding its loaded
       code and no clock enable in that cycle, into mission after a WIR
       check, and into a memory BIST or enrollment session with all WIRs
       in WS_BYPASS, where the core clock enables then stay zero. With
       ``quiesce_req`` low no wrapper decodes anything but WS_BYPASS
   * - power
     - the load of an edge is the sum of the weights of the cores with any
       of their four ``core_clock_enable`` bits high, under the weights and
       budget that the test wrote to the bank. In a transition that a test
       watches, every edge of the entry flush is within the flush's peak
       of that bank (the largest edge sum when its flush is staggered, the
       total weight otherwise), and every edge of an accepted LBIST session
       is within the budget up to the first cycle with every enable high
       and ``core_scan_enable`` low. After an abort the zero shifts are held
       to the flush's peak of the bank that decided the entry flush. A core
       with part of its enables high while shifting fails. The boot flush
       is outside the budget and is only recorded

Testbench memories
------------------

``tb_memories`` places ``NUM_MEMS`` collars beside their SRAM models and
``MBIST_BUS_STAGES`` bus stages in each direction, wired as an integrator
would wire them. The shape of each memory is a parameter of the testbench
(``MEM_WIDTH`` and ``MEM_COL_MUX`` per memory), and its depth is
``2^MEM_ADDR_BITS[m]``. At the default point memory 0 is 4,096 x 32 at
``COL_MUX`` 8, memory 1 1,024 x 64 at 4, memory 2 256 x 16 at 4 and memory 3
2,048 x 8 at 8.

.. list-table::
   :header-rows: 1

   * - port
     - description
   * - ``mbist_cmd``, ``mbist_ret``, ``mbist_chain_ret``
     - the bus of ``bfs_top``
   * - ``func_mem[3]``, ``func_en``, ``func_write``, ``func_addr[16]``,
       ``func_wdata[64]``, ``func_rdata[64]``
     - functional port shared by every memory. ``func_mem`` selects the
       memory, and ``func_rdata`` shows the memory read last, one cycle
       after the read, until the next read
   * - ``fault_mem[3]``, ``fault_write``, ``fault_clear``,
       ``fault_index[3]``, ``fault``
     - fault programming of memory ``fault_mem``. ``fault_write`` writes
       entry ``fault_index`` and ``fault_clear`` clears every entry, both at
       the clock edge
   * - ``repair_view``
     - every memory's live repair register, 8 x 2 entries of 16 bits, zero
       beyond ``NUM_MEMS`` and ``SPARE_ROWS``
   * - ``read_before_write``
     - count of reads issued to a memory while its test select is high at
       an address that the current test select period has not yet written.
       It must stay zero, and the assertion ``no_read_before_write_a`` fires
       on each such read

The SRAM model ``bfs_sram_model`` has one port with a read latency of one
cycle. Its read data changes at the clock edge that ends a read and holds
until the next read. It holds ``SPARE_ROWS`` spare rows, up to 8 faults
(``MAX_FAULTS``), and every cell is 0 at time zero. A cell is named by a
spare flag, a row (or spare index when the flag is set), a word column and a
bit. Word address ``a`` lies in row ``a / COL_MUX`` and word column
``a mod COL_MUX``.

An access of address ``a`` is carried out in this order:

#. The first address fault whose ``address`` equals ``a`` makes the access
   use address ``target`` instead, so the cells of ``a`` are never reached.
#. If repair entry ``k`` (lowest first) is valid, not retired and holds the
   row of the address, the access uses spare row ``k`` in the same word
   column. Otherwise it uses the normal row.
#. A read returns the stored value of each cell, except that a cell with a
   stuck fault returns the fault's value (the lowest fault index wins).
#. A write of word ``W`` treats each bit with old stored value ``o`` and new
   value ``n = W[b]`` as follows. A stuck cell keeps ``o``. A transition
   cell with value 1 (the rise fails) keeps 0 when ``o`` = 0 and ``n`` = 1,
   and with value 0 (the fall fails) keeps 1 when ``o`` = 1 and ``n`` = 0.
   Every other cell stores ``n``.
#. Then every coupling fault, in fault index order, whose aggressor is a
   cell of this write and whose stored value the write changed in the
   fault's direction (``rising`` = 1 means from 0 to 1) acts on its victim.
   The change is judged from the write alone, before any coupling fault
   acts. An inversion fault inverts the victim's stored value and an
   idempotent fault sets it to the fault's value. The victim may lie in the
   written word.

A fault written in the cycle of an access takes effect from the next
access. The fault entry ``tb_mem_pkg::sram_fault_t`` is packed in the order
below, first field highest.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``kind``
     - 3
     - 0 none, 1 stuck, 2 transition, 3 inversion coupling, 4 idempotent
       coupling, 5 address
   * - ``spare``, ``row``, ``column``, ``bit_index``
     - 1, 14, 3, 6
     - victim cell, ``row`` holding the spare index when ``spare`` is set
   * - ``value``
     - 1
     - stuck value, failing transition (1 for the rise) or forced value
   * - ``aggressor_spare``, ``aggressor_row``, ``aggressor_column``,
       ``aggressor_bit``
     - 1, 14, 3, 6
     - aggressor cell of a coupling fault
   * - ``rising``
     - 1
     - direction of the aggressor change
   * - ``address``, ``target``
     - 16, 16
     - address fault

``unit-collar`` runs ``tb_memories`` at two points against a C++ reference
of the collar and of the SRAM faults, both written from the specification.
The reference computes every background bit from the physical row and
column. In every cycle the harness compares the fail, lowest bit and
``multi`` of each memory with the read issued ``mbist_fail_latency`` cycles
earlier, ``repair_view`` with the reference's live registers, and
``mbist_chain_ret`` with the bit shifted out ``2 x MBIST_BUS_STAGES`` cycles
earlier. The status fields are compared in every cycle that follows
``mbist_settle_latency`` cycles without a step or an analysis or verify
read.

.. list-table::
   :header-rows: 1

   * - point
     - ``SPARE_ROWS``
     - ``MBIST_BUS_STAGES``
     - memories (words x bits, ``COL_MUX``)
   * - ``wide``
     - 2
     - 0
     - 256 x 8 at 4, 512 x 64 at 8, 256 x 64 at 4, 128 x 8 at 8
   * - ``staged``
     - 1
     - 2
     - 256 x 8 at 8, 64 x 64 at 4

Its tests cover every background and polarity, addresses at and above
``DEPTH``, each fault class under March C-, the analysis rules (a new entry
covering its row, a failing committed entry retired and its row moved to a
free spare, no free spare, a verify fail, two fails of one row in
consecutive cycles), the four steps, a step that meets updates in flight,
chain capture, shift and update, mission multiplexing with select low,
reset in mid-run, and random traffic with faults, steps and chain strobes.

``unit-mbist`` runs the engine at six points. At the three stand-in points
the harness answers ``cmd_o`` with behavioural collars of its own, written
from the redundancy analysis rules, whose fails arrive exactly
``mbist_fail_latency`` cycles and whose status fields exactly
``mbist_settle_latency`` cycles after the command, so an engine that reads
either one cycle early misattributes a fail or decides on a stale status.
At the other three points
``tb_memories`` answers with the collars, SRAM models and bus stages. The
expected bus order, element pacing and fail log come from a reference of
the march order in the harness, written from the specification, that lists
every operation of a run and attributes each stuck cell's fails by read and
then by memory.

.. list-table::
   :header-rows: 1

   * - point
     - ``NUM_MEMS``
     - ``MBIST_BUS_STAGES``
     - ``MEM_ADDR_BITS``
     - memory side
   * - ``4_0_stand``
     - 4
     - 0
     - 12, 10, 8, 11
     - stand-in
   * - ``4_2_stand``
     - 4
     - 2
     - 12, 6, 9, 7
     - stand-in
   * - ``1_1_stand``
     - 1
     - 1
     - 9
     - stand-in
   * - ``4_1_real``
     - 4
     - 1
     - 12, 10, 8, 11
     - testbench memories
   * - ``4_2_real``
     - 4
     - 2
     - 12, 6, 9, 7
     - testbench memories
   * - ``1_1_real``
     - 1
     - 1
     - 9
     - testbench memories

Memories 0 to 3 are 32, 64, 16 and 8 bits wide at ``COL_MUX`` 8, 4, 4 and
8, and every point has two spare rows. The tests run each built-in
algorithm, every background alone and together, a programmed table of eight
elements with a six-operation element and a single down element, each
memory alone under up and down elements, a full fail log with two memories
failing in one cycle, the March C- run time over 4,096 words (at most
``10 x 4,096 + 64`` cycles from the first command to ``done_o``, measured
40,968 to 40,972), the repair outcomes pass, repaired, fail and repaired
after a failed verify run, a retry limit reached for want of spares, a stop
in a plain run and in a verify run, a reset in mid-run with a session
started in the first cycle after it, the program request and its boundary,
a program request that waits for the late done of a stopped session's
request, and a refused table. Three cases need faults that the SRAM model lacks and
run at the stand-in points only: a saturated fail count (every word
failing, which also needs the four-memory points), a verify fail in every
round up to ``SPARE_ROWS + 1`` rounds, and an unrepairable status raised by
the last read of a run.

Core complex
------------

``tb_core_complex`` places ``NUM_CORES`` sample cores, each inside its own
``bfs_wrapper``, in a line as an integrator would wire them. Core ``k``
owns the block chains ``k x C`` to ``(k + 1) x C - 1`` through its
wrapper's parallel port, where ``C`` is ``NUM_CHAINS / NUM_CORES``. Core 0
takes the testbench's mission word and valid, core ``k + 1`` takes the
result and result valid of core ``k`` (33 wires a link), and the last
core's result is the mission result that the testbench records. Every core
takes the same ``secret_load`` and 128 secret data inputs. ``quiesce_ack``
is the AND of the cores' acknowledges and ``mission_ready`` the AND of
their readies. Each wrapper has the sample core's 162 inputs and 34
outputs as boundary cells, safe values of zero and the 128 secret data
inputs as its secret inputs. The WIRs form one daisy chain from ``wsp_si``
through wrapper 0 to wrapper ``NUM_CORES - 1`` and on to ``wsp_so``, and
each wrapper takes the port's strobes and ``core_wrap_flush``. Memory
collar 0 belongs to core 0, and its bus, fail return and repair chain pass
no wrapper.

The fault knobs of the complex are inputs of ``tb_top``.

.. list-table::
   :header-rows: 1

   * - knob
     - fault
   * - ``wrap_reset_stuck[k]``
     - the ``wsp_wrstn`` input of wrapper ``k`` held high, so its WIR keeps
       its code through every WIR reset and through ``rst_n``
   * - ``wrap_update_stuck[k]``
     - bit 0 of the WIR update stage of wrapper ``k`` forced to 1, so every
       code it decodes has that bit set
   * - ``wrap_skip[k]``
     - the WIR of wrapper ``k`` left out of the daisy chain, which is then
       three bits short
   * - ``wsp_so_stuck``
     - ``wsp_so`` at the block forced to 0 or 1
   * - ``ic_fault_kind``, ``ic_fault_link``, ``ic_fault_wire``,
       ``ic_fault_wire2``, ``ic_fault_value``
     - one fault on the link from core ``ic_fault_link`` to the next: a
       wire stuck at ``ic_fault_value``, or two wires bridged as a wired AND

The complex model (``dv/model/complex_model.h``) holds one wrapper model
and one core model per core, wired and faulted as the complex. The wrapper
model (``dv/model/wrapper_model.h``) is written from the interface
specification's "Core wrappers" section and is clocked edge by edge. The
boundary cells have no reset, so the model marks a cell unknown until a
known value is shifted or captured into it, and an unknown instruction
makes every output of its wrapper unknown. In every wrapper test and in the
LBIST tests a core checker runs the model in lockstep with the complex and
compares ``chain_out``, ``wsp_so``, ``quiesce_ack`` (unless the test
withholds it), ``mission_ready``, the result valid and the result in every
cycle in which the model knows the value. The LBIST signatures of the
wrapper tests come from the same model under the session's codes.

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
     - sweep set and the abort tests
   * - ``top-mid``
     - 128
     - 4
     - 256
     - 3
     - 4
     - 24
     - sweep set and the abort tests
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
     - idle expiry, one compressed session, ``idle_expiry_rekeys`` and the two
       idle-limit tests where requests meet
   * - ``top-stagger``
     - 64
     - 2
     - 64
     - 2
     - 6
     - 24
     - the stagger tests and the LBIST sweep tests

The core complex of each point is given below. Eight chains of a core at
the small point need 38 cells each to hold the core's mission flops.

.. list-table::
   :header-rows: 1

   * - target
     - ``NUM_CORES``
     - chains per core
     - cells per core chain (``CORE_CHAIN_LENGTH``)
   * - ``top-default``
     - 4
     - 64
     - 32
   * - ``top-small``
     - 8
     - 8
     - 38
   * - ``top-mid``
     - 2
     - 64
     - 32
   * - ``top-large``
     - 1
     - 512
     - 32
   * - ``top-idle``
     - 4
     - 16
     - 32
   * - ``top-stagger``
     - 8
     - 8
     - 38

The sweep set is ``compressed_manufacturing``, ``full_returned``,
``abort_phases``, ``flush_two_stuck_chains``, ``rst_mid_shift_compressed``,
``reauthenticate``, ``config_interleave`` and the four record tests. The
abort tests are ``abort_sources_compressed``, ``lbist_abort_sources`` and
``abort_sources_cpu_run``. They are left out at the large point, where
every one of their grants pays for two flushes of 4,160 shifts.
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
       ``REFUSE_NOT_ALLOWED`` and the pins stay closed (for ``refuse_lbist``
       the seed-table check refuses the reset table, whose counts add up to
       zero, and sets ``lbist_config_error``)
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
     - the same two entropy words drawn for two challenges give two nonces
       that differ only in their number, both as the model predicts
   * - ``three_strikes``
     - three failures lock the TAP, ``trst_n`` keeps the lock, ``rst_n``
       clears it
   * - ``lifetime_lock``
     - fifteen logged failures and one more program the lock word and
       raise the alarm, and the lock and the alarm hold after boot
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
       2^GRANT_IDLE_LOG2 cycles after the last delivered command, the last
       strobe comes at most 16 cycles of crossing and two ticks after that,
       and mission follows within the abort bound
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
     - every APB access completes in two cycles; non-secure, read-only,
       unaligned and unmapped accesses raise ``pslverr`` and read zero;
       strobes merge bytes into IRQ_ENABLE and CPU bank words, and a write
       without strobes changes nothing; STATUS over APB shows the system
       side's word; the TAP bank keeps its own value
   * - ``apb_lifecycle_advance``
     - LC_ADVANCE refuses code zero, the current lifecycle and a second
       advance while one programs; an advance to field programs bit 1 of
       the advance word and ends a live compressed-scan session; an
       advance to returned follows
   * - ``apb_run_and_abort``
     - a CPU run locks the CPU bank at once, flushes, and with MODE mission
       ends with the error interrupt, the resource free and ``run_refusal``
       0; a run against a TAP session is refused with ``irq_o`` rising
       exactly three cycles after the access phase of the COMMAND write and
       the model's ``run_refusal`` (3); an APB abort ends the TAP session
       within the abort bound with the abort-done interrupt, and an abort
       with nothing to abort raises it again and leaves ``run_refusal``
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
   * - ``lifecycle_at_boot``
     - boots with each base state in the device record and with advance
       words 1, 2, 3 and 4 over lower and higher base states: the
       lifecycle of both status words is the larger of the two, and a
       challenge one level above the lifecycle's highest is refused. An
       uncorrectable device record with the field bit in the advance word
       boots in the field with ``keystore_error``
   * - ``otp_four_outstanding``
     - OTP read latency 23 and ``otp_req_ready`` always high: four reads
       are outstanding at boot, and the loaded keys open a compressed
       session
   * - ``crossing_reset_drops``
     - a CONFIG write whose command leaves the TAP with the ``tck`` edge
       out of Update-DR, ``tck`` then held and ``trst_n`` 0 to 8 cycles
       later: the word reads either its old or its new value, and at 0
       cycles the write is lost. The same with ``rst_n`` 0 to 4 cycles
       later: after boot the word reads its reset value and ``dropped`` is
       set, because the held ``tck`` leaves the handshake open, so a
       transfer caught by the reset is discarded and not delivered after it
   * - ``lock_in_session``, ``permanent_lock_in_session``
     - a wrong RESPONSE in a compressed session is the third failure of the
       power cycle, or with fifteen failures in the log the sixteenth
       lifetime failure: the lock ends the grant, the pins close and
       mission follows within the abort bound once the attempt is logged,
       and the status shows the lock without a grant
   * - ``responses_behind_nonce_draw``
     - four wrong RESPONSEs while the nonce of a challenge waits 30,000
       cycles for entropy: no attempt during the stall, then each RESPONSE
       is either one attempt in order (the first against the new nonce,
       which it kills), dropped with ``overrun``, or discarded with
       ``REFUSE_BUSY``. At most three become attempts, and the status
       follows
   * - ``challenge_behind_response``
     - a correct RESPONSE whose attempt program the OTP holds back while a
       challenge reaches the system side: the attempt and pass bits are
       programmed, no grant is made, ``quiesce_req`` never rises, and the
       new nonce is issued
   * - ``advance_meets_level7``
     - in the field, an APB advance to returned written while the OTP holds
       back the attempt of a passing level 7 RESPONSE: no ``pslverr``, the
       returned bit is programmed, and both status words show the returned
       lifecycle with ``lc_advanced``
   * - ``tap_pause_states``
     - an IR scan, a CONFIG write and an IDCODE scan, each through
       Pause and Exit2 in the middle of its shift, load and read the
       same bits as without the pause
   * - ``overrun_back_to_back``
     - a CONFIG write and, four ``tck`` edges after its Update-DR, a
       capture and update without a shift: the second command is dropped
       with ``overrun``, the first lands, and ``trst_n`` clears the flag
   * - ``config_unmapped_reads``
     - CONFIG reads of addresses outside the word map and past the last
       check vector word return zero
   * - ``apply_during_transition``
     - an apply while the entry transition of a grant runs is refused with
       ``REFUSE_BUSY`` and the session opens as granted
   * - ``otp_error_on_readback``, ``otp_error_on_pass``
     - an OTP error on the read-back of the attempt, or on the pass-bit
       program, of a correct RESPONSE: alarm and ``keystore_error``, no
       grant and no quiesce, and the next challenge refused as locked
   * - ``lifetime_lock_missing``
     - sixteen failures in the log without the lock word, as a power cut
       between the last attempt and the lock program leaves them: the next
       challenge is refused as locked, the lock word is programmed and the
       lock holds after boot
   * - ``response_while_refusing``
     - a RESPONSE while the TAP is locked for three failures and one with
       the attempt log full: the OTP is not programmed for either, or a
       used slot counts a failure, and the lock and the full log hold
   * - ``trst_during_cmac``
     - ``trst_n`` 2 and 40 cycles after the last entropy word of a nonce,
       while its expected response and session key are computed: the nonce
       is dead after the reset, and a later grant opens a session checked
       under its own session key
   * - ``refused_level_kills_nonce``
     - a live nonce, then a challenge for level 4, 5 or 6 (each in its own
       power cycle) refused with ``REFUSE_NOT_ALLOWED``: two CHALLENGE
       captures show valid = 0, and the tag of the old nonce fails and uses
       one slot
   * - ``owned_challenge_kills_nonce``
     - a live nonce, a CPU run, and a challenge in the run refused with
       ``REFUSE_OWNED``: after the run CHALLENGE shows valid = 0 and the tag
       of the old nonce fails and uses one slot
   * - ``early_response``
     - a live nonce, entropy stalled, a level 1 challenge and a RESPONSE
       with the tag of the nonce that the held words will make, the words
       offered 20 to 420 cycles after its update with the OTP always
       ready (programs 32 cycles, reads 8), and once with
       ``otp_req_ready`` low for 100 cycles after the nonce: the pass bit
       is programmed and the grant is made, and at 420 cycles the grant
       starts the LBIST run of the TAP bank
   * - ``early_response_wrong_tag``
     - as ``early_response`` with a wrong tag, at 20, 170 and 420 cycles:
       one attempt and one failure, no grant
   * - ``nonce_entropy_repeat``
     - after a first nonce the source offers the words of a nonce A, of B,
       then of A again: no captured nonce equals an earlier one, and the
       tag of the first scripted nonce, sent while the last is live, fails
   * - ``nonce_replay_after_rst``
     - the same entropy words after ``rst_n`` as before it: the nonce
       answered before the reset is not issued again (its slot field
       differs), and its recorded tag fails
   * - ``trst_during_draw``
     - a live nonce, a level 1 challenge whose draw waits for a stalled
       source, then ``trst_n``, with the source resumed at once and 400
       cycles later: no word is taken after the reset, three CHALLENGE
       captures show valid = 0 with the model's serial, the tag of the
       nonce that the held words would have made fails and uses one slot,
       and the next challenge gets the next serial
   * - ``challenge_during_draw``
     - a live nonce, a level 1 challenge whose draw waits for a stalled
       source, then a level 2 challenge: the first nonce after the stall is
       the model's level 2 nonce with the next serial, drawn from the words
       offered after the second challenge, and the tag of the level 1 nonce
       of the same words fails and uses one slot
   * - ``advance_during_draw``
     - a live nonce, a level 1 challenge whose draw waits for a stalled
       source, then an APB advance to personalized, with the source resumed
       at once and 400 cycles after STATUS shows the new lifecycle: no word
       is taken after the change, three CHALLENGE captures show valid = 0
       with the model's serial, the tag of the nonce that the held words
       would have made fails and uses one slot, and the next challenge gets
       the next serial and the model's nonce
   * - ``rst_during_draw``
     - a live nonce, a level 1 challenge whose draw waits for a stalled
       source, then ``rst_n``, with the source resumed at once and 400
       cycles after the release: no word is taken after the reset, the
       CHALLENGE captures after boot show valid = 0, serial 0, level 0 and a
       zero nonce, and the next challenge gets serial 1 and the model's
       nonce
   * - ``trst_with_waiting_response``
     - a live nonce, a level 1 challenge whose draw waits for a stalled
       source, a RESPONSE with the tag of the nonce that the held words
       would make, which makes no attempt while the draw waits, then
       ``trst_n``, with the source resumed at once and 400 cycles later: no
       word is taken after the reset, the captures show valid = 0 with the
       model's serial, and no grant is made. The RESPONSE is either
       dropped without a slot or fails as one attempt, which the run
       prints, its slot never gets the pass bit, and the next challenge
       gets the next serial and the model's nonce, whose slot field follows
       that outcome
   * - ``advance_with_waiting_response``
     - as ``trst_with_waiting_response`` with an APB advance to
       personalized in place of ``trst_n``, the source resumed at once and
       400 cycles after STATUS shows the new lifecycle: the RESPONSE is
       checked against no nonce, its slot gets the attempt bit without the
       pass bit, and no word is taken after the change
   * - ``quiesce_limit_zero_committed``, ``quiesce_limit_short_committed``
     - a CPU run with quiesce limit 0 or 4 against a core that acknowledges
       within a cycle, then, with the acknowledge 6 cycles late and limit
       64, a CPU run, a level 1 TAP grant into LBIST and another CPU run:
       each transition waits with the limit of its own bank, as the model
       decides, and no committed limit blocks a later one
   * - ``quiesce_limit_own_bank``
     - with the acknowledge 6 cycles late, a CPU bank with limit 1 times
       out only its own run (``quiesce_timeout``, error interrupt), a TAP
       grant with limit 64 beside it opens, and the reverse pair behaves
       alike
   * - ``refused_table_wir_check``, ``refused_budget_wir_check``,
       ``refused_mbist_wir_check``
     - a seed table, a budget or a memory BIST word refused at the commit
       of a CPU run, with update bit 0 of one WIR stuck at 1 after the
       entry flush's WIR check: the refusal's flag (``lbist_config_error``,
       ``lbist_budget_error`` in word 0xC6 and RESULT, or
       ``mbist_config_error``) is set beside ``wrapper_check_failed``,
       ``core_held`` and ``alarm``
   * - ``run_pair_tap_session``, ``run_pair_tap_grant``,
       ``run_pair_cpu_run``, ``run_triple_tap_session``
     - two or three COMMAND runs in back-to-back APB accesses while the TAP
       owns the resource in a session or between sessions, or during a CPU
       run: ``run_refusal`` 3 then 6 (6 and 6 in a CPU run), the error bit
       and no failed assertion
   * - ``gate_level_smoke``
     - reads and drives the ports of ``bfs_top`` only, so that it also runs
       on the synthesized netlist: authentication at level 2, two
       scrambled compressed patterns with L = 4 checked bit for bit, then
       an apply under the same grant into an LBIST run of one seed of three
       patterns that passes with the model's signature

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
   * - ``trst_before_verdict``
     - five times, ``trst_n`` 0 to 80 cycles after the update of a correct
       RESPONSE, before its verdict: no strobe, no grant, mission. A later
       grant opens a session checked from tick 0
   * - ``challenge_in_entry_flush``
     - with the slow-flush bit, a CHALLENGE update inside the entry flush of
       a grant: no strobe, mission, a new nonce, and its response opens a
       session checked from tick 0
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
     - 13.8
     - 13.8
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
     - 300
     - 300
   * - large
     - 200
     - 240
     - 0
     - 108
     - 108
   * - large
     - 250
     - 290
     - 0
     - 58
     - 58
   * - large
     - 300 to 4,000
     - 340 to 4,040
     - 0
     - 0
     - 0

At the default point no tick is withheld from L = 48 (92 ticks a pattern),
against about 110 ticks in the keystream budget of the architecture. Below
that the stalls fall only on the first tick of each pattern, which waits for
its butterfly control. At 16 channels with ``SHIFT_DIV`` 6 no tick is
withheld from L = 300 (340 ticks a pattern), and below that the stalls also
fall on the first tick of each pattern. The table is from ``make
measure-keystream-stalls`` on the release 1.3 RTL, and the repaired release
1.4 RTL gives the same table. It equals that of release 1.2 except at
L = 40 of the default point, which stalled 18.8 cycles a pattern there.
Every apply of the sweep now runs an instruction load and so moves the
patterns against the keystream blocks, which is the likely cause. It was
not traced further.

``make measure-grant-to-open`` gives the same figures with the scrambler as
in the results below (201, 357, 1,137 and 4,191 cycles), with the FIFO and
the first butterfly control filled during the flush. The first pattern has
no withheld tick at any point.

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
       flush shifts of every core with a zero ``chain_in``, then in each
       tick every core of the seed shifts once, in cycle ``c + e(k)`` with
       stagger and in cycle ``c`` without, its chains carry the model's
       ``chain_in`` (zero in the unload) and show the model's
       ``chain_out``, and a core left out of the seed has its four enables
       at zero. Ticks inside a pattern and the unload come ``SHIFT_DIV``
       cycles apart. Every capture phase is D dead cycles, the launch and
       capture pulses of groups 0 to 3 with G idle cycles between groups
       (core by core in rising order with G idle cycles between cores under
       stagger, all cores of the seed together otherwise), and D dead
       cycles before ``core_scan_enable`` rises. The run ends with exactly
       ``MAX_CHAIN_LEN + FLUSH_VERIFY`` zero shifts of core 0 before
       ``quiesce_req`` falls, and ``quiesce_req`` stays high throughout.
       The closed-pins checker sees no strobe and a zero ``scan_out``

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
     - one seed of five patterns (with counts of 2^20 on the unused seeds 1
       and 2, which the check must ignore) and then with its signature
       wrong (first failing seed 0), sixteen seeds of one to three patterns
       and then with only the signature of seed 15 wrong, a single pattern,
       and a count of zero between two seeds
   * - ``lbist_no_dead_cycles``
     - three seeds with D = 0 and G = 0, so the first unload shift folds the
       bits captured in the cycle before
   * - ``lbist_apply_mid_run``
     - apply of a new table during a run: the run stops at a pattern
       boundary, the flush follows with ``quiesce_req`` held, and the new
       table runs and reports its own result
   * - ``lbist_full_total``
     - sixteen seeds whose counts add up to 2^20, with L = 1, D = 1 and
       G = 0, at the 64-chain point only (``make top-lbist-total``, outside
       ``make test`` because of its run time)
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
   * - ``lbist_grant_expiry``
     - at ``top-idle``, a run longer than the idle limit with the tester
       silent: the grant expires no earlier than 2^GRANT_IDLE_LOG2 cycles
       after the last command, the run stops at most 16 cycles of crossing
       and two ticks after that, mission follows within the abort bound,
       ``lbist_done`` clear and no grant
   * - ``lbist_random_a``, ``lbist_random_b``
     - six tables each under one grant, applied in turn: S from 1 to 16,
       counts of 0 to 3, L from 1 to 48 (so also shorter than the core's
       chains, where a seed's signature depends on the runs before it), D
       and G from 0 to 15, one chain in eight masked, one signature in four
       wrong
   * - ``lbist_challenge_mid_run``
     - a challenge in a run ends it at the next pattern boundary through the
       flush before the nonce is issued
   * - ``lbist_result_register``
     - RESULT and bits 43 to 50 of STATUS_HI read over APB after boot,
       during a run, after a passing and a failing run, and after a refused
       table, which keeps the results of the last run
   * - ``lbist_zero_length``
     - a table of two seeds of two and three patterns with L = 0: each
       pattern is its capture phase alone, the only shifts are those of the
       two flushes, and the run passes with zero signatures, then fails
       with first failing seed 1 when signature 1 is not zero
   * - ``lbist_abort_sources``
     - a table of two seeds of two patterns with L = 4. APB aborts while
       waiting for the acknowledge, in the entry flush, the flush check, a
       shift tick, the dead cycles of a capture phase, the unload, between
       the last unload shift of seed 0 and the first shift of seed 1, and
       the exit flush. CONFIG aborts while waiting for the acknowledge, in
       the flush check and between the two seeds, and TAP resets swept over
       the cycles before the end of the flush and before the last unload
       shift of seed 0. Mission within the abort bound, ``lbist_running`` clear, ``lbist_done`` set only after the
       exit-flush abort, status against the model and the abort-done
       interrupt for the APB aborts

``top-small``, ``top-mid`` and ``top-large`` also run ``lbist_core_model``,
``lbist_manufacturing``, ``lbist_stuck_fault``, ``lbist_count_zero``,
``lbist_random_a`` and ``lbist_abort_phases``. ``lbist_abort_phases`` prints the phase of each
abort and fails unless the entry flush, shift, unload, capture and exit
flush phases and a launch without its capture for each of the four groups
are hit.

``make top-lbist-total`` passed on the release 1.3 RTL. It simulates
12,630,722 cycles, of which the run itself takes 12,583,032 as in release
1.2. The test as a whole is 61 cycles longer than the 12,630,661 of release
1.2. The entry loads the instructions of the small point's 8 cores, which
adds 54 cycles to grant to open at that point. The other 7 cycles lie after
the return to mission, in the two STATUS reads over the TAP that end the
test, and no RTL cycle is among them. The testbench draws the TCK jitter
from the random stream that also drives the OTP, entropy and APB agents in
every ``clk`` cycle, so the 54 cycles shift the stream and those reads draw
other jitter. A copy of the test with a table of 1,024 or 4,096 patterns,
built on both releases and not part of the project, gave both releases the
same cycles up to the grant, 150 and 204 cycles from the grant to the first
run shift, runs of equal length (12 cycles a pattern), and the same 141
cycles from the end of the run to mission. From mission to the end of the
test release 1.3 took 2 cycles more at both counts. Without the jitter that
span took 1,369 cycles in both releases, and the test was exactly 54 cycles
longer. Up to mission only the run depends on the pattern count, so the
totals of the 2^20-pattern test leave 1,360 cycles from mission to the end
in release 1.2 and 1,367 in release 1.3. The 2^20-pattern test was not run
again for this account. Its release 1.3 run took 28 minutes 16 seconds and
25.6 CPU-minutes on a shared 8-core machine at a load average of 2 to 17,
where release 1.2 took 8 minutes 20 seconds and 6.5 CPU-minutes at 4 to 12.
The point now simulates 8 wrapped sample cores in place of one, which is the
likely cause. The core model is not clocked in that test, and the run model
predicts the table once.

On the repaired release 1.4 RTL ``make top-lbist-total`` passed in
12,630,746 cycles, of which the run itself takes 12,583,062, as on the
release 1.4 RTL before the repairs. That run is 30 cycles longer than in
release 1.3, because the LBIST engine takes its tick from the chain outputs
of the pin cycle, so each of the 15 seed changes takes 2 more cycles. The
whole test is 11 cycles shorter than the 12,630,757 before the repairs. The
repaired nonce takes two entropy words in place of four, so it can be
issued earlier, and every shift of the random stream gives the TAP scans
other jitter, but the 11 cycles were not traced to either. Grant to open at
the small point is unchanged (``measure-grant-to-open``). The run took 60
minutes and 38 CPU-minutes, with a rebuild of the small point's model, at a
load average of 15 to 27.

APB register block and scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register model (``dv/model/apb_model.h``) holds the map of the
APB register map section of the interface specification: which addresses
and bank words are mapped, read only or write only, the CPU bank with its
byte strobes and lock, IRQ_STATUS and IRQ_ENABLE, RESULT and FAULT, the
status word as the system side shows it, the refusal rules of a scheduler
run and of a lifecycle advance, and the commit of a CPU run. It shares the
block model's owner, mode, lifecycle and LBIST fields, so the TAP STATUS
and the APB status are compared with one state.

The APB tests add a master with a queue, so that a setup phase can follow
an access phase in the next cycle, and two checkers.

.. list-table::
   :header-rows: 1

   * - checker
     - rule
   * - APB port
     - every access outside reset takes exactly two cycles, ``pslverr`` and
       the read data under the model's mask equal the model, ``pready`` is
       low while ``rst_n`` is low and in the two cycles after it rises
   * - CPU run
     - after COMMAND run, exactly ``MAX_CHAIN_LEN + FLUSH_VERIFY`` zero
       flush shifts, then per seed the pattern shifts with the phase shifter
       outputs of the PRPG as ``chain_in``, ``SHIFT_DIV`` cycles apart,
       capture phases of the CPU bank's D and G, L zero unload shifts, and
       exactly ``MAX_CHAIN_LEN + FLUSH_VERIFY`` zero shifts before
       ``quiesce_req`` falls. The checker folds the ``chain_out`` of every
       shift into its own MISR and keeps each seed's signature, which must
       equal the core model's. The done interrupt must not rise before
       ``quiesce_req`` falls

Seeds of the CPU runs are drawn on each test's named seed, and L is the
core's 32 cells plus 8.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``apb_protocol``
     - nine back-to-back transfers, every register against the model,
       non-secure reads and writes (``pprot`` 2, 3, 6 and 7) refused without
       effect, unmapped addresses and the holes of the bank window, a write
       to every read-only register and check vector word, reads of the
       write-only registers, a full, a partial and a strobe-less write to
       every writable register and bank word, a write-one-to-clear without
       byte 0, COMMAND and LC_ADVANCE without byte 0
   * - ``apb_rst_mid_transfer``
     - ``rst_n`` in the setup and in the access phase of a write, which
       completes two or three cycles after ``rst_n`` rises and takes effect,
       then a read of STATUS_LO, a write and a read of ID set up in the first
       cycle after ``rst_n`` rises
   * - ``apb_rst_mid_run``
     - ``rst_n`` alone in the entry flush, the second pattern, a capture
       phase and the exit flush of a CPU run: reset values, boot flush,
       RESULT, interrupts and the CPU bank cleared, and a new run completes
   * - ``scheduler_pass``
     - mission words before the run, a run of three seeds with the core
       model's signatures and a static mask: STATUS of both ports and RESULT
       in the run and after it, done interrupt in mission, the signatures
       at the core ports equal the model's, and the mission results after
       the run equal those after boot without a reset of the core
   * - ``scheduler_fail``
     - four seeds with counts 2, 0, 3 and 1 and wrong signatures for seeds
       1 and 3: every seed runs, RESULT names seed 1
   * - ``scheduler_abort_phases``
     - APB abort while waiting for the acknowledge (no flush follows), in
       the entry flush, a shift tick, a capture phase, the unload, the
       second seed, the exit flush, and at points swept over the capture
       phase until the access ends in the cycle of a launch pulse: mission
       within ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32`` cycles of the access,
       the abort-done interrupt, status and RESULT
   * - ``irq_causes``
     - error (the commit refuses a CPU bank in mission mode), done, abort
       done with nothing to abort, and alarm with error (a stuck chain fails
       the entry flush, FAULT and the check vector words follow), each with
       the line masked, enabled and cleared. A run with the chain repaired
       releases the held core
   * - ``irq_clear_meets_event``
     - the clear of abort done swept over the cycles around the event: the
       event is never lost
   * - ``lifecycle_advance_apb``
     - code 0, lower and equal codes, and a code written while an advance
       programs are refused, codes 1, 2 and 3 program their bit, the
       lifecycle of both status words follows, and holds after ``rst_n``
   * - ``lifecycle_advance_ends_grant``
     - advance to field in a compressed scan session ends the grant, no
       strobe comes later than 16 cycles after the program response, and
       mission follows within the abort bound plus those 16 cycles
   * - ``run_meets_grant``
     - COMMAND run swept over the cycles around a TAP grant: the TAP keeps
       the resource and the run is refused with the error interrupt, which
       rises exactly three cycles after the access phase of the COMMAND
       write, and with the model's ``run_refusal``. That is 6 (the
       authenticator still checks the RESPONSE) for a run that asks the mode
       controller three or more cycles before ``quiesce_req`` rises and 3
       from the rise on. In the two cycles between, either is accepted,
       because ``quiesce_req`` may rise up to two cycles after the grant
   * - ``run_refusals``
     - runs refused with a nonce pending and in a TAP session, each with
       ``irq_o`` rising exactly three cycles after the access phase of the
       COMMAND write, the error bit clear in the access that follows the
       write and set in the one after it (for the nonce), and
       ``run_refusal`` changing from 6 to 3 between the same two accesses
       (for the session), a second run command in the entry flush of a CPU
       run refused with ``run_refusal`` 6 without disturbing it, and a
       challenge refused with ``REFUSE_OWNED`` while the CPU run goes on to
       its end, after which ``run_refusal`` still reads 6
   * - ``run_with_live_nonce``
     - a run while a nonce waits for its RESPONSE is accepted, a RESPONSE in
       the run is refused with ``REFUSE_OWNED`` without using an attempt
       slot, and the same RESPONSE after the run opens the TAP session
   * - ``bank_cross_writes``
     - APB writes to the CPU bank in the flush of a TAP grant and CONFIG
       writes to the TAP bank in the entry flush of a CPU run land, writes
       to the locked CPU bank (one back to back with the run command, one
       in the entry flush) are refused, each side runs with its own bank,
       and a write after the commit of a run lands. It needs the default
       point, where the entry flush outlasts two CONFIG scans
   * - ``run_tap_locked``
     - key-store error at boot: FAULT, alarm interrupt, mode locked, and a
       CPU run still completes
   * - ``run_commit_refusals``
     - CPU bank in compressed scan mode, S = 0, S = 17, no patterns,
       2^20 + 1 patterns and a zero seed: flush, error interrupt, mission,
       ``lbist_config_error`` for the table faults. Acknowledge withheld:
       ``quiesce_timeout``, FAULT and the error interrupt without a flush.
       A valid table then runs
   * - ``abort_commands``
     - ``irq_o`` follows an IRQ_ENABLE write within one cycle, run and abort
       in one write start no run and raise abort done, one abort-done
       interrupt per abort, and a second abort during the first one's
       flush runs no flush of its own
   * - ``abort_meets_grant``
     - APB abort swept cycle by cycle over the TAP grant: an abort that
       reaches the block after ``quiesce_req`` has risen ends the new
       session, an earlier one finds nothing to abort, and abort done is
       raised every time
   * - ``fault_sources``
     - an OTP error at boot sets FAULT bits 0 and 1, an entropy repetition
       run sets FAULT bit 2, each with the alarm interrupt
   * - ``lifecycle_advance_otp_error``
     - an OTP error on the advance program leaves the lifecycle, sets
       ``keystore_error``, the alarm and FAULT bit 1 (not bit 0, which
       stands for the boot load), and the next advance programs its bit
   * - ``apb_during_boot``
     - in the boot after ``rst_n``: STATUS shows ``boot_busy``, a run is
       refused with the error interrupt and ``run_refusal`` 1, an advance
       with ``pslverr``, and a bank write lands
   * - ``apb_abort_tap_session``
     - APB abort in a shift tick of a compressed scan session: mission
       within the abort bound, abort done, the grant ended, and a CONFIG
       apply then refused with ``REFUSE_NO_GRANT``
   * - ``result_of_tap_run``
     - a level 1 grant in the field runs LBIST from the TAP bank: RESULT
       and the APB status show its result, no interrupt is raised, the
       grant lives until a CONFIG abort. A CONFIG abort in a CPU run leaves
       the run to finish
   * - ``run_from_interrupt``
     - a run command whose access ends three cycles after ``irq_o`` rises for
       done, and again for abort done, is accepted and runs
   * - ``scheduler_slow_flush``
     - a CPU run with the slow-flush bit passes with both flushes at the
       shift rate, and an abort in its entry flush reaches mission within
       ``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV + 32`` cycles
   * - ``apb_random_a`` to ``_c``
     - 24 random steps on a random lifecycle and OTP backpressure: bursts of
       reads and writes with random strobes and ``pprot`` over the registers,
       every bank word, holes and unaligned addresses, runs of random valid
       tables with the model's or wrong signatures, refused tables, aborts at
       a random point before the exit flush, TAP sessions ended by CONFIG
       or APB aborts, interrupt enables and clears, and register and status
       checks
   * - ``tap_and_apb_abort``
     - CONFIG abort and APB abort of one TAP session, the APB access ending
       a few cycles before Update-DR and at three points up to about 30
       cycles after it: one flush, mission within the abort bound plus the
       crossing, the abort-done interrupt
   * - ``abort_sources_compressed``
     - APB abort of a TAP compressed session while waiting for the
       acknowledge (no flush follows), in the dead cycles after it, in the
       flush, in the flush check, in
       a mask, fill and shift tick, and at points over the first capture
       phase until one lands in its dead cycles and one between a launch and
       its capture pulse. A CONFIG abort is placed so that the whole window
       from 2 to 16 cycles after Update-DR lies in the flush check. Then APB
       aborts of a level 3 full-scan session in a shift tick and over its
       first capture phase. Each abort reaches mission within the abort
       bound with no strobe after it, the abort-done interrupt and both
       status words equal the model
   * - ``run_exit_flush_fails``
     - a chain sticks once the last unload of a CPU run has ended, so the
       exit flush check fails: the error and alarm interrupts without done,
       the core held, FAULT bit 3, the check vector words and the resource
       free. A run with the chain repaired then releases the core
   * - ``pslverr_causes``
     - one access for each cause of ``pslverr``: non-secure read and write,
       an unmapped register, an unmapped bank word, an unaligned address,
       writes to a read-only register and to a check vector word, a write
       to the CPU bank back to back with the COMMAND run, and the advances
       refused for code zero, the current and a lower lifecycle, an advance
       still programming and a system that boots. Each reads zero and
       changes nothing, and the test fails unless every cause was answered
       with ``pslverr``
   * - ``run_during_abort``
     - COMMAND abort and COMMAND run back to back, in a CPU run and in a
       TAP session: the run finds the abort in progress and is refused with
       the error interrupt and ``run_refusal`` 6, mission follows within the
       abort bound with the abort-done interrupt, and no run follows
   * - ``advance_during_run``
     - an advance to field programmed in a CPU run leaves the run to pass
       with its done interrupt, and both status words show the field
   * - ``check_vector_in_flush``
     - APB reads of the check vector word of a stuck chain in the entry
       flush of a CPU run: zero before the check window, only bits of the
       final vector, none lost from one read to the next, the stuck chain
       seen before the flush ends, and the final vector after it
   * - ``abort_sources_cpu_run``
     - APB aborts of a CPU run of two seeds whose access ends from six
       cycles before to two after the last flush shift, and the same around
       the last unload shift of seed 0, so that aborts land in the flush
       check and between the seeds. Then
       CONFIG aborts in the entry flush, a shift tick, a capture phase, an
       unload and the exit flush of one CPU run leave it to pass with its
       done interrupt

``top-small``, ``top-mid`` and ``top-large`` also run ``apb_protocol`` and
``scheduler_pass``.

Requests that meet
~~~~~~~~~~~~~~~~~~

The tests of ``dv/tb/tests_corner.cpp`` sweep the cycle in which two
requests, or a request and a reset, meet, point by point around the cycle
where the outcome changes. At every point they check that no pin carries
data outside a verified flush and a live grant, that the block reaches
mission within the abort bound (the slow bound with the slow-flush bit),
that every request is answered with a nonce, an interrupt or mission, and
that the session opened afterwards follows the tester's keystream. They run
in ``top-default``, and the two idle-limit tests in ``top-idle``.

.. list-table::
   :header-rows: 1

   * - test
     - what meets
   * - ``challenge_in_apply``, ``trst_in_apply``, ``abort_in_apply``
     - a challenge, ``trst_n`` or an APB abort over an apply with the slow
       flush, up to and past the reopen
   * - ``abort_with_challenge_pending``
     - an APB abort from the delivery of a challenge to its nonce draw, once
       with the entropy source stalled
   * - ``advance_meets_grant``, ``advance_to_returned``
     - an APB advance to field or to returned around a level-2 grant. A change
       before the grant kills the nonce and no grant is made
   * - ``lbist_exit_challenge``, ``lbist_exit_trst``, ``lbist_exit_abort``,
       ``lbist_exit_rst``
     - a challenge, ``trst_n``, an APB abort or ``rst_n`` around the exit
       flush of a TAP LBIST run
   * - ``run_meets_challenge``, ``run_meets_tap_exit``
     - an APB run against the delivery of a challenge, and around the end of
       a TAP abort. Exactly one owner wins each point
   * - ``trst_in_cpu_run``
     - ``trst_n`` at seven points of a CPU run, which ends with its done
       interrupt alone
   * - ``requests_on_held_core``
     - a challenge, a CPU run and ``trst_n`` on a core held after a failed
       flush, then a run with the chain repaired releases the core
   * - ``challenge_in_lbist_entry``
     - a challenge over the slow entry flush of a TAP LBIST grant
   * - ``challenge_behind_response``
     - a challenge behind a correct RESPONSE while the OTP stalls: one
       attempt, the challenge taken, no grant
   * - ``advance_meets_level7``, ``abort_meets_advance``
     - an APB advance against a passing level-7 RESPONSE, and an APB abort
       against the lifecycle change that ends a session
   * - ``entropy_repeat_ends_session``
     - a repetition run in the nonce draw of a challenge that ends a session
   * - ``bank_unlocked_after_stops``
     - a CONFIG write after ``trst_n``, an APB abort, a CONFIG abort, a
       challenge and an advance in an entry flush
   * - ``refusal_until_challenge``
     - a challenge refused for its level, then CONFIG writes and reads, a
       failed RESPONSE, Test-Logic-Reset and ``trst_n``, each followed by a
       STATUS read that still shows the refusal, an accepted challenge that
       clears it, and an apply without a grant whose refusal stays through
       the grant, the session and its abort until the next accepted
       challenge
   * - ``idle_expiry_meets_apply``, ``idle_expiry_meets_challenge``
     - an apply or a challenge at the idle limit (``top-idle``)

Memory BIST
~~~~~~~~~~~

The memory BIST model (``dv/model/mbist_model.h``) holds a copy of every
testbench SRAM with its spare rows and faults, applied by the access rules
of the testbench memories above, and the live repair register and analysis
table of every collar. A session runs the algorithm of the committed
settings once for each background in code order, element by element over
the range of the largest selected memory, and skips an address at or above
the depth of a smaller memory. Each read is compared with the background of
the command's address, and a fail adds to the saturating count, enters the
log while it holds fewer than 8 entries (memory order within one read) and,
in an analysis or verify run, updates the table. With repair enabled the
model loads the selected memories and runs rounds of an analysis run and a
verify run of the memories still in the loop, with the outcomes, commits,
reverts and dirty flag of the repair loop. A session can be stopped after a
given number of commands, as an abort stops it, and then reverts every
memory still in the loop. The model also writes and reads the repair
record of the OTP slots. Its expected fail logs come from its own
simulation of the same faulty memories, including the mission data written
before entry. ``make unit-mbist-model`` checks the model alone on hand-worked
cases: the backgrounds, each fault class under MATS+ and March C-, the log
order over two memories, the saturating count, a memory smaller than the
range, a repair in round 0, a faulty spare replaced in round 1, an
unrepairable memory beside a repaired one, an abort in the verify run, the
commit check of the programmed table and the record bytes. ``make
unit-mbist-memories`` drives ``tb_memories`` at the default shapes with the
model's commands of plain runs (fault-free, stuck-at and transition,
coupling, address decoder, two memories at once) and compares the fail,
lowest failing bit and multi return of every memory after
``mbist_fail_latency`` with the model's compare of the same read.

Two checkers run in every cycle of every test. The memory test bus checker
reads ``mbist_cmd`` at the block, keeps every command with an operation and
every repair step with its cycle, and fails when a test select is high
while the core is not held (``quiesce_req`` and ``core_scan_enable`` high,
``core_clock_enable`` zero) or when ``mbist_cmd`` is not zero in reset. The
read-before-write checker fails when ``read_before_write`` leaves zero.

A session is checked against the model command by command: select, operation,
address, background, invert and run kind in order, no idle cycle inside an
element and at most 2 between two elements of one run. After the run the
result, outcome, fail count and fail log words are read over APB (CPU
sessions) or CONFIG (TAP sessions), the dirty and repair fault bits of
REPAIR_STATUS, the status word and every live repair register through
``repair_view``. A valid or retired entry is compared with its row, and a
free entry by its valid and retired bits. CPU sessions
select the two or three smallest memories of the point unless a test says
otherwise, so that the default point stays short.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``mbist_algorithms``
     - MATS+, March C-, March SS and a programmed table of five elements,
       each with all four backgrounds, on fault-free memories by CPU runs:
       every memory passes, and mission reads after the runs return the
       model's data
   * - ``mbist_march_c_budget``
     - March C- with the solid background over every memory, so over
       4,096 words at the default point: the cycles from the first command
       to the return of the last read are printed as ``march-c-cycles`` and
       must not exceed ``10 x 4,096 + 64``
   * - ``mbist_fault_classes``
     - stuck-at 0 and 1, rising and falling transition, inversion and
       idempotent coupling (also within one word) and an address decoder
       fault, each alone in one memory under March C- with two
       backgrounds, then four mixed faults in each of three memories at
       once, then six faulty words in each memory at the same addresses, so
       one read fills several entries and the log fills: log, count and
       outcomes equal the model's
   * - ``mbist_repair``
     - repair enabled: one faulty row in each of two memories is repaired
       in round 0 and sets the dirty flag, a second session passes on the
       spares, a faulty spare in use is retired in a later round, and more
       faulty rows than spares leave one memory failed and reverted beside a
       repaired one
   * - ``mbist_mission_data``
     - random mission data written through the functional port before
       entry, then a programmed table that writes downwards first and March
       SS: ``read_before_write`` stays zero and mission reads afterwards
       return the model's data
   * - ``mbist_table_refused``
     - a programmed table whose element 0 reads: the CPU commit is refused
       with the error interrupt and ``mbist_config_error``, no command is
       issued, and a TAP grant with the same table ends in mission with
       ``REFUSE_NOT_ALLOWED``; an apply of a good table then runs and clears
       the error
   * - ``mbist_tap_session``
     - challenge and response of level 1 in the field state with MBIST in
       the TAP bank, repair enabled, two faults, then an apply of new
       settings under the same grant: results read over CONFIG
   * - ``mbist_refusals``
     - level 2 refused in the field state, a TAP challenge refused with
       ``REFUSE_OWNED`` during a CPU run, a CPU run refused with the error
       interrupt during a TAP run, a challenge refused while the TAP is
       locked after three failures, and a CPU run that passes while the TAP
       is locked
   * - ``mbist_challenge_in_run``
     - a challenge whose update lands in the middle of element 2 of a TAP
       run: the run ends exactly at an element end, no later command is
       issued, the block returns to mission and the nonce is drawn
   * - ``mbist_apb_abort_phases``, ``mbist_tap_abort_phases``,
       ``mbist_trst_phases``
     - an APB abort of a CPU run, and a CONFIG abort or ``trst_n`` of a TAP
       run, in the entry flush, the first element, the middle of element 2,
       at the end of element 1 and in the exit flush, with a faulty row and
       repair enabled: mission within ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32``
       cycles of the abort reaching the block, every test select low, the
       commands before the abort as the model's, and the repair registers
       reverted (kept after a finished run). The abort at the end of
       element 1 must stop the run exactly on that element end
   * - ``mbist_idle_expiry``
     - at the idle point, a TAP run longer than the idle limit without a
       command: the expiry ends the run within the abort bound of its last
       command, with the repair state of the model
   * - ``mbist_rst_mid_run``
     - a repair, then ``rst_n`` alone in the middle of element 2 of a
       repair run: every test select and repair register is cleared in
       reset, and a memory write and read and an APB read issued in the
       first cycle after the release complete; after boot a new run passes
   * - ``mbist_boot_repair``
     - a sealed record in slot 1 and a torn slot 2: the boot loads the
       record into every repair register, REPAIR_STATUS shows the slot
       states and slot 1, and a repair run passes on the loaded spares
   * - ``gate_level_mbist``
     - reads and drives the ports of ``tb_top`` only, so that it also runs
       on the synthesized netlist: a CPU run of MATS+ with the solid
       background over every memory, fault-free, whose commands match the
       model's and whose result word shows done and pass
   * - ``mbist_fail_count_saturates``
     - a programmed table of one write element and nine reads of the
       complement over every memory, so that every read fails: the fail
       count saturates at 0xFFFF before the run ends (66,816 failing reads)
       and stays there, and log, outcomes and count equal the model's
       (45,594 cycles)
   * - ``mbist_trst_at_command``
     - ``trst_n`` 0 to 4 cycles after the setup of the COMMAND run write of a
       CPU run, so that in one of the points the status change of the run is
       offered to the snapshot crossing in the cycle in which the TAP reset
       makes it busy: the run passes as the model's, and STATUS read over
       the TAP afterwards equals the model's (27,538 cycles)
   * - ``mbist_sweep``
     - the small, mid and large points: three faults near the top, in the
       middle and in row 0 of every memory, March C- with two backgrounds
       over every memory, MATS+ with repair, and March SS without the
       largest memory, so that every smaller memory is skipped above its
       depth under up and down elements

The abort tests aim the abort at the end of element 1 with the number of
commands that still left after an abort in the first element, where one
command leaves per cycle. The cycle in which a ``tck`` edge or ``trst_n``
reaches ``clk`` through its synchronizer depends on where the edge falls in
the ``clk`` period, and ``tck`` half periods carry a random jitter of up to
1 ns. The TAP abort and ``trst_n`` therefore start at the same point of the
``clk`` period (555 ps after a rising edge) in every phase, and the two
``tck`` cycles of the CONFIG update run without jitter, so the lead measured
in the first element holds at the element end. With jitter the CONFIG abort
landed two commands early under Verilator.

The memory sets of the build points are below. ``mbist_sweep``,
``mbist_apb_abort_phases`` and ``mbist_algorithms`` join the sweep set, and
``mbist_idle_expiry`` runs at the idle point.

.. list-table::
   :header-rows: 1

   * - point
     - ``NUM_MEMS``
     - ``SPARE_ROWS``
     - ``MBIST_BUS_STAGES``
     - memories (words x bits, ``COL_MUX``)
   * - default
     - 4
     - 2
     - 1
     - 4,096 x 32, 8; 1,024 x 64, 4; 256 x 16, 4; 2,048 x 8, 8
   * - small
     - 1
     - 1
     - 0
     - 256 x 16, 4
   * - mid
     - 3
     - 1
     - 1
     - 512 x 8, 8; 64 x 32, 4; 128 x 64, 4
   * - large
     - 8
     - 2
     - 2
     - 1,024 x 8, 4; 64 x 16, 8; 128 x 32, 4; 256 x 64, 8; 512 x 8, 4;
       64 x 16, 8; 256 x 32, 4; 128 x 64, 8
   * - idle
     - 2
     - 2
     - 1
     - 1,024 x 16, 8; 256 x 8, 4

Memory repair
~~~~~~~~~~~~~

The repair tests check the repair loop, the boot load of the OTP repair
slots and the programming of a record through the ports of the block, the
testbench memories and the OTP model. The memory BIST model
(``dv/model/mbist_model.h``) runs every session in step with the design,
with the same faults, and gives the expected outcomes, fail count, fail log
and repair registers, which the test reads over APB and from the
``repair_view`` port after the session. The test also states the repair
registers it expects for each case, so a fault shared by the model and the
design still fails it. As in the memory BIST tests, a valid or retired entry
is compared with its row, because a retired entry keeps its row in the live
register and so in a programmed record. Where a test compares a programmed
slot with the model, the expected slot is the record of the model's repair
registers after the session, encoded by the model's RS encoder, with the
seal 0xFFFF_FFFF in its last word.

Expected slot images and records come from ``dv/tb/repair_vectors.py``,
which the ``vectors`` rule runs at test time for RS_T 2, 3, 4 and 8 and for
every shape from one to eight memories of one or two spare rows. It encodes
each entry set with reedsolo's ``RSCodec(2T, fcr=1, prim=0x11d,
generator=2)``, compares the parity with galois's ``ReedSolomon(255, 255 -
2T)``, and writes sealed, blank and torn slots, seals with one to nine bits
clear, records with one to RS_T byte errors that both decoders correct, and
records with RS_T + 1 and 2 x RS_T + 2 errors that both refuse. A
programmed slot must equal its reedsolo image word for word, the seal
included.

A bad row is a cell of word column 0, bit 0, stuck at one, found by the
``r0`` of MATS+ on the solid background. The bad rows lie below row 8, so
they exist in every memory of every point. Sessions are CPU runs unless the
table says otherwise, and single-memory sessions use the smallest memory of
the point. The test fails unless each CPU run ends with the done interrupt,
or with the abort-done interrupt alone after an abort.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``repair_one_row_each``
     - one bad row in every memory: each memory repaired with spare 0,
       ``repair_dirty`` set, then a run without repair passes with no fail
   * - ``repair_spare_retired``
     - a bad row and a bad spare 0: spare 0 retired in the verify run with
       its row kept, the row moves to spare 1 in the second round, and the
       record programmed in the same session equals the model's. After
       ``rst_n`` the boot loads both entries, rows included, and a run
       without repair passes
   * - ``repair_committed_spare_fails``
     - a committed spare that fails in a second session is retired with its
       row kept and its row moves to spare 1, and the record programmed in
       that session equals the model's
   * - ``repair_both_spares_bad``
     - both spares bad, in a memory with a committed repair of another row
       and in one without a repair: both unrepairable, the first keeps its
       old repair and the second stays unrepaired
   * - ``repair_rows_beyond_spares``
     - ``SPARE_ROWS + 1`` bad rows: unrepairable and no register changed
   * - ``repair_one_unrepairable``
     - memory 1 unrepairable beside one bad row in every other memory, then
       the record of the others is programmed
   * - ``repair_hard_tap``
     - a TAP grant of level 1 in the field state repairs and programs: the
       slot equals the reedsolo record, the other slots stay blank, no word
       outside 0x40 to 0x7F changes and no other word is programmed in the
       session. After ``rst_n`` the boot loads slot 0 and a run without
       repair passes
   * - ``repair_hard_record_full``
     - as above with two bad rows in each of eight memories, so all 16
       entries of the record are valid (``top-large``)
   * - ``repair_boot_slots``
     - boots with blank, sealed and torn slots, holes below a sealed slot,
       seals with up to 8 bits clear (sealed) and 9 bits clear (torn), every
       torn image of the generator, records with 1 to RS_T byte errors, and
       an uncorrectable highest slot that falls back to the next with
       ``repair_fault``, ``alarm``, FAULT bit 5 and the TAP still issuing a
       nonce
   * - ``repair_four_slots``
     - four sealed slots: the boot loads slot 3, and a new repair ends with
       program status no slot, the flag still dirty and the OTP unchanged
   * - ``repair_dirty_after_abort``
     - an APB abort after the first record word leaves slot 0 torn and the
       flag dirty, a session with the program bit alone programs slot 1, and
       the boot loads slot 1
   * - ``repair_dirty_without_program``
     - a repair without the program bit issues no program, a later session
       with the program bit alone programs it, and a third finds nothing to
       program
   * - ``repair_nothing_to_program``
     - a session with repair and program on fault-free memories issues no
       program and ends with status nothing to program
   * - ``repair_torn_points``
     - aborts after the first, the middle and the last record word leave
       slots 0 to 2 torn, each with exactly that many programs, the next
       session seals slot 3, and the boot loads slot 3
   * - ``repair_abort_chain_shift``
     - APB aborts after 1, a quarter, half, three quarters and all but 4 of
       the chain shifts of a program: status aborted, no program, repair
       registers unchanged and a run without repair passes, then a last
       session programs slot 0
   * - ``repair_abort_held_program``
     - the OTP port stops taking requests after the record words before
       the first entry of the smallest memory (two words at the default
       point), and an APB abort comes 64 cycles later, while the next
       program waits for the port: status aborted, the flag dirty, slot 0
       torn with exactly the words up to the held one, each equal to the
       model's record, and no request to a later word (7,399 cycles)
   * - ``repair_trst_in_program``
     - in the field state, ``trst_n`` after the first record word of a TAP
       session with repair and program on every memory: status aborted,
       the flag dirty, slot 0 torn and the committed repair registers kept
   * - ``repair_program_error``
     - an OTP error on the first record word of a session with repair and
       program on every memory, with the upper 16 bits of that word set in
       the OTP model: status OTP error, the flag dirty and slot 0 torn, then
       a session with the program bit alone seals slot 1 without touching
       slot 0, and the boot loads slot 1
   * - ``repair_program_after_drain``
     - with a program latency of 8,000 cycles, an APB abort after the first
       record word, then at once a session with the program bit alone,
       whose run ends while the aborted program still waits for its OTP
       responses: no program of the second session before the last of
       those responses, status programmed and sealed, the flag clear,
       slots torn, sealed, blank and blank, slot 1 equal to its reedsolo
       record, and the boot loads slot 1
   * - ``repair_kept_across_sessions``
     - after a committed repair, a CPU LBIST run, a compressed scan session
       with an abort and an aborted MBIST run leave the repair registers
       unchanged, and a run without repair passes
   * - ``repair_refused_returned``
     - a repair in the returned state ends with program status refused and
       no program
   * - ``repair_refused_after_advance``
     - an APB advance to returned during a CPU run: the run repairs, the
       program is refused, and no repair word is programmed
   * - ``repair_program_time``
     - the boot time with every slot blank, then the flow of
       ``repair_hard_tap`` as a CPU run, printing the record program time
       and the boot time with slot 0 sealed (``measure-repair-times``)

The record program time runs from the first record program to the response
of the seal's read-back, with the 32-cycle program latency of the OTP model,
and must be at most 2,000 cycles. The boot time runs from the release of
``rst_n`` to the first fall of ``quiesce_req``.

``top-small`` (one memory, one spare, RS_T 2) runs the tests that need no
second spare, ``top-mid`` (three memories, one spare, RS_T 3) runs
``repair_one_row_each``, ``repair_one_unrepairable``, ``repair_hard_tap``
and ``repair_boot_slots``, and ``top-large`` (eight memories, two spares,
RS_T 8) runs ``repair_hard_record_full``, ``repair_hard_tap``,
``repair_boot_slots``, ``repair_four_slots``, ``repair_torn_points`` and
``repair_spare_retired``.

PUF device key
~~~~~~~~~~~~~~

The PUF tests drive the block through its ports with a PUF macro agent, the
512-word OTP agent and the entropy agent of the harness. The PUF agent gives
each cell a nominal value from a named die seed and flips each bit of each
read with the test's rate, with optional unstable cells, a read latency and
ready stalls, and it logs every word it serves. The PUF model
(``dv/model/puf_model.h``) is written from the interface specification. It
encodes the secret with its own RS encoder, votes the copies, decodes with a
bounded-distance decoder that the record dump checks against reedsolo and
galois, and computes K and V with OpenSSL from the entropy words and PUF
words that the agents served, so expected helper words, V, K and
PUF_STATUS never come from the design. Boot tests start from OTP images
that the model makes from a die's nominal cells, so they need no enrollment
run. A key port checker runs in every top-level test: ``device_key_o`` is
zero while ``device_key_valid_o`` is low, the valid never stands with
``quiesce_req`` high, outside mission or in returned, and the key equals
the model's K. The port registers its conditions and follows them one
cycle later, so once the key is loaded, four consecutive cycles with
``quiesce_req`` low (no transition ran in the first of them) require the
valid in the second.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``puf_enroll_cpu``, ``puf_enroll_tap``
     - enrollment by COMMAND run with MODE 6 and by a level 1 grant: helper
       words, V, seal, read order and PUF_STATUS equal the model's, nothing
       outside the PUF area changes, and the key on the port after the
       return to mission is the model's K, also after a power cycle
   * - ``puf_boot_reconstruct``
     - boots of a model enrollment at 0%, 5% and 10% read-to-read noise over
       several named seeds, the same K every time
   * - ``puf_boot_not_enrolled``, ``puf_boot_two_sealed``,
       ``puf_boot_returned``, ``puf_two_sealed``
     - the boot decision table: outcome, ``puf_fault``, alarm, TAP not
       locked, key invalid
   * - ``puf_boot_corrections``
     - exactly RS_T wrong code bytes after voting corrected (count RS_T in
       PUF_STATUS), RS_T + 1 a failed reconstruction, and helper words and
       V altered within and beyond the margin, at the default, small, mid
       and large points
   * - ``puf_key_check_value``, ``puf_check_mismatch``
     - V against OpenSSL's AES_K(0), and a correctable record whose V
       differs fails with outcome 4
   * - ``puf_key_sessions``, ``puf_key_no_flush``, ``puf_key_returned``,
       ``puf_key_core_held``
     - the key port drops for LBIST, MBIST, compressed scan and enrollment
       sessions and returns after each, returns after a quiesce timeout, an
       abort before the acknowledge and a refused commit, is never high in
       returned, is cleared by an advance to returned, and stays low while
       the core is held after a failed flush
   * - ``puf_unstable``
     - a die with unstable cells: status unstable, slot 0 torn, the next
       enrollment takes slot 1, and with both torn status no slot
   * - ``puf_apb_abort_phases``, ``puf_tap_abort_phases``,
       ``puf_trst_phases``, ``puf_idle_expiry_phases``
     - an abort in the entry flush, slot scan, entropy draw, helper
       programming, V programming, check and seal: mission within the abort
       bound, no request first offered later than the specification's
       latency allows, status aborted, secrets gone, and the slot state
       after a seal-window abort as specified
   * - ``puf_seal_window``
     - aborts around the seal program, then a retry refused with status seal
       issued until ``rst_n``
   * - ``puf_rst_mid_reconstruction``, ``puf_rst_mid_enrollment``
     - ``rst_n`` alone in mid-reconstruction and mid-enrollment, and an APB
       access in the first cycle after the reset
   * - ``puf_refusals``, ``puf_challenge_waits``
     - enrollment in personalized, field and returned, when enrolled, when
       the other side owns the resource, without a grant and while locked
       for the TAP, and a challenge that waits for the enrollment's end
   * - ``puf_entropy``, ``puf_otp_errors``
     - entropy stalls and four repeated words (status entropy failure,
       ``entropy_alarm``), and OTP errors in enrollment (status OTP error)
       and in the boot reconstruction (outcome 7)
   * - ``puf_enroll_boot``, ``puf_enroll_with_repair``
     - enrollment and boot at the small point (R 5, RS_T 2) and the large
       point (R 9, RS_T 8), and at the large point with a repair record
       programmed in the same power cycle
   * - ``puf_boot_time``, ``puf_enroll_time``
     - boot decision, reconstruction and first fall of ``quiesce_req`` at
       read latency 8 and 23, and enrollment time, against the
       specification's bounds; ``measure-puf-times`` prints the figures
   * - ``gate_level_puf``
     - a boot that rebuilds the key with two code bytes wrong in every
       helper copy, short enough for the netlist run of ``make gate-level``

``make top-puf`` runs the PUF session tests of the default point in a job
of their own, beside the shards of the default point. The basic PUF tests
and ``gate_level_puf`` run in those shards. ``make measure-puf-failure``
builds the model's fuzzy extractor into a Monte Carlo of boots and prints it
beside the binomial table of the specification.

Core wrappers
~~~~~~~~~~~~~

The wrapper tests (``dv/tb/tests_wrapper.cpp``) drive the block through its
ports with the core complex at the point's ``NUM_CORES``. The wrapper port
and override checkers of every test follow each WIR check and load, and the
complex model runs in lockstep with the complex. Each session that a test
opens must come from a passed load of the bank's codes, with the override
falling into it, and must open within ``MAX_CHAIN_LEN + 200`` cycles of the
grant. Its chain length holds the longest wrapper chain under its codes,
and its patterns are checked pin for pin by the scan checkers. Every return
to mission must leave all WIRs in WS_BYPASS with the override low. Most tests
send 24 mission words through the line of cores before and after their
sessions and compare the results with the complex model. Where a test
names one core, it is core 1 at points with more than two cores and the
last core otherwise. The alternating codes put WP_EXTEST on the even cores
and WS_SAFE on the odd ones.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``wrapper_intest_one_core``, ``wrapper_intest_all``,
       ``wrapper_extest_all``
     - a compressed session in manufacturing with one core in WP_INTEST and
       the others in WS_SAFE, all cores in WP_INTEST, or all cores in
       WP_EXTEST: three patterns, the status without wrapper flags, and an
       abort to mission within its bound
   * - ``wrapper_full_stitch``, ``wrapper_full_intest_one_core``,
       ``wrapper_full_intest_all``
     - the same in full scan in the returned state, with the alternating
       codes, one core in WP_INTEST, or all cores in WP_INTEST
   * - ``wrapper_secret_capture``
     - full scan with all cores in WP_EXTEST while the secret data inputs
       are driven all ones and ``secret_load`` high: at every unload after
       a capture each secret input cell reads zero and core 0's
       ``secret_load`` cell reads one, and the test fails unless secret
       cells were unloaded
   * - ``wrapper_lbist_mixed``
     - TAP LBIST runs of two seeds (two patterns and one) with one core in
       WP_INTEST, all cores in WP_INTEST and WP_INTEST alternating with
       WS_SAFE, each passing with the model's signatures. WP_EXTEST is
       refused in LBIST (``stagger_extest_refused``)
   * - ``wrapper_link_stuck``, ``wrapper_link_stuck_zero``,
       ``wrapper_link_bridge``
     - a fault on the link between the last two cores (wire 5 stuck at 1
       or at 0, or wires 3 and 9 bridged) under WP_EXTEST in every core: in
       a compressed session of eight patterns the chain outputs differ from
       those of a fault-free complex model clocked with the same core
       ports, while the lockstep model with the fault matches them, and
       mission traffic passes once the fault is cleared
   * - ``wrapper_core_stuck_cell``
     - a middle cell stuck at 0 in a chain of one core: LBIST with that core
       alone in WP_INTEST fails as the model predicts, and with the next
       core in WP_INTEST and the faulty core in WS_SAFE it passes
   * - ``wrapper_refused_bypass``, ``wrapper_refused_reserved``
     - a grant with the last core in WS_BYPASS, or core 0 on the reserved
       code 5: the commit is refused with ``REFUSE_NOT_ALLOWED``, no load
       runs, the entry flush and the refusal each run a WIR check, the
       override falls once, into mission, the pins stay closed, STATUS shows
       ``wrapper_config_error``, the WRAPPER word is unchanged and
       WRAPPER_STATUS reads zero. A session with all cores in WP_INTEST
       then clears the error
   * - ``wrapper_refused_cpu``
     - in the field, a CPU LBIST run with core 0 in WS_BYPASS ends with the
       error interrupt and no load, and sets ``wrapper_config_error``. The
       same run with all cores in WP_INTEST passes and clears it
   * - ``wrapper_bank_write_in_load``
     - a CONFIG write of the WRAPPER word, placed from the TAP lead that
       the test measures to reach the locked TAP bank early in the load, is
       refused with ``cfg_write_refused``, and the session runs the codes
       loaded. The ports do not show the cycle in which the write reaches
       the bank. An APB write of the CPU bank's WRAPPER word in load cycle
       ``3N / 2`` of a CPU LBIST run raises ``pslverr``, and the run passes
       under the old codes
   * - ``wrapper_repair_intact``
     - a boot repair from a sealed slot holds through a WP_INTEST session,
       and a repair committed by a CPU memory BIST run holds through
       WP_INTEST and WP_EXTEST sessions and a CPU LBIST run with mixed
       codes, after which memory BIST without repair passes with no fail
   * - ``wrapper_infield_lbist``
     - in the field, a CPU LBIST run of two seeds (three patterns and two)
       with WP_INTEST alternating with WS_SAFE: done and pass without error, the
       override falls into the run with those codes, and mission traffic
       follows without a reset
   * - ``wrapper_mbist_session``, ``wrapper_enroll_session``
     - a CPU memory BIST run (MATS+, solid background) and a CPU
       enrollment: no load, and the override falls into the session after
       the entry check with all WIRs in WS_BYPASS
   * - ``wrapper_failed_flush_in_session``
     - an apply in a WP_INTEST session with chain 3 stuck once the flush has
       begun: the flush fails, the override stays high, the core is held
       and WRAPPER_STATUS shows the override. With the chain repaired an
       abort returns to mission
   * - ``wrapper_reset_stuck``
     - the ``wsp_wrstn`` input of one core stuck high in a WP_EXTEST
       session: the exit WIR check fails on that core alone, STATUS shows
       ``wrapper_check_failed``, WRAPPER_STATUS names the core, the alarm
       rises and the core is held. ``rst_n`` leaves the code in the
       wrapper, so the boot check fails the same way and the override never
       falls. A boot with the reset net repaired releases the core
   * - ``wrapper_so_stuck``, ``wrapper_update_stuck``,
       ``wrapper_chain_short``
     - ``wsp_so`` stuck at 0 (all cores in WP_INTEST), bit 0 of one core's
       update stage stuck at 1 from after the entry check (all cores in
       WP_EXTEST), or one core's WIR left out of the chain (the alternating
       codes): the load's read-back fails on the cores that the WIR chain
       model gives, STATUS shows ``wrapper_load_failed``, WRAPPER_STATUS
       names the cores, the alarm rises and the core is held with the pins
       closed. With the fault removed an abort returns to mission. Assertions
       are off for the two cycles in which the update fault takes hold,
       because the force trips the wrapper's own assertion on its update
       stage
   * - ``wrapper_change_in_session``
     - an apply that changes only the WRAPPER word of a WP_INTEST session:
       the transition waits for the pattern boundary without cutting a
       capture phase, runs a WIR check and a load, and the session reopens
       under the new codes
   * - ``wrapper_abort_load_apb``, ``wrapper_abort_load_tap``,
       ``wrapper_abort_load_trst``
     - an APB abort, a CONFIG abort or ``trst_n`` aimed at load cycles 1,
       ``3N / 2`` and ``3N - 1`` (shift-in), ``3N`` (update), ``3N + 1``
       (capture), ``3N + 2`` and ``6N + 1`` (read-back) and at 0 and 1
       cycles after the load (commit), with the alternating codes. The APB
       abort is issued in the chosen cycle. The Update-DR and ``trst_n``
       come ahead of it by a lead that each cut load corrects, and the test
       prints the lead. Each abort must reach mission within the abort
       bound, counted for the CONFIG abort and ``trst_n`` from the aimed
       cycle with 32 cycles more for the crossing, with exactly one WIR
       check after a load and, for the steps inside the load, no fall of
       the override into a session. Each step must be hit (update and
       capture count as one for the TAP sources), and the longest latency
       is printed
   * - ``wrapper_abort_exit_check``
     - an APB abort three cycles into the WIR check of the exit flush that a
       challenge starts: mission within the abort bound, and exactly one
       WIR check, complete and passed, so the check is not restarted
   * - ``wrapper_grant_expiry_load``
     - in the returned state, an apply in a full-scan session of
       ``MAX_CHAIN_LEN`` cells waits for the pattern boundary, and its
       delivery is placed so that the idle expiry lands in each step of the
       load that follows (up to three attempts a step). Each expiry must
       reach mission within the abort bound plus 2 cycles, each step must
       be hit, and the longest latency is printed
   * - ``wrapper_rst_mid_load``, ``wrapper_rst_mid_session``
     - ``rst_n`` alone in load cycles 1, ``3N`` and ``3N + 4``, and in a
       pattern of a session with the alternating codes: the override is
       high and ``wsp_wrstn`` low in reset, a CHALLENGE update and an APB
       read of WRAPPER_STATUS come in the first cycle after the release, the
       read completes, the boot flush runs a passed WIR check, the challenge
       is not kept, and a later session opens
   * - ``wrapper_grant_to_open``
     - a compressed session with all cores in WP_INTEST at L = 40 (or
       ``MAX_CHAIN_LEN`` when shorter): grant to open within
       ``MAX_CHAIN_LEN + 200`` cycles with the load, printed with the length
       of the load
   * - ``wrapper_random_a``, ``wrapper_random_b``,
       ``wrapper_random_returned``
     - eight random steps on a named seed (six where ``MAX_CHAIN_LEN``
       exceeds 256), in the manufacturing or the returned state: TAP
       compressed or full-scan sessions, CPU LBIST runs and cuts of the load.
       Each step writes random codes to both banks, with random bits above
       the fields of the point, and about a third of them hold a core in
       WS_BYPASS or a reserved code. One TAP session in five has the
       slow-flush bit. An open session takes bank writes of either bank,
       which must be accepted and leave the WIRs alone, and ends by a CONFIG
       abort, an APB abort, a challenge, ``trst_n``, test-logic-reset,
       ``rst_n`` or an apply of new codes (refused ones included). Some
       entries from mission carry a CONFIG write of the WRAPPER word that is
       updated at a random cycle of the entry flush, which must be refused
       with ``cfg_write_refused`` while the old codes load, and some read
       WRAPPER_STATUS over APB back to back until the pins open, where every
       read must show zero results and bit 18 at the level of
       ``core_wrap_flush`` in its setup or access cycle. Some
       refused entries get an APB abort inside the WIR check of the refusal,
       which must not restart it and leaves the refusal as it was. A CPU
       memory BIST run with any codes in the CPU bank, reserved ones
       included, must load nothing and clears ``wrapper_config_error``
   * - ``wrapper_random_cuts_a``, ``wrapper_random_cuts_b``
     - mostly cuts: an APB abort, a CONFIG abort, ``trst_n`` or ``rst_n`` in a
       random load cycle of a TAP session, or an APB abort or ``rst_n`` in the
       load of a CPU run. A cut load must be followed by exactly one passed
       WIR check and mission within the abort bound, with no fall of the
       override into the session, and the cycles from an APB abort to the
       last strobe may vary by at most 2 over the cuts of a test
   * - ``wrapper_random_faults``
     - sessions and runs mixed with TAP sessions under ``wsp_so`` stuck at 0
       or 1 or one WIR left out of the chain: the failed load or entry WIR
       check names the cores that the WIR chain model gives, the core is
       held, and after the fault is removed a CONFIG abort leaves through a
       passed check, with ``wrapper_load_failed`` kept until the next
       passed load. In some steps one wrapper's ``wsp_wrstn`` sticks high
       inside a session, so the exit WIR check fails on that core alone and
       the core is held until ``rst_n`` or the next entry, whose flush and
       WIR check release it

After every step of the random tests the model gives the codes that the
load shifts (those of the bank that owns the session), the WIR chain after
the fall of the override, STATUS bits 61 to 63 with the rest of STATUS,
WRAPPER_STATUS over CONFIG and APB, FAULT bit 7, the override, both banks'
WRAPPER words, the interrupts of a CPU run (``run_refusal`` 0 for an
accepted run, abort done alone after an APB abort) and, for an entry from
mission, grant to open. In
every cycle the first shift of each flush must carry the ``wsp_wrstn``
pulse of its WIR check, and a load must start at least 4 cycles after the
last flush shift. The random tests compare ``refusal`` only right after a
refused entry.

The default point runs every wrapper test but ``wrapper_grant_expiry_load``
in its full run. ``top-small`` and ``top-mid`` run the same tests, the four
that need two cores or more (the three link tests and
``wrapper_chain_short``) among them. ``top-large``, with one core of 512
chains, runs ``wrapper_intest_all``, ``wrapper_extest_all``,
``wrapper_lbist_mixed``, ``wrapper_refused_bypass``, ``wrapper_so_stuck``
and ``wrapper_grant_to_open``, and ``top-idle`` runs
``wrapper_grant_expiry_load``, which needs its short idle limit, and
``wrapper_grant_to_open``. ``make top-wrappers`` runs these lists alone,
point by point (``top-wrappers-default`` and so on). ``make
measure-wrapper-grant-to-open`` prints the grant to open of
``wrapper_grant_to_open`` at every point, and ``make
measure-wrapper-abort-latency`` the longest abort latency of the three
abort tests at the small and default points and of
``wrapper_grant_expiry_load`` at the idle point. ``gate_level_wrapper``,
which also runs in the default point's full run, is described under
"Top-level test on the netlist".

``make unit-wrapper`` runs ``bfs_wrapper`` alone at three points and
compares every output in each cycle with the wrapper model. The directed
cases also check their outputs against values written from the interface
specification. The cells and the WIR start from a random state on a fixed
seed.

.. list-table::
   :header-rows: 1

   * - point
     - chains
     - inputs
     - outputs
     - purpose
   * - ``sample``
     - 64
     - 162
     - 34
     - the sample core's wrapper, with its secret inputs
   * - ``odd``
     - 4
     - 5
     - 3
     - mixed safe values and secret inputs
   * - ``narrow``
     - 8
     - 3
     - 2
     - chains without a boundary cell

Its cases load every code through the serial port, check that WS_BYPASS
gives a zero ``wpo`` and passes the terminals and the enables, that secret
inputs capture zero, that reserved codes act as WS_SAFE, that the override
acts as WP_INTEST and clears the bypass flops, and that a WP_EXTEST chain
without boundary cells gives a zero ``wpo`` (at the narrow point, the only
one with such a chain). They also apply ``wsp_wrstn`` in mid-operation and
run random traffic.

``make unit-wsp`` runs the wrapper port controller at ``NUM_CORES`` 1, 2, 4
and 8 against a behavioural WIR daisy chain of that many wrappers, which
can hold a stuck update bit, a stuck ``wsp_so`` or one wrapper fewer than
the controller expects. Every pin, response and status bit is compared in
every cycle with a reference of the instruction load and WIR check tables
of the interface specification, and the controller starts from a random
state on a fixed seed. The cases are:

* reset values, with the override high through reset, and a release
  refused while no response has passed since reset,
* a check of a clean chain, and a check and a load taken in the first
  cycle after reset,
* a load of each code into each core,
* a stuck update bit, in each bit of each core at either value, a
  ``wsp_so`` stuck at either value, and a chain one wrapper short,
* the release rules: a release after a passed check or load lowers the
  override, an isolate raises it and wins over a release in the same
  cycle, and no release is honoured after an isolate, an abort or a failed
  check until the next passed response,
* an abort or a taken request in the cycle of a release, which refuses it,
  releases during a load that later passes, and an isolate during an
  operation followed by its passed response,
* an abort in each cycle of a check and of a load, after which the
  strobes are low in the next cycle, no response comes and the next check
  and load pass,
* ``rst_n`` in each cycle of both operations, with a check taken in the
  first cycle after it,
* 60 loads through real ``bfs_wrapper`` instances, whose chain is compared
  with the behavioural one in nearly every cycle,
* 60,000 cycles of random requests, aborts, isolates, releases, scan
  activity, resets and chain faults, with nothing meeting a response cycle,
  where the specification leaves the order open.

Power-aware LBIST
~~~~~~~~~~~~~~~~~

The power tests (``dv/tb/tests_power.cpp``) work from the ports only. Each
one watches its transitions with the power checker, which records the peak
load of the entry flush, the patterns, the last unload, the exit flush and
the abort flush, the shifts of every core in each flush and the pulses of
every capture phase. A flush is staggered when every core that shifts in
it shifts once every ``SHIFT_DIV`` cycles and each core's first shift lies
``e(k)`` minus the lowest edge cycles after that core's (modulo
``SHIFT_DIV``). The entry flush must also shift each core exactly
``MAX_CHAIN_LEN + FLUSH_VERIFY`` times within ``(MAX_CHAIN_LEN +
FLUSH_VERIFY) x SHIFT_DIV + SHIFT_DIV - 1`` cycles. Every core has weight
50 (W), and a staggered bank has the reset slots. An abort is counted from
the APB setup cycle (4 cycles allowed) or from Update-DR (16 cycles
allowed) and must reach mission within the staggered flush plus 32
cycles, with its abort flush staggered. Signatures come from the model,
which gives the same signature with stagger on and off.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``power_budget_refused_tap``, ``power_budget_refused_cpu``
     - a bank with the stagger bit clear and a budget 10 above the
       staggered flush's peak and below the total weight (at one core, 10
       below its weight), with two seeds of every core: the entry flush is
       staggered and within its peak, the commit is refused with
       ``REFUSE_NOT_ALLOWED`` and ``lbist_config_error`` in STATUS (TAP) or
       the error interrupt and RESULT bits 3 and 11 (CPU), and LBIST_CORES
       reads 0x100. With two cores or more, one core per seed under the
       same budget is accepted, every edge through the exit flush stays
       within it, the run passes and LBIST_CORES reads zero
   * - ``power_abort_first_run``
     - a staggered bank whose budget equals its peak, as the first run
       after ``rst_n`` of the TAP and of the CPU: a TAP or APB abort in the
       middle of the entry flush, and aborts around the commit (found as
       the first RESULT read with running set in a run without abort), in
       every cycle from 4 before to 3 after it over APB and every third
       cycle from 32 before to 3 after it over the TAP, each after its own
       ``rst_n``. The aborts must land both before and after the first
       pattern. A core whose entry flush had ended before the abort may
       stay out of the abort flush
   * - ``power_abort_second_core``
     - a staggered TAP session of 40 patterns of L = 4: an APB abort and a
       TAP abort aimed at the launch of the second core's first group, from
       the capture phases before it (the TAP abort calibrated from the last
       pulse of a cut phase), until one lands between a launch and a
       capture pulse of the second core, in at most 21 tries each. Two
       cores or more
   * - ``power_bank_change``
     - a TAP session from a bank with the stagger bit clear and the budget
       at its reset value, then an apply of a staggered bank whose budget
       equals its peak, then an apply of the first bank: the second entry
       flush is staggered, the third at the full rate, the peaks of the
       entry flush and patterns are the total weight, the staggered peak and
       the total weight again, and the last table passes
   * - ``power_rst_mid_session``
     - ``rst_n`` in the third pattern of a staggered TAP session, a
       CHALLENGE update and an APB read of ID in the first cycle after the
       reset ends: the read completes with the ID, the boot flush runs on
       every core in every cycle for ``MAX_CHAIN_LEN + FLUSH_VERIFY``
       shifts, both banks read their reset values in MODE bit 4, WEIGHT0,
       WEIGHT1, SLOTS, BUDGET and LBIST_CORES, and a new staggered session
       passes
   * - ``power_trst_mid_session``
     - ``trst_n`` in the third pattern of a staggered TAP session, then an
       APB read of STATUS_LO and an IDCODE scan at once: mission within the
       staggered flush plus 72 cycles through a staggered abort flush. Then
       ``trst_n`` in a staggered CPU run, which goes on and passes
   * - ``power_grant_to_open``
     - a compressed session from a TAP bank with the stagger bit: grant to
       open within ``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV +
       SHIFT_DIV - 1 + 200 - FLUSH_VERIFY`` cycles (the staggered flush and
       the cycles that ``MAX_CHAIN_LEN + 200`` leaves beside the full-rate
       flush), a staggered entry flush, and a TAP abort through a
       staggered abort flush
   * - ``power_pattern_time``
     - staggered TAP runs at D = 4, G = 2 and at D = 3, G = 1, and one
       without stagger, with the second seed leaving core 0 out: each
       capture phase (``core_scan_enable`` low) takes ``2D + n(8 + 3G) +
       (n - 1)G`` cycles with stagger and ``2D + 8 + 3G`` without, its
       pulses come core by core in rising order, group by group, a launch
       and a capture on consecutive cycles, and with stagger two patterns
       of one seed start ``L x SHIFT_DIV`` plus the capture phase apart
   * - ``power_peak``
     - a TAP run with stagger off and one with stagger on at the budget's
       reset value: the peak of the entry flush, the patterns and the exit
       flush is the total weight and the staggered peak

``make measure-power-peak`` prints the peaks of ``power_peak`` at the
default point (4 cores) and the small point (8 cores),
``make measure-stagger-grant-to-open`` the grant to open of
``power_grant_to_open`` at four points, ``make measure-stagger-pattern-time``
the capture phases of ``power_pattern_time``, and ``make
measure-stagger-abort-latency`` the abort latencies of the abort tests.
The targets gave the figures below on the working RTL of this release and
the same figures again on the repaired release 1.4 RTL. The peaks equal the
total weight without stagger and the staggered peak with it, in every
phase, also at 8 cores and ``SHIFT_DIV`` 6 (2W, from ``power_peak`` at the
stagger point, which ``measure-power-peak`` does not run). Every
capture phase matched its formula (for example 134 cycles for 8 cores at
D = 4 and G = 2, 70 for 4 cores), and two patterns of a seed were 16
cycles (L = 4) plus the capture phase apart. The abort latencies are the
largest over all aborts of the three tests at each point.

.. list-table::
   :header-rows: 1

   * - figure
     - small point (8 cores, ``MAX_CHAIN_LEN`` 64)
     - default point (4 cores, ``MAX_CHAIN_LEN`` 1,024)
     - bound
   * - peak without and with stagger
     - 8W and 2W
     - 4W and W
     - equal to the expected
   * - grant to open with the stagger bit
     - 585 cycles
     - 4,401 cycles
     - 651 and 4,491
   * - abort to mission, APB
     - 528 cycles
     - 4,368 cycles
     - 551 and 4,391
   * - abort to mission, TAP
     - 535 cycles
     - 4,375 cycles
     - 563 and 4,403

Grant to open with the stagger bit was 1,317 cycles at the mid point
(bound 1,419) and 24,991 at the large point (bound 25,101), and
``make measure-grant-to-open`` still gives 201, 357, 1,137 and 4,191
cycles at the banks' reset values.

The default point runs every power test in its full run, ``top-small``
and ``top-mid`` run them all, and ``top-large`` (one core at
``SHIFT_DIV`` 6, with a staggered flush of 24,965 cycles) runs the budget,
``rst_n``, grant to open, pattern time and peak tests. ``top-power-stagger`` runs
them all at the point of 8 cores and ``SHIFT_DIV`` 6.

Stagger, diagnosis and budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stagger tests (``dv/tb/tests_stagger.cpp``) check the signatures, the
results and the refusals of power-aware LBIST against the model. The model
removes the chains of a core left out of a seed from that seed's fold and
clocks only the seed's cores, captures core by core under stagger, applies
the budget check of the interface specification to the locked bank, and
keeps ``lbist_fail_cores`` and ``lbist_budget_error``. Its input cells hold
at a capture in WP_INTEST and under the override, so no prediction reads a
terminal. Each run is followed by the LBIST run order checker, which holds
every core to its own edge of the tick. Every core is in WP_INTEST, L holds
the longest wrapper chain, and one chain in the middle is masked. Tables are
drawn on ``seed_stagger_table``, ``seed_diagnosis_table`` and
``seed_budget_table``. In the budget tests core ``k`` weighs ``20 + 7k``,
and the peak is the lowest budget that the model's check accepts.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and check
   * - ``stagger_signatures``
     - three seeds (2, 1 and 3 patterns) with the last core left out of
       seed 1, signed by the model without stagger, whose signatures with
       stagger are the same. TAP runs with stagger off, with stagger on at
       the reset slots, and at slots reversed with the last core at slot 7
       (the last edge) all pass, and SLOTS reads back as the model gives
   * - ``stagger_diagnosis``
     - one core per seed with stagger (up to 8 seeds) and a stuck-at-0 cell
       in a chain of core 2 (the last core at fewer cores): exactly the
       seeds of that core fail, the first of them is ``lbist_first_fail``,
       and LBIST_CORES over CONFIG and in the CPU bank window and RESULT bits
       23:16 name core 2 alone. With core 2 left out of every seed the same
       fault changes no signature, the run passes and ``lbist_fail_cores``
       reads zero
   * - ``stagger_budget_tap_one_seed``,
       ``stagger_budget_tap_sixteen_seeds``
     - one seed of every core with stagger on, or 16 seeds of two
       neighbouring cores each with stagger off and a budget below the
       total weight, so that the seeds set the peak and the flush is
       staggered. A grant with the budget one below the peak: the commit is
       refused after the load, two WIR checks run and the override falls
       once, into mission, STATUS shows ``lbist_config_error`` and
       ``REFUSE_NOT_ALLOWED``, LBIST_CORES reads 0x100 and RESULT bit 11 is
       set. An apply with the budget at the peak under the same grant
       passes and clears both
   * - ``stagger_budget_cpu_one_seed``,
       ``stagger_budget_cpu_sixteen_seeds``
     - the same tables from the CPU bank: the refused run ends with the
       error interrupt alone (``irq_o`` high), mission through the WIR
       check, RESULT bits 3 and 11 and LBIST_CORES 0x100, and the run at the
       peak ends with the done interrupt, a pass and both bits clear
   * - ``stagger_budget_all_left_out``
     - a seed within S that leaves every core out is refused at the reset
       budget with ``lbist_budget_error``. The same seed beyond S is
       ignored and the run passes
   * - ``stagger_extest_refused``
     - the last core in WP_EXTEST and the others in WP_INTEST: a TAP LBIST
       grant and a CPU LBIST run are refused before any load with
       ``wrapper_config_error`` (``REFUSE_NOT_ALLOWED``, or the error
       interrupt), mission through the WIR check, ``lbist_config_error``
       clear. A compressed session with the same codes then opens, runs a
       pattern and clears the error
   * - ``stagger_infield_live_terminals``
     - mission traffic, then in the field a CPU run of four seeds of one
       core each with stagger, whose signatures the model computed and the
       test wrote to the CPU bank before the run, while core 0's mission
       valid, data and ``secret_load`` terminals take a new random value in
       every cycle in which ``quiesce_req`` is high (shift and capture
       alike): done and pass, then mission traffic through every core
       without a reset
   * - ``stagger_register_words``
     - MODE, WEIGHT0, WEIGHT1, the count words of seeds 0 and 15, SLOTS,
       BUDGET and LBIST_CORES in both banks: reset values, all ones, and
       three rounds of random CONFIG writes and APB writes under random
       strobes, each read back over CONFIG and APB against the model (fields
       of cores at or above ``NUM_CORES`` read zero, LBIST_CORES takes no
       write and an APB write to it raises ``pslverr``). A CONFIG write of
       BUDGET that lands in an entry flush is refused with
       ``cfg_write_refused``, an APB write of BUDGET after COMMAND run
       raises ``pslverr``, and both runs pass with BUDGET unchanged

The default point runs every stagger test in its full run. ``top-small``
(8 cores) and ``top-mid`` (2 cores) run them all but the register words
at the mid point. ``top-large`` (1 core, ``SHIFT_DIV`` 6, 4,096 cells a
chain) runs the signature, diagnosis, one-seed TAP budget and register
tests. ``top-stagger`` has 8 cores at ``SHIFT_DIV`` 6 and otherwise the
small point's settings, because no other point has several cores at that
divider. It runs every stagger test but ``stagger_extest_refused`` and the
LBIST sweep tests.

Stuck-at coverage
~~~~~~~~~~~~~~~~~

``make measure-stuck-at`` measures the stuck-at coverage of core 0 of the
default core complex, the sample core together with its wrapper cells, under
the patterns of one LBIST run at the top level. The target is outside
``make test`` because of its run time. On the repaired release 1.4 RTL it
found 94.47% (71,818 of 76,026 faults). With the top-level harness and Kyupy
already in place, the release 1.3 run took 5 minutes 20 seconds and 5.4
CPU-minutes on a shared 8-core machine at a load average of 7 to 9, with
the fault simulation on two threads. On the repaired RTL the fault
simulation alone took 817 seconds at a load average of 15 to 25. It
prints the configuration of the run, the number of faults, detected and
undetected, the faults on the wrapper control lines, and the coverage, and
writes the undetected faults to ``build/faultsim/undetected.txt``.

``make measure-stuck-at-one-core`` runs the same measurement on the patterns
of a schedule of one core per seed with stagger, in which seed 0 runs core 0
alone. On the repaired RTL it found the same 94.47% with the same list of
undetected faults, because core 0 takes the same seed and input bits, sits
on the first edge of the tick and captures alone, as it would without
stagger. Its fault simulation took 602 seconds.

Core 0 is synthesized as one netlist (``dv/faultsim/bfs_wrapped_core.sv``):
``bfs_wrapper`` at the sample core's size (64 chains, 162 inputs, 34
outputs, secret inputs 34 to 161, safe values zero) around
``bfs_sample_core`` of 64 chains of 32 cells with ``FAULT_INJECTION`` at 0,
with the terminals connected as in the core complex. It is synthesized by
the project's synthesis flow into the slow-corner ASAP7 cells of
``make synth``, which gives 13,992 cells and 2,314 flops: 2,048 core cells,
196 boundary cells, 6 WIR flops and 64 bypass flops. The requirement names
a Yosys netlist. The netlist of the project's own flow is used instead,
because it is the one that goes to layout and Kyupy reads it once its cells
are described. The cell descriptions are built from the functions in the
Liberty files, and the gate structure of every cell is compared with its
Liberty function over all input values before use. Kyupy 0.0.6 and its
dependencies are installed into ``build/faultsim/venv`` from
``dv/faultsim/requirements.txt``.

The patterns come from the harness option ``--dump-lbist`` of the default
build point. It writes WP_INTEST for every core into the TAP bank's WRAPPER
word, opens an LBIST session with a TAP grant at level 1 and records, at
every clock edge while ``quiesce_req`` is high, the scan enable, the clock
enables, ``chain_in`` and ``chain_out`` of block chains 0 to 63 (the chains
of core 0), the mission inputs, the wrapper serial port and
``core_wrap_flush``. It also records the state of wrapper 0's WIR and bypass
flops, taken from the wrapper model clocked on the recorded port from
WS_BYPASS at the start of the session. The record begins with the cells of
every wrapper chain from ``wpi_i``, in the order that the interface
specification gives (section "Core wrappers"): input cells ``i``, ``i + 64``
and ``i + 128``, core chain ``i``, then output cell ``i``. The run uses
these settings.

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
   * - instructions
     - WP_INTEST in each of the 4 cores
   * - chain length L
     - 36, the longest wrapper chain (3 input cells, 32 core cells and 1
       output cell on chains 0 to 33, 34 cells on chains 34 to 63)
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

The WIR, its decode and the bypass flops are on no chain and hold their
state through the run (update stage WP_INTEST, shift stage its complement
0b110 after the read-back, bypass flops zero). Their faults stay in the list
and count like every other fault. The lines whose value follows only these
flops, the wrapper serial port, the override and constants are counted
apart as the wrapper control lines (1,144 faults, 156 of them detected). A
fault there is detected only when its effect reaches a scan cell or
``chain_out`` inside the frames of a pattern, as a fault that changes the
decoded instruction does. A difference held only in a WIR or bypass flop is
not counted as detected, because ``wsp_so`` is not observed in LBIST.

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
shift, taken from the record, with the WIR and bypass flops in their
recorded state. The frames are that shift, every edge of the capture phase
as recorded (dead cycles, then a launch and a capture pulse for each group
in turn), and the first unload shift. The clock enables are inputs of the
hold multiplexers in the netlist, so a pulse clocks only the flops of its
own group. The good machine runs in Kyupy's two-valued bit-parallel
simulator. It must reproduce the recorded load after the last shift and the
recorded unload of every cell of every pattern, and keep the WIR and bypass
flops in their recorded state, otherwise the target fails. A faulty machine
is evaluated over Kyupy's levelized operation table in words of 64
patterns, only over the fan-out of the fault site and of the flops whose
faulty state differs, with fault dropping after every block of 256
patterns. A fault is detected when, after the capture phase or after the
first unload shift, a scan cell or a ``chain_out`` port differs from the
good machine in some pattern. Every chain is unmasked, and the MISR is
assumed not to alias.

The earlier load shifts are not simulated with the fault, so a fault in the
shift path counts only through the last load shift and the first unload
shift. The input cells capture mission inputs that are zero while the core
is quiesced, so a shift-path fault that forces an input cell to zero is seen
only in the last load shift, and the capture then overwrites it. The
terminal side of
the wrapper's functional multiplexers and the core's mission outputs are
not observed in LBIST: the core inputs come from the input cells, the
functional outputs sit at their safe values, and core 1's input cells,
which capture those safe values in the complex, are outside the netlist. Of
the undetected faults, 460 are on the mission and secret input ports and
68 on the functional output ports.

The target fails when a package, the synthesis tool, a Liberty file, the
netlist or the record is missing, when a record line does not parse, when
the record holds another number of captures than 4,096, a capture sequence
or a WIR and bypass state that differs between patterns, or a flop of the
netlist that is neither on a recorded chain nor in the recorded wrapper
state, and when the good machine differs from the recorded run.

Gate level
----------

``make gate-level`` runs the netlist of ``make synth`` (``build/synth/bfs_top.v``,
the default point in the slow-corner RVT cells of ASAP7) in the second
simulator, twice: under a reset testbench in four states, and inside the
top-level harness. It is a release check, run with ``make pnr``, and is not
part of the test command. It synthesizes the current RTL first. The cells are
simulated with the functional models of the RVT cells and the empty modules
of the physical cells that the ASAP7 platform of OpenROAD-flow-scripts
provides (``platforms/asap7/verilog/stdcell``). Those models are the
typical-corner files, whose cell functions are the same as those of the
slow-corner cells. Specify blocks and timing checks are off, so the runs check
function and reset behaviour, and timing is left to the static timing of
synthesis and layout.

Reset from X
~~~~~~~~~~~~

``make gate-reset`` runs ``dv/gate/tb_gate_reset.sv`` around the netlist. No
register is initialized, so every flop starts at X. ``rst_n`` and ``trst_n``
start at X and fall at 300 ps, before the first edge of ``clk`` at 1,111 ps,
and stay low for 16 ``clk`` cycles. ``rst_n`` is then released at a falling
edge of ``clk``, and ``trst_n`` at the next falling edge of ``tck`` with TMS
high. Every other input is known from time zero. The testbench answers every
OTP request with an erased word 8 cycles later, holds ``entropy_valid``
high, acknowledges quiesce one cycle after ``quiesce_req`` and returns zeros
on ``chain_out``, so the boot load and the boot flush run inside the window.
The PUF macro takes every request at once and answers with a zero word 8
cycles later, but no request is expected, because both PUF slots read blank
and no reconstruction starts. ``wsp_so`` is held at 0, so every WIR check
reads WS_BYPASS. An APB read of ID starts during the reset and must complete
after it. After the release the TAP reads IDCODE through an IR and a DR
scan, and the APB reads ID and an unmapped address. At cycle 2,000, in
mission mode after the boot flush, ``rst_n`` alone falls 300 ps after a
rising edge of ``clk`` for 8 cycles, and the boot runs again. OTP and PUF
responses still due when ``rst_n`` falls are dropped.

.. list-table::
   :header-rows: 1

   * - check
     - when
     - outputs
   * - reset value, as given in the interface specification (Clocks and
       resets)
     - 600 ps after each fall of ``rst_n``, before the next clock edge,
       and at every falling edge of ``clk`` while ``rst_n`` is low
     - ``alarm_o``, ``irq_o``, ``pready``, ``pslverr``, ``scan_strobe``,
       ``scan_out``, ``chain_in``, ``core_scan_enable``,
       ``core_clock_enable``, ``quiesce_req``, ``otp_req_valid``,
       ``entropy_ready``, ``mbist_cmd``, ``puf_req_valid``,
       ``puf_req_addr``, ``device_key_valid_o`` and ``device_key_o`` (zero),
       the wrapper serial port (``wsp_wrstn``, ``wsp_select_wir``,
       ``wsp_shift``, ``wsp_capture``, ``wsp_update`` and ``wsp_si`` at 0)
       and ``core_wrap_flush`` at 1, and ``tdo_oe`` and ``tdo`` while
       ``trst_n`` is low
   * - known (neither X nor Z)
     - at every rising edge of ``clk`` from the first after the release of
       ``rst_n`` from X to 5,000 cycles later, and for ``tdo_oe`` also at every
       rising edge of ``tck`` in that window
     - ``alarm_o``, ``irq_o``, ``pready``, ``pslverr``, ``scan_strobe``,
       ``core_scan_enable``, ``core_clock_enable``, ``quiesce_req``,
       ``otp_req_valid``, ``entropy_ready``, every bit of ``mbist_cmd``
       (its ``select`` and ``op`` fields among them), ``puf_req_valid``,
       ``device_key_valid_o``, every bit of ``device_key_o``, the six
       outputs of the wrapper serial port, ``core_wrap_flush``, ``tdo_oe``
   * - override with no session
     - at every rising edge of ``clk`` in the same window
     - ``core_wrap_flush`` equals ``quiesce_req``
   * - function
     - at the end of the run
     - the read started in reset returns 0x4246_5313, as does the later
       read of ID, both without ``pslverr``, the unmapped read returns zero
       with ``pslverr``, and the TAP reads IDCODE 0x1BF5_1001

A failed assertion fails the target, and so does a log without the closing
line of the testbench. In the run of the release 1.2 netlist every check
passed, and ``quiesce_req`` fell 1,101 cycles after each release, at the
end of the boot flush. Every check also passed on the release 1.3 netlist
that went to layout, the wrapper serial port and the override included, and
on the netlist of the final release 1.3 RTL (the second run in
"Synthesis"), where ``quiesce_req`` again fell 1,101 cycles after each
release.
The same testbench was run on the RTL in the same simulator on release 1.1
only.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` builds the top-level harness with the netlist in place of
the RTL. Only the package of the RTL is compiled with it, for the
testbench's types, and ``TB_GATE_LEVEL`` drops the configuration parameter
from the instance of ``bfs_top`` in ``tb_top``. The harness reaches the
design through the ports of ``tb_top`` only, so no other change is needed.
The run is in two states with the random initial state of every top-level
test, and every checker of the RTL run is active, the wrapper port and
override checkers among them. It runs ``gate_level_smoke``
(authentication, two scrambled compressed patterns and an LBIST run of one
seed), ``gate_level_mbist``, ``gate_level_puf`` and ``gate_level_wrapper``,
and fails when the run fails or one of them reports no result.
``gate_level_mbist`` boots in the field state and runs MATS+ from the CPU
over the four fault-free testbench memories with the solid background. Its
commands are compared with the model, and the result word must show done
and pass. The collars, SRAM models and bus stages of the testbench stay RTL
around the netlist.

``gate_level_puf`` powers on in the field state with an OTP image whose slot
0 holds an enrollment made by the model from the PUF model's nominal cells,
and the PUF model adds read noise at the 10% read-to-read rate. In every
copy of the helper data one bit of data byte 1 and one bit of the first
byte of the last code word (a parity byte) are inverted, so the vote hands
the decoder at least two bytes in error. The boot must read the PUF and
helper words in the specified order, the model's reconstruction from the
words the block read must load the key of the enrollment after correcting
at least two bytes, PUF_STATUS must equal the model's, and once the block
is in mission ``device_key_valid_o`` must be high and ``device_key_o`` must
equal the model's K. The key port checker of the harness samples the port
in every cycle and checks each sample against the model once the model has
decided the boot.

``gate_level_wrapper`` writes WP_INTEST, WP_EXTEST, WS_SAFE and WP_INTEST
for cores 0 to 3 into the TAP bank, and a compressed grant loads them. The
entry must show exactly one WIR check and one load of those codes at the
wrapper serial port (3N shifts of the codes with core N - 1 first, the
update, the capture and 3N shifts of the complement), one cycle of
``wsp_wrstn`` low, grant to open within ``MAX_CHAIN_LEN + 200`` cycles,
every WIR of the complex model holding its code and the override low in the
session. Two compressed patterns are checked bit for bit, and the
override must not rise in the session. An apply of mission then returns
at the pattern boundary with one WIR check in the exit flush and one
before mission, two cycles of ``wsp_wrstn`` low and one rise of the
override, and must end with the override low and all WIRs in WS_BYPASS.
The test reads the wrapper port at the pins of ``tb_top`` only.

``make gate-level`` also runs ``make gate-compare``, which runs the same
four tests on the RTL model of the default point and fails unless each
reports there the result line of the netlist, cycle count included.
The stimulus depends only on the test's seed and on what the design drives
at its ports, so the two runs see the same stimulus as long as the ports
agree, and a different count means a netlist that differs from the RTL or
stimulus that depends on the simulator.

The whole default run of the harness (``--test-all``, 150 tests at the
default point) was also run once on the release 1.1 netlist, with the binary
of ``make gate-top``, and every test passed in 263 seconds. It was not
repeated on the release 1.2 netlist.

Probes
~~~~~~

``make gate-probes`` shows that both checks catch a fault of the netlist.
Each row is a deliberate test bug, planted by ``dv/gate/plant.py`` into its
own copy of the netlist and never into the design. The copy must build and
then fail its check with the report in the table.

.. list-table::
   :header-rows: 1

   * - probe
     - change in the copy
     - check
     - report
   * - ``strobe_without_reset``
     - the ``scan_strobe`` register is a flop without asynchronous reset
     - ``gate-reset``
     - ``scan_strobe`` is X 600 ps after ``rst_n`` falls from X
   * - ``compactor_inverted``
     - channel 3 of the compactor registers the complement of its input
     - ``gate-top``
     - ``scan_out`` differs from the model from the first shift

Run times
~~~~~~~~~

The times below are wall-clock seconds of single runs with ``JOBS=2``, on a
machine shared with other builds (load average 13 to 26 on 8 cores), on
release 1.1 unless the row says otherwise. On release 1.2 the whole of
``make gate-level`` after synthesis, with the harness rebuilt around a new
netlist and ``JOBS=4``, took 120 seconds at a load average of about 10.
On release 1.3, with ``gate_level_wrapper``, it takes about 1.5 minutes
after synthesis, and 2.5 more where the RTL model of the default point is
not yet built (the README's figure). The gate-level tests of release 1.3
take 20,396 cycles (``gate_level_smoke``), 24,984 (``gate_level_mbist``),
2,848 (``gate_level_puf``) and 19,734 (``gate_level_wrapper``) on the
netlist and on the RTL alike. A run of ``make gate-level`` on the final
release 1.3 RTL, with ``JOBS=2``, synthesis and a first build of the RTL
model of the default point, passed every check with these cycle counts in
305 seconds (594 CPU seconds) at a load average of about 15.

.. list-table::
   :header-rows: 1

   * - step
     - make target
     - seconds
   * - synthesis of the whole design
     - ``synth``
     - 25 to 51
   * - reset testbench, compile and 5,016 cycles
     - ``gate-reset``
     - 2.5 to 3.7
   * - harness build around the netlist, from an empty folder (with the
       harness objects of an earlier build)
     - ``gate-build-top``
     - 49 to 101 (19)
   * - ``gate_level_smoke``, 20,338 cycles
     - ``gate-top``
     - 1.8 to 2.0
   * - ``gate_level_mbist``, 24,984 cycles (7.6 seconds of CPU time, at a
       load average of about 20)
     - ``gate-top``
     - 40
   * - ``gate_level_puf``, 2,848 cycles (release 1.2, at a load average of
       about 10)
     - ``gate-top``
     - 1.9
   * - RTL model of the default point with its objects in the compiler
       cache, and both tests on it
     - ``gate-compare``
     - 8
   * - all of the above from an empty ``build/gate``
     - ``gate-level``
     - 111 (123 with ``gate-compare``, at a load average of about 10)
   * - both probes, with their own synthesis and harness build
     - ``gate-probes``
     - 82 to 141

Coverage
--------

Every simulator model of the test command is built once, with line and
cover point counting (Verilator ``--coverage-line --coverage-user``), so the
runs of ``make test`` also give the coverage data. The sources under
``dv/`` are not counted (``dv/coverage/coverage.vlt``). A model writes its
counts to ``build/<model>/coverage/<pid>_<n>.dat`` when it is deleted and
then clears them, because several harnesses build one model per test on one
simulation context and not all of them call ``final()``. The writer is
``dv/coverage/coverage_dump.cpp``, which the link wraps around the
destructor of the simulator's symbol table base (``-Wl,--wrap``), so no
harness calls it. The simulator sums the counts of every instance of a
module into one record when it writes them, so the writer then writes the
cover points alone once more, one record per instance, to a file of the
same name in ``coverage/instances/``. Building a model removes its old
data. ``make COVERAGE=`` builds the models without counting, against a
simulator runtime and precompiled headers of their own
(``simulator_runtime_no_coverage`` in the build folder), and ``make
coverage`` then refuses to run.

``make coverage`` runs after ``make test`` in the same make and reads the
data of every model of the suite. ``dv/coverage/report.py`` reads every
file, merges them with ``verilator_coverage`` into
``build/coverage/merged.dat`` and writes the files below.

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``summary.txt``
     - the four figures, as printed
   * - ``uncovered.txt``
     - every line, branch and cover point that was never hit, and every
       wrapper cover point never hit in a position
   * - ``positions.txt``
     - the count of each wrapper cover point in each position, with the
       count of each model
   * - ``exclusions.txt``
     - every exclusion with its lines and reason
   * - ``annotated/``
     - the sources with the count of each point

Only points in ``rtl/`` are counted. Verilator 5.052 gives each statement
block a point (kind ``block``) and each arm of a decision a point: the then
and else arms of an ``if`` (``if``, ``elsif``, ``else``), every case item
including ``default``, and both sides of ``?:`` (``cond_then``,
``cond_else``). A loop body is a block. A point carries the source lines of
its own statements. An ``else`` arm that is not written in the source has a
point but no line.

.. list-table::
   :header-rows: 1

   * - figure
     - counted item
     - hit when
   * - lines
     - a line of ``rtl/`` that some point carries
     - a point that carries it counted at least once, in any instance of
       any model
   * - branches
     - an arm of a decision (every point but ``block``), arms on one line
       told apart by their order
     - it counted at least once, in any instance of any model
   * - cover points
     - a ``cp_`` label of a ``cover property`` in ``rtl/``, found by reading
       the sources
     - its count over every instance and model is not zero
   * - wrapper points
     - a cover point of ``bfs_wrapper.sv`` in one position of the core
       complex, the wrapper of core ``k`` (``g_core[k]``), read from the
       per-instance files
     - its count in that position over every model is not zero

The target fails below 90% of the lines or 90% of the branches. It also
fails when a model of the suite left no data, a data file holds a line
that does not parse or a point of another kind, the merge fails, an
exclusion has no reason, or a cover point was never hit or is missing from
the data. It also fails when a data file has no per-instance file beside
it, no position is in the data, a position below the highest one is
missing, or a wrapper point was never hit or has no record in one
position. It prints both figures, the number of cover points hit and the
number of wrapper points hit over the positions found. The wrappers of
``unit-wrapper`` and ``unit-wsp`` sit in no core complex, so they count
toward the cover points only.

Verilator 5.052 never counts an ``if`` or case arm that leaves its function
by ``return``, because it places the count after the jump. Such arms and
their lines therefore stay missed although they run, and
``uncovered.txt`` marks them. They are not excluded.

Code that no simulation can reach is excluded where it is written, with the
reason on the comment line above the Verilator comment. A
``coverage_off`` and ``coverage_on`` pair removes the points of the lines
between them, and ``coverage_block_off`` removes the arm that holds it.

.. list-table::
   :header-rows: 1

   * - file
     - excluded
     - reason
   * - ``bfs_phase_shifter.sv``, ``bfs_gf_inv.sv``, ``bfs_rs_syndrome.sv``
     - ``phase_taps``, ``inverse_table``, ``alpha_power``
     - functions that compute a localparam, run only at elaboration
   * - ``bfs_rs_encoder.sv``
     - ``times_alpha``, ``multiply``, ``generator_poly``,
       ``constant_columns``
     - functions that compute localparams, run only at elaboration
   * - ``bfs_butterfly.sv``
     - ``lower_index``
     - function of generate indices, runs only at elaboration
   * - ``bfs_keystream.sv``
     - the carry arm of each counter
     - the carry into the upper 32 bits needs 2^32 blocks under one key
   * - ``bfs_lbist.sv``, ``bfs_rs_solver.sv``
     - ``default`` of the state case
     - every encoding of the state register is a listed state
   * - ``bfs_auth.sv``, ``bfs_puf_ctrl.sv``, ``bfs_repair_ctrl.sv``,
       ``bfs_mbist.sv``, ``bfs_mbist_march.sv``
     - ``default`` of the state case
     - ``state_q`` is reset to a listed state and only loaded with listed
       states
   * - ``bfs_mbist_march.sv``
     - ``table_valid``
     - the commit refuses every table that fails this check, so no test
       reaches its refusal arms
   * - ``bfs_mbist_collar.sv``
     - ``rows_shared``, ``live_shared``
     - helpers of the collar's assertions, whose match arms run only when
       an assertion fails
   * - ``bfs_puf_reader.sv``
     - ``default`` of the job case in the update of the OTP request
       position
     - the update runs only when a job offers its next request, which no
       job does while the reader is idle, and ``job_q`` is only loaded
       with listed jobs

The figures below for all of ``rtl/`` come from ``make coverage`` in a
passing run of ``.ci/run`` from a clean clone of the release 1.3 design on
6 cores. The per-unit figures were counted with the rules of
``dv/coverage/report.py`` from the data of an earlier run of the test
command on the same units, before the assertions of the wrapper port and
the scan port were added to ``bfs_top`` and the random wrapper tests to
the suite. The added lines and branches of ``bfs_top`` were all hit, and
the misses of ``rtl/`` are the same 58 lines and 58 branches.

.. list-table::
   :header-rows: 1

   * - figure
     - requirement
     - measured
   * - lines of ``rtl/``
     - at least 90%
     - 5,235 of 5,293 (98.9%)
   * - branches of ``rtl/``
     - at least 90%
     - 2,540 of 2,598 (97.8%)
   * - cover points
     - every one hit
     - 221 of 221
   * - wrapper points, five in each position of the core complex
     - every one hit
     - 40 of 40 in positions 0 to 7
   * - exclusions
     - each with its reason
     - 16, listed above
   * - lines and branches of ``bfs_wrapper.sv``
     -
     - 53 of 57 and 44 of 45
   * - lines and branches of ``bfs_wsp_ctrl.sv``
     -
     - 135 of 135 and 45 of 45
   * - lines and branches of ``bfs_entropy_draw.sv``
     -
     - 32 of 32 and 16 of 16
   * - lines and branches of ``bfs_transition_seq.sv``
     -
     - 413 of 419 and 159 of 165
   * - lines and branches of ``bfs_puf_ctrl.sv``
     -
     - 333 of 333 and 191 of 191, with one exclusion
   * - lines and branches of ``bfs_puf_reader.sv``
     -
     - 221 of 221 and 117 of 117, with one exclusion
   * - lines and branches of ``bfs_puf_voter.sv``
     -
     - 36 of 36 and 20 of 20
   * - lines and branches of ``bfs_rs_decoder.sv``
     -
     - 26 of 26 and 14 of 14

Of the 58 missed branches, 39 are arms that end in ``return``. The misses
of the new units are these, none of them excluded:

* ``bfs_wrapper.sv``: ``group_inputs`` and the zero arm of
  ``cells_on_chain`` run only at elaboration, for localparams.
* ``bfs_transition_seq.sv``: the refusal of the instruction codes at the
  mode check after the commit repeats the check on the locked bank before
  the load, and the two always agree while the bank stays locked. The
  branches of ``mode_allowed`` end in ``return``. The ``default`` of the
  scan control case is never taken, because the next state is always a
  listed state. The saturation arm of the abort age counter of the
  assertions would need an abort older than the abort bound, which
  ``abort_bound_a`` reports first.

The instruction load (``ST_LOAD``) and the WIR reset and check
(``ST_REARM``) of the sequencer have every line and branch hit.

Cover points
------------

``abort_phases`` prints the phase in which each abort landed and fails
unless the acknowledge wait, flush, mask, fill, shift and capture phases
and one abort between a launch and its capture pulse are all hit.
``scheduler_abort_phases`` does the same for the acknowledge wait, entry
flush, shift, capture, unload and exit flush of a CPU run and an APB
access that ends in the cycle of a launch pulse. Every test prints the
number of shifts and capture phases checked against the model.

``abort_sources_compressed``, ``lbist_abort_sources`` and
``abort_sources_cpu_run`` name the phase of each abort from the ports in
the cycle of its delivery, print it, and fail unless every phase of their
rows is hit. For an APB abort the delivery is the cycle that ends the
access. For a CONFIG abort it follows Update-DR by 2 to 16 cycles and comes
before any effect, and the phase must be the same over that whole window.
Between two seeds the window is too short for that, so the delivery of a
CONFIG abort in the run is taken as its mission cycle less the
abort-to-mission time of the APB aborts in the run of the same test, which
is the same in every run phase (1,103 cycles at the default point). The
flush check is the part of the flush after ``MAX_CHAIN_LEN`` shifts, up to
the first tick or run shift. The seed compare is the time between the last
unload shift of a seed and the first shift of the next.

.. list-table::
   :header-rows: 1

   * - phase
     - CONFIG abort, compressed scan
     - APB abort, compressed scan
     - CONFIG abort, TAP LBIST
     - APB abort, TAP LBIST
     - APB abort, CPU run
   * - acknowledge wait
     - ``abort_phases``
     - ``abort_sources_compressed``
     - ``lbist_abort_sources``
     - ``lbist_abort_sources``
     - ``scheduler_abort_phases``
   * - dead cycles before the flush
     -
     - ``abort_sources_compressed``
     -
     -
     -
   * - flush
     - ``abort_phases``
     - ``abort_sources_compressed``
     - ``lbist_abort_phases``
     - ``lbist_abort_sources``
     - ``scheduler_abort_phases``
   * - flush check
     - ``abort_sources_compressed``
     - ``abort_sources_compressed``
     - ``lbist_abort_sources``
     - ``lbist_abort_sources``
     - ``abort_sources_cpu_run``
   * - mask, fill
     - ``abort_phases``
     - ``abort_sources_compressed``
     -
     -
     -
   * - shift
     - ``abort_phases``
     - ``apb_abort_tap_session``, ``abort_sources_compressed``
     - ``lbist_abort_phases``
     - ``lbist_abort_sources``
     - ``scheduler_abort_phases``
   * - capture, dead cycles
     - ``abort_phases``
     - ``abort_sources_compressed``
     - ``lbist_abort_phases``
     - ``lbist_abort_sources``
     - ``scheduler_abort_phases``
   * - between a launch and its capture
     - ``abort_phases``
     - ``abort_sources_compressed``
     - ``lbist_abort_phases``
     - ``lbist_apb_abort_capture``
     - ``scheduler_abort_phases``
   * - unload
     -
     -
     - ``lbist_abort_phases``
     - ``lbist_abort_sources``
     - ``scheduler_abort_phases``
   * - seed compare
     -
     -
     - ``lbist_abort_sources``
     - ``lbist_abort_sources``
     - ``abort_sources_cpu_run``
   * - exit flush
     -
     -
     - ``lbist_abort_phases``
     - ``lbist_abort_sources``
     - ``scheduler_abort_phases``

In full scan, which has no mask or fill ticks, ``abort_sources_compressed``
also places APB aborts in a shift tick, the dead cycles of a capture phase
and between a launch and its capture. A CONFIG abort does not end a CPU run. ``abort_sources_cpu_run`` checks
that in the entry flush, a shift, a capture phase, an unload and the exit
flush, and ``result_of_tap_run`` once in a run.

Every ``cover property`` whose label starts with ``cp_`` must be hit at least
once over the test command, in any instance. The table names, for each, a
test that hits it.

.. list-table::
   :header-rows: 1

   * - cover point
     - module
     - what it shows
     - test that hits it
   * - ``cp_record_clean``
     - ``bfs_rs_forney``
     - a record decoded with no error
     - ``unit-rsdec``, ``unit-syndrome``
   * - ``cp_record_corrected``
     - ``bfs_rs_forney``
     - a record corrected with 1 to ``RS_T`` - 1 errors
     - ``unit-rsdec``, ``unit-syndrome``
   * - ``cp_record_corrected_limit``
     - ``bfs_rs_forney``
     - a record corrected with exactly ``RS_T`` errors
     - ``unit-rsdec``, ``unit-syndrome``
   * - ``cp_record_parity_only``
     - ``bfs_rs_forney``
     - a record corrected with every error in its parity bytes
     - ``unit-rsdec``, ``unit-syndrome``
   * - ``cp_record_root_count``
     - ``bfs_rs_forney``
     - a record refused because the number of roots differs from
       ``deg Lambda`` (``RS_T`` + 1 errors and more)
     - ``unit-rsdec``, ``unit-syndrome``
   * - ``cp_record_omega_degree``
     - ``bfs_rs_forney``
     - a record refused by ``deg Omega >= deg Lambda`` alone
     - ``unit-rsdec``
   * - ``cp_boot_manufacturing``, ``cp_boot_personalized``,
       ``cp_boot_field``, ``cp_boot_returned``
     - ``bfs_keystore``
     - the key-store load completes with each effective lifecycle
     - ``unit-syndrome``
   * - ``cp_boot_repair_loaded``
     - ``bfs_repair_slots``
     - the highest sealed slot decodes at boot
     - ``unit-syndrome``
   * - ``cp_boot_repair_fallback``
     - ``bfs_repair_slots``
     - a lower sealed slot is loaded after a higher one failed, with
       ``repair_fault``
     - ``unit-syndrome``
   * - ``cp_boot_repair_none``
     - ``bfs_repair_slots``
     - no sealed slot decodes at boot
     - ``unit-syndrome``
   * - ``cp_slot_state_from_program``
     - ``bfs_repair_slots``
     - a program report after boot changes a slot state
     - ``unit-syndrome``
   * - ``cp_slot_torn_by_failed_program``
     - ``bfs_repair_slots``
     - a program that returned an error makes a blank slot torn
     - ``unit-syndrome``, ``repair_program_error``
   * - ``cp_repair_request_refused``
     - ``bfs_otp_ctrl``
     - a repair request outside the repair area answered with an error
     - ``unit-syndrome``
   * - ``cp_puf_request_refused``
     - ``bfs_otp_ctrl``
     - a PUF controller request outside words 0x100 to 0x1FF taken and
       answered with an error
     - ``unit-syndrome``
   * - ``cp_puf_program_refused``
     - ``bfs_otp_ctrl``
     - a PUF controller program inside its area refused because
       ``puf_program_enable_i`` is low
     - ``unit-syndrome``
   * - ``cp_puf_program``
     - ``bfs_otp_ctrl``
     - a PUF controller program at the OTP pins
     - ``unit-syndrome``
   * - ``cp_puf_corrected_none``, ``cp_puf_corrected``,
       ``cp_puf_corrected_limit``
     - ``bfs_keystore``
     - a PUF record decoded with no error, with 1 to ``RS_T`` - 1 and with
       exactly ``RS_T`` corrected bytes
     - ``unit-syndrome``, and at the top level ``puf_boot_reconstruct``,
       ``puf_enroll_tap`` and ``puf_boot_corrections``
   * - ``cp_puf_uncorrectable``
     - ``bfs_keystore``
     - a PUF record that the decoder refuses
     - ``unit-syndrome``, ``puf_boot_corrections``, ``puf_unstable``
   * - ``cp_puf_sealed_both``
     - ``bfs_keystore``
     - both PUF seal words have 24 bits or more at the end of the load
     - ``unit-syndrome``
   * - ``cp_request_waits_for_engine``
     - ``bfs_cmac``
     - a CMAC engine request held while the engine serves the keystream,
       before the subkey block or the last block, when none of the
       sequencer's own blocks is in the engine
     - ``unit-cmac``
   * - ``cp_source_reset_drops_send``
     - ``bfs_cdc_handshake``
     - a send lost because its source side was reset before the destination took it
     - ``crossing_reset_drops`` (command crossing), ``rst_mid_shift_compressed``
       (snapshot crossing), ``unit-cdc``
   * - ``cp_destination_reset_drops_send``
     - ``bfs_cdc_handshake``
     - a request still raised after a destination reset is discarded
     - ``crossing_reset_drops``, ``grant_expiry_trst``, ``unit-cdc``
   * - ``cp_cmac_and_keystream_together``
     - ``bfs_aes_arbiter``
     - the CMAC sequencer and the keystream ask for the engine in one cycle
     - ``unit-cmac``, ``unit-keystream``
   * - ``cp_same_row_bypass``
     - ``bfs_mbist_collar``
     - a fail looks up its row while the allocate stage gives that row a
       spare
     - ``unit-collar``
   * - ``cp_committed_retired``
     - ``bfs_mbist_collar``
     - an analysis fail on the row of a committed entry
     - ``unit-collar``
   * - ``cp_step_drops_update``
     - ``bfs_mbist_collar``
     - a step meets a table update in flight
     - ``unit-collar``
   * - ``cp_four_reads_outstanding``
     - ``bfs_otp_ctrl``
     - four OTP reads outstanding
     - the boot of every top-level test
   * - ``cp_tap_enter_lbist``
     - ``bfs_mode_ctrl``
     - TAP entry at level 1
     - ``lbist_core_model``
   * - ``cp_tap_enter_compressed``
     - ``bfs_mode_ctrl``
     - TAP entry at level 2
     - ``compressed_manufacturing``
   * - ``cp_tap_enter_full``
     - ``bfs_mode_ctrl``
     - TAP entry at level 3
     - ``full_returned``
   * - ``cp_cpu_enter``
     - ``bfs_mode_ctrl``
     - CPU entry
     - ``unit-modectrl``, ``apb_run_and_abort``
   * - ``cp_tap_exit``
     - ``bfs_mode_ctrl``
     - exit of a TAP session that lost its grant to a challenge
     - ``unit-modectrl``, ``reauthenticate``
   * - ``cp_cpu_exit``
     - ``bfs_mode_ctrl``
     - a CPU run gives its session back. A finished run leaves LBIST through
       the sequencer's own exit flush, so no exit request of the CPU reaches
       the sequencer
     - ``scheduler_pass``, ``unit-modectrl``
   * - ``cp_tap_session_abort``
     - ``bfs_mode_ctrl``
     - abort of a TAP session
     - ``abort_phases``
   * - ``cp_cpu_session_abort``
     - ``bfs_mode_ctrl``
     - abort of a CPU session
     - ``unit-modectrl``
   * - ``cp_tap_refused_locked``
     - ``bfs_mode_ctrl``
     - challenge or response refused while the TAP is locked
     - ``three_strikes``, ``keystore_error``
   * - ``cp_tap_refused_not_allowed``
     - ``bfs_mode_ctrl``
     - challenge for a level that the lifecycle does not allow
     - ``refuse_level3_manufacturing``
   * - ``cp_tap_refused_owned``
     - ``bfs_mode_ctrl``
     - TAP command refused while the CPU owns the resource
     - ``unit-modectrl``
   * - ``cp_tap_refused_log_full``
     - ``bfs_mode_ctrl``
     - challenge refused with a full attempt log
     - ``log_full_at_boot``
   * - ``cp_tap_refused_no_grant``
     - ``bfs_mode_ctrl``
     - apply without a grant
     - ``apply_without_grant``
   * - ``cp_tap_refused_busy``
     - ``bfs_mode_ctrl``
     - apply during a transition, or a command that finds the intake full
     - ``unit-modectrl``
   * - ``cp_tap_refused_bank_locked``
     - ``bfs_mode_ctrl``
     - CONFIG write to the locked TAP bank
     - ``config_interleave``
   * - ``cp_commit_refused_for_tap``
     - ``bfs_mode_ctrl``
     - a TAP transition whose mode or seed table is refused at commit
     - ``refuse_full_at_level2``
   * - ``cp_commit_refused_for_cpu``
     - ``bfs_mode_ctrl``
     - a CPU transition refused at commit
     - ``unit-modectrl``
   * - ``cp_cpu_run_refused_not_ready``
     - ``bfs_mode_ctrl``
     - run refused before the system is ready
     - ``unit-modectrl``
   * - ``cp_cpu_run_refused_owned``
     - ``bfs_mode_ctrl``
     - run refused while an owner holds the resource or a TAP command wins the cycle
     - ``apb_run_and_abort``
   * - ``cp_cpu_run_refused_busy``
     - ``bfs_mode_ctrl``
     - run refused while a transition, challenge, response or abort is pending
     - ``unit-modectrl``
   * - ``cp_grant_end_tap_reset``
     - ``bfs_mode_ctrl``
     - grant ended by a TAP reset
     - ``grant_expiry_trst``, ``grant_expiry_tlr``
   * - ``cp_grant_end_lifecycle_change``
     - ``bfs_mode_ctrl``
     - grant ended by a lifecycle change
     - ``apb_lifecycle_advance``
   * - ``cp_grant_end_idle_limit``
     - ``bfs_mode_ctrl``
     - grant ended after 2^GRANT_IDLE_LOG2 idle cycles
     - ``unit-modectrl``
   * - ``cp_tap_abort``
     - ``bfs_mode_ctrl``
     - abort of a TAP session from CONFIG
     - ``abort_phases``
   * - ``cp_apb_abort``
     - ``bfs_mode_ctrl``
     - abort of a session from COMMAND
     - ``apb_run_and_abort``
   * - ``cp_power_lock``
     - ``bfs_auth``
     - the third failure since ``rst_n`` locks the TAP
     - ``three_strikes``
   * - ``cp_permanent_lock``
     - ``bfs_auth``
     - the permanent lock programmed after the sixteenth lifetime failure
     - ``lifetime_lock``
   * - ``cp_draw_cancel``
     - ``bfs_auth``
     - a nonce kill taken, or a queued kill shown on ``kill_i``, while the
       nonce is drawn
     - ``trst_during_draw``, ``challenge_during_draw``,
       ``trst_with_waiting_response``, ``advance_with_waiting_response``,
       ``unit-auth``
   * - ``cp_pslverr_non_secure``
     - ``bfs_apb_regs``
     - non-secure access
     - ``apb_access``
   * - ``cp_pslverr_unaligned``
     - ``bfs_apb_regs``
     - address not a multiple of four
     - ``apb_access``
   * - ``cp_pslverr_unmapped``
     - ``bfs_apb_regs``
     - unmapped address
     - ``apb_access``
   * - ``cp_pslverr_read_only``
     - ``bfs_apb_regs``
     - write to a read-only register or check vector word
     - ``apb_access``
   * - ``cp_pslverr_bank_locked``
     - ``bfs_apb_regs``
     - write to the locked CPU bank
     - ``apb_run_and_abort``
   * - ``cp_pslverr_advance_refused``
     - ``bfs_apb_regs``
     - refused lifecycle advance
     - ``apb_lifecycle_advance``
   * - ``cp_irq_done``
     - ``bfs_apb_regs``
     - done interrupt
     - ``unit-apb``, ``scheduler_pass``
   * - ``cp_irq_error``
     - ``bfs_apb_regs``
     - error interrupt
     - ``apb_run_and_abort``
   * - ``cp_irq_alarm``
     - ``bfs_apb_regs``
     - alarm interrupt
     - ``entropy_repeat``
   * - ``cp_irq_abort_done``
     - ``bfs_apb_regs``
     - abort-done interrupt
     - ``apb_run_and_abort``
   * - ``cp_repair_retry``
     - ``bfs_mbist``
     - a memory takes another repair round after a failed verify run
     - ``unit-mbist`` (repair outcomes)
   * - ``cp_abort_revert``
     - ``bfs_mbist``
     - a stop reverts memories still in the repair loop
     - ``unit-mbist`` (stop during a verify run)

The hits were read from coverage builds of ``unit-rsdec`` at ``RS_T`` 2, 4
and 8, of ``unit-syndrome`` at ``RS_T`` 4 and of ``unit-cmac``. Every point
in the table was hit by the tests named there. ``unit-rsdec`` hit
``cp_record_omega_degree`` once for each of its omega degree words (6, 8 and
8 times), and ``unit-syndrome`` hit every lifecycle at boot. ``unit-rsdec``
at ``RS_T`` 3, ``unit-syndrome`` at the other points and the top-level tests
were not read.

The cover points below are SVA cover properties in the RTL. The abort points
sit in ``bfs_top``, which sees both sources. An abort counts as an APB abort
when the register block has issued one since the sequencer last took an
abort and the scheduler has not yet reported it done, otherwise as a TAP abort (a CONFIG abort, a TAP reset or a grant
expiry). Its phase is that of the sequencer, the capture sequencer or the
LBIST engine in the cycle in which the sequencer takes it. The tests named
were seen to hit each point in a run of every test of the default point and
of ``unit-scanpath`` with cover counting on. The verify and seed compare
points of an APB abort and the seed compare point of a TAP abort were seen
hit in a later run of ``abort_sources_cpu_run`` and ``lbist_abort_sources``
with cover counting on.

.. list-table::
   :header-rows: 1

   * - cover point
     - module
     - what it shows
     - test that hits it
   * - ``cp_abort_ack_wait_tap``
     - ``bfs_top``
     - abort from the TAP side while the sequencer waits for ``quiesce_ack``
     - ``abort_phases``
   * - ``cp_abort_ack_wait_apb``
     - ``bfs_top``
     - APB abort while the sequencer waits for ``quiesce_ack``
     - ``scheduler_abort_phases``, ``abort_meets_grant``
   * - ``cp_abort_entry_flush_tap``
     - ``bfs_top``
     - abort from the TAP side in the flush of an entry
     - ``abort_in_entry_flush``, ``abort_phases``, ``lbist_abort_phases``
   * - ``cp_abort_entry_flush_apb``
     - ``bfs_top``
     - APB abort in the flush of an entry
     - ``scheduler_abort_phases``, ``abort_meets_grant``
   * - ``cp_abort_verify_tap``
     - ``bfs_top``
     - abort from the TAP side in the check after the flush
     - ``abort_at_entry_commit``
   * - ``cp_abort_verify_apb``
     - ``bfs_top``
     - APB abort in the check after the flush
     - ``abort_sources_cpu_run``
   * - ``cp_abort_mask_tap``
     - ``bfs_top``
     - abort from the TAP side in a mask tick
     - ``abort_phases``
   * - ``cp_abort_mask_apb``
     - ``bfs_top``
     - APB abort in a mask tick
     - ``apb_run_and_abort``, ``apb_random_c``
   * - ``cp_abort_fill_tap``
     - ``bfs_top``
     - abort from the TAP side in a fill tick
     - ``abort_phases``
   * - ``cp_abort_fill_apb``
     - ``bfs_top``
     - APB abort in a fill tick
     - ``tap_and_apb_abort``
   * - ``cp_abort_shift_tap``
     - ``bfs_top``
     - abort from the TAP side in a shift tick of a pattern
     - ``abort_phases``, ``lbist_abort_phases``
   * - ``cp_abort_shift_apb``
     - ``bfs_top``
     - APB abort in a shift tick of a pattern
     - ``apb_abort_tap_session``, ``scheduler_abort_phases``
   * - ``cp_abort_launch_tap``
     - ``bfs_top``
     - abort from the TAP side whose stop reaches the pins with a launch pulse, so that its capture pulse is blocked
     - ``abort_phases``, ``lbist_abort_phases``
   * - ``cp_abort_launch_apb``
     - ``bfs_top``
     - the same for an APB abort
     - ``lbist_apb_abort_capture``, ``scheduler_abort_phases``
   * - ``cp_abort_capture_tap``
     - ``bfs_top``
     - abort from the TAP side in a capture phase
     - ``abort_phases``, ``lbist_abort_phases``
   * - ``cp_abort_capture_apb``
     - ``bfs_top``
     - APB abort in a capture phase
     - ``lbist_apb_abort_capture``, ``scheduler_abort_phases``
   * - ``cp_abort_unload_tap``
     - ``bfs_top``
     - abort from the TAP side in an LBIST unload
     - ``lbist_abort_phases``
   * - ``cp_abort_unload_apb``
     - ``bfs_top``
     - APB abort in an LBIST unload
     - ``scheduler_abort_phases``
   * - ``cp_abort_seed_compare_tap``
     - ``bfs_top``
     - abort from the TAP side while the LBIST engine compares a seed's signature
     - ``lbist_abort_sources``
   * - ``cp_abort_seed_compare_apb``
     - ``bfs_top``
     - APB abort while the LBIST engine compares a seed's signature
     - ``abort_sources_cpu_run``
   * - ``cp_abort_exit_flush_tap``
     - ``bfs_top``
     - abort from the TAP side in the flush of an exit
     - ``lbist_abort_phases``, ``tlr_in_entry_flush``
   * - ``cp_abort_exit_flush_apb``
     - ``bfs_top``
     - APB abort in the flush of an exit
     - ``scheduler_abort_phases``, ``tap_and_apb_abort``
   * - ``cp_keystream_stall_tick``
     - ``bfs_scan_port``
     - a tick inside a pattern is due but withheld because no keystream is
       offered
     - ``unit-scanpath`` (keystream stalls)
   * - ``cp_keystream_stall_boundary``
     - ``bfs_scan_port``
     - the first tick of a compressed pattern is due but withheld for its
       keystream or its butterfly control
     - ``keystream_underrun``, ``scramble_compressed``
   * - ``cp_fifo_full``
     - ``bfs_keystream``
     - all four blocks of the stream 0 FIFO are held
     - ``scramble_compressed``, ``keystream_underrun``

The repair controller's points below were read from the coverage builds of
``unit-repair`` at its three configurations, and each was hit at all three.

.. list-table::
   :header-rows: 1

   * - cover point
     - module
     - what it shows
     - test that hits it
   * - ``cp_abort_in_chain_read``
     - ``bfs_repair_ctrl``
     - abort while the chain is shifted out for a program
     - ``unit-repair`` (abort at several points of the chain shift)
   * - ``cp_abort_with_otp_outstanding``
     - ``bfs_repair_ctrl``
     - abort that waits for outstanding OTP responses
     - ``unit-repair`` (abort at several points of the word programs)
   * - ``cp_readback_mismatch``
     - ``bfs_repair_ctrl``
     - a record word or the seal read back differently
     - ``unit-repair`` (read-back mismatch, seal read-back)
   * - ``cp_record_sealed``
     - ``bfs_repair_ctrl``
     - a record programmed and sealed
     - ``unit-repair`` (records of every vector)
   * - ``cp_start_held_in_drain``
     - ``bfs_repair_ctrl``
     - a program start while an aborted program drains
     - ``unit-repair`` (program start while an aborted program drains)
   * - ``cp_held_start_aborted``
     - ``bfs_repair_ctrl``
     - a held start aborted before the drain ended
     - ``unit-repair`` (abort of a start that waits for a drain)

The memory BIST and repair points below were read from coverage builds of
``unit-mbist`` at its six points, ``unit-collar`` at both points,
``unit-repair`` at its three configurations, ``unit-syndrome`` at every
``RS_T`` and ``unit-encoder``, and from the default point running
``mbist_apb_abort_phases``, ``mbist_tap_abort_phases``,
``mbist_trst_phases``, ``repair_abort_chain_shift`` and
``repair_trst_in_program``. Each unit point in the table was hit at every
configuration of its unit, except ``cp_repair_unrepairable``, which the
single-memory point with real collars of ``unit-mbist`` does not reach. The
counts were read per model, not per case, so a case named in parentheses is
the case written for that event, taken from the test source. The top-level
abort points were also read from runs of ``repair_trst_in_program`` and
``mbist_tap_abort_phases`` alone, which named the test of each.

A fault class is a notion of the testbench SRAM model, so the collar covers
a fail with one differing bit and a fail with several. Every class (stuck-at
0 and 1, rising and falling transition, inversion and idempotent coupling,
coupling within one word and an address decoder fault) is injected alone
by the ``unit-collar`` case for the fault classes of the SRAM model, under
March C- at both points, and by ``mbist_fault_classes`` at the top level.
Both check every fail against their own reference.

The MBIST abort points sit in ``bfs_top`` and name the source as the other
abort points do. The entry flush is an entry flush while the bank of the
entering owner selects MBIST, and the exit flush is an exit flush with the
scan control still in MBIST. The run and element end phases are read from
the engine in the cycle in which the sequencer takes the abort. An abort
at an element end is taken in the cycle of the last operation of an
element that is not the last of the run, so that the run stops exactly on
the element boundary. ``mbist_tap_abort_phases`` and ``mbist_trst_phases``
both land there.

.. list-table::
   :header-rows: 1

   * - cover point
     - module
     - what it shows
     - test that hits it
   * - ``cp_algorithm_mats_plus``, ``cp_algorithm_march_c_minus``,
       ``cp_algorithm_march_ss``, ``cp_algorithm_programmed``
     - ``bfs_mbist``
     - a session starts with each algorithm
     - ``unit-mbist``
   * - ``cp_background_solid``, ``cp_background_checker``,
       ``cp_background_row_stripe``, ``cp_background_column_stripe``
     - ``bfs_mbist_march``
     - the last element of a run completes in each background
     - ``unit-mbist`` (each background alone)
   * - ``cp_repair_passed``
     - ``bfs_mbist``
     - a memory passes its analysis run in round 0
     - ``unit-mbist`` (repair outcomes)
   * - ``cp_repair_repaired``
     - ``bfs_mbist``
     - a memory is committed after a clean verify run
     - ``unit-mbist`` (repair outcomes)
   * - ``cp_repair_unrepairable``
     - ``bfs_mbist``
     - an unrepairable memory is reverted after its analysis run
     - ``unit-mbist`` (repair outcomes)
   * - ``cp_repair_spares_exhausted``
     - ``bfs_mbist``
     - a memory is reverted after a failed verify run with no spare or
       round left
     - ``unit-mbist`` (repair retries exhausted)
   * - ``cp_program_waits_for_earlier_done``
     - ``bfs_mbist``
     - a session's program waits for the done of a stopped session's start
     - ``unit-mbist`` (program start waits for the done of a stopped
       session), ``repair_program_after_drain``
   * - ``cp_log_full``
     - ``bfs_mbist_log``
     - the fail log reaches its eight entries
     - ``unit-mbist`` (full fail log across memories)
   * - ``cp_fail_single_bit``
     - ``bfs_mbist_collar``
     - a read differs from the expected data in one bit
     - ``unit-collar`` (fault classes of the SRAM model)
   * - ``cp_fail_multi_bit``
     - ``bfs_mbist_collar``
     - a read differs from the expected data in several bits
     - ``unit-collar`` (fault classes of the SRAM model)
   * - ``cp_new_spare_retired``
     - ``bfs_mbist_collar``
     - a verify fail retires a spare taken in this session
     - ``unit-collar`` (verify retires and sets verify_failed)
   * - ``cp_boot_slot_blank``, ``cp_boot_slot_torn``
     - ``bfs_repair_slots``
     - the boot ends with a blank slot, or with a torn slot
     - ``unit-syndrome``
   * - ``cp_program_nothing``
     - ``bfs_repair_ctrl``
     - a program with the dirty flag clear
     - ``unit-repair`` (nothing to program)
   * - ``cp_program_no_slot``
     - ``bfs_repair_ctrl``
     - a program that finds no blank slot
     - ``unit-repair``
   * - ``cp_program_otp_error``
     - ``bfs_repair_ctrl``
     - a program ended by an OTP error response
     - ``unit-repair`` (OTP error on a program and on a read)
   * - ``cp_program_refused``
     - ``bfs_repair_ctrl``
     - a program refused in the returned state
     - ``unit-repair`` (refused in the returned state)
   * - ``cp_program_aborted``
     - ``bfs_repair_ctrl``
     - a program ended by an abort
     - ``unit-repair`` (abort at several points of the chain shift and
       of the word programs)
   * - ``cp_mbist_abort_entry_flush_tap``
     - ``bfs_top``
     - abort from the TAP side in the entry flush of an MBIST session
     - ``mbist_tap_abort_phases``, ``mbist_trst_phases``
   * - ``cp_mbist_abort_entry_flush_apb``
     - ``bfs_top``
     - APB abort in the entry flush of an MBIST session
     - ``mbist_apb_abort_phases``
   * - ``cp_mbist_abort_run_tap``
     - ``bfs_top``
     - abort from the TAP side while the engine issues an element
     - ``mbist_tap_abort_phases``, ``mbist_trst_phases``
   * - ``cp_mbist_abort_run_apb``
     - ``bfs_top``
     - APB abort while the engine issues an element
     - ``mbist_apb_abort_phases``
   * - ``cp_mbist_abort_element_end_tap``
     - ``bfs_top``
     - abort from the TAP side at the end of an element
     - ``mbist_tap_abort_phases``, ``mbist_trst_phases``
   * - ``cp_mbist_abort_element_end_apb``
     - ``bfs_top``
     - APB abort at the end of an element
     - ``mbist_apb_abort_phases``
   * - ``cp_mbist_abort_program_tap``
     - ``bfs_top``
     - abort from the TAP side while the repair record is programmed
     - ``repair_trst_in_program``
   * - ``cp_mbist_abort_program_apb``
     - ``bfs_top``
     - APB abort while the repair record is programmed
     - ``repair_abort_chain_shift``
   * - ``cp_mbist_abort_exit_flush_tap``
     - ``bfs_top``
     - abort from the TAP side in the exit flush of an MBIST session
     - ``mbist_tap_abort_phases``, ``mbist_trst_phases``,
       ``repair_trst_in_program``
   * - ``cp_mbist_abort_exit_flush_apb``
     - ``bfs_top``
     - APB abort in the exit flush of an MBIST session
     - ``mbist_apb_abort_phases``

The repair chain shift cut by an abort is ``cp_abort_in_chain_read`` above,
which ``repair_abort_chain_shift`` also hits at the top level.

The PUF points below were read from the coverage data of one run of ``make
-k -j4 test coverage``. The unit points were attributed to the cases of
``unit-puf-4_11``, whose model writes one data file per case, and the
top-level points to tests from the per-test data of ``make
assertion-reach``. A case named in parentheses is one that hit the point.

.. list-table::
   :header-rows: 1

   * - cover point
     - module
     - what it shows
     - test that hits it
   * - ``cp_boot_not_enrolled``, ``cp_boot_key_loaded``,
       ``cp_boot_returned``, ``cp_boot_two_sealed``,
       ``cp_boot_uncorrectable``, ``cp_boot_check_mismatch``,
       ``cp_boot_otp_error``
     - ``bfs_puf_ctrl``
     - the boot decision ends with outcome 1, 2, 6, 5, 3, 4 and 7
     - ``unit-puf`` (boot outcomes), and at the top level
       ``puf_boot_time``, ``puf_key_sessions``, ``puf_key_returned``,
       ``puf_two_sealed``, ``puf_boot_corrections``,
       ``puf_check_mismatch`` and ``puf_otp_errors``
   * - ``cp_boot_seals_none``, ``cp_boot_seals_one``,
       ``cp_boot_seals_two``
     - ``bfs_puf_ctrl``
     - the key store's load ends with no slot, one slot or both slots
       sealed
     - ``unit-puf`` (boot outcomes), ``puf_boot_time``,
       ``puf_two_sealed``
   * - ``cp_enroll_done``, ``cp_enroll_already``, ``cp_enroll_refused``,
       ``cp_enroll_seal_issued``
     - ``bfs_puf_ctrl``
     - an enrollment ends with status 1, 2, 4 and 8
     - ``unit-puf`` (refusals), ``puf_refusals``, and ``puf_key_sessions``
       for status 2
   * - ``cp_enroll_no_slot``
     - ``bfs_puf_ctrl``
     - an enrollment finds neither slot blank
     - ``unit-puf`` (torn slots), ``puf_unstable``
   * - ``cp_enroll_mismatch``, ``cp_enroll_otp_error``
     - ``bfs_puf_ctrl``
     - an enrollment ends with status 5 or 6
     - ``unit-puf`` (OTP program error and read-back mismatch, helper
       read-back mismatch and V program error), and ``puf_otp_errors``
       for status 6
   * - ``cp_enroll_entropy``
     - ``bfs_puf_ctrl``
     - four repeated entropy words end an enrollment
     - ``unit-puf`` (entropy), ``puf_entropy``
   * - ``cp_enroll_unstable``
     - ``bfs_puf_ctrl``
     - the check reconstruction fails or corrects more than
       ``floor(RS_T / 2)`` bytes
     - ``unit-puf`` (enrollment margin, unstable PUF), ``puf_unstable``
   * - ``cp_enroll_aborted``
     - ``bfs_puf_ctrl``
     - an enrollment is aborted
     - ``unit-puf`` (abort in each phase)
   * - ``cp_abort_in_helper``, ``cp_abort_in_read``, ``cp_abort_in_seal``
     - ``bfs_puf_ctrl``
     - an abort while helper words are programmed, while the check
       reconstruction reads, and in the seal step
     - ``unit-puf`` (abort in the helper programs, in the check
       reconstruction and in the seal program)
   * - ``cp_record_padded``
     - ``bfs_puf_ctrl``
     - a PUF record cut short is completed with zero bytes
     - ``unit-puf`` (abort in the check reconstruction, boot outcomes)
   * - ``cp_sealed_in_drain``
     - ``bfs_puf_ctrl``
     - a seal read-back offered before an abort returns sealed in the
       drain
     - ``unit-puf`` (abort in the seal program)
   * - ``cp_four_otp_outstanding``, ``cp_four_puf_outstanding``
     - ``bfs_puf_reader``
     - four OTP and four PUF requests outstanding
     - ``unit-puf`` (reads overlap)
   * - ``cp_stop_with_offer``
     - ``bfs_puf_reader``
     - a stop meets an OTP request on offer and not yet taken
     - ``unit-puf`` (abort in the slot scan, the helper programs and the
       key check program)
   * - ``cp_seal_read_in_drain``
     - ``bfs_puf_reader``
     - the seal's read-back returns sealed after a stop
     - ``unit-puf`` (abort in the seal program)
   * - ``cp_majority_one_vote``
     - ``bfs_puf_voter``
     - a voted bit is decided by one vote
     - ``unit-puf`` (noisy PUF, boot outcomes, enrollment margin),
       ``puf_enroll_cpu``, ``puf_boot_corrections``
   * - ``cp_majority_unanimous``
     - ``bfs_puf_voter``
     - a voted bit is decided by all R copies
     - ``unit-puf`` (quiet PUF)
   * - ``cp_cleared_mid_word``
     - ``bfs_puf_voter``
     - a clear arrives while the copies of a word are counted
     - ``unit-puf`` (abort in the check reconstruction, boot outcomes)
   * - ``cp_both_ports_request``, ``cp_puf_waits_for_message``
     - ``bfs_cmac``
     - both request ports ask in one cycle, and a PUF request waits while
       the sequencer is busy
     - ``unit-cmac``
   * - ``cp_clear_in_record``
     - ``bfs_rs_encoder``
     - a clear ends a running record
     - ``unit-encoder``
   * - ``cp_key_drop_lbist``, ``cp_key_drop_compressed``,
       ``cp_key_drop_mbist``, ``cp_key_drop_enroll``
     - ``bfs_top``
     - the key port has dropped and not returned while an LBIST,
       compressed scan, MBIST or enrollment session runs
     - ``puf_key_sessions``
   * - ``cp_key_drop_full``
     - ``bfs_top``
     - the same in a full scan session, which opens only in the returned
       state, so after an advance to returned
     - ``puf_key_full_returned``
   * - ``cp_key_drop_returned``
     - ``bfs_top``
     - the key port drops on an advance to returned
     - ``puf_key_returned``, ``puf_key_full_returned``
   * - ``cp_enroll_abort_exit_flush_tap``, ``cp_enroll_abort_exit_flush_apb``
     - ``bfs_top``
     - an abort from the TAP side or from APB in the exit flush of an
       enrollment session
     - ``puf_abort_exit_flush``
   * - ``cp_enroll_abort_entry_flush_tap``, ``cp_enroll_abort_run_tap``,
       ``cp_enroll_abort_scan_tap``, ``cp_enroll_abort_draw_tap``,
       ``cp_enroll_abort_helper_tap``, ``cp_enroll_abort_key_tap``,
       ``cp_enroll_abort_check_tap`` and ``cp_enroll_abort_seal_tap``, and
       the same eight ending in ``_apb``
     - ``bfs_top``
     - an abort from the TAP side or from APB in the entry flush of an
       enrollment session, while it runs, and in its slot scan, entropy
       draw, helper words, key and V programs, check and seal
     - ``puf_tap_abort_phases``, ``puf_trst_phases`` and
       ``puf_apb_abort_phases``

The enrollment abort points sit in ``bfs_top`` and name the source as the
other abort points do. The phase is that of the PUF controller in the cycle
in which the sequencer takes the abort, and the entry and exit flushes are
those of a bank whose mode is 6. The key drop points hold from the fall of
``device_key_valid_o`` until it rises again, so they show that no key
returned while a session of each kind was open or running.

The core wrapper points below are counted twice by ``make coverage``. The
sum over every instance must be hit, as for every other point, and so must
each point in each position of the core complex. Position ``k`` is the
wrapper of core ``k``, counted over every top-level point with more than
``k`` cores, so positions 0 to 3 come from the default, idle and small
points (0 and 1 also from the mid point, 0 also from the large point) and
positions 4 to 7 from the small point alone. The tests named below were
read from the per-instance files of one run of ``make top-wrappers-default``
and ``make top-wrappers-small``, which write one data file per test. In
them each of the eight positions hit all five points. At the first clock
edge of a test, before the reset has reached the override flop and
``wsp_wrstn``, a wrapper can count one cycle of the random code in its WIR.
The table names only the tests whose sessions run the instruction in that
position.

.. list-table::
   :header-rows: 1

   * - cover point
     - module
     - what it shows
     - test that hits it
   * - ``cp_decode_bypass``
     - ``bfs_wrapper``
     - the wrapper runs WS_BYPASS
     - every wrapper test in every position, in mission
   * - ``cp_decode_intest``
     - ``bfs_wrapper``
     - the wrapper runs WP_INTEST with the override low
     - ``wrapper_intest_all``, ``wrapper_full_intest_all`` and
       ``wrapper_lbist_mixed`` in every position
   * - ``cp_decode_extest``
     - ``bfs_wrapper``
     - the wrapper runs WP_EXTEST
     - ``wrapper_extest_all``, ``wrapper_lbist_mixed``,
       ``wrapper_secret_capture`` and the three link tests in every
       position, ``wrapper_full_stitch`` and ``wrapper_infield_lbist`` in
       the even positions
   * - ``cp_decode_safe``
     - ``bfs_wrapper``
     - the wrapper runs WS_SAFE or a reserved code
     - ``wrapper_lbist_mixed`` and ``wrapper_core_stuck_cell`` in every
       position, ``wrapper_full_stitch`` and ``wrapper_infield_lbist`` in
       the odd positions, ``wrapper_intest_one_core`` and
       ``wrapper_full_intest_one_core`` in every position but 1
   * - ``cp_secret_capture``
     - ``bfs_wrapper``
     - the input cells of a capture group capture, under WP_INTEST,
       WP_EXTEST or the override, while a secret terminal of that group is
       not zero
     - ``wrapper_secret_capture`` in every position
   * - ``cp_override_boot_flush``, ``cp_override_entry_flush``
     - ``bfs_transition_seq``
     - the override is high in the boot flush and in an entry flush from
       mission
     - every wrapper test
   * - ``cp_override_change_flush``
     - ``bfs_transition_seq``
     - the override is high in the entry flush of a change inside a session
     - ``wrapper_change_in_session``, ``wrapper_failed_flush_in_session``
   * - ``cp_override_exit_flush``
     - ``bfs_transition_seq``
     - the override is high in an exit flush that no abort started
     - ``wrapper_lbist_mixed``, ``wrapper_infield_lbist``,
       ``wrapper_mbist_session``, ``wrapper_enroll_session``
   * - ``cp_override_abort_flush``
     - ``bfs_transition_seq``
     - the override is high in the flush of an abort
     - ``wrapper_intest_all``, ``wrapper_extest_all``,
       ``wrapper_abort_exit_check``
   * - ``cp_refused_rearm``
     - ``bfs_transition_seq``
     - after a refused commit the WIR reset and check end in mission with
       the override still high
     - ``wrapper_refused_bypass``, ``wrapper_refused_reserved``,
       ``wrapper_refused_cpu``
   * - ``cp_readback_mismatch``
     - ``bfs_wsp_ctrl``
     - a read-back bit of a load differs from the bit shifted in
     - ``wrapper_so_stuck``, ``wrapper_update_stuck``,
       ``wrapper_chain_short``
   * - ``cp_wir_check_failed``
     - ``bfs_wsp_ctrl``
     - a WIR check fails
     - ``wrapper_reset_stuck``
   * - ``cp_abort_load_shift_tap``, ``cp_abort_load_update_tap``,
       ``cp_abort_load_capture_tap``, ``cp_abort_load_read_tap``
     - ``bfs_top``
     - an abort from the TAP side stops a load in its shift-in, update,
       capture or read-back step
     - ``wrapper_abort_load_tap`` (not the update), ``wrapper_abort_load_trst``
   * - ``cp_abort_load_shift_apb``, ``cp_abort_load_update_apb``,
       ``cp_abort_load_capture_apb``, ``cp_abort_load_read_apb``
     - ``bfs_top``
     - the same for an APB abort
     - ``wrapper_abort_load_apb``
   * - ``cp_full_stitch_safe``
     - ``bfs_top``
     - a shift of an open full-scan session in which a core is coded
       WS_SAFE
     - ``wrapper_full_stitch``, ``wrapper_full_intest_one_core``

The load step of an abort is the pin cycle that the wrapper port shows in
the cycle the abort stops it, one cycle after the sequencer takes the
abort. The read-back step runs from the first read-back shift to the
response. An APB abort stops the port five cycles after its access starts
at the default point, so ``wrapper_abort_load_apb`` issues the access that
much ahead of the step, as the TAP tests do with their own lead, and
places each abort by the last pin cycle of the cut load. A flush is the
flush of an abort when an abort was taken since the sequencer last rested
in mission, a session, the held state or the WIR check of a return. An
abort in an entry flush therefore makes it count as an abort flush, not as
an entry flush.

Formal proofs
-------------

``make formal`` runs every proof of ``dv/formal`` with SymbiYosys. Each proof
has a wrapper that instantiates the unit at a small size, drives its inputs
freely under the assumptions of its neighbours and states the properties as
immediate assertions. The same properties are concurrent assertions at the
end of the unit, so every simulation also checks them. Beside each proof a
cover task must reach, within 30 cycles (40 steps for the crossing), the
events that the properties talk about: a delivery of the tagged send also
after a reset of each side, a live grant meeting each cause of expiry, a
level 3 entry, a nonce kill waiting for a busy authenticator, a write
that lands in each bank, both AES clients asking in
one cycle with two blocks in flight, and four OTP requests outstanding. A
target passes only when SymbiYosys reports PASS for every task within five
minutes of wall-clock time. The run times are wall-clock seconds of the
proof task in one ``make -j2 formal``, which took 34 seconds in all.

The crossing proof runs both clocks and both resets as free inputs, with
``multiclock`` on, so a reset of either side can fall at any step and
either clock can stop. Its wrapper tags one send, chosen freely, and the
sends before and after it. The single-clock proofs take the asynchronous
reset at the clock edge (``async2sync``) and start from reset.

The key-equation solver is proved by ``make formal-solver`` with free
syndromes and a free start, after a reset in the first cycle. The only
assumption is that a start never comes while a result is pending, which the
key store meets because the syndromes of two records are at least one
record apart. The reset is asynchronous and is sampled at the clock by
``async2sync``. The seven properties of one size are proved together by
k-induction with the smtbmc engine and yices, so the run time is given once
per size. The times are wall-clock seconds on 8 cores that other jobs
shared.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - unbounded or depth
     - result
     - run time
   * - ``d1 > d2 >= d`` at the top of each outer iteration (the load and
       every swap)
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded, k-induction of depth 12 and 22
     - proved
     - 4 s and 101 s for all seven
   * - ``deg Lambda2 = 2T - d1 > deg Lambda1`` at the top of each outer
       iteration
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded
     - proved
     - with the row above
   * - ``deg Lambda1 = 2T - d2 > deg Lambda2`` after every update
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded
     - proved
     - with the row above
   * - ``d1`` strictly falls at each step
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded
     - proved
     - with the row above
   * - at most ``2 x RS_T`` steps with ``d1 >= RS_T`` per solve
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded
     - proved
     - with the row above
   * - busy for fewer than ``5 x RS_T`` cycles per solve
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded
     - proved
     - with the row above
   * - the returned ``Lambda`` is not zero
     - ``bfs_rs_solver``
     - ``RS_T`` 2 and 4
     - unbounded
     - proved
     - with the row above
   * - every delivered command was sent, is delivered at most once and in
       send order, with its payload, and no delivery and discard fall in
       one cycle, with either side reset at any time
     - ``bfs_cdc_handshake``
     - 4-bit payload
     - unbounded (PDR)
     - proved
     - 8 s
   * - a send after which neither side is reset is delivered or discarded
       before the next send is taken
     - ``bfs_cdc_handshake``
     - 4-bit payload
     - unbounded (PDR)
     - proved
     - 15 s
   * - the owner changes only through none, a grant has the TAP as owner,
       the CPU as owner has no grant, and only the owner asks for an entry
     - ``bfs_mode_ctrl``, ``bfs_cfg_regs``
     - 64 chains, 1 seed, ``GRANT_IDLE_LOG2`` 3
     - unbounded (k-induction, k = 12)
     - proved
     - 24 s, one run for the four rows
   * - an entry at level 3 is asked for only in the returned lifecycle
     - ``bfs_mode_ctrl``
     - as above
     - unbounded (k-induction, k = 12)
     - proved
     -
   * - no grant is live in the cycle after a TAP reset, after a change of
       the lifecycle, or more than 2^GRANT_IDLE_LOG2 cycles after the last
       delivered command
     - ``bfs_mode_ctrl``
     - as above
     - unbounded (k-induction, k = 12)
     - proved
     -
   * - no write lands in a bank that is locked or being locked
     - ``bfs_cfg_regs``
     - as above
     - unbounded (k-induction, k = 12)
     - proved
     -
   * - a failed wrapper load or WIR check raises the alarm in the next
       cycle, refused wrapper codes set ``wrapper_config_error``, and an
       opened session clears it (``wrapper_alarm_a``,
       ``wrapper_config_error_set_a``, ``wrapper_config_error_clear_a``)
     - ``bfs_mode_ctrl``
     - as above, 4 cores, the wrapper status free
     - unbounded (k-induction, k = 12)
     - proved
     - 12 (21) on release 1.3, with the rows above
   * - a challenge taken while a nonce is live keeps a nonce kill queued
       until the authenticator takes one, the snapshot shows the nonce
       invalid until then, a refused challenge leaves no challenge
       pending, and a challenge enters the authenticator's request
       register only while no kill is queued
     - ``bfs_mode_ctrl``
     - as above, the authenticator's readiness and nonce flag free
     - unbounded (k-induction, k = 12)
     - proved
     - 18 (28) in a run of ``make formal-modectrl`` alone, with the rows
       above
   * - every AES result goes to the client that asked, in its order, none
       lost or repeated, each block leaves with its client's key, the
       CMAC sequencer is served first, and a block is offered to the engine
       only in a cycle in which the engine is ready (``offer_while_ready_a``
       in simulation, and the reason why ``input_hold_a`` of ``bfs_aes`` is
       never reached at the top level)
     - ``bfs_aes_arbiter``
     - 4-bit blocks, engine with free latency and at most two blocks in
       flight
     - unbounded (PDR)
     - proved
     - 7 s
   * - every request reaches the OTP pins once and in its client's order,
       every answer goes to the client that asked in the next cycle with its
       data and error, a program is reported with its address as valid when
       it succeeds and as failed when its response carries an error, and at
       most four requests are outstanding. A repair request outside the
       repair area never reaches the pins and is answered with an error in
       its client's order, and a program inside it comes only
       from the repair controller (``client3_window_a`` and
       ``repair_area_programs_a`` in simulation). A PUF controller request
       outside words 0x100 to 0x1FF, or a program of it taken while
       ``puf_program_enable_i`` is low, never reaches the pins and is
       answered in the same way, and a program inside the PUF area comes
       only from the PUF controller (``client4_window_a``,
       ``client4_program_enabled_a`` and ``puf_area_programs_a``)
     - ``bfs_otp_ctrl``
     - five clients, nine-bit addresses whose region bits are free (so
       aliases such as 0x140 and 0x0C0 are reached), a free enable, OTP
       with free latency, backpressure and errors, the other clients never
       program the repair area or the PUF area
     - unbounded (k-induction, k = 8)
     - proved
     - 3 s


The abstract OTP of the proof echoes the address also for a program, so that
every answer names its client. The mode controller proof was run again on
release 1.3 with ``make formal-modectrl`` at a load average of about 15, and
its cover task reached a refusal of wrapper codes with
``REFUSE_NOT_ALLOWED`` and ``wrapper_config_error`` standing under a grant,
both at step 3. The mode controller proof leaves the authenticator, the
sequencer, the scheduler and the TAP commands free, with two assumptions:
the lifecycle never moves back, and no commit comes in a cycle that locks a
bank.

Both bounds are tight at ``RS_T`` 2, where the same proof fails with a trace
for a limit of ``2 x RS_T - 1`` steps or of fewer than ``5 x RS_T - 1``
cycles. The solver's remaining
assertions, ``deg(b Lambda1 mod x^2T) < d1`` after every update and the key
equation ``deg(b Lambda mod x^2T) < RS_T`` at the finish, are checked in
simulation only. With them in the proof at ``RS_T`` 2, neither yices nor
bitwuzla finished the base case within five minutes, and the bounded check
of abc bmc3 did not get past the fourth cycle in five minutes, because each
step multiplies two free polynomials over GF(2^8).

Scan path proofs
~~~~~~~~~~~~~~~~

``make formal`` runs SymbiYosys on small wrappers in ``dv/formal``. Each
wrapper instantiates the units at the size given below, applies the reset in
the first cycle and leaves it free afterwards (``async2sync`` samples it at
the clock), and leaves every other input free unless an assumption below
restricts it. The wrappers that contain the sequencer take it, with the port
controller or the bench's stand-in, from the transition harness of the unit
benches (``dv/unit/common/bfs_transition_harness.sv``), so they share its
wiring. The RTL is read with ``SYNTHESIS`` defined, and each property
is also a concurrent assertion of the same name in the RTL, where it runs in
every simulation: in ``bfs_transition_seq``, ``bfs_wsp_ctrl``,
``bfs_scan_port`` and ``bfs_keystream``, and in ``bfs_top`` for the
properties that span the sequencer and the scan port. An undecided proof, a
time-out or a missing engine fails the target.

The sequencer and the scan port proof drive the sequencer with arbitrary
requests, acknowledges, bank bits and core outputs. The active settings change
only in the cycle after a commit, as the active copy does. The flush
properties define a verified flush at the core ports, independently of the
check vector: since the sequencer last started a flush, the core has shifted
``MAX_CHAIN_LEN + FLUSH_VERIFY`` times in a row with every clock enable and
zero chain inputs, the last ``FLUSH_VERIFY`` of them with zero chain outputs.
The abort bound is counted from the
cycle in which the sequencer takes the abort until it is in mission (or
holds the core after a failed check), so a second abort does not restart it.
``quiesce_req`` falls one cycle later, unless an entry is taken in that
cycle.

In the transition proof and in the closed task of the scan port proof the
wrapper port controller answers the sequencer's WIR checks and loads, and
the output of the WIR chain (``wsp_so``) is free, so any check or load can
pass or fail on any core. Both run at 4 cores. The transition proof has two
tasks. The bound task proves ``abort_bound_a`` alone, with the banks' mode
and codes free. The proof task proves every other property of the sequencer
with the banks' mode and codes held while their bank is locked and the
active mode and codes those of the bank committed last. With those
assumptions the abort bound's property-directed run took several times
longer, and it does not need them. In the closed task of the scan port
proof the banks hold no code bits beyond the configured cores and keep
their values while their bank is locked, because a locked bank refuses
every write. The flush task sees the port by its handshake alone: ready
while no operation runs, at most one response, passed or failed, for an
operation taken and not aborted, and the override held high. With the port
controller and the bank assumptions its property-directed run took several
times longer. The banks' mode and codes are left free in the flush task
apart from the code bits beyond the configured cores, which covers every
value a bank can hold.

The keystream proof models the AES engine with at most two blocks in flight
and results in order. The session key is non-zero, and neither counter
reaches 2^64 - 1 (2^64 blocks at 20 cycles each are far beyond any session).
A key is the value of ``key_o`` from the cycle it is taken until it changes,
so one key covers one load between two clears. That the session key differs
between grants is a property of the authenticator's nonce, not of this unit.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - unbounded or depth
     - result
     - run time
   * - ``abort_bound_a``: an abort reaches mission or the held core within
       ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32`` cycles, or
       ``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV + 32`` when the flush
       at the shift rate is selected in its window
     - ``bfs_transition_seq``, ``bfs_wsp_ctrl``
     - ``MAX_CHAIN_LEN`` 8, ``FLUSH_VERIFY`` 4, ``SHIFT_DIV`` 4, 4 cores
     - unbounded (abc pdr)
     - proved
     - 230 (137), the bound task
   * - ``quiesce_cover_a``, ``held_closed_a``, ``check_window_a``,
       ``stop_run_a``, ``lbist_closed_a``: scan enable and flush only while
       ``quiesce_req`` is high, a held core closed with its enables at zero
       and no run, the check window inside the flush, no run with a stop, no
       open pin in LBIST
     - ``bfs_transition_seq``
     - as above
     - unbounded (abc pdr)
     - proved
     - 56 (31), the proof task with the next two rows
   * - ``override_high_a``, ``strobe_isolated_a``, ``strobe_single_a``: the
       override is high in every sequencer state outside mission and
       sessions (the dead time from its second cycle), a wrapper strobe
       comes only under the override with ``wsp_select_wir`` and the scan
       path still, and at most one strobe is high
     - ``bfs_transition_seq``, ``bfs_wsp_ctrl``
     - as above
     - unbounded (abc pdr)
     - proved
     - in the run above
   * - ``load_before_open_a``: an LBIST, compressed-scan or full-scan
       session opens or runs only when the wrapper port answered a load
       with a pass since the last flush began, with the banks' mode and
       codes held while their bank is locked and the active mode and codes
       those of the bank committed last (assumptions of the wrapper, which
       ``bfs_cfg_regs`` keeps)
     - ``bfs_transition_seq``, ``bfs_wsp_ctrl``
     - as above
     - unbounded (abc pdr)
     - proved
     - in the run above
   * - ``pins_closed_a``: no strobe and a zero ``scan_out`` in the cycle
       after the pins were closed
     - ``bfs_transition_seq`` and ``bfs_scan_port``
     - default configuration (256 chains, 8 channels, ``MAX_CHAIN_LEN``
       1,024, ``FLUSH_VERIFY`` 64, 4 capture groups, ``SHIFT_DIV`` 4, 4
       cores with the port controller), L at most ``MAX_CHAIN_LEN``, F free
     - unbounded (k-induction, depth 6), with the lemma ``quiet_a``
     - proved
     - 5 (5)
   * - ``commit_boundary_a``: a commit only while no pattern runs, with no
       strobe and the core enables at zero
     - ``bfs_transition_seq`` and ``bfs_scan_port``
     - as above
     - unbounded (k-induction, depth 6), with the lemma ``quiet_a``
     - proved
     - in the run above
   * - ``pins_after_flush_a``: no strobe, ``scan_out`` bit, run or commit
       before a verified flush
     - ``bfs_transition_seq`` and ``bfs_scan_port``
     - 8 chains, 2 channels, ``MAX_CHAIN_LEN`` 2, ``FLUSH_VERIFY`` 1, 2
       capture groups, ``SHIFT_DIV`` 2, L at most 2, F below 2, dead
       cycles, group gap and the banks' quiesce limits below 4,
       decompressor and compactor outputs free, the wrapper port by its
       handshake at 4 cores
     - unbounded (abc pdr), with ``quiet_a``, ``pins_closed_a`` and
       ``commit_boundary_a`` proved beside it at the same size
     - proved
     - 30 and 66, from two clones
   * - ``counter_issue_unique_a``: no counter value twice under one key, per
       stream, with the lemmas ``request_counter_a`` and
       ``counter_above_a``
     - ``bfs_keystream``
     - 64 chains, 2 channels
     - unbounded (k-induction, depth 20)
     - proved
     - 21 (9)
   * - ``cleared_a``: in the cycle after a clear the key, ``key_o``, both
       counters, the four FIFO blocks, the tick bits, the stream 1 staging,
       next and current control are zero and nothing is offered
     - ``bfs_keystream``
     - 64 chains, 2 channels
     - unbounded (abc pdr)
     - proved
     - 50 (26)
   * - ``fifo_push_a``, ``fifo_pop_a``, ``fifo_count_a``: the FIFO neither
       overflows nor underflows
     - ``bfs_keystream``
     - 64 chains, 2 channels
     - unbounded (abc pdr)
     - proved
     - in the run above

The run times are wall-clock seconds of one ``make -j2 formal`` on a shared
8-core machine at a load average of about 16, with the CPU seconds in
parentheses, except for the transition and scan port proofs. The transition
rows are from a run of ``make formal-transition`` on the wrapper that takes
the sequencer and the port controller from the transition harness, at a load
average of about 25 to 30, with the two tasks side by side. Three more runs,
on this and on later sequencer RTL, took 23 to 43 CPU seconds for the proof
task and 177 to 204 for the bound task, and the wrapper before the move to
the harness took 28 and 144 in one run, so the move left the run time as it
was. On release
1.3 the bound task had taken 310 seconds (219 CPU seconds). The target's
wall-clock limit is 40 minutes. The scan port rows are from a run of ``make
formal-scanport`` on release 1.3 at a load average of about 11 to 15, in
which the target took 72 seconds. The whole ``make -j2 formal`` took 216 seconds and 255 CPU
seconds. The property directed engine varies from run to run: the sequencer
proof took 24 CPU seconds in an earlier run of the same proof. The
sequencer proof took 259 seconds once ``load_before_open_a`` joined it in
one task, against 83 before, and on a 2-core machine that task did not end
within the target's limit of an hour. The two tasks replace it. Together
with ``make formal-wsp``, where the override falls only after a read-back
that passed at the pins, it states that no pin opens on instructions that
were not read back, and ``make formal-wspopen`` (core wrapper proofs)
proves the same with the scan port and the port controller in one proof.
``load_before_open_a`` is also a concurrent assertion
of the sequencer. ``strobe_isolated_a`` exists only in the proof's wrapper.
The RTL checks the same rule through ``select_isolated_a``,
``strobe_select_a`` and ``strobe_scan_idle_a`` of the port controller.

The closed-pins and commit properties are proved by k-induction with the
smtbmc engine and yices, together with the lemma ``quiet_a`` of the wrapper:
while the scan control carries neither run nor stop, and scan enable only
with hold or a flush shift, the scan port is idle and gives no strobe. That
holds in every sequencer state but a session, a stop and the boundary wait.
With the lemma the three assertions are inductive at a depth of 4, and the
task runs at depth 6. The lemma is an added assertion, proved in the same
run, so neither property is weaker for it. It exists only in the wrapper,
not in the RTL. Without it the property-directed engine needed 278 CPU
seconds on an idle machine and 526 under a load average of 12 to 16 at
``MAX_CHAIN_LEN`` 4, ``FLUSH_VERIFY`` 2 and two capture groups, and more
than ten minutes of wall-clock time under the full load of ``.ci/run``. The
times of release 1.2 came from three runs of ``make formal-scanport`` at a
load average of 10 to 14.

The flush rule runs at a reduced size, in a task of its own
(``FLUSH_PROOF`` defined). At ``MAX_CHAIN_LEN`` 4 and ``FLUSH_VERIFY`` 2 it
took 106 to 141 CPU seconds, and 18 minutes of wall-clock time under the
full load of ``.ci/run``. Shorter chains and verify window alone, the limits
on the settings alone, or a cut data path alone left it at 80 to over 240
CPU seconds. Together, with the decompressor's ring output and the
compactor's output cut to free values, it took 33 to 51 CPU seconds in three
runs at a load average of 5 to 14. A free output covers every value the cut
logic can give, so the proof also holds for the real data path. The chain
inputs of a flush shift are forced to zero after the cut, and the scrambler,
which closes the pins, is not cut. The release 1.2 time came from one
``make formal-scanport`` at a load average of about 7, in which the two
tasks took 37 seconds and 55 CPU seconds together. In the three runs that
timed the closed task it took 33 to 54 seconds (34 to 50 CPU seconds). The
flush task is now the longer one and sets the target's wall-clock limit of
20 minutes. That is twice the ten minutes that its CPU time predicts under
the full load of ``.ci/run``, where at ``MAX_CHAIN_LEN`` 4 it took 18
minutes for 100 to 140 CPU seconds. The closed task has a limit of five
minutes in its own options.

The flush task also proves ``quiet_a``, ``pins_closed_a`` and
``commit_boundary_a`` at its own size. They are the lemmas that let the
property-directed engine converge. Without them the task's run time
depended on the solver's seed and on the netlist order, which changes with
the path of the clone: 188 CPU seconds in one clean-clone run, past the
target's limit of 20 minutes in another, and five seeds on one netlist had
not ended after 110 to 250 CPU seconds each. With them, three seeds on the
task's netlist took 27 to 55 CPU seconds, and ``make formal-scanport`` took
49 and 81 seconds of wall-clock time from two clones at different paths
(30 and 66 seconds for the flush task, 8 for the closed task), at a load
average of 15 to 25.

Memory BIST proofs
~~~~~~~~~~~~~~~~~~

The memory BIST and repair units have four proofs, ``make formal-collar``,
``make formal-march``, ``make formal-select`` and ``make formal-repair``. Each
wrapper applies the reset in the first cycle, leaves it free afterwards
(``async2sync`` samples it at the clock) and reads the RTL with
``SYNTHESIS`` defined. Each property is also a concurrent assertion of the
same name at the end of the unit named in the table, where every simulation
checks it. Every target has a cover task and a wall-clock limit of five
minutes.

The collar proof drives every command field, the chain input and the read
data freely, so reads, steps and chain strobes meet in any order and in any
cycle. Its only assumption is the integration rule that a chain update
which no apply or revert overrides leaves no two valid, unretired entries on
one row. A retired entry keeps its state until a load or a revert, because
both set the table from the live register or its saved copy, which may hold
the entry as valid or free again. The proof carries the lemmas
``lookup_current_a`` (the lookup registers hold the lookup of the table as it
is), ``saved_one_entry_per_row_a`` and ``allocations_in_use_a`` (every spare
taken since the last load or revert is still in use).

The march proof drives the engine's sequencer with free starts, stops,
algorithms, background masks and tables. A start comes only while the
sequencer is idle and never with a stop, and the table holds for the whole
run, as the engine and the active configuration guarantee. A programmed
table passes the commit check. The expected element directions and
operations of the three fixed algorithms are written out in the wrapper
from the algorithm table of the specification. The engine puts each
operation of the sequencer on ``mbist_cmd`` in the next cycle, unless its
session ends in that cycle, and issues no other read or write, so the order
at the sequencer is the order on the bus. The
engine's own ``no_read_before_range_written_a`` checks the command stream in
simulation.

The test select proof runs the engine and the transition sequencer
together, with the wrapper port controller answering the sequencer at 4
cores and every other input free, the WIR chain's output among them. The
banks' mode and codes hold no code bits beyond the configured cores and
keep their values while their bank is locked. A command's select is
decided from the scan control of the cycle before it leaves the engine, so
in the cycle after a stop or after the boundary wait ends, the last select
is still on ``mbist_cmd`` while ``run`` is already low. The property
therefore asks for ``run`` in the previous cycle and for MBIST mode, hold
and ``quiesce_req`` in the current one. The same-cycle form failed at the
first such cycle (step 34 of a bounded run on release 1.2, before the
entry ran WIR checks), and the cover task reaches that cycle. The core
stays quiesced and held in that cycle, so this is not a fault.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - unbounded or depth
     - run time
   * - ``one_entry_per_row_a``, ``live_one_entry_per_row_a``: no two new or
       committed entries of the table, and no two valid unretired entries
       of the live register, on one row
     - ``bfs_mbist_collar``
     - 64 words of 8 bits, ``COL_MUX`` 4, 2 spares
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - 2 (1), one run for the six rows
   * - ``spare_once_per_row_a``: an allocation takes exactly one entry, and
       never for a row that a new entry covers
     - ``bfs_mbist_collar``
     - as above
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - in the run above
   * - ``retired_until_reload_a``: a retired entry stays retired in every
       cycle without a load or a revert step
     - ``bfs_mbist_collar``
     - as above
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - in the run above
   * - ``allocations_bounded_a``: at most ``SPARE_ROWS`` spares are taken
       between two loads or reverts
     - ``bfs_mbist_collar``
     - as above
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - in the run above
   * - ``live_only_at_update_apply_revert_a``: the live repair register
       changes only at a chain update, an apply or a revert, never at a
       shift or a capture
     - ``bfs_mbist_collar``
     - as above
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - in the run above
   * - ``address_order_a``, ``element_complete_a``: within an element each
       address of the range once, ascending or descending as the element
       says, with its operations in order, and the element ends exactly at
       the last operation on the last address
     - ``bfs_mbist_march``
     - ranges of 64 and 128 words, every algorithm and background mask,
       programmed tables that pass the commit check
     - smtbmc yices
     - unbounded (k-induction, depth 4)
     - 1 (2), one run for both rows
   * - ``read_after_first_element_a``: no read before the first element of
       the run has ended, which has then written every address of the
       range
     - ``bfs_mbist_march``
     - as above
     - smtbmc yices
     - unbounded (k-induction, depth 4)
     - in the run above
   * - ``select_in_mbist_a``: ``mbist_cmd.select`` is non-zero only when the
       scan control was in MBIST mode with ``run`` and ``hold`` in the
       previous cycle, and is in MBIST mode with ``hold`` and
       ``quiesce_req`` high in the current one (asserted in ``bfs_top``)
     - ``bfs_mbist``, ``bfs_transition_seq``
     - 2 memories of 64 and 128 words, 8 chains, ``MAX_CHAIN_LEN`` 4,
       ``FLUSH_VERIFY`` 2, 4 cores
     - smtbmc yices
     - unbounded (k-induction, depth 4)
     - 3 (3)
   * - ``program_in_repair_area_a``, ``request_in_repair_area_a``: every
       program and read-back of the repair controller lies in words 0x40
       to 0x7F
     - ``bfs_repair_ctrl``
     - 1 memory, 2 spares, ``RS_T`` 2, free slot states, OTP handshake,
       encoder and aborts
     - abc pdr
     - unbounded
     - 2 (2)
   * - ``done_answers_start_a``, ``unanswered_bound_a``,
       ``start_not_lost_a``: no done without an unanswered start, at most
       two unanswered, and an unanswered start is taken or answered in the
       next cycle whenever the controller is neither programming nor giving
       a done. Starts come after the boot load, when every earlier start is
       answered, or once more while an aborted start is unanswered
     - ``bfs_repair_ctrl``
     - as above
     - abc pdr
     - unbounded
     - 4 (2) with the row above, measured alone after the properties were
       added

The run times are wall-clock seconds of the proof task, with CPU seconds in
parentheses, from one run of the four targets in turn on the shared 8-core
machine, on release 1.2 except for the test select proof. The cover tasks of
that run took 3, 14, 56 and 35 seconds for the collar, the march, the test
select and the repair controller, and the four targets 112 seconds and 118
CPU seconds in all. On release 1.3 the test select target was run alone at a
load average of about 13. Its proof took 3 seconds (3 CPU seconds) and its
cover task 146 seconds (121), because the covers now lie past the WIR checks
of the entry and are searched to depth 56. The collar's covers reach two
fails of one row in consecutive cycles that take one spare, the retirement
of a failing committed entry, an unrepairable fail after ``SPARE_ROWS``
spares, a new entry after a reload, and live register writes by an update
and an apply. The march covers run at ranges of 4 and 8 words, so that their
traces stay short, and reach the last address of a down element, a read of
March SS, a programmed down element and the last background. The test select
covers reach the select of the cycle after ``run`` falls at step 48 and a
write to both memories at step 50. The repair controller covers reach the
first program and read-back of slots 0 and 3, and a second start while an
aborted start is unanswered. With that last cover the repair controller's
cover task took 93 seconds (79 CPU seconds) in a run of ``make
formal-repair`` alone. The same proof fails ``start_not_lost_a`` on the
controller without the held start.

PUF device key proofs
~~~~~~~~~~~~~~~~~~~~~

``make formal-puf`` proves the PUF controller with its reader, its voter
and the shared entropy draw unit (``bfs_entropy_draw``), which the encoder
proof reads as well.
``make formal-encoder`` proves the repair controller and the PUF controller
together with one ``bfs_rs_encoder``, their encoder inputs ORed as in
``bfs_top`` and the encoder clear taken from the PUF controller. Both run at
``RS_T`` 2 and ``PUF_REPEAT`` 5, and the encoder proof also at one memory
with one spare row and no bus stage, which keeps the repair chain at 16
bits. Each wrapper applies the reset in the first cycle, reads the RTL with
``SYNTHESIS`` defined and leaves every input free except for these
assumptions:

* the PUF macro, the OTP controller and the CMAC sequencer answer only
  requests that are outstanding, and the entropy source holds a word until
  it is taken,
* the key store's done stays high once it has risen, with the seal bits
  fixed from then on, and its fixes and verdict come only after the 36
  bytes of a PUF record,
* the lifecycle only moves forward,
* the scan control never carries ``run`` with ``stop``, keeps its mode
  while ``run`` is high, and starts no run before the boot decision of each
  controller,
* in the encoder proof, program starts come from a live MBIST run as in the
  repair proof, and an MBIST run ends without a stop only when every start
  is answered, because the sequencer waits at the session's boundary for
  the program's done.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - unbounded or depth
     - run time
   * - ``key_port_gated_a``, ``key_cleared_in_returned_a``,
       ``otp_window_a``, ``program_in_session_a``, the three request holds,
       ``secrets_zero_when_idle_a`` and ``cmac_one_request_a``, as stated
       in the RTL, with ``key_zero_while_invalid_a`` (``device_key_o`` zero
       while the port is invalid), ``key_stays_cleared_a`` (the key stays
       cleared once returned was seen) and ``secrets_only_with_cmac_a``
       (``secret_o`` and ``aes_key_o`` zero while no CMAC request is
       offered or waiting)
     - ``bfs_puf_ctrl``, ``bfs_puf_reader``, ``bfs_entropy_draw``
     - ``RS_T`` 2, ``PUF_REPEAT`` 5
     - smtbmc yices
     - unbounded (k-induction, depth 8)
     - 4 (6)
   * - ``encoder_inputs_exclusive_a``, ``encode_steps_exclusive_a``,
       ``encoder_clear_not_in_repair_a``: the two controllers never drive
       the encoder in one cycle and are never in their encode steps
       together, and the PUF controller's clear never reaches the encoder
       during a repair encode step
     - ``bfs_repair_ctrl``, ``bfs_puf_ctrl``, ``bfs_rs_encoder``
     - 1 memory, 1 spare row, ``MBIST_BUS_STAGES`` 0, ``RS_T`` 2,
       ``PUF_REPEAT`` 5
     - smtbmc yices
     - unbounded (k-induction, depth 8)
     - 6 (6)

The key port registers its conditions, so ``key_port_gated_a`` allows a
valid port or a non-zero key only in a cycle whose previous cycle had the
key loaded, a lifecycle other than returned and the key allowed.

Both proofs carry helper invariants of the wrapper that relate the
controller states, the reader jobs and the counts of outstanding requests,
and are proved in the same run. The properties ``key_zero_while_invalid_a``,
``key_stays_cleared_a``, ``secrets_only_with_cmac_a``,
``encoder_inputs_exclusive_a`` and ``encoder_clear_not_in_repair_a`` are
also concurrent assertions of ``bfs_puf_ctrl`` and ``bfs_top``.
``encode_steps_exclusive_a`` names the controllers' internal states and
exists in the wrapper only. ``key_stays_cleared_a`` rests on the lifecycle assumption.

``program_in_session_a`` states that a slot program is offered only while
``enrolling_o`` is high or while it was offered and not taken in the cycle
before. With the request hold, a program offered after an abort is
therefore the one offered before it. The OTP controller's side, which
refuses a PUF program taken while ``puf_program_enable_i`` is low, is proved
by ``make formal-otp``. ``otp_window_a`` is proved as the range 0x100 to
0x1FF, of which the RTL states the lower bound, the upper one being the top
of the nine-bit word space.

The top-level assertion ``encoder_one_client_a`` first counted a client's
encode from its start until the next encoder done. A stop during a repair
program's encode step ends the program without a done, so the repair flag
stayed set, and the start of the next enrollment's encode fired the
assertion, as a scripted simulation of the encoder wrapper showed in cycle
176 for both orders. The start of the new record restarts the encoder, so
the parity was not affected. The flags now also clear on a stop, and the
PUF flag on the controller's encoder clear.

The run times are wall-clock seconds of the proof task, with CPU seconds in
parentheses, from ``make formal-puf`` and ``make formal-encoder`` on release
1.3 on the shared 8-core machine at a load average of about 15. Each target
runs its two tasks side by side. The PUF target took 4.8 seconds (7.1 CPU
seconds) and the encoder target 19.3 seconds (21.0 CPU seconds). On release
1.2, in two runs each at a load average of 9 to 11, the PUF target took 5.7
and 6.2 seconds (9.8 and 9.7 CPU seconds), and the encoder target 14.4 and
15.2 seconds (18.6 and 17.6 CPU seconds). The PUF controller's covers reach a
read of the boot reconstruction and an abort with an OTP request offered
and not accepted, within 12 steps (steps 4 and 5 on release 1.3). The encoder covers reach a repair record in the encoder and
a stop in its encode step, at steps 23 and 22. An enrollment reaches its
encode or its first program only after a slot scan of 128 words, and the
key reaches the port only after a boot reconstruction of about 60 cycles,
which no cover task of the two targets reaches within its time. A scripted
simulation of the PUF wrapper, with its assumptions checked as assertions
and a boot reconstruction of slot 0 in which every source answers at once,
reached a non-zero ``secret_o`` in cycle 57, a non-zero ``aes_key_o`` in
cycle 59 and the key on the port in cycle 62, and cleared the key register
after an advance to returned, with no assertion of the wrapper failing. It
is not part of any make target. A cover task with the inputs held to the
same script did not reach these covers within 63 steps in 14 minutes, and
the difference from the simulation was not traced.

Core wrapper proofs
~~~~~~~~~~~~~~~~~~~

``make formal-wrapper`` proves two ``bfs_wrapper`` instances of 4 chains,
daisy-chained on the WIR as the block connects them, with every input free
and no assumption. Core 0 has 5 inputs and 3 outputs, core 1 2 inputs and 1
output (the proof task) or 6 outputs (the outputs task), so that between
them the sizes have chains without boundary cells and chains with two
output cells. Each core has one secret input and a non-zero safe value.
``make formal-wsp`` proves the block's wrapper port controller,
``bfs_wsp_ctrl``, at ``NUM_CORES`` 2 behind a behavioural WIR chain whose
``wsp_so`` may be forced to any value, so that every read-back occurs. Its
one assumption is that ``scan_busy_i`` stays low from a request until its
response or abort, which the transition sequencer guarantees.

``make formal-wspopen`` proves the transition sequencer, the port controller
and the scan port together, so that no scan strobe is given and no pin of a
pattern session opens unless the override fell in that session after the
committed codes passed their read-back. It runs at ``NUM_CORES`` 2 and at
the size of the scan port's flush task (8 chains, 2 channels, 2 capture
groups, ``MAX_CHAIN_LEN`` 2, ``FLUSH_VERIFY`` 1, ``SHIFT_DIV`` 2, L at most
2, F below 2, and dead cycles, group gap and the banks' quiesce limits
below 4), with the decompressor and compactor outputs and ``wsp_so`` free. The banks hold
their mode and codes while their bank is locked, and the active mode and
codes are those of the bank committed last, as in the transition proof.
Memory BIST is always refused (its table check is tied low) and an
enrollment is never done, so these two sessions are not proved in full. The
read-back is judged at the pins, not by the port controller's compare: a
model of sound WIRs in the wrapper shifts ``wsp_si`` in on every shift
strobe, copies the shift stages into the update stages on every update
strobe and clears both while ``wsp_wrstn`` is low. A read-back has passed
when, after the last capture, ``wsp_so`` equalled the captured bit in each
of the next 3 x ``NUM_CORES`` shift cycles and the update stages still hold
what was captured. A pattern activity is a scan strobe, a non-zero
``scan_out``, the scan control open or running in LBIST, compressed or full
scan one cycle earlier (the scan port registers every pin, so the pins can
carry a bit from that cycle), or a core clock enable that follows a scan
control in one of those modes outside a flush shift. The reach task shows an
LBIST and a compressed-scan session open and a strobe given, at steps 55 to
58, under a script that holds the requests, the settings and the banks to
one entry with sound WIRs and no stall.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - unbounded or depth
     - run time
   * - while the override is high, safe outputs, core inputs from the input
       cells, the WP_INTEST chain ends, every boundary cell shifting in
       WP_INTEST order and the bypass flops cleared; the update stage
       changes only with select and update or through ``wsp_wrstn``;
       ``wpo`` zero in WS_BYPASS; a capture writes 0 into a secret cell
       whatever its terminal; the output cells hold at a capture in
       WP_EXTEST; with the instruction table for every code and the WIR
       chain against a shift-register model (proof only)
     - ``bfs_wrapper``
     - 2 wrappers of 4 chains, 5 and 2 (or 6) terminals
     - abc pdr
     - unbounded
     - 1 (2) and 1 (1)
   * - one strobe at a time and only with select; no strobe while
       ``scan_busy_i`` is high; the override falls only on an honoured
       release after a passed response, and only after a read-back that
       passed at the pins; with the pins of the load and check tables cycle
       by cycle, the responses and status word against the read-back at the
       pins, the pins in reset, and the update stages holding the loaded
       codes (or WS_BYPASS after a check) when the override falls (proof
       only)
     - ``bfs_wsp_ctrl``
     - ``NUM_CORES`` 2
     - abc pdr
     - unbounded
     - 14 (17)
   * - ``open_after_release_a``: no pattern activity while the override is
       high, and none unless the override fell since the flush began, after
       a passed read-back at the pins whose update stages hold the
       committed bank's codes; ``override_read_back_a``: the override falls
       only after a passed read-back; ``override_codes_a``: when it falls,
       the update stages hold the committed bank's codes in LBIST,
       compressed or full scan and WS_BYPASS otherwise
     - ``bfs_transition_seq``, ``bfs_wsp_ctrl`` and ``bfs_scan_port``
     - ``NUM_CORES`` 2 at the flush task's size, data path cut free
     - abc pdr
     - unbounded
     - 188 (110) to 663 (663)

The properties of the first part of each row are also concurrent
assertions of ``bfs_wrapper``, ``bfs_wsp_ctrl`` and ``bfs_top`` (the
three of the last row, with the same model of the WIRs on the block's
pins) and run in both simulators. The cover tasks reach every cover
statement of the two wrappers, 18 and 20 at depth 30, and of the port
controller, 8 at depth 30.
Twelve one-line faults put into copies of ``bfs_wrapper.sv`` and nine into
copies of ``bfs_wsp_ctrl.sv`` were each caught by the proofs, in runs that
no make target repeats. The proof found that the port controller honoured a
release that came with an abort in one cycle, which was corrected before
release 1.3. Not proved: a ``wsp_wrstn`` pulse between clock edges, which
the proof samples at the edge, two strobes in one cycle, which the block
never gives, and the port controller at other sizes than two cores, which
``unit-wsp`` runs at 1, 2, 4 and 8. The run times are wall-clock seconds
with CPU seconds in parentheses at a load average of about 8.

The times of ``make formal-wspopen`` are those of its proof task on the
wrapper that takes the sequencer and the port controller from the
transition harness, in one run of the target and two of the task alone on
the shared 8-core machine at a load average of 22 to 30 (663, 110 and 117
CPU seconds). The three runs proved one and the same AIGER file, so the
property-directed engine's run time varies about sixfold by itself. The
wrapper before the move took 122 and 357 CPU seconds in two runs of the
task, and on release 1.3, pinned to one core, 163 to 432. The reach task
took 45 CPU seconds. The whole target took 663 seconds of wall-clock time in
its longest run, and a loaded CI machine takes two to four times the idle
time, so its wall-clock limit was an hour, and is an hour and a half since
a clean-clone run of ``.ci/run`` on the idle machine took 1,457 seconds for
the target. One of the three runs took more
than the five minutes that a proof is meant to take. Lemmas tried on the port controller's compare and on the codes (eleven
properties in all) did not make it shorter (199 and more than 380 CPU
seconds), so the wrapper has none. Two one-line faults put into copies of
the RTL were caught, in runs that no make target repeats: a port controller
that counts only a 1 read against an expected 0 as a mismatch
(``override_read_back_a``, at step 83) and a sequencer that loads no codes
before an LBIST session (``override_codes_a``, at step 37).

Run-time spread
~~~~~~~~~~~~~~~

The property-directed engine's run time depends on the order of the AIGER
file, which changes with the path of the clone, and on the seed of its SAT
solver. For each task that runs ``abc pdr``, the AIGER file that SymbiYosys
wrote from the task's sby file in one checkout was proved again by hand
with ``pdr -v -l`` under five seeds (the default and ``-S 1`` to ``-S 4``),
three runs at a time. The longer k-induction and cover tasks ran once from
each of two clones at different paths, with their work folders in each
clone's build folder. The runs were made on release 1.4 on the shared
8-core machine at a load average of 13 to 30, and no make target repeats
them. The figures are CPU seconds, and the limit is the target's
wall-clock limit in seconds.

.. list-table::
   :header-rows: 1

   * - target
     - task
     - engine
     - limit
     - runs
     - CPU seconds (min, median, max, or per path)
   * - ``formal-wspopen``
     - proof
     - abc pdr
     - 5,400
     - 5 seeds
     - 656, 960, 1,129
   * - ``formal-stagger``
     - lbist
     - abc pdr
     - 2,700
     - 5 seeds
     - 372, 451, 549
   * - ``formal-transition``
     - bound
     - abc pdr
     - 2,400
     - 5 seeds
     - 128, 164, 304
   * - ``formal-transition``
     - proof
     - abc pdr
     - 2,400
     - 5 seeds
     - 43, 53, 75
   * - ``formal-keystream``
     - fifo
     - abc pdr
     - 600
     - 5 seeds
     - 13, 13, 16
   * - ``formal-wsp``
     - proof
     - abc pdr
     - 300
     - 5 seeds
     - 13, 15, 20
   * - ``formal-crossing``
     - order, delivery
     - abc pdr
     - 300
     - 5 seeds each
     - 2 to 4
   * - ``formal-arbiter``
     - proof
     - abc pdr
     - 300
     - 5 seeds
     - 1 to 2
   * - ``formal-repair``, ``formal-wrapper``
     - proof (and outputs)
     - abc pdr
     - 900 and 300
     - 5 seeds each
     - 1 or less
   * - ``formal-select``
     - reach
     - smtbmc yices
     - 1,200
     - 2 paths
     - 182, 183
   * - ``formal-stagger``
     - budget
     - smtbmc yices
     - 2,700
     - 2 paths
     - 14, 16
   * - ``formal-stagger``
     - flush, reach_lbist, reach_flush
     - smtbmc yices
     - 2,700
     - 2 paths each
     - 10 and 11, 11 and 11, 2 and 2
   * - ``formal-wspopen``
     - reach
     - smtbmc yices
     - 5,400
     - 2 paths
     - 96, 100
   * - ``formal-solver``
     - t4, t2
     - smtbmc yices
     - 1,200
     - 2 paths each
     - 77 and 78, 3 and 3
   * - ``formal-repair``
     - reach
     - smtbmc yices
     - 900
     - 2 paths
     - 52, 54
   * - ``formal-select``
     - proof
     - smtbmc yices
     - 1,200
     - 2 paths
     - 2, 3

The scan port proof is not in the table (see the scan path proofs for its
flush task). The tasks that took more than a minute took the same time
within 4% at both paths. No task's longest run came within a factor of
three of its target's limit in these runs. The closest are the wspopen
proof (3.2 times) and the stagger LBIST task (3.3 times), whose target runs
four k-induction and cover tasks of 40 CPU seconds in all beside it. A
clean-clone run of ``.ci/run`` at a load average of about 25 then ended the
transition bound task at the old limit of 1,200 seconds, so the transition
limit is now 2,400 seconds and the stagger limit 2,700, and ``make formal``
starts ``formal-wspopen`` first. Its proof took 1,457 seconds in a later
clean-clone run on the idle machine, more than any run by hand, so its
limit is now 5,400 seconds. CPU time grows with the load of the
machine, and the order of the AIGER file counts as well as the seed. The
stagger LBIST task, which took 169 seconds in the 8-core run of
``.ci/run``, took 372 to 549 CPU seconds here, and the wspopen proof took
656 to 1,129 under five seeds of one file, against 110 to 663 in three
earlier runs of another at a load average of 22 to 30. One task per
property was tried for the wspopen proof with the default seed and stopped
unfinished, ``open_after_release_a`` after 306 CPU seconds and
``override_codes_a`` after 168, so it showed no gain. A portfolio of two
seeds was not tried, because no seed was much faster than the others and
CI may have only two cores.

Mutants
-------

``make mutants`` runs every row of the mutant table against its test. Each
row is a deliberate test bug, one line of a unit changed on a copy of the
committed design, and a row passes when its test fails, or when the proof
named in its test column shows the mutated unit equivalent to the original.
A build error or a time-out is a failure of the row. Unit tests with several
build points build and run their points one after another, and the first
point that fails ends the row's run, so a later point is built only when the
earlier ones pass. The memory BIST, repair and PUF units and the decoder
chain are the exception: their rows each run the one point named in their
test column (``unit-mbist-4_2_stand`` for the engine, ``unit-collar-wide``
and ``unit-collar-staged`` for the collar and the bus stage,
``unit-repair-4_2_1_4``, ``unit-encoder-t4``, ``unit-syndrome-t4`` for the
key store's repair slot reader and the decoder chain, and ``unit-puf-4_11``
for the PUF controller, reader and voter).

The twelve rows of the memory BIST and repair units (45 to 56) were run
with ``python3 dv/mutants/run.py --ids 45,...,56 --jobs 3`` on a shared
8-core machine, after their unit models had been built once in the same
build folder. Eleven were killed. Row 49, which holds ``boot_valid`` high in
reset, survived ``unit-syndrome-t4``, because the test read the outcome
only after each clock edge. The outcome count and the reset cases of the
key store test (under Results) were added, and the row was then killed.
A last run of the twelve rows with that test killed all twelve.

.. list-table::
   :header-rows: 1

   * - run of rows 45 to 56, three at a time
     - killed
     - seconds
     - CPU seconds
   * - first run
     - 11
     - 185
     - 359
   * - row 49 alone, with the new test
     - 1
     - 47
     - 27
   * - last run
     - 12
     - 153
     - 271

The other rows of the table were not run again for this.

Of the twelve rows drawn from the PUF units and the decoder chain (57 to
68), row 61 did not elaborate and was removed. The other eleven were run
with ``python3 dv/mutants/run.py --ids 57,...,68 --jobs 3``, after
``unit-puf`` and ``unit-syndrome-t4`` had been built once in the same build
folder, on the shared machine at a load average of about 15. All eleven
were killed in that first run, in 28 seconds and 74 CPU seconds. The rows
of earlier draws were applied to a copy of the release 1.2 design and
elaborated, each on its own line, but their tests were not run again.

The seventh draw took eight lines from the core wrapper and the wrapper
port controller (rows 69 to 76). No line of the wrapper matches the control
words, so the four control rows come from the port controller and the
wrapper's rows from the other half. The rows run all points of their unit
test (``unit-wsp`` at 1, 2, 4 and 8 cores, ``unit-wrapper`` at its three
points), and all eight were killed in their first run. In that run the
port controller's unit test also failed three of its tests on the
unmutated controller, so the log of each of its six rows was read, and
each had failed tests that passed on the unmutated controller as well. The
controller was corrected after that run, and the mutant run applies these
rows to the corrected controller.

When the shared entropy draw unit took over the draws of the authenticator
and the PUF controller, rows 16 and 25 left the table with their lines (the
authenticator's entropy alarm and the word slot of its draw register), and
the eighth draw took four lines from the new unit (rows 77 to 80). They
name ``unit-auth``, whose nonce draws reach each of the four lines, and all
four were killed in their first run: rows 77 and 78 by the unit's assertion
that the port is ready only during a draw, and rows 79 and 80 by the
authenticator test's checks of the repetition rule and the alarm. Rows 23
and 32 follow their lines in the authenticator, which moved up when the
draw left it, and row 19 follows the unlock at the commit in the transition
sequencer, which moved down when the transition gained the instruction
load. These three were run on the release 1.3 design with ``python3
dv/mutants/run.py --ids 19,23,32 --jobs 2``, after their unit models had
been built in the same build folder, on the shared machine at a load
average of about 15. All three were killed, in 42 seconds and 94 CPU
seconds. The other rows were not run again on release 1.3.

For release 1.4 row 29 left the table with its line, because the flush
check's delay now runs per core, and row 19 follows the unlock at the
commit once more. The ninth draw, seed ``bafoussam-mutants-power-draw``,
took twelve lines changed by this release (rows 81 to 92: six in the
budget check, three in the configuration banks and three in the capture
sequencer, half of them control logic), and row 93, placed by hand, puts
back the input cell capture of WP_INTEST (the wrapper fault of the design
review). All thirteen were killed in their own unit tests, row 86 (the
budget check's item flag reset high) after ``unit-regs`` gained the check
that the budget check sums no item between a reset and a lock. The table
now holds 88 rows.

Results
-------

The run of ``.ci/run`` from a clean clone of the release 1.4 design passed
in 18.3 minutes and 104.1 CPU-minutes on the idle 8-core machine: every
unit and top-level test at every point (the new stagger point included),
the 23 test names of the second simulator, 18 proof targets, 87 mutant rows
killed and row 41 proved equivalent, and coverage of 99.0% of lines and
97.9% of branches with 239 of 239 cover points. The figures below come from
an earlier run of ``.ci/run`` from a clean clone of the release design.
Every test passed, every proof passed, and mutant 41 was proved equivalent
as in earlier runs (see the mutant table).

.. list-table::
   :header-rows: 1

   * - target
     - passed
     - failed
   * - ``top-records``
     - 774
     - 0
   * - ``top-default``
     - 183, then 4 at read latency 23
     - 0
   * - the same harness under the second simulator (all tests then, the
       tests of ``SECOND_SIM_TESTS`` now)
     - 183
     - 0
   * - ``top-small``, ``top-mid``
     - 30 each
     - 0
   * - ``top-large``
     - 28
     - 0
   * - ``top-idle``
     - 6
     - 0
   * - ``mutants``
     - 42 killed, 1 proved equivalent
     - 0

``make measure-grant-to-open`` measures the cycles from the rise of
``quiesce_req`` to the first ``scan_strobe`` with the full-rate flush, and
``make measure-wrapper-grant-to-open`` measures the same span in
``wrapper_grant_to_open``, with every core in WP_INTEST, and prints the
cycles of load pins (``6 x NUM_CORES + 2``). Both gave the cycles below on
the release 1.3 RTL and the same cycles on the repaired release 1.4 RTL,
because none of the repairs adds a cycle between the rise of
``quiesce_req`` and the first strobe. Each point that release 1.2 measured now takes
``6 x NUM_CORES + 6`` cycles more, as the section "Transitions and aborts"
of the interface specification's "Core wrappers" counts them: the cycle in
which the port controller takes the load request, the load of
``6 x NUM_CORES + 4`` cycles and the cycle in which the sequencer acts on
the registered response. A cycle log of the transition sequencer and the
port controller at the small point, from builds of the release 1.2 and 1.3
RTL with display statements that are not part of the project, matched
release 1.2 cycle for cycle up to the flush check. The release 1.3
sequencer then stayed 54 cycles in its load step, where release 1.2
committed in the next cycle, and took the same cycles from the commit to
the first strobe.

.. list-table::
   :header-rows: 1

   * - point
     - ``MAX_CHAIN_LEN``
     - ``NUM_CORES``
     - cycles
     - load pins
     - release 1.2
     - limit
   * - small
     - 64
     - 8
     - 201
     - 50
     - 147
     - 264
   * - idle
     - 64
     - 4
     - 177
     - 26
     - 
     - 264
   * - mid
     - 256
     - 2
     - 357
     - 14
     - 339
     - 456
   * - default
     - 1,024
     - 4
     - 1,137
     - 26
     - 1,107
     - 1,224
   * - large
     - 4,096
     - 1
     - 4,191
     - 8
     - 4,179
     - 4,296

``make measure-wrapper-abort-latency`` runs ``wrapper_abort_load_apb``,
``wrapper_abort_load_tap`` and ``wrapper_abort_load_trst`` at the small and
default points and ``wrapper_grant_expiry_load`` at the idle point, and
prints the longest span from the abort to mission over the steps of the
load that each source reached. On the release 1.3 RTL and again on the
repaired release 1.4 RTL every source reached the shift-in, update or
capture, read-back and commit steps, and both gave the figures below.

.. list-table::
   :header-rows: 1

   * - point
     - APB abort
     - TAP abort
     - ``trst_n``
     - grant expiry
     - limit
   * - small (8 cores, ``MAX_CHAIN_LEN`` 64)
     - 37
     - 33
     - 33
     - 
     - 160
   * - default (4 cores, ``MAX_CHAIN_LEN`` 1,024)
     - 25
     - 21
     - 21
     - 
     - 1,120
   * - idle (4 cores, ``MAX_CHAIN_LEN`` 64)
     - 
     - 
     - 
     - 22
     - 160

The correcting decoder is also tested by ``unit-rsdec`` and through the
key-store load of ``unit-syndrome``. The tests with corrupted records
check the status, the challenge and the session against the model booted
from the corrupted image.

``unit-rsdec`` also decodes words that only the degree test of Omega
refuses. At ``RS_T`` 2 and 3 random search among ``RS_T`` + 1 to
``2 x RS_T`` errors finds them. Above that they are too rare, so at
``RS_T`` 4 and 8 the vector generator builds eight from their key equation.
It draws a locator of degree v below ``RS_T`` with v roots inside the record
and an Omega of degree v to ``RS_T`` - 1 with no root in common, takes the
syndromes as Omega / Lambda mod x^(2 x ``RS_T``), and solves the error values
on ``2 x RS_T`` random positions from them. galois and reedsolo must both
refuse each word, and the test fails unless such words are present and the
decoder refuses every one.

``unit-syndrome`` also boots the key store on images of the repair area. The
vector generator applies the rules of the interface specification's "OTP
repair slots" section to each image and lets galois decide each sealed
record, and the test compares the slot states, the outcome pulse, the slot,
the entries and ``repair_fault`` with them. Eleven directed images hold a
blank area, one sealed slot, four sealed slots, a torn slot above two sealed
ones, an uncorrectable highest slot above a sealed one, four uncorrectable
slots, four kinds of torn slot (part of a record, a record without seal, a
seal with 9 or more bits clear, and a seal of 23 bits alone), up to
``RS_T`` errors in the data or parity bytes, seals with up to 8 bits clear
and words after the record that are not zero. Thirty more draw the kind of
each slot on the seed ``seed_repair``. Every image boots at read latency 8
and 23 and with 30% backpressure, and one image in seven has an OTP error on
one repair read, which must set the key-store error and leave the outcome
as read. The models differ in memories and spare rows (3 x 1 at ``RS_T`` 2,
4 x 2 at 3 and 4, 8 x 2 at 8), so an odd number of entries and all 16
entries are loaded.

The outcome pulses are also counted as the repair controller samples them,
before each clock edge, from the first cycle after the reset on, and every
boot must show exactly one. The key store is then reset with a blank area
after 0, 1, 150 and 300 cycles of boot, the last two in the middle of the
repair area read. No outcome may come before the load ends or in the first
cycle after the second reset, and the boot that follows must end in one
``boot_none``.

The test then programs a blank area through the repair port of the OTP
controller, word by word with read-back, and checks the slot states after
each program report. A slot is torn while its record is written, sealed by
its seal, torn with a seal of 23 bits and sealed at 24, and torn after a
program that returned an error, a seal program included. A lock program
that returned an error leaves the lock copy clear. Reads and programs
outside the repair area, sent among reads inside it, must be answered in
request order with an error, must not reach the OTP pins and must leave the
lock word and ``otp_error`` as they were. A second boot must then load the highest sealed
slot.

The decode time runs from the read of a record's first word to its verdict,
as for the key records. The boot time runs from the release of ``rst_n`` to
the outcome pulse, which comes with the end of the key-store load. Both are
the worst over the images without backpressure. The load ends after the two
PUF seal words are read, so the boot at read latency 23 ends up to 16 cycles
later than before they were read. The figures below are from ``make
unit-syndrome`` with those reads, on the release 1.3 RTL, and equal those
of release 1.2 and of the repaired release 1.4 RTL.

.. list-table::
   :header-rows: 1

   * - ``RS_T``
     - slot record decode, read latency 8 (23)
     - boot to the repair outcome, read latency 8 (23)
   * - 2
     - 66 (103) cycles
     - 368 (687) cycles
   * - 3
     - 73 (110) cycles
     - 383 (710) cycles
   * - 4
     - 80 (117) cycles
     - 394 (710) cycles
   * - 8
     - 109 (157) cycles
     - 450 (769) cycles

``unit-syndrome`` also boots on PUF seal words of 0, 1, 16, 22, 23, 24, 25,
31 and 32 bits. The load must read words 0x17F and 0x1FF and no other word
of the PUF area, and ``puf_sealed_o`` must show a slot sealed from 24 bits
on, hold after done and hold after a later program of the seal word, which
only the next load sees. An OTP error on a seal read sets the key-store
error and the seal is taken as read.

The PUF port of the OTP controller is tested with the enable low and high.
Reads inside words 0x100 to 0x1FF are served, and requests outside them and
programs without the enable are answered in request order with an error,
reach no pin and give no program report and no ``otp_error``. With the
enable, programs of 0x130 to 0x133, 0x138, 0x139, 0x140, 0x14F and 0x15F are
reported and must leave the key store's copies of the attempt log, advance
and lock words and the repair slot states as they were. A program of 0x14F
whose response carries an error is reported as failed and leaves repair
slot 0 blank. The next boot must read the low words unchanged.

PUF records are driven into the key store from the first cycle of done on,
once back to back and once with a pause of 25% between bytes and up to three
cycles between records. The vector generator draws a random secret for each
record on the seed ``seed_puf_records`` and puts in six records of each
number of errors from 0 to ``RS_T`` + 1, one of each count from 1 to
``RS_T`` with every error in the parity bytes, and one of each count from
``RS_T`` + 2 to ``2 x RS_T``.
galois decides each record, gives the number of corrected bytes and, as the
difference between the record and its codeword, the error values. The test
requires one correction for each of the four groups of data bytes, in order
on consecutive cycles, the error values of the data bytes as galois gives
them, and one verdict with galois's decision and count. The key records,
lifecycle, error flag and repair outcome must not change. A reset after 1,
half, all but one and all bytes of a record, and five cycles after the last
byte, must be followed by a load without a correction or verdict and a
record that decodes. The latency is counted in cycles after the cycle in
which the last byte is valid, to the first correction and to the verdict,
over both runs. It varies with the number of solver steps.

.. list-table::
   :header-rows: 1

   * - ``RS_T``
     - last byte to first correction
     - last byte to verdict
   * - 2
     - 9 to 15 cycles
     - 14 to 20 cycles
   * - 3
     - 10 to 20 cycles
     - 15 to 25 cycles
   * - 4
     - 11 to 25 cycles
     - 16 to 30 cycles
   * - 8
     - 15 to 45 cycles
     - 21 to 51 cycles

Synthesis
---------

``make synth`` synthesizes the whole design at the default configuration
into the slow-corner RVT cells of ASAP7, with ``syn/bfs_top.sdc``: ``clk`` at
2,222 ps (450 MHz) and ``tck`` at 20,000 ps. Every port has a minimum and a
maximum delay. The memory test bus ports take the budget of the interface
specification's integration rules: ``mbist_cmd`` must leave within 600 ps
of the clock and no earlier than 50 ps after it, and ``mbist_ret`` and
``mbist_chain_ret`` arrive between 50 and 800 ps. The other system ports
take 40% of the ``clk`` period as the maximum and 50 ps as the minimum,
among them the PUF macro port, like the OTP port, and the key port
(``device_key_o``, ``device_key_valid_o``), whose consumer is a crypto
engine on ``clk``. The ports to the core wrappers take the memory test
bus budget, which the wrapper's own constraints assume: the serial port,
``core_wrap_flush``, the core enables and ``chain_in`` must leave within
600 ps of the clock, ``wsp_so`` arrives by 800 ps, and ``chain_out``, which
passes a wrapper's chain multiplexers, by 0.6 of the period plus 200 ps of
wire (1,533 ps). The target fails on a latch. The paths are reported to data
pins and ports, and reset recovery is left to layout.

The figures below come from two runs on the release 1.3 RTL. The first is
the synthesis whose figures the README gives, with the layout described in
"Layout". It was made before the ID register's minor number became 3. The
second is a run of ``make synth`` on the final RTL of release 1.3, whose
block differs from the first only in that constant. No layout was made of
the second netlist.

.. list-table::
   :header-rows: 1

   * - figure
     - first run (``make synth``)
     - final RTL (``make synth``)
   * - cells, of which registers
     - 102,903, of which 23,895
     - 102,991, of which 23,895
   * - latches
     - 0
     - 0
   * - worst setup slack of ``clk``
     - +67.3 ps, from the input ``entropy_data`` into the PUF voter (14
       levels)
     - +4.8 ps, from the input ``entropy_data`` into the PUF controller's
       secret register (``u_puf_ctrl.secret_q``, 17 levels)
   * - register bits removed as constants
     - 1,078
     - 1,078

In the second run the cell area is 16,922 um^2, and the worst setup slack of
``tck`` is +1,965.2 ps, on the crossing path into the system-ready
synchronizer, bounded by one ``clk`` period as in release 1.2. Outside the
PUF controller the worst ``clk`` endpoint is the key-equation solver's phase
register, with +95.9 ps. Both runs meet the clock, so no RTL change was made
for timing. On release 1.2 the synthesis step of the layout gave +169.7 ps,
from ``entropy_data`` into the PUF voter's word register, with 101,608 cells
of which 23,627 registers. The synthesis tool's own estimate of the layout
reports the ``clk`` period missed on the recovery arc from ``trst_n`` that
the constraints cut, by 21 ps in the first run and 27 ps in the second (see
the README's known issues).

Synthesis draws its cells anew after any change of the RTL text, so the
worst path moves between runs of nearly the same design, as the two runs
above show. Two earlier runs of release 1.2, before the change of the PUF
reader described in "Layout", gave +97.6 ps (101,581 cells, from
``otp_req_ready`` into the OTP controller's pending requests) without
constraints on the new outputs, and +41.5 ps (101,603 cells, from
``entropy_data`` into the PUF controller's secret register, 15 levels)
with them. The layout of the second met every timing figure.

``make synth-wrapper`` synthesizes ``bfs_wrapper`` alone at the sample
core's size (64 chains, 162 inputs and 34 outputs) into the same cells at
450 MHz, with ``syn/bfs_wrapper.sdc``. On the release 1.3 RTL its worst
setup slack is +87.5 ps, from ``core_wrap_flush`` to ``wpo_o``, and +471.0
ps to a register, with 1,213 cells of which 266 registers and no latch.

Constant register bits
~~~~~~~~~~~~~~~~~~~~~~

Synthesis writes a record of every register bit to
``build/synth/registers.txt``, and ``summary.txt`` lists those it removed as
constants. On the release 1.3 RTL these are 1,078 bits in both runs of the
table above: 584 in the memory BIST and repair units, 468 in the
configuration banks, 3 in the PUF controller and 23 in the first release's
units. On release 1.2 they were 1,045. The 584 of the memory BIST and repair
units are listed below, and the PUF controller's after them.
``bfs_repair_slots`` and ``bfs_rs_encoder`` have none. Most of them are
fields of a packed interface type (``mbist_cmd_t``, ``mbist_status_t``,
``mbist_log_t``, ``otp_req_t``) whose value is fixed by its format or by the
configuration. They are kept in the RTL, because a register of the whole
type is simpler to read and to check against the specification, and
synthesis removes them at no cost.

.. list-table::
   :header-rows: 1

   * - register bits (``u_mbist`` unless named)
     - count
     - reason
   * - ``cmd_q`` ``select[7:4]`` and ``step_mask[7:4]``; ``memories_q``,
       ``run_mask_q``, ``loop_q``, ``failed_q``, ``first_mask_q``,
       ``second_mask_q``, ``retry_q`` bits 7:4; ``status_q`` bit 1 of the
       outcomes of memories 4 to 7 (bit 0 is unread)
     - 40
     - memories at and above ``NUM_MEMS`` (4), which the registers hold
       for up to 8
   * - ``u_log.fail_q[7:4]``, ``u_log.multi_q[7:4]``,
       ``u_log.bit_index_q`` of memories 4 to 7, ``memory[2]`` of every
       ``u_log.log_q`` entry
     - 40
     - the same, in the fail log
   * - ``u_log.rank_q``, ``u_log.total_q[3]``
     - 12
     - a rank among 4 memories is at most 3, and the total at most 4
   * - ``addr_bits_q[4]``, ``u_march.range_q[15]``,
       ``u_march.penultimate_q[15]``
     - 3
     - the largest ``MEM_ADDR_BITS`` of the default configuration is 12
   * - ``cmd_q`` chain fields (bits 3:0)
     - 4
     - zero by the engine's interface, because ``bfs_top`` takes them from
       the repair controller
   * - ``status_q`` fail count and log count (bits 19:0)
     - 20
     - never written, because ``status_o`` takes both from the fail log
   * - reserved fields of ``u_log.line_q``, ``u_log.entry_q`` and
       ``u_log.log_q``
     - 390
     - zero by the format of ``mbist_log_t``
   * - ``memory``, ``bit_index`` and ``multi`` of ``u_log.line_q`` and
       ``u_log.entry_q``
     - 70
     - an issued command's descriptor carries none of them, and the log
       fills them from the return when it writes an entry
   * - ``second_step_q[0]``, ``u_repair_ctrl.fail_q[1]``
     - 2
     - the codes these registers hold (none, apply, revert, and none, OTP
       error, mismatch) all have this bit clear
   * - ``u_march.penultimate_q[0]``
     - 1
     - the last but one address of a range of ``2^A`` words is even
   * - ``u_repair_ctrl.req_q[40:39]``, bits 8 and 7 of the OTP address
     - 2
     - the controller addresses only words 0x40 to 0x7F

The PUF units keep their registers in full, apart from the three bits
below. ``bfs_puf_reader``, ``bfs_puf_voter`` and ``bfs_rs_encoder`` have
none.

.. list-table::
   :header-rows: 1

   * - register bits (``u_puf_ctrl``)
     - constant value
     - count
     - reason
   * - ``cmac_msg_q[1]``
     - 1
     - 1
     - the controller sends only the device key and key check messages
       (codes 2 and 3) of the shared two-bit CMAC message code
   * - ``corrected_q[3]``, ``run_corrected_q[3]``
     - 0
     - 2
     - the count of corrected bytes is as wide as the largest ``RS_T`` (8)
       needs, and at the default ``RS_T`` of 4 it is at most 4

Memory collar
~~~~~~~~~~~~~

``make synth-collar`` synthesizes ``bfs_mbist_collar`` alone at its largest
default shape (``DEPTH`` 65,536, ``WIDTH`` 64, ``COL_MUX`` 8, ``SPARE_ROWS``
2) into the same cells at 450 MHz, with ``syn/bfs_mbist_collar.sdc``. Its
port delays stand for the memory macro, for ``bfs_top`` or a bus stage, and
for the neighbouring collars, split as the interface specification's
integration rules state. The comments of the constraints give the reason
for each.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum (ps)
     - minimum (ps)
   * - ``cmd_i``, from ``bfs_top`` or the last command stage
     - 800 input
     - 50 input
   * - ``mem_rdata_i``, the macro's read data
     - 1,000 input
     - 50 input
   * - ``mem_en_o``, ``mem_write_o``, ``mem_addr_o``, ``mem_wdata_o``,
       ``repair_o``, the macro's inputs
     - 200 output
     - -50 output
   * - ``ret_o``, ``chain_o``, to ``bfs_top``, a return stage or the next
       collar
     - 1,622 output (leave by 600)
     - -50 output
   * - ``chain_i``, from the previous collar or the command
     - 1,800 input
     - 50 input
   * - ``func_rdata_o`` and the functional inputs
     - 889 (40%)
     - 50
   * - ``rst_n``, the raw system reset
     - none, a false path
     - none

.. list-table::
   :header-rows: 1

   * - figure
     - measured by ``make synth-collar``
   * - cells, of which registers
     - 1,142, of which 195
   * - latches
     - 0
   * - worst setup slack
     - +311.2 ps, the read data passed through to ``func_rdata_o``
   * - worst setup slack to a register
     - +343.7 ps, from ``chain_i`` into the chain stage
   * - worst setup slack from ``cmd_i`` to the macro's inputs
     - +845.4 ps

The row bit 13 of ``read_row_q``, ``fail_row_q`` and ``lookup_row_q`` is
removed as a constant, because a row of this shape has 13 bits and the
repair entry's row field has 14.

Constant register bits of the first release's units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` writes the fate of every register bit of the RTL to
``build/synth/removed.txt``: kept, or removed as constant, as unread or as
equal to another bit. Its note on constant bits counts only the bits
without a reset, the holding and payload registers of the snapshot crossing
(14 on the RTL of release 1.1 and 8 on release 1.2), but the list holds
every removed bit.

On the release RTL, 158 register bits were removed as constant. Of these,
69 were constant by design and are no longer stored: the upper half of the
keystream's request register (63 bits), which held a whole counter block
although only the counter and the stream number change, the top bit of the
authenticator's state (16 states in five bits), and the owner and level
fields of the scheduler's transition request (5 bits), which are always the
CPU and no level. The netlist is unchanged in its registers (19,683) and has
84,907 cells, with a worst ``clk`` setup slack of +227.4 ps after synthesis
against +341.0 ps on the release RTL, because any change of the text draws
the cells anew. The layout was not repeated after this change. The
remaining 89 bits stay in the RTL for the reasons below, and synthesis
removes them at no cost.

.. list-table::
   :header-rows: 1

   * - register bits
     - constant value
     - reason they stay
   * - ``status_q[39]`` and ``status_q[63:51]`` in ``u_apb_regs``, and
       bits 284 and 296 to 308 of ``u_mode_ctrl.snapshot_q``,
       ``u_snapshot_crossing.hold_q``, ``u_snapshot_crossing.payload_q``
       and ``u_tap.snapshot_q`` (70 bits)
     - 0
     - These are the reserved bits of the status word and its ``overrun``
       bit. ``overrun`` is set on the TAP side, which replaces the bit of
       the snapshot, so the system copies never set it. Every copy holds
       the status word in the layout of the interface specification, and
       leaving the bits out would need a second status type at the source
       and at both readers.
   * - ``u_auth.rsp_q[1]`` and ``u_auth.final_rsp_q[2:1]``
     - 0
     - Refusal field of the authenticator's response in the shared refusal
       code. The authenticator answers only with no refusal, locked or log
       full.
   * - ``u_cmac.msg_q[1]``
     - 0
     - The two message codes of the shared two-bit code.
   * - ``u_transition_seq.level_q[2]`` and ``u_mode_ctrl.trans_req_o[2]``
     - 0
     - Level field in the shared level code, whose advance level (7) never
       reaches a transition.
   * - ``u_mode_ctrl.cpu_rsp_q[1]``
     - 0
     - ``released`` of the registered CPU response, which the port drives
       from the owner instead.
   * - ``u_otp_ctrl.out_req_q[39:38]``, ``u_otp_ctrl.pending_q[0:3][39:38]``
       and ``u_otp_ctrl.program_addr_q[7:6]`` (12 bits)
     - 0
     - The two top bits of the OTP word address. The controller serves the
       whole 8-bit address of the macro, and the map of the package ends at
       word 0x39.

The table above was drawn up on the first release's RTL. On the RTL of
release 1.1, ``make synth`` lists 1,063 register bits in ``registers.txt`` as
removed constants. Of these, 48 lie in the units of the table, fewer than
above, because the status word and the snapshot now carry fields in bits 51
to 57 and the OTP map reaches beyond word 0x3F, so only the top address bit
stays 0. The 583 of the memory BIST and repair units are listed in
"Constant register bits" above. The other 432 lie in the configuration
banks, 144 in each of the two banks (``u_cfg_regs.bank_q``) and 144 in the
active copy (``u_cfg_regs.active_q``), all constant 0. They stay for the
same reason as the memory BIST fields, because each bank holds its words in
the packed types of the package.

On the RTL of release 1.2 the list holds 1,045 bits, of which 26 lie in the
units of the table: bits 39 and 63:61 of the status word and bits 284 and
306 to 308 of its four snapshot copies, the authenticator's three refusal
bits, ``u_mode_ctrl.cpu_rsp_q[1]``, ``u_mode_ctrl.trans_req_o[2]`` and
``u_transition_seq.level_q[2]``. The status word gained the PUF bits 58 to
60, the OTP controller's nine address bits all change now that the PUF
slots reach word 0x1FF, and ``u_cmac.msg_q`` uses all four codes of the
message code. The configuration banks keep their 432 bits.

On the RTL of release 1.3 the list holds 1,078 bits, of which 23 lie in the
units of the table. Bits 61 to 63 of the status word now carry the wrapper
flags, so of the status bits only bit 39 and bit 284 of its four snapshot
copies stay constant. The authenticator's three refusal bits,
``u_mode_ctrl.cpu_rsp_q[1]``, ``u_mode_ctrl.trans_req_o[2]`` and
``u_transition_seq.level_q[2]`` stay as before. The new 12 are bits 23:12 of
the transition sequencer's request to the wrapper port controller
(``u_transition_seq.wsp_req_o``), the codes of cores 4 to 7, which the
sequencer takes from the bank and which are zero at 4 cores. The
configuration banks hold 468 bits, the 432 of release 1.2 and the 36 of the
WRAPPER word in the table below.

.. list-table::
   :header-rows: 1

   * - bits of each bank and of the active copy
     - count
     - reason
   * - bits 31:16 of the eight element words
     - 128
     - reserved in ``mbist_element_t``, cleared by every write
   * - bits 31:28, 23:18 and 3:2 of the MBIST word
     - 12
     - reserved in ``mbist_cfg_t``, cleared by every write
   * - bits 15:12 of the MBIST word, the mask bits of memories 4 to 7
     - 4
     - a write clears the mask bits at and above ``NUM_MEMS`` (4)
   * - bits 23:12 of the WRAPPER word, the codes of cores 4 to 7
     - 12
     - a write clears the code bits at and above ``NUM_CORES`` (4)

``removed.txt`` of the release 1.2 run gives 893 of the 1,045 bits as
constant and the other 152 as unread, because they are both: the 144 bits of the active
copy, bits 7:4 of ``u_mbist.run_mask_q`` and bit 1 of the outcomes of
memories 4 to 7 in ``u_mbist.status_q``.

Layout
------

``make pnr`` synthesizes the whole design at the default configuration and
places and routes it with the ASAP7 platform of OpenROAD-flow-scripts, from
``syn/layout/config.mk`` and the same ``syn/bfs_top.sdc`` that synthesis
reads. Timing is signed off at the slow (WC) and fast (BC) corners after
extraction, with propagated clocks and the reset nets buffered, so recovery
and removal checks count like setup and hold. The hook
``syn/layout/signoff.tcl`` writes, per corner and capture clock, the worst
path of every path group and every failing end, together with the cells,
the area and the nets that have two or more pins and no wire.
``syn/layout/read_reports.py`` prints these figures with the count of the
router's DRC report. The target fails when a report or a section is
missing, a line does not parse, a setup, hold, recovery or removal slack is
negative at either corner, a net is unrouted, the router reports a DRC
violation or a signal port lacks a minimum or a maximum delay in the
constraints as the layout holds them (the supply pins are not counted). The
core wrapper and the memory collar are then laid out alone from the same
settings and their own constraints, and checked and proved in the same way
(``make pnr-units`` runs these two alone). The tools behind each step are
listed in ``tools/README.rst``.

The routed netlist is then proved equal to a reference written from the RTL.
Both clocks are listed, registers may be merged or moved, and the netlist
must behave as the RTL does from some power-up state of the RTL. The rule on
glitches and crossings is off because the design has two clocks, so the
proof says nothing of the crossings, which are bounded by the constraints
listed in "Clocks and resets" of the interface specification. Only an exit
with a proof passes.

On the release 1.3 RTL, in the run whose figures the README gives, made
before the ID register's change, the layout met every figure and the proof
of the routed netlist passed.

.. list-table::
   :header-rows: 1

   * - figure
     - measured by ``make pnr``
   * - cells (without fill and tap cells)
     - 119,361, of which 23,895 registers
   * - worst setup slack of ``clk`` at WC
     - +147.8 ps
   * - worst hold slack at BC
     - +18.1 ps
   * - unrouted nets
     - 0
   * - router DRC violations
     - 0
   * - signal ports with both a minimum and a maximum delay
     - all 1,018
   * - equivalence of the routed netlist
     - proved, in 36 seconds (77 at a load average of about 12)

The layout and the proof took about 4 minutes, and 8.5 with synthesis and
the gate-level checks, at a load average of about 6, and 7 and 11.5 minutes
at about 12. The other slacks of that layout (each clock at each corner,
recovery and removal) were not recorded in the project, so the tables below
remain those of release 1.2.

The release 1.2 figures are from one run of ``make pnr`` on the final RTL
of that release, with ``JOBS=4`` and ``PNR_CORES=4``, at a load average of
about 10 on 8 shared cores. The layout took 257 seconds and the proof 55
seconds. The whole target, with synthesis, the gate-level checks and a
rebuild of the RTL model for ``gate-compare``, took 7 minutes 33 seconds of
wall-clock time and 913 CPU seconds (847 user and 66 system). The
gate-level checks of the same netlist ran before the layout and passed. The
largest single process of the run peaked at about 3.0 GB of resident
memory, and the total over processes running at the same time was not
measured.

.. list-table::
   :header-rows: 1

   * - figure
     - measured by ``make pnr``
   * - cells (without fill and tap cells)
     - 117,948, of which 23,627 registers
   * - cell area, utilization
     - 18,221 um^2, 49%
   * - unrouted nets
     - 0
   * - router DRC violations
     - 0
   * - equivalence of the routed netlist
     - proved

.. list-table::
   :header-rows: 1

   * - corner
     - clock
     - worst setup slack (ps)
     - total negative setup slack (ps)
     - worst hold slack (ps)
   * - WC
     - ``clk`` (2,222 ps)
     - +173.6
     - 0
     - +53.1
   * - WC
     - ``tck`` (20,000 ps)
     - +1,972.8
     - 0
     - +68.7
   * - BC
     - ``clk``
     - +385.5
     - 0
     - +20.6
   * - BC
     - ``tck``
     - +2,107.0
     - 0
     - +31.9

The worst ``clk`` setup path at WC ends in the PUF controller's secret
register (``u_puf_ctrl.secret_q``), and at BC at bit 19 of ``mbist_cmd``,
whose command must leave the block within 600 ps of the clock. The worst
``clk`` hold path at both corners ends in the memory BIST fail log, in its
line register (``u_mbist.u_log.line_q``) at WC and its entry register at
BC. The figures for ``tck`` are those of the reset and crossing paths that
it captures, whose limit is one ``clk`` period. The worst ``tck`` setup
check at both corners is the crossing into the system-ready synchronizer.
The worst ``tck`` hold path at both corners ends in the source synchronizer
of the command crossing. The ``tdo_oe`` output, the worst path of ``tck``
alone, has a setup slack of +3,706.1 ps at WC and +3,850.9 ps at BC. The
reset checks within these figures are listed below.

.. list-table::
   :header-rows: 1

   * - corner
     - worst recovery slack (ps)
     - worst removal slack (ps)
   * - WC
     - +1,155.5 (``rst_n`` into its synchronizer), +1,996.8 (``tck``,
       snapshot restart flag)
     - +109.5 (``clk``, command restart flag), +95.5 (``tck``, snapshot
       destination synchronizer)
   * - BC
     - +1,273.0 (``rst_n`` into its synchronizer), +2,117.5 (``tck``,
       snapshot restart flag)
     - +52.3 (``clk``, command restart flag), +47.0 (``tck``, snapshot
       restart hold flag)

The first layout of release 1.2 (the +41.5 ps netlist of "Synthesis") met
every timing and routing figure (+144.8 ps setup and +53.1 ps hold at WC,
+381.0 ps and +18.5 ps at BC, 118,439 cells), but its proof had found no
verdict after about 7 minutes, against 55 seconds for the table above, and
was stopped. Elaboration warned of one read that could pass the end of its
array, the code word read of the PUF reader, indexed by a 4-bit field over
10 words. The read was then widened to a table of 16 entries in which the
entries past the last code word repeat the first, as was done for the
march sequencer below, and the proof of the next layout passed. The open
points of the stopped proof were not read out, so the read past the end is
the likely cause rather than a shown one. The PUF unit test passed on the
changed reader at all three of its points.

A first layout of the design with the memory BIST units met every timing
and routing figure, but its proof stayed open after 13 minutes on five
points, all bits driven by the operation read of the march sequencer. That
read could index past the end of the element's operations, which the RTL
never does but which each synthesis run is free to build in its own way,
so the reference and the netlist differed there. The read was then clamped
inside the array, and the proof passed on the layout of that RTL. The read
now indexes a table of eight entries, one for every value of the operation
counter, in which the entries past the last operation repeat the first, so
elaboration no longer warns of a read past the end. This gives the same
function as the clamp, and an equivalence proof of the two versions of the
march sequencer by eqy passed (a run by hand, which no make target repeats).
The run above was made on the RTL with the eight-entry table, and the proof
of its routed netlist passed.

Suite time
----------

Each simulator model is one make target, ``build-<name>``, and every test
of that configuration runs the same model. The runtime library of the
simulator, with its coverage writer, is compiled once per build folder,
together with one precompiled header of the simulator's own headers for
each optimization level, which every model includes. The objects of the
two link wraps, the writer of each model's counts
(``dv/coverage/coverage_dump.cpp``) and the assertion-control cache
(``dv/sim/assert_control.cpp``), use no model's headers, so they are
compiled with the runtime at ``-O2`` and linked into every model. Compiled
in each model, their 142 compiles took 33 CPU seconds in the 2-core run of
the test command, most of them cache hits. Every C++ compile goes
through ccache with its cache in ``build/ccache``. Generated test vectors
are written once to ``build/vectors``, those of the unit tests by one
process, because galois compiles its field kernels once per process (about
20 CPU seconds), and the top-level repair vectors by another. Models are
compiled at ``-O1``, except the default and large top-level points, whose
runs are long and which are compiled at ``-O2``, and eight models whose
runs take a few seconds even without optimization (the OpenOCD model, the
keystream models of 128, 256 and 512 chains, the LBIST model of 256 chains,
the scan path models of 256 and 512 chains and the model of the testbench
memories), which are compiled at ``-O0``. The last four moved to ``-O0``
with the 2-core timing of the test command, in which their builds at
``-O1`` took 23 to 54 CPU seconds and their runs under 1.5. Each gave the
same output at both levels. The harness includes the model's class
header, which the small, mid and idle points share, so the mid and idle
models wait for the small one and take its harness objects from the cache.
Each generated file is compiled on its own, and code that runs
only at start-up, such as the insertion of the coverage points, is compiled
without optimization. In one file with the rest, a unit model with 256
chains took minutes to compile at ``-O1``. The mutant copies link the
runtime, include its precompiled headers, read the vectors and use the
cache of the checkout's build folder, so a copy recompiles only the
generated files that its one-line change touches.

CI runs ``make lint test elab coverage formal mutants`` as one make with
``-k -j$(nproc)``, so builds, test runs and mutant copies share one job
limit. Make starts
ready jobs in the order of its walk through the goals, so a long run that
becomes ready in mid-walk would wait for every build queued behind it. When
the whole suite is asked for, every other model, the second simulator and
the unit tests' vectors therefore wait for the default top-level model,
which feeds ``top-default`` and ``top-records``. The top-level repair
vectors are written while that model builds, so that ``top-default`` is
ready as soon as its model is. While they waited for the model as well, the
run of ``top-default`` started about half an hour after its model was built
in a run at ``-j4``. The proofs need no model, so at ``-j2`` they take the
second core while the default model builds on the first. ``formal`` names
the five longest proofs first (``formal-transition``, ``formal-select``,
``formal-solver``, ``formal-repair`` and ``formal-scanport``), so that none
of them starts late and runs alone at the end.

The default point holds most of the top-level tests, and one process that
ran them all took about 17 CPU-minutes, longer than any other job of the
suite. ``top-default`` therefore runs them in ``TOP_DEFAULT_SHARDS``
processes of the one model (four, ``top-default-shard-0`` to
``top-default-shard-3``), beside ``top-default-latency``, which runs four
tests again at OTP read latency 23. With ``--shard K/N`` the harness keeps
the tests K, K + N, K + 2N and so on of those it would otherwise run, in the
order of registration, so every test runs in exactly one shard. A shard
that is given no test fails. Each process names the coverage files of its
models by its process ID and a count, and takes the next count when a file
of that name is already there, so processes of one model can run at once
and a process ID that the system hands out again overwrites nothing.

A new test adds one model per configuration with ``$(call model,...)`` and
one run target per configuration that depends on ``build-<name>``, as
``dv/unit/transition/unit.mk`` does. Vectors from a script are added with
``$(call vectors,...)``. A model with long runs sets ``MODEL_OPT_<name>``. A
recipe that loops over configurations builds them one after another.

A run of ``.ci/run`` from a clean clone of the release 1.3 design, with the
wrapped core complex, the wrapper port checker in every top-level test, the
wrapper tests at every point, ``formal-wrapper`` and ``formal-wsp`` and 76
mutant rows, passed in 1,097 seconds on 8 cores (114 CPU-minutes, 6,406 s
user and 430 s system, measured with ``/usr/bin/time``), including the
installation of its Debian packages. The last job to end was the large
point's top-level run, which took about 9 minutes alone. Release 1.2 had
taken 15.8 minutes and 82.4 CPU-minutes. With the random wrapper tests, the
composed wrapper port proof and the transition proof in two tasks, a run
from a clean clone passed in 24.4 minutes on 6 cores (127.5 CPU-minutes),
and one pinned to 2 cores of the same machine passed in 70.1 minutes
(118.6 CPU-minutes), the two side by side for their first 24 minutes. The
figures below are those of the first release.

Two runs of ``.ci/run`` from a clean clone of the release design, with
coverage and the proofs, took 1,426 and 1,351 seconds on 8 otherwise idle
cores (169 and 157 CPU-minutes), so the aim of thirty minutes is met there,
and a 2-core machine needs about 80 minutes. The first run found one cover
point never hit, which was redefined before the second run, and the second
run passed. Before coverage and the proofs, two
runs took 795 and 871 seconds (88 and 92 CPU-minutes). The per-target table
below was not measured again for either.

The second simulator's run of every top-level test and the mutant copies
were the largest shares of CPU time. The table below gives the CPU time of
the targets that changed, each measured alone with ``/usr/bin/time`` at
``-j2`` (two mutant copies at a time) on the shared 8-core machine, while
other work kept the load average between 4 and 21. The mutant copies ran
with the compiler cache of a fresh build of the unit models, as in CI.

.. list-table::
   :header-rows: 1

   * - target
     - CPU seconds before
     - CPU seconds after
     - change
   * - ``top-second-sim``
     - 1,072 (183 tests, 1,358 s of wall-clock time)
     - 91 (nine tests, 106 s)
     - the tests of ``SECOND_SIM_TESTS`` on a harness compiled at ``-O1``
   * - ``mutants`` (43 copies)
     - 1,519 (load average 6 to 12)
     - 1,071 (load average 14 to 19)
     - each copy checks that the mutated module still elaborates with the
       units below it, instead of reading the whole design. Over the 43
       copies that check took 693 CPU seconds before and 30 after, measured
       one after the other.
   * - ``formal-scanport``
     - about 140 to 175 (106 to 141 for the flush task)
     - 55
     - the flush task at its own smaller size (see the scan path proofs)

Together this takes about 25 CPU-minutes from the test command (about 29 if
the mutant copies save what their check saved alone), so the two
clean-clone runs above would have taken about 128 to 149 CPU-minutes. The
whole command was not run again, so these are estimates from the targets. The
run under the second simulator was the longest single job, so the
wall-clock time falls as well. At the upper end of that range little is left
below 150 CPU-minutes for a new block. Other targets measured the same way
show where the rest goes: the 183 tests of ``--test-all`` on the default
model took 609 CPU seconds, the default model's build with an empty
compiler cache about 290, all 36 unit models with their vectors 1,381 (802
again with the vectors in place and an empty cache), the record check of
``top-records`` 60, ``formal-arbiter`` and ``formal-solver`` together 114,
``formal-keystream`` 56 and ``lint`` about 30. The builds of the top-level
models and the default point's run are therefore the next largest shares.

With the memory BIST block the build was changed again, each step measured
on its own on the shared 8-core machine:

* The simulator's own headers are precompiled once per optimization level
  (O0, O1, O2) with the runtime library, and every model includes them,
  instead of two headers precompiled by each model. Each model's pair had
  taken about 15 CPU seconds and about 160 MB of disk, which filled the disk
  of one CI machine, so a model that still precompiles its own (one with a
  runtime of its own) deletes them once it is linked.
* Every model answers the assertion-control queries of its concurrent
  assertions from a cache (``dv/sim/assert_control.cpp``). The query is an
  out-of-line call made on every evaluation of every assertion, and it took
  about 29% of a top-level run at the small point. Five top-level tests of
  the small point took 15.3 instead of 18.5 CPU seconds.
* The unit tests' fourteen vector files are written by one process
  (``dv/vectors.py``), so the field kernels of galois are compiled once.
  The files are byte for byte those of separate processes.
* The OpenOCD model, the 256- and 512-chain keystream models and the
  256-chain LBIST model are compiled at ``-O0``, because they took longer
  to compile at ``-O1`` than to run.
* The mid and idle top-level points wait for the small point's build and
  take its harness objects from the compiler cache, and the top-level
  vectors are written while the default model builds.
* A mutant log keeps the first and last megabyte of its test's output, and
  the points of a row's test run one after another and stop at the first
  failure.

The whole test command was timed recipe by recipe, each recipe line run
through make's shell under ``/usr/bin/time``, at ``-j4`` from an empty
build folder on the shared 8-core machine. The release design before the
changes above took 165.4 CPU-minutes (9,116 s user, 806 s system) and 77
minutes at a load average of 10 to 13. With the changes, but before the
assertion-control cache, it took 112.3 CPU-minutes and 37 minutes at a load
average of 3 to 9. Both runs passed every target with the same coverage
figures, and every mutant row was killed or proved equivalent in both. CPU
time grows with the load, as the proofs show, which did not change and took
456 and 408 CPU seconds. The shares of the two runs, in CPU seconds:

.. list-table::
   :header-rows: 1

   * - share
     - before
     - after
   * - C++ compiles of the checkout's models
     - 3,653
     - 2,328
   * - mutant copies
     - 2,614
     - 1,116
   * - test runs
     - 2,282
     - 2,233
   * - proofs
     - 456
     - 408
   * - vector files
     - 355
     - 134
   * - Verilator runs of the checkout's models
     - 256
     - 225
   * - second simulator, build and run
     - 150
     - 124
   * - runtime library and shared headers, coverage merge, record check,
       lint and elab
     - 142
     - 162

The models' own precompiled headers had taken 884 CPU seconds in the
checkout's builds and 433 in the mutant copies. The copies built 112 models
before and 54 after, because every row is killed by the first point of its
test. On the final RTL, with every change, the test command took 115.7
CPU-minutes (6,466 s user, 475 s system) and 60 minutes at a load average of
7 to 18, with the coverage figures of the same command on the same RTL
without the build changes, which ran beside it and was stopped during its
mutant copies. A run of ``.ci/run`` from a clean clone of the final design
on 8 cores then took 20.5 minutes and 109.2 CPU-minutes (6,145 s user, 406 s
system), passed every target and left a build folder of 1.3 GB.

Second simulator
~~~~~~~~~~~~~~~~

The second simulator builds the harness of the default point and runs the
tests named in ``SECOND_SIM_TESTS`` (``Makefile``), not all of them. These
tests together reach every concurrent assertion of ``rtl/`` that any test of
the default point reaches, the PUF session tests of ``make top-puf``
included, so each such assertion is also evaluated by the second simulator
with its antecedent true. ``mbist_tap_abort_phases`` is
named as well, because its TAP abort must land on an element end under both
simulators. An assertion counts as reached by
a test when its antecedent held in at least one cycle outside reset, and an
assertion without an implication when the test ran out of reset. The
target fails when the run fails or a named test reports no result, as the
harness passes over a name it does not know.

.. list-table::
   :header-rows: 1

   * - test
     - cycles in the first simulator
   * - ``lifecycle_advance_otp_error``
     - 3,659
   * - ``repair_abort_held_program``
     - 7,399
   * - ``entropy_repeat``
     - 13,044
   * - ``run_tap_locked``
     - 5,620
   * - ``response_overrun``
     - 8,450
   * - ``apb_protocol``
     - 4,063
   * - ``apb_run_and_abort``
     - 15,638
   * - ``compressed_returned_level3``
     - 16,473
   * - ``check_vector_in_flush``
     - 6,091
   * - ``repair_four_slots``
     - 14,824
   * - ``mbist_fail_count_saturates``
     - 45,594
   * - ``mbist_trst_at_command``
     - 27,538
   * - ``advance_meets_level7`` (two tests of this name)
     - 12,111 and 109,963
   * - ``mbist_tap_abort_phases``
     - 65,920
   * - ``puf_enroll_time``
     - 9,902
   * - ``puf_otp_errors``
     - 11,083
   * - ``puf_apb_abort_phases``
     - 41,297
   * - ``puf_tap_abort_phases``
     - 101,413
   * - ``wrapper_refused_cpu``
     - 9,711
   * - ``wrapper_chain_short``
     - 21,147
   * - ``stagger_signatures``
     - 60,497
   * - ``power_budget_refused_cpu``
     - 17,890
   * - ``power_abort_second_core``
     - 281,373
   * - ``nonce_repeat``
     - 14,557
   * - ``puf_boot_returned``
     - 2,855

``make assertion-reach`` chose them, apart from ``mbist_tap_abort_phases``
and ``apb_run_and_abort`` (which reached the scheduler's refusal assertions
first), and checks them. ``puf_enroll_time`` was added for the assertions of
the PUF controller, reader and voter, of the PUF ports of the key store,
the OTP controller and the CMAC sequencer, and of the enrollment session in
the transition sequencer. ``puf_otp_errors`` is the only test that reaches
the PUF reader's ``no_offer_after_stop_a``, through the stop after an OTP
error. ``puf_apb_abort_phases`` and ``puf_tap_abort_phases`` reach the
rules of an aborted enrollment, and the second is the only test that reaches
the reader's ``no_puf_offer_after_stop_a``. ``wrapper_refused_cpu`` and
``wrapper_chain_short`` were added for two assertions of the mode
controller that the core wrapper block brought. The first reaches
``wrapper_config_error_set_a``, through an in-field LBIST run that is
refused because one core's code is WS_BYPASS, and the second
``wrapper_alarm_a``, through an instruction read-back that fails on a WIR
chain without one wrapper. Each is the shortest of the tests that reach its
assertion, and no test reaches both. ``stagger_signatures``,
``power_budget_refused_cpu`` and ``power_abort_second_core`` were named for
the power-aware LBIST units before the target was run on them.
``nonce_repeat`` (the mode controller's ``challenge_kills_live_nonce_a``)
and ``puf_boot_returned`` (the wrapper's ``secret_never_captured_a``) were
added after the release 1.4 run below, each as the shortest test that
reaches its assertion. The target copies the checkout,
puts a cover property beside every assertion of ``rtl/`` on the assertion's
antecedent under its clock and disable condition, builds the default
top-level model of the copy and runs ``--test-all``, then the PUF session
tests of the default point, which ``--test-all`` leaves out and which it
names with ``--test``. Every test writes the counts of its own model, so
each assertion gets the list of tests that reach it. The target prints these lists and a covering subset, picked
greedily by assertions reached per cycle. It reads the cover points of
``rtl/`` (every labeled ``cover property``) from the same per-test data.
Every assertion or cover point that ``SECOND_SIM_TESTS`` misses must have
its reason in ``dv/coverage/reach_misses.txt``, where a file or label
pattern may name several cover points that other tests reach, and an
assertion or cover point that no test reaches needs its own entry. The target
prints each miss with its reason, and fails on a miss without one, on an
entry that names nothing the list misses, and on a name in the list that
neither run holds. It is not part of the test command,
because it builds and runs the default model once more. On the release
1.3 RTL it took 45 minutes of wall-clock time on the shared 8-core machine
at a load average of 8 to 13, with the first simulator's run of
``--test-all`` as the longest part (its CPU time was not measured). It must
be run again when an assertion or a top-level test is added.

On the RTL of release 1.3, 340 of the 347 concurrent assertions are
reached by 286 tests (284 names) in 14,736,274 cycles. Every assertion of
``bfs_wrapper`` (8), ``bfs_wsp_ctrl`` (7), ``bfs_transition_seq`` (21) and
``bfs_entropy_draw`` (2) is reached, and 16 of the 17 of ``bfs_mode_ctrl``.
The eighteen names of release 1.2 reached 338 of the 340, and missed the two
mode controller assertions above. The twenty names, 21 tests of 550,940
cycles, reach all 340, which the target checked on the data of its run
(``--reuse``). The target's own greedy pick would take eighteen tests of
346,495 cycles. No test of the default point reaches the other seven
assertions, so they run with effect under neither simulator at the top
level. They are the seven of release 1.2. With the three assertions of the
combined wrapper port proof in ``bfs_top`` a new run of the target counted
343 of 350 reached by the same 286 tests in 14,746,098 cycles, the twenty
names among them (``open_after_release_a`` in 168 tests, the other two in
284), and the same seven missed.

On the repaired RTL of release 1.4 ``make assertion-reach`` counted 387
concurrent assertions and 246 cover points, of which 381 assertions and 230
cover points are reached by 330 tests (328 names) in 17,406,962 cycles. The
23 names of the release reached 379 of the 381 assertions. They missed
``challenge_kills_live_nonce_a`` of the mode controller (reached by 12 other
tests) and ``secret_never_captured_a`` of the wrapper (28 other tests),
so ``nonce_repeat`` and ``puf_boot_returned`` were added. The 25 names, 26
tests of 928,222 cycles, reach all 381, and so every assertion of the
release 1.4 repairs (three in the mode controller, two in the
authenticator, one in the transition sequencer) and of the power-aware
LBIST units. The run of the target counted the assertions. The cover
points, the reasons and the list of 25 names were checked afterwards on the
data of that run (``--reuse``), without a new build. The run took 86
minutes of wall-clock time at a load average of 18 to 26. ``refusal_answered_with_error_a`` of the OTP
controller, which no test reached on the release 1.3 RTL, is reached by
``puf_tap_abort_phases``, so six assertions are left that no test reaches. The table below gives their
reasons, which the target prints from ``reach_misses.txt``.

The 25 names hit 130 of the 246 cover points. Tests outside the list hit
100 of the others, and the 54 tests that a greedy pick would add to hit them
all take about 2.66 million cycles, almost three times the list's own. A
cover point checks nothing, so these stay outside the second simulator's
run under one pattern of ``reach_misses.txt``. No test of the default point
hits the last 16. ``cp_grant_end_idle_limit`` waits for the idle limit like
``grant_ends_at_idle_limit_a``, and ``make coverage`` requires each of the
other 15 to be hit by a unit bench or another point.

.. list-table::
   :header-rows: 1

   * - assertion
     - why no top-level test reaches it
   * - ``input_hold_a`` in ``bfs_aes``
     - its antecedent is a block offered to the engine while the engine is
       not ready. The engine's input is driven by ``bfs_aes_arbiter``
       alone, and the arbiter proof of ``make formal`` proves that the
       arbiter offers a block only in a cycle in which the engine is ready,
       for any ready sequence. ``unit-aes`` reaches it.
   * - ``grant_ends_at_idle_limit_a`` in ``bfs_mode_ctrl``
     - it needs a grant that sees no TAP command for 2^24 cycles at the
       default point. In one run by hand the default model took 166
       CPU-seconds for 2^21 idle cycles after boot, so the wait alone would
       cost about 22 CPU-minutes, longer than the whole ``--test-all`` run
       of release 1.2 (about 17 CPU-minutes).
       The expiry tests of the idle point, which has a shorter limit
       (``grant_expiry_idle``, ``mbist_idle_expiry``,
       ``wrapper_grant_expiry_load``), run under the first simulator only.
   * - ``held_start_served_a`` in ``bfs_repair_ctrl``
     - the engine never starts a program while an earlier start is
       unanswered, so the controller never holds a start at the top level.
       ``unit-repair`` holds one (not measured by this target)
   * - ``one_outcome_a`` in ``bfs_scheduler``
     - its antecedent is a done and an error raised in one cycle, which
       takes a COMMAND run whose access phase falls exactly in the release
       cycle of a finishing CPU run. No top-level test aims a write at that
       cycle. ``unit-apb`` does (not measured by this target)
   * - ``puf_request_hold_a`` in ``bfs_cmac`` and ``cmac_request_held_a``
       in ``bfs_puf_ctrl``
     - their antecedent is a PUF controller request that the CMAC
       sequencer does not take at once. An enrollment's request cannot meet
       an authenticator request at the top level (interface specification,
       "Modes, owners and aborts"), and no top-level test sends a challenge
       during a boot reconstruction. ``unit-cmac`` holds such a request at
       the sequencer, and ``unit-puf`` stalls the controller's request (not
       measured by this target)

On the release 1.3 RTL ``make top-second-sim`` passed all 21 tests in 159 seconds
of wall-clock time (160 CPU seconds) with its harness already built. Every
other wrapper test of the default point and ``gate_level_wrapper`` passed
once under the second simulator as well, named by hand with ``--test``.
``wrapper_grant_expiry_load``, named with them, stops at once on the default
harness, which reports that its idle limit is too long to simulate, because
the test needs the short limit of the idle point.

On the repaired release 1.4 RTL ``make top-second-sim`` passed all 26
tests of the 25 names in 9.0 minutes of wall-clock time and 500 CPU seconds
at a load average of 18 to 24, with about 40 seconds of it spent bringing
the built harness up to date. ``power_abort_second_core`` (281,373 cycles)
takes most of the run. Run alone on the same harness, ``nonce_repeat`` and
``puf_boot_returned`` took 9.8 CPU seconds, about 2% of the run.

Counting makes the models slower. One top-level test
(``compressed_manufacturing``) took 1.44 billion instructions without
counting and 2.40 billion with it (callgrind), of which about 0.5 billion go
to inserting and writing the points of the test's own model. The default
top-level model took 218 CPU-seconds to build without counting and 234 with
it, and ``unit-auth`` 30 and 47. Coverage needs the run of every test, so
building each model twice would add a second build of every model and a
second run of every test. Every model is therefore built once, with
counting. The mutant copies count as well, so that they find the unchanged
objects of the checkout in the cache, which holds only counting objects.
Their cost without counting was not measured.

One run of the whole test command with coverage, from a clean clone with
an empty compiler cache at ``-j4`` on a shared 8-core machine, took 2,893
seconds and 152 CPU-minutes (formal proofs and 43 mutant copies included),
so a 2-core machine needs at least 76 minutes. In one run of
``make -k -j4 test coverage`` on a shared 8-core machine with a warm compiler
cache, before the cover points were added, the tests and the coverage report
took 1,204 seconds and 56 CPU-minutes. Reading and merging the 569 data
files takes about 25 seconds.

The figures below are wall-clock seconds from one run of the CI command,
before those three units were added, on a machine with 8 cores that other jobs shared, at a load average of 8 to 15
(the suite's own jobs included). The run took 491 seconds, and a second run
of the same build took 566 seconds at a load average of 4 to 14. Before the
builds were shared, the previous CI command (two makes, four jobs of two
cores for the tests, then six mutants at a time) ran the same tests and
mutants in 1,754 seconds at a load average of 4 to 22. A run before the
small top-level points moved to ``-O1`` and behind the default point took
891 seconds at a load average of 13 to 18. A build or run that shares the
cores with the rest of the suite takes longer than it would alone. Where a
target has several models, the build column gives the longest and the run
column the sum of its runs.

.. list-table::
   :header-rows: 1

   * - target
     - build
     - run
   * - top-level harness under the second simulator, in ``test``
     - 11
     - 136
   * - ``top-default``
     - 30
     - 69
   * - ``top-records``
     - shared with ``top-default``
     - 92
   * - ``top-large``
     - 110
     - 26
   * - ``top-mid``
     - 81
     - 5
   * - ``top-small``
     - 73
     - 5
   * - ``top-idle``
     - 80
     - 1
   * - ``measure-encodability``
     - 10
     - 22
   * - ``test-openocd``
     - 46
     - 1
   * - ``unit-syndrome`` (4 models, vectors 29)
     - 39
     - 1
   * - ``unit-rsdec`` (4 models, vectors 50)
     - 30
     - 1
   * - ``unit-auth``
     - 27
     - 1
   * - ``unit-transition`` (3 models)
     - 22
     - 7
   * - ``unit-core`` (3 models)
     - 20
     - 0
   * - ``unit-decomp`` (5 models)
     - 11
     - 21
   * - ``unit-scanpath`` (3 models)
     - 11
     - 1
   * - ``unit-cmac``, ``unit-aes``, ``unit-tap``, ``unit-cdc``,
       ``unit-modectrl``, ``unit-regs``
     - 7 to 11
     - 0 to 1
   * - ``lint``
     - 
     - 7
   * - ``elab``
     - 
     - 0
   * - ``mutants`` (35 copies, from 244 s on)
     - 
     - 247

In that run the longest single jobs were the run under the second simulator
and the record check of ``top-records``, whose time goes mostly to
constructing a galois decoder for every record. The second simulator now
runs only the tests of ``SECOND_SIM_TESTS``, named with ``--test``, so the
record check is the longest run left.
