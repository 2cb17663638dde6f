Design review
=============

The architecture was reviewed twice before the RTL was written, by working
concrete cases through the plan. Each finding that held is listed below with
the fix taken and the test or run that covers it. Tests named ``unit-*``,
``top-*`` and ``measure-*`` are make targets. Names in the last column
without a prefix are top-level test cases of the ``top-*`` targets.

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
     - The pending key is staged in the keystream unit at flush start and
       zeroed on abort. The sequencer provides the staging signals. The
       keystream unit is not built yet.
     - ``measure-grant-to-open``, ``abort_phases``; staging itself is listed
       in the README's known issues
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
       pattern. The keystream unit is not built yet.
     - ``top-large`` runs the divider of 6
   * - One OTP read outstanding gives 262 cycles per record against 160.
     - low
     - Up to four reads are outstanding.
     - ``unit-syndrome`` (decode time at read latency 8 and 23, RS_T 2 to 8)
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
