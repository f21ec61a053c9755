Design review
=============

The plan was reviewed before design work by reviewers who were given only the requirements and the plan.
Each row below is a fault that was shown with a concrete case, the change made to the design, and the
test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 1
     - Two overflow writes admitted 8 cycles apart by a lane that leads the other by 40 cycles meet a
       single pending entry of a shared overflow table. The second write is lost or lands ahead of the
       other lane's keys, and an entry written by two tokens can be seen half written.
     - high
     - Every table, the overflow table included, has one copy per lane, read and written in the lane's
       first stage. One token writes a whole entry and takes its mask half from a per-lane side FIFO.
     - ``OverflowBackToBackTest``, ``OverflowNeighbourKeysTest``
   * - 2
     - A batch limited in commands can hold one token more than the token FIFO or the credit cap. Its
       entries stay uncommitted, the lanes never see them, and fences and completions hang.
     - high
     - The largest batch is counted in tokens and a longer one is rejected. The credit cap equals the
       largest batch and the configuration check requires a deeper token FIFO.
     - ``BatchTooLongTest``, ``LargestBatchesTest``
   * - 3
     - With 48 result credits and an output stalled for 200 cycles, every key after the stall waits
       behind the last buffered result, so its latency is 46 or 47 cycles instead of the fixed value.
     - high
     - Result credits equal the exact length of the credit loop, so a stall of s cycles removes
       exactly s admission slots.
     - ``BackpressureTest``
   * - 4
     - A scrub read finds a correctable error on a row, a token rewrites that row, and the later scrub
       write restores the old node in one lane.
     - high
     - The scrubber compares the target of every token admitted between the scrub read and the scrub
       write with the row and drops the correction on a match.
     - ``ScrubDuringReadTest``, ``ScrubBeforeWriteTest``, unit ``writes_to_the_row_cancel``
   * - 5
     - A double-bit error on a counter row is re-encoded with the next increment as good data, and the
       export reports a huge delta as an ordinary record.
     - high
     - The write stores the new increment with a sticky poison bit, the event is logged and the next
       export record carries an error status.
     - ``CounterPoisonTest``, which plants the error through the counter macro models because no command
       writes a counter row
   * - 6
     - A lasting double error on a hot leaf row floods the error log and blinds the scrubber, so a
       single error at the same row index in another RAM is never corrected.
     - high
     - Scrub reads log every error and carry the first correctable codeword, and the log merges repeats
       of a recent location into a repeat count.
     - ``HotRowErrorTest``
   * - 7
     - A 16-bit token stamp wraps during a 1 ms output stall while the host rebuilds the spare, and the
       next key is placed before the tree-map swap.
     - high
     - The token stamp is 32 bits.
     - ``StampWrapTest``
   * - 8
     - A deleted flow's unswept counts are inherited by the next megaflow that reuses its index.
     - high
     - A flow flush token follows the delete through both lanes, reads and clears the flow's counters
       and returns the final counts in its completion.
     - ``FlowReuseTest``
   * - 9
     - With keys in every cycle and the token FIFO never empty, the reserved slot always goes to a
       token on the same parity, so one statistics bank never has an idle read phase and export and
       scrubbing stop.
     - high
     - An overdue scrub or sweep request takes the reserved slot ahead of tokens, at most one reserved
       slot in M, and the reserved slot alternates parity.
     - ``MaintenanceProgressTest``, unit ``saturated_keys_tokens_and_maintenance``
   * - 10
     - A command path sized exactly at the write target cannot recover after a lane drains slowly, and
       overflow writes, which take two ring entries, halve the rate.
     - medium
     - The fetch engine sustains twice the write target at 256-cycle host read latency and the
       completion buffer has at least 64 entries.
     - ``WriteRateTest``, ``BurstyWriteRateTest``, ``OverflowWriteRateTest``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 11
     - A key's hit on flow 7 waits in a stalled result buffer while a delete and a fence pass it, because
       tokens keep moving. The fence completes, the host reuses index 7, and the key is delivered later
       with an index that now names another tenant's flow.
     - high
     - A fence or flush completes only after it has left both lanes and every result ahead of it in
       each lane has been accepted at the output.
     - ``FenceStallTest``
   * - 12
     - The sweep has read and cleared flow 7 and waits with its record on a full export ring. A flush of
       flow 7 finds zero, completes, and the index is reused. The record is then written and credited to
       the new owner.
     - high
     - While a flush is open the sweep skips its flow. Deltas the sweep already holds are added to the
       flush sum and its record is cancelled. A record whose write was issued delays the flush completion
       until its response.
     - ``FlushHeldRecordTest``, ``FlushIssuedRecordTest``, ``ExportWriteErrorTest`` (a response with an
       error)
   * - 13
     - A batch of 32 overflow writes fills a 16-entry mask side FIFO. The parser stalls before the last
       command, the batch can never commit, and the command path hangs.
     - high
     - The mask side FIFO holds at least a largest batch, is committed and rolled back with the token
       FIFO, and the configuration check enforces the depth. A read is never part of a batch, so its
       read-back entry never waits on an uncommitted batch.
     - ``OverflowLargestBatchTest``, unit ``largest_batch_uncommitted`` (``ovf_mask_fifo``)
   * - 14
     - Overflow entries carry no check bits. One upset in an entry's flow index sends every matching key
       to a wrong flow with a clean hit.
     - high
     - Each overflow entry is a SECDED codeword. The lookup checks every entry's syndrome and parity
       beside the compare and fails every key of the lane (cause 3) on any failing or marked entry. The
       scrub decodes the entry in full, corrects a single error in place and marks any other error bad.
     - ``OverflowSingleErrorTest``, ``OverflowDoubleErrorTest``, unit ``keys_against_random_entries``,
       ``scrub_corrects_single_and_marks_double`` (``overflow``)
   * - 15
     - With one maintenance slot in 64 and saturated hits, every maintenance grant falls on the same
       parity, so the sweep waits forever for a gap in the other statistics bank.
     - high
     - A statistics gap request names the parity it needs and is granted only in a reserved slot of that
       parity. Successive maintenance opportunities alternate parity.
     - ``SweepProgressTest``, unit ``saturated_keys_tokens_and_maintenance``

