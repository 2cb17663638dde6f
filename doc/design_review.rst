Design review
=============

The architecture was reviewed twice before the RTL was written, by working
concrete cases through the plan. Each finding that held is listed below with
the fix taken and the test or run that covers it. The first nineteen rows
are the review's. The others were found later, in the first integration of
the top level and while the scrambler, the LBIST engine and the register
block were specified, built and tested. None of them changed the
architecture, so no separate review round was held for them. Tests named
``unit-*``, ``top-*`` and ``measure-*`` are make targets. Names in the last
column without a prefix are top-level test cases of the ``top-*`` targets.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - The tester reads CHALLENGE right after requesting it and gets the old
       nonce, because the new one has not crossed back yet, and a response
       to it counts toward the locks. A read-only scan would also issue a
       new challenge.
     - high
     - CHALLENGE has a request bit. Nonce, device ID, level, valid bit and
       serial cross in one snapshot, the TCK side clears valid at the
       request, and the tester polls for valid with a new serial.
     - ``challenge_no_gap``, ``entropy_stall``
   * - The session key reaches the keystream only at commit, so the FIFO and
       the first butterfly control are empty when scan opens.
     - medium
     - The key of a TAP-owned entry is staged in the keystream unit when
       the flush starts, and the FIFO and the first pattern's butterfly
       control fill during the flush. The staged key is cleared when the
       grant ends.
     - ``measure-grant-to-open``, ``scramble_compressed``,
       ``abort_in_entry_flush``, ``trst_in_entry_flush``,
       ``rst_in_entry_flush``, ``unit-keystream``
   * - TAP CONFIG and CPU writes share one shadow, so a grant commits the
       other side's half-written settings, and same-cycle writes have no
       winner.
     - high
     - One bank per side. A commit copies only the owner's bank and checks
       the mode again against owner, level and lifecycle.
     - ``config_interleave``, ``unit-transition``
   * - In compressed scan the block makes its own ticks, so a silent tester
       never lets the grant expire.
     - medium
     - Only TAP commands delivered to the system domain count as activity.
     - ``grant_expiry_idle`` (``top-idle``)
   * - After in-field LBIST every core flop is zero, and a core whose reset
       state is not all zero resumes in an illegal state.
     - medium
     - Integration rule: the all-zero scan state is the core's reset
       state. The sample core keeps it.
     - ``mission_compare``, ``unit-core``
   * - A failed response starts the failure write and the tester cuts power
       before it ends, so guesses are unlimited.
     - high
     - Attempts are counted, not failures: the attempt bit is programmed
       and read back before the compare, and a pass programs the pass bit.
     - ``attempt_log_cut``, ``log_full_at_boot``, ``unit-auth``
   * - ``rst_n`` alone in full scan releases the core from tester-loaded
       state, because ``quiesce_req`` drops in reset.
     - high
     - ``quiesce_req`` is asserted in reset, and boot ends with a verified
       flush before the first release.
     - ``rst_mid_shift_compressed``, ``rst_mid_shift_full``
   * - A chain stuck at 1 keeps the flush signature non-zero, so scan never
       opens, and a fold of all chains into one signature can cancel two
       faults.
     - medium
     - One check bit per chain. The plan's later fix of forcing failed
       chains to zero was replaced after the second review (below).
     - ``flush_one_stuck_chain``, ``flush_two_stuck_chains``,
       ``unit-scanpath``
   * - With no fill ticks the first shifts see too few variables, and about
       18% of cubes encode.
     - medium
     - F is at least ceil(64 / NUM_CHANNELS) + 4.
     - ``measure-encodability``
   * - A flush at the shift rate takes 4,352 cycles against the budget of
       1,224.
     - medium
     - The flush runs at the full clock rate. A bank bit selects the shift
       rate for cores that need it, and the budget is then not met.
     - ``measure-grant-to-open``, ``unit-transition``
   * - Re-authentication during a session waits for a pattern boundary
       after the grant, so grant to open is over 5,000 cycles.
     - medium
     - A challenge ends the running session before the nonce is drawn, so
       every grant starts from mission.
     - ``reauthenticate``
   * - Sixteen channels need more keystream than the engine gives, and 512
       chains need more butterfly bits than planned.
     - medium
     - The shift divider is a configuration field (6 above 12 channels),
       and the butterfly gets (NUM_CHAINS / 2) x log2(NUM_CHAINS) bits per
       pattern. A tick without keystream is withheld.
     - ``top-large`` runs the divider of 6, ``keystream_underrun``,
       ``measure-keystream-stalls``
   * - One OTP read outstanding gives 262 cycles per record against 160.
     - low
     - Up to four reads are outstanding.
     - ``unit-syndrome`` (decode time at read latency 8 and 23, RS_T 2, 3,
       4 and 8)
   * - A chain whose scan-enable path is stuck keeps a key register's value.
       The chain's own output is forced to zero, but capture moves key bits
       into a good chain, which reaches the pins.
     - high
     - Any set check bit fails the transition. The pins stay closed, the
       alarm rises and the vector is reported.
     - ``flush_one_stuck_chain``, ``flush_two_stuck_chains``
   * - A failed flush on the way to mission releases the core with flops
       that the flush could not clear.
     - high
     - A failed flush towards mission keeps the core quiesced with its
       clock enables off (``core_held``) and raises the alarm, until a
       later flush passes or ``rst_n``.
     - ``boot_stuck_chain``, ``unit-transition``, ``unit-modectrl``
   * - ``rst_n`` pulses while TCK is stopped after a RESPONSE update. The
       system half of the crossing sees the request still high and takes
       the old response again as a failure.
     - high
     - After its reset the system half acknowledges and discards a request
       until it has seen the request line low, and it discards every
       request while not ready.
     - ``unit-cdc`` (replay case), ``rst_tck_stopped``
   * - A field part with a dead CPU can never leave level 1, because only
       the CPU can advance the lifecycle.
     - medium
     - Level code 7 in a challenge, accepted only in the field state: a
       passing response programs the returned bit of the advance word.
     - ``lifecycle_advance``, ``unit-auth``
   * - A synchronized release of ``trst_n`` makes the TAP miss the first
       TCK edges after reset, so a tester that starts with TMS 0,1,0,0
       ends in the wrong state.
     - medium
     - ``trst_n`` resets the TAP controller directly. Its release is timed
       against TCK in the constraints.
     - ``unit-tap`` (TRST with TCK stopped, then Shift-DR at once)
   * - Shadow writes during the flush commit a mix of two configurations
       from the same owner.
     - medium
     - The owner's bank is locked from acceptance of the transition until
       commit or abort, and writes are refused.
     - ``config_interleave``, ``unit-transition``
   * - The phase shifter of the first specification gave chain j + 1 the
       taps of chain j moved one ring place, so chain j + 1 repeated chain j
       one tick later and no random cube encoded.
     - high
     - Each chain takes its own rotation class of tap gaps, with bases
       35 j mod 64 (interface specification, Ring generator and phase
       shifter).
     - ``measure-encodability``, ``unit-decomp``
   * - The round trip from ``scan_in`` through the registered chain ports to
       ``scan_out`` is longer than one tick of four cycles, so a tick's
       channel bits cannot reach the chains before the next unload.
     - medium
     - The chains take the channel bits one tick after the pins, in
       compressed and in full scan.
     - ``unit-scanpath``, ``compressed_manufacturing``, ``full_returned``
   * - ``quiesce_req`` fell one cycle before the core enables at the pins
       returned to mission, so the core ran one cycle with scan enable high.
     - medium
     - The request falls together with the registered enables.
     - ``quiesce_release_order``
   * - An exit or abort whose flush fails left the session's mode active,
       so the lapsed owner retried the flush without end.
     - medium
     - A held core reports mission and its owner is released.
     - ``unit-modectrl``
   * - The keystream counters restart at zero whenever a key is staged. A
       grant that opens compressed scan, moves to LBIST and back, or repairs
       a failed flush, stages the same session key again and reuses
       keystream that already left the pins.
     - high
     - One continuous stream per grant. The counters, FIFO and butterfly
       control are kept across every transition of the grant and cleared
       only when the grant ends.
     - ``apply_keeps_stream``, ``lbist_round_trip_keeps_stream``,
       ``failed_flush_keeps_stream``, ``refused_mode_then_apply``
   * - A challenge ends the grant while a pattern runs. Clearing the
       keystream at once withholds every later tick, so the pattern never
       reaches the boundary at which the session is to end.
     - high
     - The keystream is cleared only once the grant has ended and the pins
       have closed.
     - ``challenge_rekeys``, ``idle_expiry_rekeys``
   * - A passing RESPONSE and a CPU run reach the control hub in one cycle,
       and both take the test resource.
     - high
     - The TAP wins, because its attempt is already logged, and the run is
       refused with the error interrupt. An assertion checks that the
       owner is taken by one side only.
     - ``run_meets_grant``, ``abort_meets_grant``, ``unit-modectrl``
   * - A CPU run starts while a TAP nonce waits for its RESPONSE. The
       RESPONSE then passes and programs its pass bit with no grant to
       give. Refusing runs while a nonce is live instead lets a tester that
       never answers block in-field LBIST.
     - medium
     - A RESPONSE that arrives while the CPU owns the resource is refused
       with ``REFUSE_OWNED`` before any slot is programmed, and the nonce
       stays live for a RESPONSE after the run.
     - ``run_with_live_nonce``
   * - The CPU bank is locked only when the transition is accepted, several
       cycles after the run command, so a bank write right after the
       command lands or not depending on internal timing.
     - medium
     - The CPU bank is locked from the run command until the commit, or
       until the run is refused or aborted.
     - ``bank_cross_writes``, ``unit-apb``
   * - Without an unload between seeds, the first patterns of seed i + 1
       unload the last capture of seed i, so a fault seen by seed i also
       fails seed i + 1 and the signatures of a table depend on its order.
     - medium
     - Every seed ends with L shifts of zeros folded into its MISR, so each
       signature depends on its own seed and count only.
     - ``lbist_manufacturing`` (wrong signature of one seed), ``unit-lbist``
   * - The authenticator kept the session key until the next CMAC result,
       so key material stayed in flops after the grant had ended.
     - medium
     - The session key is cleared when the grant ends or its nonce is
       dropped, and the expected response after its verdict, each checked
       by an assertion.
     - ``grant_expiry_trst``, ``grant_expiry_idle``, ``challenge_rekeys``
       with the assertions of the authenticator
   * - Test-Logic-Reset entered through TMS reset the TAP but not the TCK
       half of the crossings, and after a ``trst_n`` pulse the TCK copy of
       status and nonce read zero until the system state next changed.
     - medium
     - The TCK half of each crossing is reset by ``trst_n`` or
       Test-Logic-Reset, and the system side sends the snapshot again after
       every TAP reset.
     - ``grant_expiry_tlr``, ``grant_expiry_trst``, ``tlr_in_entry_flush``,
       ``trst_alone``
   * - The entry flush read the slow-flush bit of the active configuration,
       so a session whose bank asks for the slow rate was flushed at the
       full rate, which its core may not shift correctly.
     - high
     - An entry flush runs at the rate of the bank it is about to commit.
     - ``slow_flush``, ``scheduler_slow_flush``
   * - The grant idle counter restarted at the grant, not at the RESPONSE
       that made it, so a silent tester kept the grant for the length of the
       compare and the pass program longer than the limit.
     - low
     - Idle time runs from the last delivered TAP command.
     - ``grant_expiry_idle`` (``top-idle``) counts from the RESPONSE
       update, but its margin does not tell the two timings apart
   * - With the slow-flush bit an abort in the flush cannot reach mission
       within ``MAX_CHAIN_LEN + FLUSH_VERIFY + 32`` cycles.
     - low
     - The specification gives the slow flush its own bound,
       ``(MAX_CHAIN_LEN + FLUSH_VERIFY) x SHIFT_DIV + 32`` cycles, counted
       from the delivery of the abort.
     - ``slow_flush``, ``scheduler_slow_flush``
   * - At 16 channels a stream 0 refill that waited behind a stream 1 block
       withheld a tick inside a pattern, because the stream 0 reserve did
       not follow the shift rate.
     - low
     - The reserve is ``1 + ceil(64 / T)`` blocks, at most four, where T is
       the cycles in which the ticks use up one block.
     - ``keystream_underrun`` (``top-large``), ``measure-keystream-stalls``
   * - A TAP reset between a correct RESPONSE and its verdict: the nonce
       kill waited behind the busy authenticator, so the grant was made
       first and the kill then cleared the session key before the entry
       flush staged it. The session opened scrambled under an all-zero key.
     - high
     - A verdict that arrives while a nonce kill waits, or in a cycle with
       the TAP reset asserted, makes no grant. The attempt stays logged.
     - ``trst_before_verdict``, assertion ``grant_ends_on_tap_reset_a``
   * - A challenge during the entry transition of a grant ended the grant
       without an abort. The keystream cleared with the grant, the session
       opened without it, its first tick never came and the exit waited
       for a pattern boundary, so no nonce was ever drawn.
     - medium
     - A challenge that ends a TAP grant while its transition is requested
       or running aborts that transition, so the pins never open. An open
       session still ends at its pattern boundary.
     - ``challenge_in_entry_flush``
   * - A passing verdict that reached the mode controller in the cycle of a
       lifecycle change, of a one-cycle TAP reset level, or after the idle
       limit made a grant that no expiry ended, because expiry only ends a
       grant that is already live.
     - medium
     - No grant is made while a cause of expiry is present, and the nonce is
       killed so that the authenticator drops the session key.
     - ``formal-modectrl``, ``unit-modectrl`` (a pass in the cycle of a
       lifecycle change makes no grant)
   * - A lifecycle change between a passing RESPONSE and its grant, or
       before the RESPONSE to a nonce drawn under the old lifecycle, still
       granted the nonce's level.
     - low
     - A lifecycle change kills the live nonce, so the RESPONSE fails or its
       verdict makes no grant.
     - ``advance_kills_nonce``, ``advance_meets_grant``,
       ``advance_to_returned``
   * - A RESPONSE while the TAP is locked or the attempt log is full: the
       specification counted every RESPONSE as an attempt, which a full log
       cannot record and a locked TAP must not take.
     - low
     - The RESPONSE is refused with ``REFUSE_LOCKED`` or ``REFUSE_LOG_FULL``
       and uses no slot.
     - ``response_while_refusing``
   * - Four RESPONSEs sent behind a stalled nonce draw: the intake holds one
       command, so a command that arrives while it waits was not specified.
     - low
     - Three are taken in order and the fourth is discarded with
       ``REFUSE_BUSY``, as the specification now states.
     - ``responses_behind_nonce_draw``

