Design review
=============

The plan was reviewed twice before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. The table keeps each finding, the fix, and the test or run
that covers it, with what that run showed on the design as it stands. The
README's known issues list what is still open.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A hard write-back undoes an earlier correction. C4 corrects a
       position in tile (8, 16) in the tick in which R5 reads row group 8.
       R5 then writes the whole tile back and restores the error, even with
       stage 5 disabled.
     - High
     - Hard stages write only the positions they correct, with per-position
       enables. The value written is the complement of the bit the stage
       read. Failed, disabled and bypassed codewords write nothing.
     - ``top_finding1_stage5_on`` and ``top_finding1_stage5_off`` pass
       bit-exact; every ``hiho_*`` unit test checks that only the model's
       positions are written
   * - 2
     - R4's hard plane takes two writes per tick, the copy of group t and
       the corrections of group t - L_HARD, which breaks a one-write-per-bank
       budget.
     - High
     - The plane has a second write port. The two writes never fall in one
       tile. Stated in ``doc/window.rst``.
     - Proofs ``window_plane`` and ``window_hard`` (``make formal``) and
       the slice's own assertions in every top-level test
   * - 3
     - Lane gating keyed to the block's tp freezes the previous pair's
       groups still inside the lanes when tp drops.
     - High
     - Each lane register stage is enabled by the tp carried with the group
       it holds, and the selector masks lanes by that tp.
     - ``bch_array`` (tp 93, 1, 93 on back-to-back groups at 93 lanes),
       ``soft_lanes16`` and ``soft_lanes93``, ``top_tp_step`` and
       ``top_tp_every_block`` at TP_LANES = 4 pass; the full-size top-level
       run was not made
   * - 4
     - Store-and-forward with holds at slot boundaries gives a latency that
       varies with the gap pattern at 800 Gb/s.
     - High
     - Cut-through, valid-driven pipeline. The latency is fixed in taken
       input cycles (205 cycles at full rate), and FLUSH_BLOCKS is stated.
     - ``top_full_rate`` measures 218 cycles in every profile;
       ``top_random_gaps`` measures 214 ticks under 35% random gaps
   * - 5
     - A late write-back lands in storage that has passed to a newer block.
     - High
     - Every write carries its block's tag, and storage holding another
       block drops it.
     - The slices' ownership assertion runs in every top-level test, all
       bit-exact at L_SOFT = 22
   * - 6
     - L_SOFT = 16 is not reachable at 480 MHz, and freshness then drops.
     - High
     - L_SOFT is set from a per-step depth table (24 ticks). The correction
       targets are measured in the model at that value, with a sweep of
       L_SOFT and e_s.
     - ``make correction``: the sweep moved the design from L_SOFT 24, e_s 2
       to L_SOFT 22, e_s 7, 7, 7, 2, at which every judged correction
       target is met
   * - 7
     - The window budget was understated, because fields stay live for a
       block's whole soft life.
     - Medium
     - Full-lifetime fields. The flip-flop count is reported against the
       budget.
     - Counted from the parameters in ``doc/window.rst``: 7.66 Mb against
       6.44 Mb (known issue); the slice was not yet synthesized
   * - 8
     - One central window cannot be routed.
     - High
     - Storage in slices beside the stages. A column pass forwards the tiles
       it reads, and late writes follow the block.
     - ``make synth`` per unit with boundary constraints (README); the
       window slice and layout are not yet run
   * - 9
     - The ingress clear overwrites live extrinsics when field buffers are
       trimmed.
     - High
     - No trimming; R1 treats W_C as zero.
     - The slice 1 assertion on ingress writes runs in every top-level test;
       full-rate runs are bit-exact
   * - 10
     - A chain start assumes a zero predecessor that may be false, and a
       resync fires the uncorrectable interrupt.
     - Medium
     - The chain-start block and the next are flagged. Flagged blocks never
       set the UNCORR interrupt and are counted in CNT_FLAGGED.
     - ``top_reset_mid_window`` and ``top_resync_flags_irq`` pass
   * - 11
     - A 48-bit count read in two accesses tears on a carry.
     - Medium
     - Reading the low word latches the high word of the same value.
     - ``ctrl_unit_tp4`` and ``top_counter_latch`` pass
   * - 12
     - The first access after a reset is lost.
     - Medium
     - PREADY stays low until the internal reset releases, and ready_o
       tells the upstream when the datapath takes data.
     - ``top_rst_first_cycle`` and ``top_apb_first_cycle`` pass

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - R4 copies the decision before most of C3's write-backs land, so
       about 72% of the third soft iteration's column results are never used.
       A 5 x 5 error pattern that only C3 corrects leaves uncorrected.
     - High
     - A stage-3 column write that lands in or after R4's read of its row
       group updates the hard plane where the decision changes. A stage-4
       correction of the same position writes the same value.
     - ``top_c3_late_update`` passes
   * - 2
     - Asynchronous assertion of one reset corrupts the other domain: the
       ingress snapshot of the profile can mix bits while cyb_ctrl clears,
       and a counter can store a half-settled sum.
     - High
     - Both reset inputs are synchronized on both edges, and each internal
       reset comes from a clock flop, so its assertion is a timed path.
     - ``top_apb_reset_mid_traffic`` and ``top_reset_mid_window`` pass; the
       internal resets are flop outputs, so unit synthesis times their
       paths as data
   * - 3
     - A closed-form solver that drops to a lower degree accepts a locator
       whose roots do not reproduce S5 and S7 (S1 = S3 = S5 = 1, S7 = 0).
     - High
     - The decoding rule requires the correction to reproduce all four
       syndromes, and the lane checks it.
     - ``bch_lane`` and ``hiho_low_degree_mismatch`` pass; ``model-galois``
       checks the model's rule against galois
   * - 4
     - Flushing with unrelated blocks corrupts the last real block.
     - Medium
     - The specification requires flush blocks to continue the staircase
       encoding.
     - ``top_flush_encoded`` passes; ``top_flush_unrelated`` shows the
       damage that unrelated flush blocks do
   * - 5
     - Whether a good block survives a stray block-start depended on input
       gaps.
     - Medium
     - Filler ticks are taken cycles with their data ignored, the misplaced
       block-start cycle being the first.
     - ``top_sync_misplaced`` and ``top_stray_start_gaps`` pass