Update protocol tests
---------------------

These faults were found while the tests of batches and fences were written. Row 16 lay in the checking
of the top-level testbench, not in the design, and would have hidden the fault of row 11. Row 17 lay in
the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 16
     - A result's stamp was bounded only from above, by the tokens rung in before its key. A key admitted
       after a fence had completed, but placed ahead of the fence's token, passed every check, so a lane
       that let a fence complete early went unnoticed.
     - high
     - The scoreboard also bounds the stamp from below. A key accepted after the host has seen a fence's
       completion must carry a stamp above the fence's token, and every result at or below that token
       must be accepted before the completion is written.
     - every top-level test with fences, among them ``FenceStallTest``, ``BatchTooLongTest`` and
       ``LargestBatchesTest``
   * - 17
     - A batch of six writes has its fourth entry fetched with an error response. The entry was
       taken as if its chain flag were clear, so the first three writes were rolled back and the last
       two committed as a batch of their own. A leaf split sent this way can switch its node to rows
       that were never written.
     - high
     - A failed entry is taken as if its chain flag were set, so the rest of its batch completes with
       BATCH_ABORTED up to the next command with the flag clear and no batch is applied in part. When
       the lost entry had ended its batch, the next batch is aborted as well and the host sends it again.
     - ``BatchAbortTest``

Third review
------------