Memory BIST and repair
----------------------

The memory BIST plan was reviewed once more before its RTL was written,
against the requirements and the released design. The first five rows below
are that review's. The others were found while the block was specified and
its units were built and tested, and the last rows in a review of the
release 1.1 RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - Repair slots placed after the key records at a 16-word spacing start
       at 0x30, so a CPU run with programming writes its record over the
       attempt log (counted as lifetime failures), the advance word
       (lifecycle up to returned, full scan open) and the lock word.
     - high (security)
     - Four slots at fixed bases 0x40 to 0x7F. The OTP controller issues
       programs of the repair controller only inside that window, and
       programs of every other client only outside it, as assertions and a
       formal property.
     - ``repair_hard_tap`` (every word outside 0x40 to 0x7F unchanged),
       ``formal-otp``, ``unit-repair``
   * - Programming reads the repair chain by rotating it, so an abort after
       40 of 128 shifts leaves every live repair register holding its
       neighbour's bits, and finishing the rotation misses the abort bound at
       8 memories.
     - high
     - Each collar has a chain stage separate from its live register
       (capture, shift, update). Programming never updates, so an abort in
       mid-shift changes no live register.
     - ``repair_abort_chain_shift``, ``unit-repair``, ``unit-collar``
   * - Collars beside the memories are scan-inserted with the core, so the
       boot flush and every later flush shift zeros into the repair
       registers, and the part runs unrepaired while it reports repaired.
     - high
     - Integration rule: repair register, chain stage, analysis table and
       test select are off the core's scan chains and reset only by
       ``rst_n``. The testbench's collars sit outside the sample core.
     - ``repair_kept_across_sessions`` (flush, LBIST and compressed scan
       after a committed repair)
   * - A soft repair that was verified but whose programming was aborted, or
       not asked for, can never be programmed later, because the next
       analysis passes behind the repair and nothing commits.
     - medium
     - A dirty flag is set by every commit and cleared by a seal. A session
       with the program bit programs whenever it is set, and otherwise ends
       with status nothing to program.
     - ``repair_dirty_after_abort``, ``repair_dirty_without_program``,
       ``repair_nothing_to_program``
   * - Row 7 stuck, spare 0 bad and spare 1 good: analysis picks spare 0, the
       verify fails and the memory is unrepairable on every retry. A
       committed spare that fails later also makes the memory unrepairable
       with a spare still free.
     - medium
     - Spare states free, new, committed and retired. A failing spare is
       retired and its row takes another spare, for up to
       ``SPARE_ROWS + 1`` rounds of analysis, apply and verify.
     - ``repair_spare_retired``, ``repair_committed_spare_fails``,
       ``repair_both_spares_bad``, ``unit-mbist``
   * - The engine raised ``done`` as soon as the last repair step left, so the
       transition could start the exit while a final revert was still on its
       way to a collar behind the bus stages.
     - medium
     - ``done`` and the program request wait ``mbist_settle_latency``
       cycles after the last step.
     - ``unit-mbist`` (stop during a verify run, real collars behind two
       stages)
   * - A step that meets the analysis table updates of reads still in the
       collar's lookup and allocate stages would apply them to the table that
       the step replaces.
     - low
     - A step discards the updates still in flight, and the engine waits for
       the status to settle before every step, so no update of a session is
       lost.
     - ``unit-collar`` (cover point of a step meeting an update in flight)
   * - A miscorrected boot record can hold two replacing entries of one
       memory on one row, which the collar forbids.
     - low
     - The boot load clears the valid bit of the higher spare of such a pair.
     - ``unit-repair``
   * - An abort after the seal's program was accepted cannot withdraw it, so
       the slot can end sealed while the status reads aborted.
     - low
     - The status stays aborted and the dirty flag stays set, so the next
       session with the program bit uses another slot. The key store
       follows the program reports, so the slot state is what a boot reads.
     - ``unit-repair`` (aborts at seven points of the word programs)
   * - The last test select of a run is still on ``mbist_cmd`` in the cycle
       after the run ends, because the engine decides each select a cycle
       before it leaves its register, so a select can be high while the
       sequencer's run is already low.
     - low
     - None in the RTL: the core is still quiesced and held in that cycle.
       The specification states the cycle, and the proof of the select
       rule looks one cycle back.
     - ``formal-select``, assertion ``select_in_mbist_a``
   * - A memory that has left the repair loop still receives the reads of
       later analysis and verify runs, whose fails would change its analysis
       table.
     - low
     - The test selects and the address range stay those of the memory
       mask for the whole run, the engine ignores the returns of memories
       outside the loop, and the next load discards their table changes.
     - ``mbist_repair``, ``unit-mbist``
   * - With an OTP macro that takes more than about 3,500 cycles to program
       a word, a session aborted in its program still waits for its OTP
       responses when the next session asks for a program. The repair
       controller ignores that start, and the done that ends the drain
       reaches the new session, which reports done with program status
       aborted and leaves the record unprogrammed and the flag dirty.
     - high
     - The engine asks for a program only once the done of its previous
       start has arrived, whichever session issued it. The repair
       controller answers every start with one done, in order, and holds a
       start that meets a drain until the drain's done.
     - ``unit-repair`` (program start while an aborted program drains,
       abort of a start that waits for a drain), ``unit-mbist`` (program
       start waits for the done of a stopped session),
       ``repair_program_after_drain``, ``formal-repair``
   * - The OTP controller reports a program to the slot states only when its
       response carries no error. A macro that sets some bits of a record
       word before it reports the error leaves a slot that still shows
       blank, so the next program in the same power cycle takes it again
       and, with another record, fails its read-back with a mismatch.
     - medium
     - A program that returns an error is reported apart, and the key store
       makes its slot torn whatever its data and never seals it by it. The
       copies of the attempt log, the advance word and the lock word still
       take only programs without an error.
     - ``unit-syndrome``, ``repair_program_error``, ``formal-otp``
   * - With ``MBIST_BUS_STAGES`` = 0 no constraint covers the command from
       the command register of ``bfs_top`` through the route and the
       collar's range compare and multiplexer to the memory's setup, nor the
       fail back to the engine: the collar's constraints assumed a command
       from a stage beside it at 400 ps, while ``bfs_top`` gave its outputs
       60% of the period.
     - medium
     - The integration rules split each bus cycle at the block ports: a
       signal leaves its block within 600 ps, crosses at most 200 ps of
       wire and arrives by 800 ps, so without stages every collar sits
       beside ``bfs_top``. Both constraint files take that split.
     - ``synth``, ``synth-collar``
   * - The specification did not say how the release of ``rst_n`` reaches
       the collars. Their constraints assumed a release synchronized to
       ``clk``, which ``bfs_top`` does not export, and the testbench wires
       the raw reset.
     - low
     - None in the RTL: the command is zero through the release
       synchronizer of ``bfs_top``, so a collar flop released an edge early
       or late ends in the same state. The integration rules state the skew
       bound that the integrator must meet instead, and the collar's
       constraints time no recovery or removal from ``rst_n``.
     - ``synth-collar``
   * - The march sequencer read the programmed element table inside
       functions called from continuous assignments, not through an
       argument, so an event-driven simulator could keep a stale element
       description, and its operation read could index past the end of the
       element's operations.
     - medium
     - The plans take the table as an argument, and the operation read
       indexes a table of eight entries, one for each value of the operation
       counter. An equivalence proof of the two versions passed.
     - ``unit-mbist``, ``formal-march``, ``make elab`` (no warning)
   * - No time was given for the error interrupt of a CPU run refused at its
       request, and the tests read it 50 cycles after the COMMAND write.
     - low
     - The specification bounds it at 3 ``clk`` cycles after the access
       phase of the write. The RTL already met the bound.
     - ``unit-apb``, ``run_refusals``, ``run_meets_grant``,
       ``apb_run_and_abort``, assertion ``refused_run_error_bound_a``
   * - A CPU run refused at its request gave software no reason, so a run
       refused for a waiting transition or a busy authenticator could only
       be retried blindly.
     - medium
     - RESULT bits 10:8 (``run_refusal``) keep the reason of the last
       refused run, written with the error bit and cleared when a run is
       accepted. The register header carries the field.
     - ``unit-apb``, ``unit-regs``, ``run_refusals``, ``run_meets_grant``,
       ``apb_run_and_abort``, assertion ``refusal_kept_a``
   * - A COMMAND run whose access phase falls in the release cycle of a
       finishing CPU run raised the done and the error bit together, which
       the scheduler's assertion ``one_outcome_a`` did not allow.
     - low
     - None in the RTL: the finished run reports done and the command is
       refused as busy, as the specification now states. The assertion
       allows both together only for such a refusal.
     - ``unit-apb`` (run command in the release cycle of a finishing run)
   * - A code review of release 1.1: the main Makefile named the second
       simulator's tool in a target name, although everything that names a
       team tool stands in its own folder.
     - low
     - The target is ``top-second-sim``, with the tool's own rule in the
       tools make include.
     - ``top-second-sim``
   * - The same review: the memory BIST units carried literal widths for the
       background mask, the element count and index, the operation index,
       the address-bit count, the repair round and the repair chain entry.
     - low
     - Each width is named in the package and used by the units. An
       equivalence proof of the engine, the repair controller and the slot
       reader against the earlier RTL passed.
     - ``unit-mbist``, ``unit-repair``, ``unit-syndrome``, ``make elab``
   * - The same review: the default point's ``--test-all`` run, one process
       of about 17 CPU-minutes, set the floor of the suite time on 8 cores,
       and the PUF tests would lengthen it.
     - medium
     - The harness runs a share of its tests (``--shard K/N``), the default
       point runs in four shards and the latency-23 run in a job of its
       own, and the PUF session tests run in ``top-puf``.
     - ``top-default``, the suite time in the README