Review of the anchor guard
--------------------------

The anchor guard of the hard stages changed the architecture, so it was
reviewed by a reviewer who had no part in it and read only the
specification, the requirements and a description of the change. The
reviewer recomputed G_4 = 3 and G_5 = 9 from the schedule and found the rest
of the rule sound (no new writes, no change to latency, vacuous in chain-start
pairs, no hard stage mid-decode on an aborted pair).

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Stage 5 corrects one wrong bit at (120, 0) in R5 of P(n-1) and
       anchors row 120. C5 of P(n) reads column 0 eleven ticks before that
       flip lands, finds E = {120} and the guard refuses it. The block
       counts a false stage-5 failure, and with a second wrong bit in the
       column that bit leaves uncorrected. Every tile with a group
       difference of -7 or less is exposed, for both stages.
     - High
     - Where the group difference is L_HARD - 18 or less, the one bit that
       the anchoring row decode flipped is let through, so a stage never
       refuses its own flip in flight. A plain lower limit on the difference
       was tried first and left 8 errors at 1.4e-2 against none with the
       exemption. Specification, model and RTL changed together.
     - ``hiho_anchor_staircase`` and ``hiho_anchor_edges`` (flips in flight
       let through, refusals on both sides of the limits) and
       ``top_anchor_toggle``; ``make correction`` measured the rule at
       0 errors in 10,000 blocks at 1.4e-2
   * - 2
     - A COMMIT that enables stage 5 or clears bypass between B(n-1) and
       B(n) leaves P(n-1) without anchors, so the guard first acts in
       P(n+1). The decode of P(n) depends on B(n-1)'s profile.
     - Medium
     - Kept, and specified: the anchors are state left by the previous
       pass, like its corrections. Recording anchors in a disabled or
       bypassed stage would need its lanes to run, against the power rule
       of a disabled stage.
     - ``top_anchor_toggle`` switches ANCHOR4 and ANCHOR5 block by block
       and ``top_commit_random`` changes EN and bypass with random
       profiles, both bit-exact against the model, which follows the same
       rule