The plan as changed by the second lane, batches, fences, protection, flow statistics and export was
reviewed again in the same way. One finding repeated row 17, whose fix was already in. The rows below
are the rest.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 18
     - A single-bit upset in the root of a live tree, just after the scrubber passed index 0, makes every
       key of the lane an error until the walk returns to index 0, at least 64,000 cycles at full size,
       and for ever with SCRUB_PERIOD 0.
     - high
     - A correctable lookup error hands its row index to the lane's scrubber, which scrubs that index
       next, ahead of its walk and whatever SCRUB_PERIOD holds. The specification states the recovery
       bound.
     - ``RootRecoveryTest``
   * - 19
     - The flush of flow F opens in the cycle in which the export's record of F takes its ring index, or
       in which a lane accepts the sweep's read of F. Neither rule covered the opening cycle, so the
       record could be written after the flush completion, or the read's counts lost.
     - medium
     - The opening takes effect first. A record that takes its ring index in that cycle counts as issued
       before the flush, and a read accepted in that cycle is an answer due to the flush.
     - ``FlushSweepTieTest``
   * - 20
     - Only one fence or flush is open at a time, and a flush lasts a lane trip and may wait for a record
       response, so a ring of delete and flush pairs applies about one write per 65 cycles.
     - medium
     - No change to the design. The specification states that the write target holds for table writes
       and gives the flush rate separately. The README lists the limit.
     - ``FlushRateTest``, which measures the rate against the specification's figure
   * - 21
     - An interconnect that raises AWREADY only once WVALID is high deadlocks a write channel that waits
       for AWREADY before its data.
     - medium
     - WVALID of a burst never waits for AWREADY, and the specification says so.
     - ``FlowReuseTest`` with a host memory that takes the address only once data waits, and the
       ``axi_wr_arb`` unit tests
   * - 22
     - The stated sweep time was half the real one at full size, because a bank is asked for a gap again
       only after its last gap has reached it, and no bound covered the register ranges.
     - low
     - The specification gives the pass time under saturated hits as a formula in N, M and the
       statistics delay, and advises SWEEP_PERIOD below 2^31 cycles.
     - ``SweepProgressTest``
   * - 23
     - With an odd token share the ticks k·N + (k mod 2) always fall in even cycles, the window bound on
       token and maintenance slots was one short, and MAINT_SHARE 0 and 1 had two meanings.
     - low
     - Ticks fall every N cycles at an odd N, which alternates parity by itself. The bound reads
       ⌈W/N⌉ + B + 1. MAINT_SHARE ignores writes outside 2 to 255.
     - ``odd_token_share``, ``saved_credit_bound`` (``admit``), ``RegisterAccessTest``
   * - 24
     - The place of the overflow entry in the scrub order, and whether one scrub corrects both it and a
       tree row at the same index, were open.
     - low
     - The overflow entry's event comes first among a scrub's events. The overflow table corrects its
       entry in place without a scrub write slot, so one scrub corrects the overflow entry and one tree
       row at the same index.
     - ``OverflowSingleErrorTest``, ``OverflowScrubRaceTest``, unit
       ``every_error_logged_and_first_corrected``, ``writes_to_the_row_cancel`` (``scrub``),
       ``writes_cancel_correction`` (``overflow``)
   * - 25
     - The error log's same-cycle folding could never fire, and the rules for a full log against a pop,
       the order of a cycle's events and the cycle in which an event reaches the log were not stated.
     - low
     - The folding is removed. Each rule is stated against the cycle in which the event arrives at the
       log.
     - ``err_log`` unit tests, ``ErrorLogFullTest``
   * - 26
     - Row 13 forbade reads in a batch while the interface let a READ end one, which gives two statuses
       for 64 chained writes and a READ.
     - low
     - A READ is never part of a batch. A READ with the chain flag set, or one that follows a command
       with the flag set, fails with BAD_BATCH and aborts the open batch.
     - ``ReadBatchTest``, unit ``batches_commit_and_roll_back`` (``cmd_parse``)
   * - 27
     - The requirement that output backpressure stalls the whole lane is met for keys only, because
       tokens and maintenance slots keep moving, and no document said so.
     - low
     - The architecture states the reading and its reason.
     - ``LaneDriftTest``, ``StampWrapTest``

Fourth review
-------------