PUF device key
--------------

The PUF plan was reviewed before its RTL was written, against the
requirements, the plan and the released specification's boot, OTP,
transition and mode rules. The first five rows below are that review's, and
the next row collects its lesser points. The others were found while the
block was specified, integrated and tested.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - The key port was to drop at the start of a transition and return
       only after an exit flush. A CPU run refused by a quiesce timeout, an
       abort before the acknowledge or a refused commit returns to mission
       without a flush, so the key stayed off until the next session or
       ``rst_n``, and a consumer that needs the key to reach quiesce never
       could.
     - high
     - ``device_key_valid_o`` is a level: key loaded, lifecycle not
       returned, mode mission or locked, no transition and ``quiesce_req``
       low. It drops in the first cycle of every transition and returns on
       every return to mission.
     - ``puf_key_sessions``, ``puf_key_no_flush``, ``puf_key_returned``,
       ``puf_key_core_held``, the harness's per-cycle key port check,
       ``unit-modectrl``, ``formal-modectrl``, ``formal-puf``
   * - The budgets assumed one OTP word a cycle, while four reads
       outstanding at latency 8 give 0.5. Reconstruction reads take about
       230 cycles, and scanning both slots at boot would add about 500
       more, past the default boot flush, and much more at latency 23.
     - medium
     - Boot reads only the two seal words and reconstructs the sealed
       slot. Enrollment scans the slots itself. The boot bound of 1,000
       cycles is at latency 8, and the later release of ``quiesce_req`` at
       latency 23 and at a short flush is stated.
     - ``puf_boot_time``, ``measure-puf-times``
   * - An SRAM PUF latches at power-up, so a pre-seal reconstruction in the
       same power cycle sees no noise and never fails, and a die at a 20%
       error rate is sealed and can never enroll again.
     - medium
     - The PUF macro evaluates its cells at every read, and the model flips
       each bit of each read. The pre-seal check also demands a margin of
       at most ``floor(RS_T / 2)`` corrected bytes.
     - ``puf_unstable``, ``unit-puf``
   * - An abort or an OTP error lands after the seal program of slot 0 was
       issued. The controller still thinks slot 0 torn, a retry seals slot
       1 with a new secret, and the next boot sees two sealed slots with
       different keys. A fallback would change the device key silently.
     - medium
     - Slot states follow every issued program. After a seal program is
       issued, enrollment is refused with status seal issued until
       ``rst_n``. Two sealed slots at boot are a failed reconstruction with
       the alarm, never a fallback.
     - ``puf_seal_window``, ``puf_two_sealed``, ``puf_boot_two_sealed``,
       ``unit-puf``
   * - A key check value V = CMAC(K0, 0x02 || label || s) under the public
       K0 can be inverted in its last block, so it reveals up to 128 bits
       of s, all of the margin that the entropy accounting leaves for K.
     - medium
     - V = AES_K(0^128), a function of K only.
     - ``puf_key_check_value``, ``puf_check_mismatch``, ``unit-cmac``
   * - Lesser points of the same review: the pad bytes of W words, R 11
       fitting only up to RS_T 6, the PUF slots aliasing the attempt log,
       advance and lock words in eight address bits, the clear list, and
       the rule that programs are judged at acceptance.
     - low
     - W = ceil((32 + 2T) / 4) with the pad bytes dropped as for a key
       record. Elaboration refuses ``R x W + 4`` above 127. Every OTP
       address compare uses nine bits. The encoder's parity register and
       the entropy capture join the clear list. The OTP controller judges
       the PUF client's window and programs at acceptance.
     - ``unit-puf`` (RS_T 3, R 5), ``puf_boot_corrections`` at the mid
       point, ``unit-syndrome`` (programs at 0x138 and other aliases),
       ``formal-otp``, ``unit-encoder``, assertion
       ``secrets_zero_when_idle_a``
   * - The authenticator checked that the entropy source holds a word until
       the authenticator takes it. Once the PUF controller draws from the
       same port, the words it takes change under that check.
     - low
     - None in the design: the check moves to the block's port, where it
       states the source's rule for either drawer.
     - ``puf_enroll_cpu``, ``puf_entropy``, assertion
       ``entropy_port_hold_a``
   * - The CMAC sequencer read the second half of the secret when the
       first cipher block returned, while the PUF controller clears its
       secret in the cycle of an abort, so an abort during the device key
       broke the sequencer's hold rule.
     - low
     - The sequencer takes the secret's middle block with the request, in
       the register that otherwise holds the first block, because the
       device key's first block is a constant.
     - ``unit-cmac``, ``puf_apb_abort_phases``
   * - The PUF controller held a whole CMAC request of which only the
       message kind is used, so synthesis found about 200 constant register
       bits.
     - low
     - The controller holds the message kind only.
     - ``synth``