Review of the direct copy into slice 4
--------------------------------------

Slice 4 now takes each forwarded tile straight from C3's read register one
tick after the read, in 105 + b, instead of through a copy pipeline of
e_3 - 1 registers. The 15 tiles with a - b > 12 wait 1 to 5 ticks in hold
registers (``cyb_window_hold``) and land in 93 + a, when R4 reads row group
a of the block two slots earlier. Stage-3 row writes with delta of 1 or
more go to slice 4's storage, and at delta = 1 the row write wins over the
copy by port order. Slice 4's L array has two write ports and W_R and W_C
three, the held port reaching only the held places. This saves 241,159
flip-flops of the window. The change was reviewed by a reviewer who had no
part in it and read the requirements, the window sections of the
architecture, ``doc/window.rst`` and the diff.

The reviewer worked freshness, the older block's last use, late writes, the
port order at delta = 1, the reach of the held port, input gaps and
datapath resets through tick by tick and found no fault at the current
constants. Input gaps cannot reach the hold registers, because slice 4 runs
on the gated tick clock.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Finding
     - Severity
     - Fix
     - Test or run
   * - 1
     - The path from C3's read register through the rotation, the wires
       between the slices and slice 4's write multiplexers is in one tick
       now, and no run times it whole.
     - Medium
     - Each half is timed under the unit port budget (600 ps of wire): the
       slice-3 read side as before, and the write side in the bank parts
       with two and three write ports (``make synth-<part>``). The whole
       path waits for a placed window, listed in the README's known issues.
     - ``make synth`` of the bank parts, layout estimate +2.1 to +19.2 ps
   * - 2
     - The slice-4 proof covers the schedule and the write budgets, not the
       hold registers' data, the port order or the reach gating.
     - Medium
     - Stated in ``dv/formal/README.rst``. The data and the port order are
       checked by the top-level tests, which compare every output bit.
     - ``make formal`` (``window_slice4``), ``make test``
   * - 3
     - No elaboration guard for a hold longer than a slot, or for the
       stage-3 column write of the older block landing after the direct
       copy (L_SOFT above 36).
     - Low
     - Both guards added to ``cyb_window_last``.
     - ``make elab``
   * - 4
     - No test reset the datapath with a held tile in flight.
     - Medium
     - New tests reset the datapath at each of the 18 phases of a slot, with
       and without input gaps.
     - ``top_reset_phases``, ``top_reset_phases_gaps``
   * - 5
     - No run shows that the tests catch the W_R ports swapped, so that the
       copy wins over a row write at delta = 1.
     - Low
     - Run on a copy of the RTL as a deliberate test bug. The row write at
       delta = 1 was dropped (``row_delta(prev_group, bank) > 1`` in
       ``cyb_window_last``), which leaves exactly what a copy win leaves,
       and the swap of ports 0 and 2 of the W_R array gave the same
       results. Ten of the 49 top-level tests fail on it, among them
       ``top_sync_misplaced``, which ``top_window_set`` now runs.
     - ``top_window_set`` on the mutated copy
   * - 6
     - ``doc/window.rst`` described a window data testbench that is not in
       the repository.
     - Low
     - The document now says the testbench was not kept and what checks the
       window instead.
     - none

Review of the rank tournament and the tile-by-tile store
--------------------------------------------------------