The plan as changed by the overflow table, read-back and the complete register block was reviewed again
in the same way. Rows 28 and 29 changed the design. Row 30 first changed only the specification, and
later the design too, when ``SCRUB_PERIOD`` was given a nonzero reset value. The rest changed the
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 28
     - The plan had keys check only each entry's overall parity, to save the syndrome trees. An empty
       entry written with flips at 688 and 672 becomes valid, flow 1, mask zero, with even parity, and
       every key of the lane hits flow 1 with no error until a scrub reads the entry.
     - high
     - Keys check every entry's full syndrome and parity, in groups of 64 bits registered in the key's
       own cycle (about 3,500 XOR gates per entry), so any error in any entry fails every key of the lane.
     - ``OverflowDoubleErrorTest``, unit ``double_error_fails_keys_at_once`` (``overflow``)
   * - 29
     - A third upset on an entry marked bad can look like a single error. Its scrub would then write a
       clean codeword of wrong data into the entry.
     - low
     - A scrub never corrects an entry that carries a bad mark and reports it as uncorrectable. Only a
       write clears the mark.
     - unit ``marked_entry_never_corrected`` (``overflow``), which plants the third upset through the
       testbench, because no command can plant an error in an entry without writing it
   * - 30
     - ``SCRUB_PERIOD`` resets to zero, which stops the walk. Two upsets in a rule slot of the spare tree,
       which no key reads, are never found, and the rebuild that makes the tree live returns errors for
       every key that reaches the slot.
     - medium
     - ``SCRUB_PERIOD`` resets to 1,024, so the walk runs from the end of initialization and reaches every
       row within the pass time that the specification states (34,560 cycles at the reduced size).
       Software that counts slots, and the testbenches that do, write zero before the first key.
     - ``ScrubWalkFromResetTest``
   * - 31
     - The push condition and the lane drift were stated against token FIFO space only. With one lane
       taking a key every cycle, about 22 single overflow writes fill its 16-entry mask FIFO while its
       token FIFO still has room, and a further push would pair entries with other entries' masks.
     - medium
     - An overflow write is pushed only when both mask FIFOs have room, so overflow writes drift between
       the lanes by at most the mask FIFO depth. The specification states both.
     - ``OverflowBackToBackTest``, unit ``commits_and_rollbacks`` (``ovf_mask_fifo``), ``ovf_protocol.m``
   * - 32
     - A failed OVF_MASK fetch was given two outcomes, BUS_ERROR with command id 0 and the entry taken as
       chained, or the OVF_WR's id and opcode with its own chain flag.
     - low
     - The first holds and is stated once. The pair completes with BUS_ERROR, command id 0 and opcode 0,
       and is taken as chained.
     - ``OverflowRollbackTest``, unit ``entry_order_and_bus_errors`` (``cmd_parse``)
   * - 33
     - A waiting sweep read and a counter read could both claim one read phase of a single-port counter
       bank.
     - low
     - A bank takes one operation per read phase, in a stated order in which a sweep read comes last and
       never enters while a flush or counter read waits for the bank.
     - unit ``read_waits_for_other_bank``, ``reads_around_flush`` (``stats``), ``ReadCounterTest``
   * - 34
     - A write to ``TOKEN_SHARE`` or ``MAINT_SHARE`` while keys run had no stated effect on the tick grid,
       so a testbench could not place the following ticks.
     - low
     - A new N takes effect at the next tick and a new M at once, as the specification now states.
     - ``TokenShareTest``, ``MaintShareTest``
   * - 35
     - The overflow table's read-then-write-later paths, the mask FIFO beside the token FIFOs and the
       in-place correction, were outside the protocol models.
     - low
     - A third Murphi model covers them (``dv/murphi/ovf_protocol.m``).
     - ``make model``, which runs outside CI

Fifth review
------------

Write-response errors on the host rings, the nonzero scrub period after reset, and the statements of the
timestamp phase, of ``LANE_TOKENS`` and of the key room of a bursty source were reviewed in the same
way. Every row changed the specification only.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 36
     - A host that tells a failed ring entry by its old phase bit is fooled when one index fails on two
       passes in a row (the entry shows the phase of two passes back, which is the current one), and when
       it reads an entry whose write is still in flight and then sees the tail move past it.
     - medium
     - The host reads the tail first and then only the entries below it, and writes the consumed pass's
       phase into a failed entry before it moves its head on.
     - ``IndexFailsTwiceTest``, ``EntryInFlightTest``, and the testbench host of every top-level suite,
       which follows these rules
   * - 37
     - After a reset in mid-run, the block restarts both rings at index 0 with phase 1, and a host that
       polls the phase takes the entries of the previous run for new ones.
     - medium
     - The host writes phase 0 into every entry of both rings, or gives the block fresh zeroed rings,
       after each reset and before it sets ``CTRL.enable``.
     - ``SweepResetTest``, ``MidTrafficResetTest``
   * - 38
     - Two export records fail before the host clears IRQ_STATUS bit 5. ``EXP_WR_ERRORS`` reads 2 and
       ``EXP_WR_ERR_FLOW`` names only the first flow, so the second flow's counts are lost without a name.
     - low
     - The specification states the loss and that it is the one case in which counted hits never reach
       the host, visible as a nonzero ``EXP_WR_ERRORS``.
     - ``ExportWriteErrorTest``, ``MixedWriteErrorTest``
   * - 39
     - With ``SCRUB_PERIOD`` 1 and every leaf slot of a row written with a double error, each scrub logs
       72 events at one a cycle, and a pass takes longer than R · (``SCRUB_PERIOD`` + 2·LAT + 8).
     - low
     - The bound is stated for scrub reads that find no more than LAT failing rows, and the extra wait
       of one cycle a row is stated.
     - ``ScrubWalkFromResetTest`` (within the bound); the case beyond it is not tested
   * - 40
     - A ``TS_PRESCALE`` write accepted in the cycle in which the count reaches the old value still gives
       that increment, which the examples after the rule contradicted.
     - low
     - The examples now make that exception and name the cycle from which the new value is compared.
     - ``PrescalePhaseTest``