Core wrappers for hierarchical test
-----------------------------------

The plan of the core wrappers was reviewed before their RTL was written,
against the requirements and the whole plan, with the wrapper section and
its seams to the released design as the target. The rows below are its
findings, followed by those found while the block was built and tested.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - The TAP bank holds WS_BYPASS for one core. The flush passes, the
       codes are loaded, the override falls and that core runs
       functionally with live secret inputs while the commit check, which
       runs later, refuses. A bank write between the load and the commit
       could also make the committed codes differ from the loaded ones.
     - high
     - The bank is locked at the start of the transition and its codes are
       checked before the load. The load shifts the locked codes, the
       commit copies exactly the locked bank, the override falls only after
       the commit check passes, and a refused commit resets and checks the
       WIRs under the override.
     - ``wrapper_refused_bypass``, ``wrapper_refused_reserved``,
       ``wrapper_bank_write_in_load``, ``unit-transition``
   * - A memory collar inside a wrapped core has its command bus and repair
       chain on boundary cells, so the boot repair never reaches the collar
       and scan data toggles its test select in a session.
     - high
     - Integration rule: a collar's command bus, fail return and repair
       chain are never wrapped, like quiesce, the enables, the override and
       the wrapper port.
     - ``wrapper_repair_intact``
   * - The plan named a CPU subsystem as a wrapped core, so in-field LBIST
       would flush the secure CPU that started it.
     - high
     - The secure CPU that masters APB and its bus stay outside every
       wrapper and off the chains, and every session flushes every wrapped
       core.
     - ``wrapper_infield_lbist``
   * - A failed flush inside a session released the core with the session's
       codes in the WIRs, and a wrapper with a broken reset net stayed in a
       test instruction after every session without a status.
     - medium
     - The override stays high while the core is held. Every flush starts
       with ``wsp_wrstn`` low and checks that the WIRs read WS_BYPASS, and a
       failed check is handled as a failed flush with the alarm. The boot
       flush does the same.
     - ``wrapper_failed_flush_in_session``, ``wrapper_reset_stuck``,
       ``unit-transition``
   * - Lesser points of the same review: the override resets high, NUM_CORES
       is swept at 1, 2, 4 and 8 so the chains split into multiples of 4,
       the read-back reports mismatching bit groups, and the WIR chain and
       the strobes close timing at the full clock.
     - low
     - Taken as stated. The read-back groups localize a stuck update or
       capture stage but not a break in the shift path.
     - ``wrapper_rst_mid_load``, ``wrapper_update_stuck``,
       ``wrapper_so_stuck``, ``wrapper_chain_short``, ``unit-wsp`` at 1, 2,
       4 and 8 cores, ``synth-wrapper``
   * - The wrapper port controller cleared its release permit when an
       isolate came in the cycle before a passed response, and it honoured a
       release that came with an abort in one cycle, against its own
       assertion.
     - low
     - The permit is cleared first and then set by the response, and an
       abort in the cycle of a release keeps the override high.
     - ``unit-wsp``
   * - With every output cell capturing its core output, a WP_EXTEST
       launch pulse loaded the output cells with the idle core's outputs,
       and the capture pulse then made the input cells of the next core
       take those instead of the shifted values. An interconnect wire stuck
       at 0 and a wired-AND bridge between two wires were never seen.
     - medium
     - In WP_EXTEST the output cells hold at a capture, so the shifted
       values drive the interconnect through both pulses and the input
       cells capture them.
     - ``wrapper_link_stuck_zero``, ``wrapper_link_bridge``,
       ``wrapper_link_stuck``, ``unit-wrapper``