The LRP tournament now merges by rank. Each aligned block of 8 is sorted
by counting its 28 comparisons, and each merge of two sorted lists makes
the 36 comparisons with i + j < 8 and places every entry by its count. The
comparators see only the excluded bit and the magnitude, because a tie
always goes to the lower list, which holds the lower positions. Saturation
of the soft input moved into the tournament's first tick and the locator
look-up into its last, so D_LRP and L_SOFT are unchanged. In the same
round the window store was changed to merge, tile by tile, the write ports
that address each tile, instead of indexing the array by each port's
address. A reviewer who had no part in either change worked the cases
below by hand and in simulation, and found no fault.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Case worked
     - Severity
     - Outcome
     - Test or run
   * - 1
     - Levels with an odd count of lists (54, 27, 14, 7, 4, 2, 1): the list
       that waits must be registered in the same tick as the merged ones.
     - none
     - It is part of its level's array and takes the same register.
     - ``lrp_sort``
   * - 2
     - Ties at every place, excluded against non-excluded entries, all 432
       equal, all excluded, the known-zero half at a chain start.
     - none
     - The order is (excluded, magnitude, position) in every case.
     - ``lrp_sort``, 20,000 words, every output on every cycle against a
       plain partial sort
   * - 3
     - The ends of the thermometer count (no entry of the other list
       ahead, all 8 ahead).
     - none
     - The places form a permutation. A copy with the "all 8 ahead" end
       lost was caught by ``lrp_sort`` and by ``soft_lanes4``.
     - ``lrp_sort`` on two deliberately faulty copies
   * - 4
     - The soft input split across a register: sign, rounding of
       alpha * W, L = -32 and W = -32.
     - none
     - Every (alpha, L, W) gave the specified reliability and decision in
       a testbench of the codeword slice that was not kept.
     - ``soft_lanes4``, ``soft_lanes16``, top-level tests
   * - 5
     - Two or more write ports on one tile with partly overlapping masks,
       a buffer out of range, a read in the cycle of a write.
     - none
     - The later port wins bit by bit where the masks overlap, an
       out-of-range buffer writes nothing, and a read sees the old word,
       as before. Compared with the old store over 200,000 cycles at a
       small size in a testbench that was not kept. Not tried at the
       plane's six writes and four reads.
     - ``make formal`` (window banks), ``make test``

Review of the carrier recovery plan
-----------------------------------

The plan of the carrier phase recovery block (``cyb_cpr``) was reviewed
before design work by a reviewer who had no part in it, and the plan was
fixed. The specification (``doc/cpr_interface.rst``) states each fix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - After a reset q restarts at 0, so in three cases out of four the
       pilots give o != 0. Acquisition set c without an event, so every
       symbol left a quarter turn off, with lock shown and no count. A
       relock after a loss of lock failed the same way.
     - High
     - Acquisition and relock are events with a position, counted as
       acquisitions. The detector's c_ref and the exit's c_out are kept
       apart.
     - ``cpr_top_acquire_quadrants`` (a datapath reset with the channel at
       each quadrant, checked against the sent symbols) and
       ``cpr_top_jump_double`` (two jumps in one detection span, then the
       data checked after the relock), both against the model every cycle
   * - C2
     - One snapshot at frame start cannot serve units at different
       depths. A bypass toggle, or P changed with a new seed, applied to
       the end of the previous frame or split one frame between two sets.
     - High
     - One snapshot with its epoch, taken when the frame start enters and
       carried down with it. Each depth switches when the frame start
       reaches it. The top asserts that the set and epoch at every depth
       change only at an accepted frame start.
     - ``cpr_top_commit_random``, ``cpr_top_commit_frame_start``,
       ``cpr_top_settings_midstream``, ``cpr_top_bypass_toggle`` and
       ``cpr_top_soak``, bit-exact with the assertions on
   * - C3
     - With V = T = 1, P = 28 and all-zero input an event can be declared
       every cycle and about 16 wait at once. A lost event leaves the exit
       wrong for good, and two events can fall in one exit cycle.
     - High
     - A queue of QUEUE_DEPTH = 20 events per polarization with an
       overflow assertion, and two lane boundaries per exit cycle.
     - ``cpr_top_zero_queue`` (all-zero input at V = T = 1, P = 28) and
       ``cpr_top_events_one_cycle``; the queue's own assertions in every
       top-level test
   * - C4
     - A missing or misplaced frame start was invisible. The PRBS stops
       matching and false slips rotate correct data at random.
     - High
     - Frame length F and a flywheel. Missing and unexpected frame starts
       are counted and raise FRAMING. Framing moves only after two frame
       starts agree, and the detector neither votes nor declares while
       framing is in doubt.
     - ``cpr_top_frame_missing``, ``cpr_top_frame_stray`` and
       ``cpr_top_frame_moved``, each checked for no quarter-turn error on
       the data
   * - C5
     - With correction off one slip was declared again every T pilots, so
       the counter ran away and the interrupt stormed. Turning correction
       on placed the correction from a cleared history.
     - Medium
     - c_ref follows every declaration with correction on or off. Turning
       correction on at a frame start issues a restart that sets c_out to
       c_ref.
     - ``cpr_top_correction_off_jump`` (counted once, then correction
       turned on) and ``cpr_top_restart_meets_slip``