Code review
-----------

The RTL was reviewed against the specification after the units ran at the top level. Row 44 was
reported as a pop that removes an entry of a log that reads empty, which the arrival-cycle rules of the
log then allowed, and it was settled by a new rule. Row 45 removed a long search path.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 41
     - A lookup hint was taken only when the scrubber left idle. A walk read already waiting for a slot
       under keys in every cycle held the hint back until the read was overdue, about ``SCRUB_PERIOD``
       cycles, far past the bound for keys to read the corrected row.
     - medium
     - A hint that arrives while a walk read still waits takes over the request, which has sent
       nothing, and the walk position stays.
     - unit ``hint_overtakes_waiting_walk_read`` (``scrub``)
   * - 42
     - A second maintenance opportunity taken while the first one's slot was still held back by a batch
       overwrote the owed slot's owner and parity. The first request lost its slot, two tick credits
       paid for one slot, and an opportunity taken in the two cycles after a slot started could hand
       that slot to the new owner, granting a statistics gap in the other bank's phase. No request hung,
       because a gap or scrub request stays until it is served.
     - medium
     - An opportunity that comes while a slot is owed and not started leaves its credit to the tokens,
       and each started slot carries its owner and parity to the cycle in which it is used.
     - unit ``opportunities_beside_batches`` (``admit``)
   * - 43
     - A reserved maintenance slot whose request had gone (served in a free slot, or a cancelled scrub
       write) left admission as a bubble while a single token waited.
     - low
     - Such a slot counts as free, so it goes to a single token, a gap or a scrub, or earns a credit.
     - unit ``unused_reservation_goes_to_token`` (``admit``)
   * - 44
     - An event arrives at an empty log. A pop accepted in its arrival cycle or the cycle after is
       ignored, but one accepted two cycles after the arrival removes the new entry, although
       ``ELOG_STATUS`` read in that cycle counts no entry. Software that pops after a stale read can
       lose an event that it never read, and the arrival-cycle rule of the specification wanted all
       three pops to remove the entry.
     - low
     - A pop now removes the oldest entry only if ``ELOG_STATUS`` read in the pop's cycle counts it, and
       the rule is stated once with the registers. It was chosen over the arrival-cycle rule because
       software can act only on what it has read. The log judges each pop against the count it showed
       one cycle earlier, less the pops still on their way.
     - unit ``pop_in_arrival_cycle``, ``pop_one_cycle_after_arrival``, ``pop_of_entry_not_yet_shown``
       (entry stays), ``pop_in_first_cycle_shown`` (entry removed) and ``pops_near_empty``
       (``err_log``)
   * - 45
     - The scrubber found its next event with one priority search over 936 pending bits at full size
       and encoded it in the same cycle.
     - low
     - The first pending stage and tree is found from registered flags and moved into a drain register
       of eight slots, which keeps the walk order and one event per cycle.
     - unit ``many_errors_drain_in_walk_order`` and the walk-order check of every ``scrub`` test
   * - 46
     - The SECDED encoder and decoder and the reset synchronizer had no assertions, the RAM and FIFO
       wrappers' assertions were compiled into synthesis and the RAM ones had no reset condition, and
       the token FIFO did not check that a rollback comes without a push.
     - low
     - Assertions added and placed outside synthesis. The RAM wrappers take a reset for their checks
       alone, which the statistics banks leave open.
     - every suite, with assertions on
   * - 47
     - The proofs of batch atomicity covered the tree tables only. An overflow write that took the mask
       half of the next write in its batch, or a live mask that changed one slot away from its tree-map
       token, would have passed ``make formal``.
     - low
     - No RTL change. Proofs of the overflow compare and of the tree map at the merger input were added,
       each with a cover run and a simulation form.
     - ``ery_overflow``, ``ery_merge_map`` (``make formal``), and their bind files in every suite