Power-aware staggering of LBIST across cores
--------------------------------------------

The code review of release 1.3 found one fault in the core wrappers that
this block depends on (the first row). The plan of the block was then
reviewed against the requirements and the whole plan, with the staggering
section and its seams to the released design as the target, on the example
of 4 cores at SHIFT_DIV 4, MAX_CHAIN_LEN 1,024, FLUSH_VERIFY 64, every
weight 50 and a budget of 60. The other rows are that review's findings,
followed by those found while the block was built and tested.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - In WP_INTEST and under the override the input cells captured their
       terminals at the launch and capture pulses, and the unload shifted
       them into the MISR. Core 0's terminals come from logic outside every
       wrapper, so an in-field run's signature depended on what that logic
       drove, and signatures written before the run failed. The
       testbench's LBIST checker read the live terminals at each capture,
       which hid the fault.
     - high
     - Input cells hold at a capture in WP_INTEST and under the override
       and capture only in WP_EXTEST. The checker and the model no longer
       read terminals.
     - ``stagger_infield_live_terminals``, ``unit-wrapper``, mutant row of
       the reverted capture
   * - A stagger-off bank with one core per seed: each seed's peak is 50 and
       passes, the flush's peak of 200 refuses the commit, but the entry
       flush has already clocked every core on every edge at the full rate.
     - medium
     - A flush is staggered when its bank has the stagger bit or a budget
       below the total weight, so the refused bank's entry flush ran
       staggered.
     - ``power_budget_refused_tap``, ``power_budget_refused_cpu``, the power
       monitor
   * - The first staggered CPU run after ``rst_n`` is aborted in its entry
       flush or at its commit. The active configuration still holds reset
       values, so the abort flush would run at the full rate on every core
       (200 per edge).
     - medium
     - A flush keeps its stagger decision and slots until mission, and an
       abort flush is staggered when the last flush before it was, or when
       the active configuration asks. The abort bound uses the staggered
       flush. The boot flush lies outside the budget, and the
       specification says so.
     - ``power_abort_first_run``, ``measure-stagger-abort-latency``
   * - ``chain_in`` is a flop fed from the registered PRPG outputs. Had the
       PRPG stepped after the last core's edge, ``chain_in`` would change
       two cycles later and the first cores would take the previous tick's
       bits, so signatures would differ with stagger on and off.
     - medium
     - The PRPG keeps its step at the tick's first edge, ``chain_in`` holds
       the tick's bits through its last shift edge, and the fold takes
       ``chain_out`` at the tick's first edge, before any core shifts.
     - ``stagger_signatures`` at 4 and 8 cores and SHIFT_DIV 4 and 6,
       ``unit-scanpath``, ``formal-stagger``
   * - A core in WP_EXTEST was accepted in an in-field LBIST run. Its input
       cells capture terminals from unwrapped logic carrying mission
       traffic, so the signature depends on that traffic.
     - medium
     - The code check of the locked bank refuses WP_EXTEST in an LBIST
       session with ``wrapper_config_error``. Interconnect test runs in
       compressed or full scan.
     - ``stagger_extest_refused`` for the TAP and the CPU
   * - A TAP compressed-scan bank with the stagger bit gets a slow entry
       flush, about 4,400 cycles from grant to open against 1,224.
     - low
     - The stagger bit takes the slow-flush bit's exception to grant to
       open, and the target holds at the banks' reset values.
     - ``measure-grant-to-open`` (unchanged),
       ``measure-stagger-grant-to-open``, ``power_grant_to_open``
   * - Lesser points of the same review: the 64-bit STATUS register has no
       free bit, and a fixed edge per core (``k mod SHIFT_DIV``) cannot pair
       heavy cores with light ones at 8 cores.
     - low
     - ``lbist_fail_cores`` and ``lbist_budget_error`` are in the read-only
       configuration word 0xC6 and in RESULT. Each bank has an edge slot
       per core, reset to ``k mod SHIFT_DIV``.
     - ``stagger_register_words``, ``stagger_diagnosis``, ``unit-regs``,
       ``unit-apb``
   * - With stagger, the plan let the capture phase follow the last tick's
       first edge, as without it. ``core_scan_enable`` would then fall before
       the cores on later edges had shifted, so they would capture instead.
     - medium
     - The last tick of a staggered pattern, and of an unload, keeps all its
       ``SHIFT_DIV`` cycles, so the capture phase starts in cycle
       ``c + SHIFT_DIV``. The specification says so.
     - ``unit-scanpath``, ``power_pattern_time``, ``formal-stagger``
   * - The specification did not say whether a budget refusal comes before
       the instruction load, as the WP_EXTEST refusal does, or at the commit
       check, as a bad seed table does. The first tests expected the former.
     - low
     - A budget refusal is handled at the commit check after the load, like
       a bad seed table, and the specification says so.
     - ``stagger_budget_tap_one_seed``, ``stagger_budget_cpu_one_seed``
   * - The top's rule that no pattern clock runs under the override counted
       the delayed per-core enables of a staggered flush as pattern clocks,
       and the composed wrapper port proof failed on it.
     - low
     - The pattern-clock term leaves out the cycles of a staggered flush, in
       the top's assertion and in the proof.
     - ``formal-wspopen``
   * - Synthesis of the release 1.4 design missed the ``clk`` period by
       29.2 ps on two paths of the PUF units that the larger design had
       moved: the entropy draw's failure through the clear of the voter's
       counters, and the seal's ones count behind the OTP ring's read
       pointer.
     - medium
     - A draw failure leaves the voter, which is idle through a draw, alone
       (an assertion checks that it is idle), and the seal's ones are
       counted as the response arrives into the ring. Synthesis meets the
       period by 41.2 ps and layout by 76.6 ps.
     - ``synth``, ``pnr``, ``unit-puf``, ``top-puf``
   * - STATUS ``refusal`` was cleared by a later accepted challenge in the
       design and kept in the model, and the specification said neither.
     - low
     - The specification now says that a refused TAP request writes it and
       only an accepted challenge or ``rst_n`` clears it, as the design
       did, and the model follows.
     - ``refusal_until_challenge``
   * - A CHALLENGE for a level that the lifecycle does not allow, while the
       CPU owns the resource, was refused with ``REFUSE_OWNED`` by the design
       and ``REFUSE_NOT_ALLOWED`` by the model, and the specification gave
       no order between the reasons.
     - low
     - The specification orders the reasons (locked, owned, level, log
       full) as the design does, and the model follows.
     - ``run_refusals`` (an advance challenge during a CPU run in
       manufacturing)
   * - At the large point the TAP aborts of ``lbist_abort_phases`` aimed at
       the launch pulses kept landing in the dead cycles before the first
       pulse after one late landing had set the aim, because such a landing
       did not count for the aim. The release 1.4 timing changed the
       random stream enough to show it, and the test ran out of tries.
     - low
     - A stop in the dead cycles before the first pulse now sets the aim as
       a cut capture phase does.
     - ``lbist_abort_phases`` at the large point