Review of the carrier recovery specification
--------------------------------------------

The specification and the split of the plan's pilot unit into
``cyb_cpr_frame`` (flywheel and PRBS at the entry) and the detector were
reviewed by a second reviewer before the units were merged.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The correction-on event at frame start f took c_ref after a slip
       declared on f and applied it from lane 0. With P = 28, V = T = 1 and
       a jump at lane 70 of f, lanes 0 to 69 left a quarter turn off.
     - High
     - The frame start issues a restart at lane 0 with c_ref from before
       f's declaration, and the declaration issues its own event. An output
       cycle holds one restart and at most two other events.
     - ``cpr_top_restart_meets_slip``, ``cpr_top_events_one_cycle`` and the
       model's self-test (the specification's example of three events in
       one cycle)
   * - 2
     - A candidate was matched against F of its own frame. After a commit
       of a new F the framer's frame starts never agreed, and framing stayed
       in doubt until a reset.
     - High
     - The candidate is matched against F of the active set as it was in
       cycle c + 1 of its taken cycle.
     - ``cpr_top_frame_moved`` (F committed before the framer changes); it
       also found the model still on the old rule
   * - 3
     - The plan asserts the resets asynchronously, the specification
       synchronizes both edges.
     - Medium
     - Both edges stay synchronized, as in the decoder (its second review,
       case 2), and the specification states the cycles.
     - ``cpr_top_reset_datapath`` and ``cpr_top_reset_apb``
   * - 4
     - A taken cycle followed by one reset cycle was both discarded and
       shown in the output timing.
     - Medium
     - Such a cycle is no tick. It takes no snapshot and leaves PENDING
       set.
     - ``cpr_top_reset_datapath`` (a reset that swallows a frame start's
       cycle c + 1) and the model's self-test
   * - 5
     - STATUS after an APB reset and PENDING in cycle c + 1 could be read
       three ways.
     - Medium
     - STATUS.FRAMED and LOCK are copies taken at every edge, 0 in the first
       cycle after the APB reset. PENDING clears at the edge that ends
       c + 1.
     - ``cpr_top_reset_apb``, ``cpr_top_commit_pending`` and
       ``cpr_ctrl_unit``
   * - 6
     - "c_out equals c_ref whenever no event waits" is false for the three
       ticks between a decision and its event.
     - Low
     - Restated for when every decision's events have applied. The model
       checks it so.
     - model check in every top-level test
   * - 7
     - The package's distance() squared a 5-bit value that some tools size
       at 5 bits.
     - Low
     - The products are taken at integer width.
     - ``cpr_model_test`` covers all 65,536 inputs of the metric; the
       metric unit computes its squares without the function
   * - 8
     - The contract let an event leave before depth 16, which shifts its
       position, and ``framed`` meant two things.
     - Low
     - Events leave at depth 16 exactly, and the framing report's bit means
       confirmed.
     - top-level tests against the model
   * - 9
     - Fewer than P symbols in error holds for isolated jumps only. Two
       jumps in one span lose lock and relock later.
     - Low
     - Expected values of such cases come from the model.
     - ``cpr_top_jump_double``; ``make cpr-measure`` counts isolated jumps
   * - 10
     - The delay line runs from depth 10 to 35, 25 stages (89.6 Kb), not
       about 20.
     - Low
     - None. LAT_TICKS = 34 keeps two ticks beyond the reach of an event,
       and the latency target holds.
     - ``make synth-cyb_cpr_delay``