Reset distribution
------------------

The first layout of the reduced top showed the fault below. The change was checked against the
specification's reset rules and by the tests named in the row. It was not given to separate reviewers.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 48
     - The second stage of the reset synchronizer cleared about 10,700 registers across the die and gated
       every valid and ready output. Layout buffered it as a chain of some 50 buffers, so recovery checks
       and the gated outputs missed 575 MHz by up to 460 ps at the slow corner.
     - high
     - The second stage is one kept register for each unit, all loaded from one first stage and cleared
       by ``rst_n``, so every unit leaves reset on the same edge. Each output is gated by a register of
       its own unit, set on the first edge after the release. Registers that hold only data have no
       reset.
     - assertion ``copies_release_together`` in every top-level suite, ``ResetHandshakeTest``,
       ``MidTrafficResetTest``, ``FirstCycleAccessTest``, the unit layouts of ``make pnr`` and the reset
       check of ``make gls`` (``gls-reset``). Both ran on the per-unit reset copies before the merger's and
       the scrubber's data registers lost their reset, and the README lists what they left open

Review of release 1.0
---------------------

A reading of the release's admission logic and tests found the fault below. It was checked against the
specification's key bound by the tests named in the row.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 49
     - A scrub request takes a maintenance opportunity and is then served in a free slot, so its reserved
       slot comes up empty while a batch waits for credit. The empty slot earned a token credit although
       the tick's credit had already paid for it, so one tick gave two slots that were not keys. With
       batches waiting and scrub requests that come and go, a window of 6,000 cycles held 5,131 keys
       against the bound of 5,233.
     - medium
     - A slot reserved for maintenance earns no token credit when it stays empty. The specification now
       says so beside the credit rules.
     - ``withdrawn_reservations_keep_key_share``, ``random_updates_keep_key_share`` and
       ``sustained_key_rate`` (``admit``), ``MaintenanceProgressTest`` (``protect``)

Review of the key-profile change
--------------------------------

The plan for key profiles was reviewed before its RTL was written. The three faults below were found in
it and fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - 50
     - The Ethernet profile carried the raw VLAN TCI, priority bits on top. The usual match on tag
       presence and VID with the priority open (mask 0x1FFF) is then no prefix and expands into 8 to 16
       entries per megaflow, 64 to 256 for a double tag, so the 81,920 slots hold at most about 10,000
       single-tagged L2 megaflows.
     - serious
     - Each tag is carried as {present, VID[11:0], PCP[2:0]}, so a VID match is one 13-bit prefix. DEI is
       not carried.
     - ``make builder-full`` (65,536 single-tagged L2 megaflows with VID and MACs exact and the priority
       open build at full size with one entry each), ``VlanPresenceTest``, ``ProfileMixAclTest`` and
       ``ProfileMixRebuildTest`` (``profile_random``)
   * - 51
     - An untagged frame and a priority-tagged frame with VID 0 had equal keys (TCI 0), so an untagged
       megaflow and a tagged VID-0 megaflow of the same port and MAC both hit, a conflict on every
       untagged frame.
     - serious
     - The present bit tells them apart. The innermost EtherType is carried, and the tag protocol
       identifier is not, so 802.1Q and 802.1ad outer tags are told apart by the context.
     - ``VlanPresenceTest``
   * - 52
     - The parser rejected a split node on dimension 13 as BAD_NODE, so every tree that splits on the
       profile would fail to load.
     - minor
     - Dimension 13 is accepted with a threshold of at most 3, and codes 14 and 15 stay invalid.
     - ``ProfileNodeValidationTest``, ``profile_splits`` (``cmd_parse``), ``ProfileSplitTest``,
       ``ProfileMixAclTest``