Repairs of release 1.4
----------------------

The cases below were run at the top level of the default configuration
after release 1.4 had shipped, each with input that the interface
specification allows, and were mended in the RTL and the constraints.

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - A CHALLENGE refused for its level (or because a CPU run owned the
       resource) left the live nonce live and pushed it again with valid 1,
       so a RESPONSE to the old nonce still granted.
     - high
     - A challenge that the system side takes while a nonce is live queues
       a kill whatever its refusal, and the snapshot shows the nonce
       invalid while the kill is on its way.
     - ``refused_level_kills_nonce``, ``owned_challenge_kills_nonce``,
       ``unit-modectrl``, ``formal-modectrl``
   * - A RESPONSE taken while the CMACs of a new nonce were still computed
       (an entropy stall, a fast OTP) was compared against an empty
       expected value and failed whatever its tag, counting one failure.
     - medium
     - After the attempt bit is read back, the RESPONSE waits until the
       expected response and the session key of its nonce are back, and
       only then runs the fixed 8-cycle compare.
     - ``early_response``, ``early_response_wrong_tag``, ``unit-auth``
   * - An entropy source that repeated an earlier nonce's words, other than
       the previous nonce's, got that nonce issued again, so a recorded tag
       was granted a second time.
     - high
     - The nonce holds two entropy words, the attempt slot that its
       RESPONSE takes and its number since ``rst_n``. No nonce repeats
       between resets, and one that a RESPONSE was compared against never
       repeats, because its slot is spent in OTP.
     - ``nonce_entropy_repeat``, ``nonce_replay_after_rst``, ``unit-auth``
   * - A quiesce limit below the core's acknowledge time, once committed,
       timed out every later transition from mission, because the wait was
       counted against the active configuration, which only a commit
       changes. Only ``rst_n`` recovered.
     - medium
     - The wait is counted against the limit of the bank that asks for the
       transition, taken when the transition starts.
     - ``quiesce_limit_zero_committed``, ``quiesce_limit_short_committed``,
       ``quiesce_limit_own_bank``, ``unit-transition``
   * - A seed table refused at the commit, followed by a failed WIR check
       before mission, left ``lbist_config_error`` clear, because the
       refusal was read from the final result of the transition.
     - low
     - The sequencer reports the table refusal on its own beside the
       result, and the LBIST and memory BIST status follow it.
     - ``refused_table_wir_check``, ``refused_budget_wir_check``,
       ``refused_mbist_wir_check``
   * - A CPU run whose quiesce limit expired before the budget check of its
       locked bank ended unlocked the bank, which switched the checks to the
       TAP bank's seed count in mid-run, and the check's bound assertion
       failed. Its result was discarded, so only simulation saw it.
     - low
     - The table and budget checks keep the bank of the last lock.
     - ``quiesce_limit_own_bank``, ``quiesce_limit_short_committed``
   * - Two run commands in back-to-back APB accesses while the TAP owned
       the resource made ``refused_run_error_bound_a`` fail, although the
       ports showed what the specification asks (reason 6).
     - low
     - The assertion accepts reason 6 when a run command follows in the
       next access. The logic was right.
     - ``run_pair_tap_session``, ``run_pair_tap_grant``,
       ``run_pair_cpu_run``, ``run_triple_tap_session``
   * - With the input slews of the constraints, synthesis of the repaired
       RTL missed the ``clk`` period by 67.9 ps from ``entropy_data``
       through the draw's repetition test and the enrollment's finish into
       the PUF controller's wide clears.
     - medium
     - A draw failure is registered and ends the enrollment a cycle later,
       and the draw asks for no word in that cycle. Synthesis meets the
       period by 26.1 ps.
     - ``synth``, ``unit-puf``, ``top-puf``
   * - At the mid point the random wrapper test ``wrapper_random_returned``
       aimed a TAP abort into the instruction load, but with the two-word
       nonce the random stream placed its arrival after the commit, so the
       session opened and cleared ``wrapper_config_error`` while the model
       kept it.
     - low
     - The test clears the model's flag when the override falls into the
       session, which the port checker sees. The design was right.
     - ``wrapper_random_returned`` at the mid point
   * - The constraints set no output load and no input slew, so every
       output was timed unloaded and every input with an ideal edge.
     - medium
     - Every output takes the load of the wire that the integration rules
       allow plus a flop pin, and every input but the clocks a buffer's
       slew at each corner. The block, the core wrapper and the memory
       collar are laid out with them at both corners.
     - ``pnr``
   * - ``trst_n`` while the authenticator drew the nonce of an accepted
       challenge from a stalled source left the draw running. When the
       source resumed, a word was taken with no challenge pending and the
       nonce was issued with the next serial, then killed once the
       authenticator was idle again, so the CHALLENGE captures showed
       valid 0 with serial 2 where the model kept serial 1. A second
       challenge accepted during the draw did the same, and its nonce came
       with serial 3 from other words than the model's. No capture showed
       the nonce valid and no RESPONSE was granted, because the snapshot
       hides a nonce while its kill is queued.
     - low
     - The kill queued by a TAP reset, an accepted challenge or a lifecycle
       change waited for the authenticator to become idle. The
       authenticator now also takes a kill in its draw state, which ends
       the draw without a nonce, and the number does not count.
     - ``trst_during_draw``, ``challenge_during_draw``, ``unit-auth``
   * - A RESPONSE sent while the authenticator drew a nonce from a stalled
       source waited in the mode controller's request register, followed by
       ``trst_n`` or a lifecycle advance. When the source resumed, a word
       was taken with no challenge pending, CHALLENGE showed serial 2 with
       valid 0, and the RESPONSE, carrying the tag of the nonce that the
       held words made, passed. Its slot got the pass bit and
       ``power_fails`` stayed 0. No grant was made.
     - medium
     - The kill queued by the reset or the change waited behind the
       RESPONSE, which the authenticator does not take in its draw state.
       The mode controller now shows its queued kill to the authenticator
       on a registered port, which ends the draw as an accepted kill does.
       The RESPONSE is then taken and fails against no nonce, and the KILL
       request that follows kills nothing. A challenge enters the request
       register only after its own kill, so no queued kill ends the draw
       of a later challenge.
     - ``trst_with_waiting_response``, ``advance_with_waiting_response``,
       ``unit-auth``