Review of the slip position search
----------------------------------

The start of a slip was first searched only among the 8 pilots of the vote
history. With V = 8 the last pilot that agreed could leave the history
before the vote reached T, so the search was widened to every pilot since
the last declaration. A reviewer who had no part in that change reviewed the
new rule from the requirements, the plan and the specification, working the
cases through a pilot-level model of the specification's text. Findings 1 to
3 changed the rule again, and the fixes below are the shipped rule. No fault
was found in a single jump at every legal P, V and T (k = 1, 2 and 3, F of
1, 64 and 67, and 3 and 5 at P = 224), in the reach of BACK_LIMIT, in a
relock after a loss of lock, or in a restart on the deciding cycle.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 30

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A second jump soon after a declaration. P = 28, V = 8, T = 5, jumps
       of +pi/2 at m:10 and m+1:40. The slip declared on m+1 clears the
       search and drops the pilots m+1:56 and m+1:84, so the slip declared
       on m+3 starts at m+1:85 and leaves 43 data symbols wrong, against the
       stated bound of fewer than P.
     - High
     - After a slip or an acquisition the search starts again from the
       deciding cycle's pilots, with r against the new c_ref. The second
       slip starts at m+1:29 and leaves 11. The bound is stated for a single
       jump, with the polarization locked before the cycle of the last
       pilot before it.
     - ``cpr_top_slip_second_jump``, ``cpr_model_test`` and
       ``cpr_unit_pilot``
   * - 2
     - The same at the first acquisition. A jump at f+1:40 after the first
       frame start at f gives an acquisition of 0 on f+1, and the slip on
       f+3 starts at f+1:85.
     - Medium
     - The same fix. The slip starts at f+1:29.
     - ``cpr_top_slip_after_acquisition`` and ``cpr_model_test``
   * - 3
     - Pilot positions of cycles that did not vote lie between a and the
       next appended pilot. P = 112, V = 4, T = 3, framing in doubt on n+1
       to n+7, a jump at n+2:32 and a down-step at n+7:48. The start falls
       on the step and leaves 571 symbols wrong, where the symbol after a
       leaves 253.
     - Medium
     - A step is taken only from an interval that begins right after a,
       and otherwise the start is the symbol after a.
     - ``cpr_top_slip_gap``, ``cpr_model_test`` and ``cpr_unit_pilot``
   * - 4
     - The bound's conditions let correction be off or bypass on, did not
       say in which cycles framing is confirmed, and called a half-turn
       error a quarter-turn one.
     - Low
     - Correction on, bypass off, framing confirmed from the last pilot
       before the jump to the deciding cycle, and "a wrong correction".
     - none, wording
   * - 5
     - The reason given (four pilots a cycle and T of 6 or more) is too
       narrow. With V = 8 the agreeing pilot also leaves the history at
       P = 28 with T = 5, at P = 56 with T = 7 or 8, and at P = 112 or 224
       with T = 8.
     - Low
     - The reason is stated for V = 8, with P = 28 and T of 6 or more as
       an example.
     - ``make cpr-measure`` (``cpr_measure_jumps`` at P = 28, V = 8 and
       T = 6 to 8)
