Test plan
=========

The block is verified in simulation at two levels with cocotb and pyuvm. The top-level testbench drives
``ery_pce_top`` through its own ports. It has a key source and a result monitor per lane, an AXI4-Lite
register master, and a host memory that holds the rings, answers the command fetches after a set latency
and checks every AXI4 burst. The host driver writes commands while the ring has room, reads ``CMD_HEAD``
when the ring is full and reuses only the entries it has passed. It takes completions and export records
as the specification's rules for write responses require, in every top-level suite. It reads ``CPL_TAIL``
(``EXP_TAIL``) and then only the entries below it, takes an entry with the pass's phase as written and one
with the old phase as lost, and writes the pass's phase into a lost entry before it moves its head on. The
bus monitor's record of each write response must agree with that judgement. The host memory stores write
data when it gives the write response, so an entry whose write is in flight still shows its old contents.
The host posts a tail read once the register port has been idle for two cycles, or after 512 cycles of
waiting, and reads ``EXP_TAIL`` at most every 16 cycles. Unit testbenches drive single units directly,
among them the command parser, the leaf stage, the overflow table and the RAM wrappers. Expected values
come from the transaction-level reference model in ``dv/model``, which is written from the interface
specification. The tree builder in ``dv/builder`` turns rule sets into command streams, and ``dv/gen``
generates ACL-, firewall- and IP-chain-like rule sets and keys inside, beside and outside their rules.

Every top-level test checks each result of both lanes as it arrives. Results must come in key order
with the key's tag, with exactly LAT cycles of latency when no output stall fell in the key's flight and
never less otherwise, and with the status, cause and flow index that the model gives for the key at its
stamp. Both lanes are answered from one token sequence, so a lane that applied other writes, or the same
writes in another order, gives a wrong answer at some stamp. A stamp must never fall and must never
exceed the tokens rung in before the key. It must also be above the position of every fence whose
completion the host had read before the key was accepted.

Completions must come in ring order with the command id, opcode and status that the model gives. The
testbench records the token position of every fence and the cycle in which its completion is written. No
result of a key ahead of a fence may be accepted in or after that cycle, in either lane. Because at most
one fence is open, no key behind the next fence may be admitted in either lane before every result ahead
of the open fence has been accepted. Monitors on every port check the handshakes and the bursts, and
every valid and ready output of the top must be low in every cycle held in reset. Each test ends with a
probe key in each lane, whose stamp must equal the number of committed tokens.

The testbench writes zero to ``SCRUB_PERIOD`` while the tables initialize after the first reset, because
the walk from reset would take slots that the tests of exact slot timing count. ``RegisterResetTest``,
``HeaderTest`` and ``ScrubWalkFromResetTest`` keep the reset value. Tests that reset the block again
write zero in their own set-up where they need it. The model of the timestamp follows every
``TS_PRESCALE`` write that the register master makes, from the cycle in which the write is accepted.

Suites
------

``make test`` runs every suite of ``dv/sim.mk`` with assertions on and a fixed seed (``SEED``, 1 unless
given). The unit suites and the full-size top-level suites run on the team's simulator. Each reduced
top-level suite runs once on its Verilator build with line and branch coverage on, and that run gives both
its test results and its coverage (see Code coverage). The full-size top-level suites (``top_full``,
``regs_full``) are the exception, because the C++ compile of the full-size top's Verilator model did not
finish in an hour. ``make release-top`` runs the reduced top-level suites on the team's simulator as well,
before a release.

The long suites run as parts side by side: ``top_1`` to ``top_4``, ``stats_top_1`` to ``stats_top_3``,
and ``write_errors_1`` and ``write_errors_2``. Each part but the last names its test classes in
``dv/sim.mk`` and the last takes every other test of the module, so a new test joins the last part. The
parts are balanced by the tests' run times on Verilator. ``make test`` fails when a named class is not in
the module or when two parts name the same class. The suites ``top``, ``stats_top`` and ``write_errors``
run their whole module in one process, for single runs and the mutant rows that name their tests.

The top-level suites start from a random initial state. ``dv/sim.mk`` sets ``<suite>_RANDOM_INIT`` to
``ery_pce_top`` for every suite whose top level is ``ery_pce_top`` in the table below (the parts
take it over from their suite), and the simulator
gives every register of the top a random value drawn from ``SEED``. The top is two-state in these runs, which means that a register missed by
reset shows up as a wrong value and never as X. The testbench drives ``rst_n`` low before the first
clock edge, so the asynchronous reset acts on that random state. The unit suites do not set a random
initial state.

.. list-table::
   :header-rows: 1

   * - Suite
     - Top level
     - Size
     - Tests
   * - ``top_1`` to ``top_4``, ``top``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_top.py``
   * - ``top_full``
     - ``ery_pce_top``
     - full
     - ``dv/tests/test_top_full.py``
   * - ``update``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_update.py``
   * - ``profile``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_profile.py``
   * - ``profile_random``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_profile_random.py``
   * - ``protect``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_protect.py``
   * - ``stats_top_1`` to ``stats_top_3``, ``stats_top``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_stats_top.py``
   * - ``regs``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_regs.py``
   * - ``regs_full``
     - ``ery_pce_top``
     - full
     - ``dv/tests/test_regs_full.py``
   * - ``overflow_top``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_overflow.py``
   * - ``readback``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_read.py``
   * - ``cover``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_cover.py``
   * - ``write_errors_1``, ``write_errors_2``, ``write_errors``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_write_errors.py``
   * - ``soak``
     - ``ery_pce_top``
     - reduced
     - ``dv/tests/test_soak.py``
   * - ``cmd_parse``
     - ``ery_cmd_parse_tb``
     - reduced
     - ``dv/unit/test_cmd_parse.py``
   * - ``cmd_fetch``
     - ``ery_cmd_fetch_tb``
     - reduced
     - ``dv/unit/test_cmd_fetch.py``
   * - ``cmd_cpl``
     - ``ery_cmd_cpl_tb``
     - reduced
     - ``dv/unit/test_cmd_cpl.py``
   * - ``leaf_stage``
     - ``ery_leaf_stage_tb``
     - reduced
     - ``dv/unit/test_leaf_stage.py``
   * - ``stats``
     - ``ery_stats_tb``
     - reduced
     - ``dv/unit/test_stats.py``
   * - ``stats_full``
     - ``ery_stats_tb``
     - full
     - ``dv/unit/test_stats.py``
   * - ``ram``
     - ``ery_ram_tb``
     - both
     - ``dv/unit/test_ram.py``
   * - ``err_log``
     - ``ery_err_log_tb``
     - none
     - ``dv/unit/test_err_log.py``
   * - ``admit``
     - ``ery_admit_tb``
     - reduced
     - ``dv/unit/test_admit.py``
   * - ``scrub``
     - ``ery_scrub_lane_tb``
     - reduced
     - ``dv/unit/test_scrub.py``
   * - ``export``
     - ``ery_export_tb``
     - reduced
     - ``dv/unit/test_export.py``
   * - ``axi_wr_arb``
     - ``ery_axi_wr_arb_tb``
     - none
     - ``dv/unit/test_axi_wr_arb.py``
   * - ``read_back``
     - ``ery_read_back_tb``
     - reduced
     - ``dv/unit/test_read_back.py``
   * - ``overflow``
     - ``ery_overflow_tb``
     - reduced
     - ``dv/unit/test_overflow.py``
   * - ``overflow_full``
     - ``ery_overflow_tb``
     - full
     - ``dv/unit/test_overflow.py``
   * - ``ovf_mask_fifo``
     - ``ery_ovf_mask_fifo_tb``
     - reduced
     - ``dv/unit/test_ovf_mask_fifo.py``

``make builder-full`` builds three sets of 65,536 megaflows at full size with the tree builder alone, in
Python: single-tagged Ethernet-only megaflows with the VID and both MACs exact and the priority open,
tunnel-outer megaflows, and a mix of the IP mixes with both. It checks that each set fits the eight live
trees and the overflow table, that every Ethernet-only and tunnel-outer megaflow takes one entry, that a
forest of several profiles splits on the profile, and that the model answers 700 to 2,100 sampled keys of
every profile as an independent walk of the emitted node, slot and overflow writes does. It took 315 s
on an idle machine, over the two minutes that a step of ``make test`` may take, so it is a target of its
own outside CI.

Existing tests
--------------

The ``protect`` and ``stats_top`` suites add three checks to those above. A key that reads a row with a
single-bit error may get the error result or, once the scrubber has rewritten the row in its lane, the
answer without the error, and after that never the error again for that codeword. Every hit counts one
packet and its frame length towards the model's counters of its flow, and the host side of the export
ring takes records by their phase bit and rejects any write out of index order, with partial strobes,
with a wrong phase or into a full ring. Each test then flushes every flow it hit, and the records and
flush completions of each use of a flow must add up to its hits. A record counts towards the use in which
it reached host memory, or towards the next use when it arrived up to 64 cycles before the flush
completion, which may be written a few cycles after the flush is done.

The host memory can answer chosen write bursts with SLVERR or DECERR, by address range, by AXI ID or by
count (skip the first n matches, then fail one in k up to a limit), and it does not store the data of a
failed burst. When the host finds an entry with the old phase below the tail, that entry's write must have
failed and host memory must still hold what the entry held before, apart from the phase that the host
wrote into it on an earlier pass. An entry with the pass's phase must have been written with a good
response and must hold what the write carried. A failed record or flush completion still counts towards
the counter invariant with the counts that it carried on the bus, so counts that come back in a later
record or flush break the invariant. The ``write_errors`` suite replays every write response and every
write to IRQ_STATUS and IRQ_ENABLE through the model of these registers in ``dv/model/host_writes.py`` and
compares IRQ_STATUS, IRQ_ENABLE, the write-error counters and capture registers, CMD_COUNT, CMD_ERRORS,
``CPL_TAIL`` and ``EXP_TAIL`` in spans with no write response near them, and ``irq`` in every cycle except
the two either side of a change that the model gives. A capture register is compared only while its
IRQ_STATUS bit is set. At the end every entry of both rings in host memory must equal the last write to it
that received a good response, with the phase that the host wrote into it where a later write failed.

The host memory checks the write channel of the AXI4 master in every top-level test, counting bursts by
address handshake and by ``wlast``. ``awvalid`` of a burst must not be high before the burst's first
``wvalid`` has been, so the next burst's address never waits while data of the burst before it is still
to be accepted, and ``awvalid`` and ``wvalid`` must stay high with the same payload until they are
accepted. A test can have the host memory hold ``wready`` low for a number of cycles whenever write data
follows a cycle without it, on top of the random ready levels.

The unit testbench of the export unit plays both lanes' counter banks in Python, with hits, free read
phases, flushes whose two lanes arrive apart, admission's gaps and the host side of the export ring. It
checks every record's address, phase, format and sums, and that each hit ends in exactly one record or
flush completion or is still in a bank. The unit testbench of the write arbiter plays three write
clients, each with its own queue of bursts, and a write slave.

The unit testbench of the parser plays the token FIFO, the completion writer and the fence release. The
unit testbench of the command fetch gives it a completion credit far above its buffer, so the buffer
alone must bound its reads, and the one of the completion writer pushes records past the credit, so the
writer alone must keep a full ring unwritten. The unit testbench of the leaf stage drives one slot per
cycle and checks each key's tree result four cycles later. The unit testbench of the overflow table
plays the lane's slot chain and mask FIFO and checks every key result, read capture and scrub report
against a table model in Python that applies the slots in order. The one of the mask FIFO drives pushes,
commits, rollbacks and pops at random rates against a list of committed masks.

.. list-table::
   :header-rows: 1
   :widths: 9 19 30 26 16

   * - Suite
     - Test
     - Checks
     - Stimulus
     - Expected values
   * - ``top``
     - ``RegisterResetTest``
     - reset value of every register, TOKEN_SHARE keeping only values from 2 to 255
     - reads after reset, TOKEN_SHARE writes of 5, 1, 0, 255, 2 and 8
     - register map of the model
   * - ``top``
     - ``RegisterAccessTest``
     - STATUS while idle and while commands run, accepted ranges of the ring sizes, token share and
       maintenance share, byte strobes on the doorbells, ring base and size writes ignored while
       enabled or when the size would not hold a ring index
     - end-point writes with read-back, partial-strobe doorbells followed by the commands they
       release, base and size writes with and without enable
     - register map of the model and the interface specification
   * - ``top``
     - ``Table1Test``
     - the ten-rule, two-field example, with all ten flows hit and some keys missed
     - the example built with bin size 2 and depth 2, its keys twice
     - model
   * - ``top``
     - ``RandomAclTest``
     - answers for an ACL-like rule set built for 320 rules
     - keys at 0.8 per cycle, 75 % near the rules, output ready 95 % of cycles
     - model
   * - ``top``
     - ``RandomFirewallTest``
     - the same for a firewall-like set
     - keys in every cycle of bursts 300 cycles on and 100 off on average
     - model
   * - ``top``
     - ``RandomIpChainTest``
     - the same for an IP-chain-like set
     - as for the ACL set
     - model
   * - ``top``
     - ``UpdatesUnderTrafficTest``
     - inserts, leaf splits, deletes and flow rewrites in service, each kind at least once, and rebuilds
       into the spare with their tree-map swap where an insert needs one, over 4,000 keys
     - half of a firewall set installed, then 320 updates from the builder while a key enters lane 0 in
       every cycle and lane 1 in half of them, 40 % of the keys near the rules just changed
     - model, at each key's stamp
   * - ``top``
     - ``ValidationTest``
     - status of every malformed case and no side effect, CMD_COUNT, CMD_ERRORS, IRQ_STATUS and ``irq``
     - malformed commands aimed at an installed rule, tree-map writes that would take its tree out of
       service, fences and flushes with reserved bits and a flush of a flow out of range, with NOPs
       between, keys in every cycle of both lanes
     - validator of the model
   * - ``top``
     - ``ReadValidationTest``
     - status of every READ level in both lanes, accepted and rejected (RESERVED, BAD_TREE, BAD_LEVEL,
       BAD_ROW, BAD_FLOW and BAD_BATCH), the data of each accepted read at its token, no write for a
       rejected one, CMD_COUNT and CMD_ERRORS
     - 25 reads among NOPs, keys in every cycle of both lanes, lane 1 stalled for 150 cycles
     - validator of the model
   * - ``top``
     - ``OverflowPairTest``
     - one completion in ring order and one token for the two entries of an overflow write, and hits of
       the entry in both lanes from the stamp after it
     - NOP, OVF_WR, OVF_MASK, NOP, then a key of the entry in each lane
     - model
   * - ``top``
     - ``ErrorResultsTest``
     - error results of cause 1 and 2 while the errors are planted, and none once the rows are
       rewritten
     - ten-rule example with check-bit injection on, then a wildcard rule of another flow in an empty
       live tree, and double-bit errors in a rule slot and in a node, then the ten-rule keys before and
       after clean rewrites. A single-bit error would be corrected on a lookup's hint at a time that this
       test's scoreboard does not follow.
     - model
   * - ``top``
     - ``TreeMoveTest``
     - a rule moved between live trees with every key hitting its one flow index, also at the stamp
       where both copies are in place, error with cause 2 while a copy with another index is in the
       old slot or in the new row, and a copy in the spare tree ignored
     - ten-rule example, then the copy written to leaf row 0 of an empty tree, the delete and the
       second index added and removed in seven steps, 200 cycles apart, with a key of the rule in every
       cycle
     - model, and the answer of each step by stamp, with a key answered at every stamp of interest
   * - ``top``
     - ``LeafSplitUnderTrafficTest``
     - two leaf splits written as single tokens while keys on the old path enter in every cycle, keys of
       the moved rules hitting their flow at every stamp, keys of the new rule keeping the old answer
       until its last token, a key answered behind every token of the first split, and at least seven
       keys accepted in eight cycles
     - half of a 300-rule firewall set, then inserts from the other half until one splits a leaf, the
       first split submitted one token at a time and the second back to back
     - model, and each key's own rule
   * - ``top``
     - ``LeafDoubleErrorTest``
     - error with cause 1 and no flow index for every key on a leaf row with a double-bit error, hits
       for keys elsewhere, the row clean again after a rewrite, and LANE_ERRORS rising by the number of
       error results
     - ten-rule example with check-bit injection on, then a flow bit and a check bit flipped in a
       rule's slot, and data bit 0 and the overall parity bit flipped in an empty slot of the same row,
       each followed by a clean rewrite, with a key in every cycle weighted to the row's rules
     - model, and the answer of each step by stamp
   * - ``top``
     - ``FetchBusErrorTest``
     - BUS_ERROR with command id 0 and opcode 0 for every entry fetched with an error response, the
       failed entry taken as chained so that the rest of its batch and the command after it are
       aborted, no token from any of them, CMD_ERRORS rising by the failed and aborted commands, and
       LANE_TOKENS equal to the tokens accepted since reset
     - eleven commands with SLVERR on the first, the second or both beats of four entries, one of them
       inside a batch, with keys in every cycle of both lanes, the lost and aborted slot writes chosen
       to turn every key into a conflict if they landed
     - model, told which entries failed
   * - ``top``
     - ``ResetHandshakeTest``
     - every valid and ready output of the top low before the first clock edge of the start-up reset,
       in at least eight cycles of it and in every cycle of each later reset, the cycle in which
       ``rst_n`` falls included
     - resets of 1 and 6 cycles with commands outstanding, a register read posted and a key in every
       cycle of both lanes, then a reload
     - reset rule of the interface specification, model
   * - ``top``
     - ``BackpressureTest``
     - fixed latency after output stalls, admission resuming at once, tokens entering during a stall,
       in each lane
     - stalls of 1, 7 and 200 cycles under keys in every cycle of both lanes, those of lane 1 three
       cycles after those of lane 0, 12 writes during each 200-cycle stall
     - LAT, model
   * - ``top``
     - ``MidTrafficResetTest``
     - reset in mid-traffic with keys in flight in both lanes, a register access, doorbell and a key
       on each key input in the first cycle after the release, no key of either lane or fetch before
       ``init_done``, registers back at their reset values
     - 400 writes and a FENCE submitted, keys in every cycle of both lanes and lane 1's output stalled,
       reset for 12 cycles with the fence open, STATUS polled after the release, then the ten-rule
       example, and a NOP and a FENCE once ``init_done`` is read
     - register map of the model, model
   * - ``top``
     - ``SaturatedUpdatesTest``
     - at least seven keys in eight cycles in each lane with updates saturated, measured
     - keys in every cycle of both lanes and 60 flow rewrites of installed rules kept outstanding, over
       8,000 cycles
     - the specification's target, model
   * - ``top``
     - ``TokenBurstTest``
     - tokens queued behind saturated keys enter back to back once keys stop, with none lost,
       repeated or reordered
     - 18 rounds of 1 to 27 queued rule-slot writes, each with new content, and key gaps of 1, 2,
       3, 40 and 100 cycles, every written rule probed after each burst
     - model at each key's stamp, and the token count between the keys around each gap
   * - ``top``
     - ``WriteRateTest``
     - at least one table write every 5.75 cycles in each lane, and no key dropped by the key source,
       whose queue holds 64 keys, measured
     - keys at 297.6 Mpps on both lanes, a 256-entry command ring kept full of flow rewrites of
       installed rules, 256 cycles of host read latency
     - the specification's target, model
   * - ``top``
     - ``BurstyWriteRateTest``
     - as ``WriteRateTest``, with a source queue of ⌈L/N⌉ + B + 1 keys (30 at the reduced size),
       computed from the specification's rule for bursty sources
     - keys on both lanes in bursts of exactly 100 cycles at the full rate and gaps of exactly 93 cycles,
       which offer 297.6 Mpps, the ring kept full as above
     - the specification's target and queue bound, model
   * - ``top``
     - ``LaneDriftTest``
     - one lane ahead of the other by at least half the token FIFO depth, both by LANE_TOKENS and by the
       stamps of keys accepted in one cycle, every key answered at its stamp in its own lane, fences
       completing after the stalled results
     - keys in every cycle of both lanes, 60 flow rewrites kept outstanding with a FENCE after every
       120, and one lane's output stalled for 660 of every 860 cycles, three times per lane
     - model, fence rules
   * - ``top``
     - ``StampWrapTest``
     - stamps past 65,536, LANE_TOKENS of both lanes rising by exactly the tokens issued while both
       outputs are stalled, keys held in flight through the stall, LIVE_MASK0 and LIVE_MASK1 after the
       swap
     - the token stamp of both lanes' admission units planted 1,024 below 65,536 while no token is in
       flight, and the model given as many tree-map writes that leave the live mask unchanged, then
       2,048 tree-map writes during one output stall of both lanes, the last of them making the spare
       live, which holds a copy of the keys' rule under another flow index, then keys on that rule
     - model, conflict at the final stamp
   * - ``regs``
     - ``HeaderTest``
     - every offset, access code, reset value at both sizes, field position, width and range of
       ``include/ery_pce_regs.h``, the header built by the C compiler with every macro it prints, and the
       block's reset values, access types, strobes, address bits [1:0] and unmapped offsets
     - the header parsed and compiled, writes of patterns, range end points and doorbells to every
       register and of all ones to every unmapped offset
     - register table of the model
   * - ``regs``
     - ``SameCycleAccessTest``
     - a read accepted in the cycle of a write to the same register returning the old value
     - a read and a write presented together on six registers of each writable kind
     - specification
   * - ``regs``
     - ``RegisterHandshakeTest``
     - address and data taken in one cycle when presented apart, responses held by ``bready`` and
       ``rready``, reads and writes overlapping on the two channels
     - address or data delayed by 0 to 5 cycles, ready held low for 0 to 9 cycles, reads beside runs of
       writes
     - specification
   * - ``regs``
     - ``InterruptTest``
     - IRQ_STATUS bits 0 to 3 each set by its own event and cleared only by a one with the strobe of byte 0,
       ``irq`` in the cycle after each write and following IRQ_ENABLE, clears placed from 3 cycles
       before to 5 cycles after completion and export write responses
     - events of every bit, write responses 48 cycles after their data
     - Interrupts section of the specification
   * - ``regs``
     - ``WriteErrorRegisterTest``
     - IRQ_STATUS bits 4 to 6 each set by its own write error and cleared only by its own one, ``irq`` in
       the cycle after each enable and clear, CPL_WR_ERRORS, EXP_WR_ERRORS, READ_WR_ERRORS, the capture
       registers held while their bit is set and taken again after a clear, all zero after a reset
     - a failed completion twice, a failed export record, a failed second burst of an overflow read, a
       third failed completion after the clear
     - Interrupts and Write responses sections of the specification
   * - ``regs``
     - ``CounterTest``
     - lane, command and ECC counters, and LANE_KEYS between the results given and the keys taken while
       keys run
     - eight flows with a double error in one slot, rejected commands, keys at 0.6 per cycle with 20 %
       misses, then a single error scrubbed
     - model and scoreboards
   * - ``regs``
     - ``ElogWindowTest``
     - the log window in arrival order with location, repeats and prescaled time, pops with any strobes,
       reads of zero on an empty log, repeats leaving the ECC event bit clear and drops setting it, a
       pop of a full log making room, entries and drops adding up to ECC_UNCORRECTED
     - a single and a double error at walk indices 0 and 3, then 20 double errors in two lanes
     - specification
   * - ``regs``
     - ``RingRulesTest``
     - out-of-range CMD_TAIL and CPL_HEAD doorbells ringing nothing (CPL_HEAD on a full completion
       ring), ring base and size writes ignored while enabled, while a fence is held and while a sweep
       pass runs, EXP_SIZE refused below the consumer index
     - doorbells past each ring's size, base and size writes in each of those states
     - specification
   * - ``regs``
     - ``ExportDoorbellTest``
     - EXP_TAIL and ignored EXP_HEAD doorbells on a full export ring, exactly the freed records written
       after a valid one, LIVE_MASK0 and LIVE_MASK1 after tree-map writes
     - 32 flows hit while the host takes no record
     - statistics model
   * - ``regs``
     - ``TokenShareTest``
     - tokens and keys per window of each lane against ⌈W/N⌉ + B + 1 and W/N − 2 at N = 16, 10 and 6,
       and a write of 1 leaving N at 10
     - keys in every cycle, slot writes of the spare tree kept queued
     - slot scheduling rules
   * - ``regs``
     - ``MaintShareTest``
     - scrub pass time under saturated keys at M = 8 and 16, within 10 % of indices · N · M cycles
     - keys in every slot of both lanes, SCRUB_PERIOD 1, one double error at walk index 5,
       ECC_UNCORRECTED polled
     - slot scheduling rules
   * - ``regs``
     - ``FirstCycleAccessTest``
     - no handshake before the second clock edge, answers within 16 cycles, the reset value read and the
       write kept through initialization
     - a read and a write presented together in the cycle ``rst_n`` rises, in the first cycle after the
       internal release and held through the reset, after resets of 1, 12 and 6 cycles in mid-traffic,
       with an access cut by each reset
     - reset rules
   * - ``regs``
     - ``ResetValuesTest``
     - every register at its reset value during initialization and after it
     - every register moved away from its reset value (64-bit ring bases, sizes, counters, log and
       interrupts), then a 12-cycle reset in traffic
     - register table of the model
   * - ``regs_full``
     - ``FullSizeRegisterTest``
     - reset values at full size during and after initialization, CONFIG0 and CONFIG1 fields
     - register reads after reset
     - register table of the model, full configuration
   * - ``regs_full``
     - ``FullSizeRegisterUseTest``
     - every writable register, range and doorbell at the full ring sizes, read-only registers
       ignoring writes, both live masks after tree-map writes of all nine trees, lane and command
       counters
     - pattern writes with read-back, two tree-map writes, a rule-slot write to a row past the leaf
       rows, keys at 0.5 per cycle in both lanes
     - register table of the model, results and completions of the model
   * - ``cover``
     - ``CounterSaturationTest``
     - a flow's packets and bytes carried past their largest values: the flush returns both sums at
       their largest values with COUNT_ERROR, and a sweep record whose byte sum passes the largest
       value carries it with the error set
     - a lane 0 counter row planted 2 packets and 500 bytes below the largest values, six hits of 100
       bytes and a FLUSH, then rows of another flow planted in all four banks, one hit in each lane and
       a sweep
     - saturating counters of the statistics unit testbench's model, for every split of the hits
       between the banks
   * - ``cover``
     - ``CounterReadTimeTest``
     - the last-hit time of each bank returned by a counter read, between the timestamp of the last
       hit's handshake and that of the lane latency after it, zero in a bank that counted nothing, and
       with a timestamp prescale of 3
     - hits at known cycles in each lane in turn, a counter read and a FLUSH after each group
     - timestamps of the handshake cycles
   * - ``cover``
     - ``ElogSaturationTest``
     - ``ELOG_COUNT`` and the dropped count of ``ELOG_STATUS`` counting on from 0xFFF0 and stopping at
       0xFFFF
     - both planted at 0xFFF0, then 5 and 40 lookup events on a held entry, and the same numbers of
       events on a full log
     - lookup events of the model
   * - ``cover``
     - ``CounterWrapTest``
     - every lane counter, ``CMD_COUNT``, ``CMD_ERRORS`` and ``ECC_UNCORRECTED`` wrapping through zero
     - each planted a few counts below 2^32, then keys at 0.5 per cycle with hits, misses and double
       errors, and commands with two rejected
     - results, completions and lookup events of the model
   * - ``cover``
     - ``OpcodeOutputsTest``
     - every opcode, a lone OVF_MASK and an undefined opcode completing in ring order while both
       outputs are free, while lane 0's is stalled and while both are stalled
     - six hits waiting in each lane, the commands, then the stall released after 400 cycles
     - model
   * - ``cover``
     - ``CompletionFullTest``
     - the fetch stopping on a full completion buffer behind a held fence, with no completion written
       meanwhile, and no completion written into a full completion ring
     - lane 0's output stalled with hits in flight, a FENCE and 152 NOPs, then 296 NOPs with
       ``CPL_HEAD`` held
     - model
   * - ``cover``
     - ``EccMatrixTest``
     - the read-back, lookup and scrub events of a single and a double error in the root, a level-1
       node, a leaf slot and an overflow entry, and the read-back and statistics events of a counter
       row of each class
     - each error planted by injection, read back in lane 0, read by one key in lane 1, scrubbed with
       ``SCRUB_PERIOD`` 1, then rewritten clean
     - log locations of the interface specification
   * - ``update``, ``top_full``
     - ``BatchTooLongTest``
     - OK for a batch of exactly the largest size, for one closed by a NOP and for one-token batches
       closed by a NOP or a FENCE, BATCH_TOO_LONG for the token past it (a write or a closing FENCE) and
       BATCH_ABORTED for the rest, no token of a refused batch in either lane, the commands taken from an
       open fence on stopping at the completion buffer size (``CMD_HEAD``), and with the completion
       ring held nearly full by the host, the commands taken stopping at its room, and the fence
       completion only after the stall
     - flow rewrites of exact-port rules on leaf row 0 of every live tree, keys on those ports in every
       cycle of both lanes, then the refused batch again behind a FENCE while both outputs stall for 600
       cycles, with NOPs behind it so that the commands from the FENCE on are 8 more than the
       completion buffer holds
     - model at each key's stamp, LANE_TOKENS of both lanes
   * - ``update``
     - ``LargestBatchesTest``
     - no stamp inside any batch in either lane, keys at half the batch boundaries or more, lane 0 at
       least a largest batch ahead of lane 1, lane 1 holding ``tready`` low for exactly one run of the
       largest batch per batch, everything done within 6,000 cycles
     - ten back-to-back batches of the largest size, one closed by a FENCE, keys in every cycle of both
       lanes, lane 0 output stalled for 400 cycles
     - model, batch boundaries
   * - ``update``
     - ``BatchAbortTest``
     - the failing command's own status and BATCH_ABORTED for the rest of its batch, those after it
       unchecked, no token in either lane, CMD_ERRORS
     - six failing batches (BAD_ROW last, BAD_PREFIX then BAD_TREE in the middle, chained NOP, MAP_WR
       with a bit at ``trees``, chained FENCE, a largest batch and a BAD_ROW), each behind three single
       writes and ahead of a good batch, lane 0 stalled for 200 cycles once, then the longest failing
       batch while lane 1 lags a full token FIFO behind lane 0, and failed fetches taken as if chained,
       one in the middle of a batch aborting the rest of it and one that ended its batch aborting the
       next command up to its chain-clear end
     - model
   * - ``update``
     - ``LeafSplitTest``
     - moved rules hitting their flow at every stamp, the new rule keeping its old answer until the batch
       ends, no stamp inside the batch, keys right before and after it in both lanes
     - three leaf splits of a 300-rule firewall set built with bin size 4, each as one batch, keys of
       the split leaf in every cycle of both lanes, lane 1 stalled for 100 cycles in the third
     - model, and each key's own rule
   * - ``update``
     - ``FenceStallTest``
     - fence completion written only after the stall, hits on the deleted flow held in every stalled
       output from ahead of the fence, a second FENCE completing after the first, no token of the batch
       that the second FENCE closes entering lane 1 before the first fence is released in lane 0
     - delete and FENCE with both outputs stalled for 300 cycles, then lane 0 only, lane 1 only, then
       lane 0 with a batch of three writes closed by a second FENCE behind the first, the flow index
       reused after each completion
     - model, fence rules
   * - ``update``
     - ``MoveDoubleHitTest``
     - one flow index at every stamp of a move between live trees, conflict while a second index sits
       in the old slot or a third tree, a copy in the spare ignored, conflict from the exact stamp of the
       tree-map write that makes the spare live and none after the one that takes it out again,
       LIVE_MASK0 and LIVE_MASK1 after each, no stamp inside the move back done as one batch, keys at the
       end of every step in both lanes
     - an exact-port rule moved in single tokens 200 cycles apart, keys on its port in every cycle of
       both lanes, each output stalled for 100 cycles once
     - model, and the answer of each step by stamp
   * - ``update``
     - ``RebuildSwapTest``
     - LIVE_MASK0 and LIVE_MASK1 after each swap, keys of the rebuilt tree's rules hitting their flow
       before and after the swap in both lanes, no stamp inside the batched swap
     - an 80-rule ACL set, the fullest live tree rebuilt into the spare under keys in every cycle of both
       lanes and swapped by MAP_WR, twice, the second time into the tree the first swap freed and as one
       batch with the 15 writes before it
     - model, the builder's live mask
   * - ``update``
     - ``FenceAlignmentTest``
     - every fence completing only after the results ahead of it, with one key per lane placed so that
       the fence leaves the lane around that key's result handshake and no key is behind it, at least 8
       keys per lane ahead of their fence, the closest completion written within 8 cycles of the result
     - 64 FENCEs, one key per lane 16 to 79 cycles after each, outputs ready in 70 % of cycles
     - fence rules, model
   * - ``update``
     - ``RandomUpdatesTest``
     - every completion status as the model gives it, no stamp inside an accepted batch in either lane,
       each kind of step at least three times
     - 120 random steps: one to three single writes, batches of 2 to 16 tokens closed by a write, a NOP
       or a FENCE, failing batches with a malformed command at a random place, lone FENCEs, and MAP_WRs
       that make the spare live or not, with random output stalls of 1 to 150 cycles on either or both
       lanes and key rates changed per lane
     - model at each key's stamp, fence rules
   * - ``update``
     - ``FencePairTest``
     - completions in ring order, each FENCE or FLUSH completing only after every result ahead of it in
       both lanes, the first only after the lane 0 stall, no key of either lane at a stamp past the
       second FENCE or FLUSH accepted before every result ahead of the first has been accepted, and lane
       1 admitting keys behind every write between them meanwhile
     - a flow rewrite, a FENCE, two rewrites, a second FENCE and two rewrites, then the same with a
       delete and a FLUSH of the deleted flow in place of the second FENCE, keys of every rule in every
       cycle of both lanes, lane 0 stalled for 450 cycles and lane 1 for 200 from before the commands
     - model at each key's stamp, fence rules, flush counts of the statistics model
   * - ``update``
     - ``LeafEccTest``
     - with the spare's double error alone, every key hitting, an empty log and both ECC counters zero;
       with the single error, error results in both lanes until the lookup's hint has the row scrubbed,
       no key meeting it later than the specification's recovery bound and every key after it hitting;
       ECC_CORRECTED 2, ECC_UNCORRECTED equal to the uncorrectable events logged, the lookup entries
       with the model's repeat counts, one correctable scrub entry per lane for the live row, an
       uncorrectable scrub entry per lane for the spare's row, IRQ_STATUS bit 2
     - exact-port rules in tree 0, the same nodes in the spare and a double error in the spare's slot at
       the key's leaf row, then a single error injected into the live slot, keys of that slot in every
       cycle of both lanes, ``SCRUB_PERIOD`` 0
     - model, error log model
   * - ``update``
     - ``FlushRateTest``
     - cycles from one applied delete to the next, in each lane, at most 10 % above LAT + 20, no key
       behind a FLUSH admitted before every result ahead of the FLUSH ahead of it has been accepted,
       flush counts
     - 32 pairs of a delete and a FLUSH of the deleted flow on exact-port rules in trees 0 and 1, keys of
       every rule in every cycle of both lanes, outputs ready, sweep stopped, the first four pairs
       left out of the rate
     - the specification's flush rate, model, statistics model
   * - ``profile``
     - ``ProfileCompareTest``
     - keys of every profile on one set of container bits hit only the rule slot or overflow entry of
       their own profile, before and after slots and entries are rewritten with other profiles, and two
       slots of one profile on those bits give error cause 2, also at every step's stamp
     - a rule of profile 1 and one of profile 2 with equal value and lengths in one leaf row, overflow
       entries of profiles 1 and 2 with equal value and mask, three single-token or batched steps 150
       cycles apart, keys of profiles 0 to 3 in every cycle of both lanes
     - model, and the answer of each step by stamp and profile
   * - ``profile``
     - ``VlanPresenceTest``
     - untagged keys hit the untagged megaflow, VID-0 keys with PCP 0 and priority-tagged keys (VID 0,
       PCP 1 to 7) hit the VID-0 megaflow, VID-100 keys the trunk megaflow, VID-1 keys and keys of the
       other profiles miss, and no key gets a conflict
     - an untagged megaflow (tag presence bit, length 1) and a VID-0 megaflow (presence and VID, length
       13) of profile 1 on one port and destination MAC in one leaf row, a VID-100 megaflow in another
       tree, 60 keys in each lane with random EtherType, source MAC and inner tag
     - model, and the megaflow of each key
   * - ``profile``
     - ``ProfileSplitTest``
     - no stamp inside the split's batch in either lane, keys of all four profiles answered at the
       stamps before and after it in both lanes, the moved rules hitting their flow at every stamp and
       the new rules missing until the batch and hitting after it
     - a root split on the profile (dimension 13, threshold 1) over two leaf rows holding rules of
       profiles 0 and 1 and of 2 and 3 on the same container bits, copies in four new leaf rows, then one
       batch of a root on the profile, two level-1 split-leaf nodes on the profile (thresholds 0 and 2)
       and one new rule of each profile, then the deletes of the old rows, keys of every profile in every
       cycle of both lanes
     - model, and the answer of each rule by stamp and profile
   * - ``profile``
     - ``OverflowProfileTest``
     - keys of profiles 0 to 2 hit only the overflow entry of their own profile, every key of profile 3
       hits the catch-all entry of profile 3, an invalid catch-all of profile 0 hits nothing, an entry
       rewritten to another profile conflicts with that profile's entry (cause 2), and a valid catch-all
       of profile 1 takes every key of profile 1
     - entries of profiles 0 to 2 with one value and mask, an entry of profile 3 with mask zero and an
       invalid one of profile 0 with mask zero, three steps 150 cycles apart, keys of every profile in
       every cycle of both lanes
     - model, and the answer of each step by stamp and profile
   * - ``profile``
     - ``ProfileTreeMoveTest``
     - a tunnel-outer megaflow moved between live trees with every profile-2 key hitting its one flow
       index, also at the stamp where both copies are in place, error cause 2 while a copy with another
       index is in the old slot, profile-0 keys hitting the IP rule of the same bits throughout and keys
       of profiles 1 and 3 missing
     - a profile-2 rule (context, outer destination /120 of an IPv4-mapped address, VNI, VXLAN port) in
       tree 0 and a profile-0 rule of the same bits and another index in tree 2, the copy written to tree
       1, the delete and the second index added and removed in four steps 200 cycles apart, keys in every
       cycle of both lanes
     - model, and the answer of each step by stamp and profile
   * - ``profile``
     - ``ProfileReadBackTest``
     - reads of two rule slots and two overflow entries in both lanes before their writes, after them
       and after rewrites with other profiles, each the model's codeword at the read's token, with the
       profile bits (rule data [394:393], overflow data [690:689]) as written
     - writes of slots of profiles 1 and 3 and entries of profiles 2 and 3, then rewrites to profiles 2
       and 0, with 24 reads among them, keys in lane 0
     - model, and the written profiles
   * - ``profile``
     - ``ProfileNodeValidationTest``
     - OK for a split on dimension 13 with threshold 3, BAD_NODE for threshold 4 and above and for
       dimensions 14 and 15 on split nodes and split leaves, RESERVED for dw3 [18:17] on NODE_WR, MAP_WR
       and NOP and for dw3 [19] on SLOT_WR, LANE_TOKENS of both lanes rising by the accepted commands
       only, CMD_ERRORS by the rejected ones, and every probe key of every profile answering the same
       before and after
     - rules of profiles 0 to 3 on one port in one leaf row, 14 node and reserved-bit cases among keys
       in every cycle of both lanes, probes of every rule under every profile in both lanes before and
       after
     - model, the planned statuses
   * - ``profile``
     - ``ProfileEccTest``
     - a single error in either profile bit of a rule slot (cause 1) and of an overflow entry (cause 3)
       gives error results in both lanes until the scrubber corrects it, ECC_CORRECTED rising by two,
       and a double error in both profile bits gives error results until the row is rewritten, with
       ECC_CORRECTED unchanged and ECC_UNCORRECTED equal to the logged uncorrectable events, the scrub and
       lookup log entries the model gives, and no key of another profile or group ever hitting the
       rule's or entry's flow
     - a profile-1 rule slot on a leaf row that every key reads and a profile-2 overflow entry, errors
       planted by injection at bits 393, 394, 689 and 690 and at both bits of each, keys of every profile
       at half rate in both lanes, the scrub walk run for one pass for the double errors
     - model, error log model
   * - ``top_full``
     - ``FullSizeProfileTest``
     - every answer of keys of every profile as the model gives it, every key of both lanes at exactly
       LAT, LAT at most 48, hits of profiles 0, 1 and 2 in each lane
     - a forest of 150 ACL, Ethernet-only and tunnel-outer megaflows from the mixed generator at full
       size, 300 keys of profiles 0 to 3 on both lanes, with 20 flow rewrites while the keys run
     - model, the specification's limit
   * - ``profile_random``
     - ``ProfileMixAclTest``
     - every result of both lanes against the model at its stamp (order, tag, stamp, latency and answer),
       a forest that splits on the profile (dimension 13) after its first build, more than 10 placed rules
       of each profile, and more than 20 hits and 20 misses of each profile in each lane
     - one forest of an ACL mix (profile 0), Ethernet-only (profile 1) and tunnel-outer (profile 2)
       megaflows, and copies of 40 IP rules as profile 3 with other flow indices, a quarter held back;
       110 random steps of inserts with leaf splits, deletes, flow rewrites, batches of up to 14 tokens of
       rewrites and overflow writes closed by a FENCE at times, rebuilds into the spare with a map swap,
       overflow writes that hold a held-back rule, repeat a tree rule with its own or another flow index,
       or clear the entry, double-bit errors planted in an overflow entry or a rule slot and written clean
       60 to 200 cycles later, and output stalls of one or both lanes; keys in both lanes near the rules
       and entries of their own profile, a fifth of them inside a rule's prefixes with another profile,
       and random keys of every profile
     - model
   * - ``profile_random``
     - ``ProfileMixRebuildTest``
     - as ``ProfileMixAclTest``
     - as ``ProfileMixAclTest`` with an IP-chain mix, 80 steps, fewer inserts and more rebuilds and batches
     - model
   * - ``top_full``
     - ``FullSizeLatencyTest``
     - LATENCY, CONFIG0 and CONFIG1 at full size, every key of both lanes at exactly LAT, LAT at most 48
     - the ten-rule example at full size on both lanes, with 40 flow rewrites while the keys run
     - configuration, model, the specification's limit
   * - ``top_full``
     - ``FullSizeReadTest``
     - reads at the ends of the full-size tables in both lanes (the spare's root, level 11 row 1023,
       leaf row 1279 slot 7, the counters of flow 65535 and of a hit flow, the tree map and overflow
       entry 127), before and after writes to those rows
     - the ten-rule example, writes of the spare's root, the last node and leaf rows and the last
       overflow entry, keys in lane 0
     - model
   * - ``protect``
     - ``ScrubSingleErrorTest``
     - error results while a single-bit error sits in a node row and then in a rule-slot row, the right
       answer once the scrubber has run, ECC_CORRECTED rising by one per lane, one scrub entry per lane
     - injection in the write of a level-1 node and of a slot, keys of every flow at 0.5 per cycle in
       both lanes, scrubber started after 400 cycles
     - model, scrub rule
   * - ``protect``
     - ``LeafDoubleErrorLogTest``
     - error results on a leaf row with a double-bit error, lookup entries with exact repeat counts,
       scrub entries found on every pass, no correction, ECC_UNCORRECTED equal to the events logged, an
       empty log after a clean rewrite
     - two bits flipped in a rule's slot, keys in both lanes, scrubber running, then a rewrite
     - model, error log model
   * - ``protect``
     - ``ScrubDuringReadTest``
     - a rewrite admitted while the scrub read of its row is in flight cancels the correction, so no
       key sees the old flow, and scrub findings exceed corrections
     - a single-bit error planted in one slot and the slot rewritten with another flow six filler
       tokens later, over and over for 5,000 cycles, keys on the slot at 0.1 per cycle
     - model, scrub rule
   * - ``protect``
     - ``ScrubBeforeWriteTest``
     - the same with the rewrite landing after the scrub read has returned and before the scrub write
     - as above for 7,000 cycles with five filler tokens and keys in every cycle of both lanes, so that
       each scrub write waits for a maintenance opportunity
     - model, scrub rule
   * - ``protect``
     - ``ScrubOtherRowTest``
     - writes to another row index leave the correction in place, ECC_CORRECTED 2, the other row
       holding the last write
     - a single-bit error in one slot and a write to a slot of another row index every few cycles
     - model
   * - ``protect``
     - ``HotRowErrorTest``
     - at most six log entries for a double error read in every cycle and a single error at the same
       row index in another tree, exact lookup repeat counts, the single error corrected in both lanes
     - keys in every cycle of both lanes on the hot row for 6,000 cycles, scrubber with MAINT_SHARE 2,
       then a key path to the corrected row
     - model, error log model
   * - ``protect``
     - ``MaintenanceProgressTest``
     - export records and a scrub correction under saturated hits and updates, and in each lane at
       least 7W/8 − B − 1 key handshakes in every window of W cycles inside the 6,000 measured, for
       every W that is a multiple of 8 (B = 16 at reduced size, TOKEN_SHARE read as 8). A cycle of the
       span with no key offered or with the output stalled fails the test. The span, the window of
       least margin and the tokens between its keys, counted from their stamps, are logged
     - keys in every cycle hitting eight flows, started when a sweep pass has just passed a marker flow
       below them, 40 writes outstanding, a single-bit error in a row that no key reads, 6,000 cycles
     - the specification's slot bound, statistics model
   * - ``protect``
     - ``ErrorLogFullTest``
     - sixteen entries held with their repeats, every other event counted as dropped, ECC_UNCORRECTED
       equal to the events held and dropped, ``irq`` for bit 2
     - double-bit errors in leaf rows 0 to 9 of a tree that no key walks, several scrub passes
     - error log rules
   * - ``protect``
     - ``RootRecoveryTest``
     - no key of either lane meeting a root's single-bit error when admitted more than
       4·M·(N + 1) + 2·B + 2·LAT + 8 cycles after the first error result, ECC_CORRECTED rising by two
     - the root of a tree with every key's path rewritten with one flipped bit, keys at 0.5 per cycle,
       SCRUB_PERIOD 0 and then 100,000
     - scrub rule
   * - ``protect``
     - ``ScrubResetTest``
     - reset while the scrubber logs a double error, SCRUB_PERIOD, the ECC counts and ELOG_STATUS zero
       in the first cycle after it, clean tables, a scrub correction afterwards
     - keys at 0.5 per cycle, a 12-cycle reset, register reads, ring set-up and keys at the release
     - register map, model
   * - ``stats_top``
     - ``CounterInvariantTest``
     - the counter invariant with hits on one flow in every cycle of both lanes
     - 4,000 cycles of saturated hits, sweep running, three flushes of the flow
     - statistics model
   * - ``stats_top``
     - ``SweepHitTest``
     - a record of a flow read while both lanes hit it in every cycle, confirmed by a cover point
     - sweep passes timed from a marker flow, both lanes saturated on the flow just before the pass
       reaches it
     - statistics model
   * - ``stats_top``
     - ``SweepSameCycleTest``
     - the sweep's read of each of the flow's four banks in a cycle in which the other lane's bank of the
       same parity takes a hit of the flow and a hit of the flow is in flight in the read bank, found by
       a cover point, and the record and a FLUSH right after it equal to the hits in both lanes
     - sweep passes timed from a marker flow, both lanes saturated on the flow just before the pass
       reaches it, a two-cycle hole in each lane's keys once per pass
     - statistics model
   * - ``stats_top``
     - ``CounterForwardTest``
     - 3,000 keys on one flow in consecutive cycles of one lane all counted
     - keys pushed back to back, sweep running
     - statistics model
   * - ``stats_top``
     - ``CounterForwardDeepTest``
     - hits on two flows interleaved in one bank's read phases with a third flow in the other bank
     - 2,000 keys per lane, even slots on A or B and odd slots on C
     - statistics model
   * - ``stats_top``
     - ``FlushHitTest``
     - hits ahead of each FLUSH in its completion and hits behind it in the next, exactly, with no record
     - saturated hits in both lanes, four flushes 700 cycles apart, sweep stopped
     - statistics model
   * - ``stats_top``
     - ``FlowReuseTest``
     - the flush returning the counts of the first use and the records after it only those of the
       second
     - hits, delete, FLUSH, a new rule under the same index in another leaf row, hits, with TS_PRESCALE
       99 so that last-hit times count in ticks of 100 cycles, and a host memory that raises AWREADY
       only once write data waits
     - statistics model
   * - ``stats_top``
     - ``FlushHeldRecordTest``
     - the counts of a record held on a full export ring in the flush completion, and no record of the
       flow once the ring is freed
     - the ring filled to 28 free entries, one hit on each of 28 lower flows and eight on the flow, then
       FLUSH
     - statistics model
   * - ``stats_top``
     - ``FlushIssuedRecordTest``
     - the flush completion after the response of a record write issued before it, record and flush
       adding up to the hits
     - as above, one entry freed and a write response latency of 600 cycles, then FLUSH
     - statistics model
   * - ``stats_top``
     - ``SweepProgressTest``
     - every flow exported under saturated hits and updates, the sweep's pace measured against the
       stated pass time, seven keys in eight cycles less the saved credit
     - keys in every cycle on eight flows from 40 to 131, started as a pass passes a marker flow, 40
       writes outstanding, MAINT_SHARE 2
     - statistics model, the specification's target
   * - ``stats_top``
     - ``ExportFullTest``
     - no count lost and no record written twice or into a full ring
     - hits at 0.2 per cycle on 84 flows in three trees, with the host taking no record until the ring
       has been full for 2,000 cycles
     - statistics model, ring rules
   * - ``stats_top``
     - ``SweepResetTest``
     - reset during a sweep, EXP_TAIL and SWEEP_PERIOD zero in the first cycle after it, no export write
       before the ring is set up again, counts from zero afterwards
     - keys at 0.5 per cycle, a 12-cycle reset, register reads, ring set-up and commands at the release
     - register map, statistics model
   * - ``stats_top``
     - ``FlushStallTest``
     - a FLUSH completing only after every result ahead of it has been accepted, with both outputs and
       then one stalled, and counting every hit among them
     - keys in every cycle on the flow, a 300-cycle stall, then a delete and FLUSH
     - statistics model
   * - ``stats_top``
     - ``FlushPartialSweepTest``
     - no count lost or doubled and no record of a use after its flush, with flushes that open while
       the sweep has read part of the flow's banks, which the ports cannot show and repetition makes
       likely
     - keys at 0.3 per cycle in both lanes, a FLUSH of the flow every 20 to 200 cycles for 20,000
       cycles while the sweep passes it about every 2,600 cycles
     - statistics model
   * - ``stats_top``
     - ``FlushSweepTieTest``
     - the counter invariant, and records and flushes on both sides of the boundary, for flushes that
       open in the cycles in which the sweep reads the flow and issues its record
     - a FLUSH of a hit flow doorbelled before the flow's record is due, at offsets 8 cycles apart until
       the flush takes the pass's counts and then cycle by cycle across that step, with passes timed
       from the record of the pass before
     - statistics model
   * - ``stats_top``
     - ``CounterPoisonTest``
     - the record after a double-bit error in a counter row carrying the error and the counts since,
       later records exact, the statistics events logged
     - the error planted in both banks of lane 0 through the counter macro models, hits in both lanes
     - statistics model, error log model
   * - ``stats_top``
     - ``HeldFenceTokenCountTest``
     - LANE_TOKENS of both lanes counting a FENCE, and then a FLUSH, while its completion is held by
       the stall, and not counting it again at the release
     - keys in every cycle of both lanes, both outputs stalled for 600 cycles, the FENCE or FLUSH issued
       once the result buffers hold results ahead of it
     - token count of the model, Registers section of the specification
   * - ``stats_top``
     - ``PrescalePhaseTest``
     - ELOG_TIME of single lookup events equal to the model's timestamp two cycles after the event's
       arrival, which reads of ECC_UNCORRECTED back to back bracket to a few cycles
     - TS_PRESCALE 0, then 999, 9 written below the running count, 99 written above it and a value
       30 above the count, with events placed just before and after the ticks that the rule gives
     - timestamp model (``dv/model/stats.py``) from every TS_PRESCALE write the testbench makes
   * - ``stats_top``
     - ``SweepRestartTest``
     - the running pass ending after the flow being read when zero is written to SWEEP_PERIOD, the next
       pass starting at flow 0 and going up only after the nonzero write, the counter invariant
     - 64 flows with one exact rule each in two trees, keys in every cycle of both lanes, TOKEN_SHARE and
       MAINT_SHARE at their reset values, SWEEP_PERIOD 1, zero written at the record of flow 24 and 1
       written again 300 cycles and then 4 cycles after the zero is accepted
     - statistics model, Flow statistics and export section of the specification
   * - ``overflow_top``
     - ``OverflowBackToBackTest``
     - every key of both lanes, no key inside a batch, LANE_TOKENS, lane 0 leading by the mask FIFO depth
     - overflow writes back to back, two to one entry, two in one batch and one entry twice in one batch,
       lane 0 stalled at its output and lane 1 offered a key in every cycle
     - model at each key's stamp
   * - ``overflow_top``
     - ``OverflowNeighbourKeysTest``
     - keys on both sides of every write, each answered at its stamp
     - 40 single writes to one entry under keys on it in every slot of both lanes
     - model at each key's stamp
   * - ``overflow_top``
     - ``OverflowLargestBatchTest``
     - largest batches of overflow writes applied whole, lane 1 holding ``tready`` low for exactly the
       batch length, a batch one token longer (17 writes, or 16 and a FENCE) refused with BATCH_TOO_LONG
       and no token
     - batches back to back, one closed by a FENCE, keys in every cycle of both lanes, lane 0 stalled
     - model and its validator
   * - ``overflow_top``
     - ``OverflowMegaflowTest``
     - answers of a megaflow set split between the trees and the overflow table, the double hit of a
       move, cause 2 for a second flow index in the table and across it
     - a vSwitch-like set with a fixed seed and 16 overflow entries, 40 random moves, half of them as one
       batch of tree and overflow writes, then one holed-mask megaflow moved into a tree and back, two
       overlapping entries
     - model, and a directed answer per step for its keys
   * - ``overflow_top``
     - ``OverflowWriteRateTest``
     - at least one overflow write every 5.75 cycles in each lane, measured
     - overflow writes only from a 256-entry ring behind 256 cycles of host read latency, keys at 297.6
       Mpps on both lanes
     - the specification's target, model
   * - ``overflow_top``
     - ``OverflowRollbackTest``
     - no rolled-back mask left in either lane's mask FIFO, so later overflow writes keep their answers
     - batches of overflow and rule-slot writes failing at a pair (BAD_ROW, BAD_FLOW, RESERVED in the
       OVF_MASK, an OVF_WR followed by a NOP), at BATCH_TOO_LONG and on a failed fetch of an OVF_MASK
       entry, each followed by good overflow writes
     - model at each key's stamp
   * - ``overflow_top``
     - ``OverflowResetTest``
     - no entry or mask surviving a reset, overflow writes and keys from the first cycle after it
     - reset while masks wait for a lagging lane, then overflow writes with new masks
     - model
   * - ``overflow_top``
     - ``OverflowSingleErrorTest``
     - cause 3 until the lookup's hint has the entry corrected, ECC counts and the error log, a walk
       correction of an entry no key met, an overflow entry and a spare leaf row at one index each
       corrected by one scrub and found once
     - single errors in a mask, value, flow, valid, check and the parity bit, and in an invalid entry
     - model at each key's stamp
   * - ``overflow_top``
     - ``OverflowCauseOrderTest``
     - cause 1 on the leaf row, then cause 3 until the entry is corrected, and only then cause 2
     - a leaf double error that some keys read, a single error in an overflow entry and a second flow
       index on a tree rule from the overflow table, at once
     - model
   * - ``overflow_top``
     - ``OverflowDoubleErrorTest``
     - cause 3 from the key behind the write on until the host rewrites the entry, uncorrectable events
       from scrubs and lookups, no correction, ECC counts and the log, equal injection positions writing
       clean
     - double errors planted in valid and invalid entries, then a rewrite
     - model at each key's stamp
   * - ``overflow_top``
     - ``OverflowScrubRaceTest``
     - no key seeing the corrected old entry after a rewrite, some corrections cancelled
     - one entry planted with a single error and rewritten with another flow three overflow writes later,
       over and over, SCRUB_PERIOD 1
     - model at each key's stamp
   * - ``overflow_top``
     - ``ScrubWalkFromResetTest``
     - both rows corrected in both lanes (ECC_CORRECTED, read-back of both lanes) and logged by scrubs
       within one pass at the reset value of SCRUB_PERIOD, R · (SCRUB_PERIOD + 2·LAT + 8) cycles from
       ``init_done``, then keys answered without errors
     - no write to SCRUB_PERIOD, single-bit errors injected after reset into the last leaf row of the
       spare tree and into the last overflow entry, which nothing else writes, keys only once both are
       corrected
     - register model, model at each key's stamp
   * - ``readback``
     - ``ReadEveryTableTest``
     - the root, every node level, a rule slot, counters, the tree map and an overflow entry read in each
       lane at the token's position, the slot of each rewrite read right behind it
     - 12 rounds of 14 reads among flow rewrites, tree-map writes and flushes of a 160-rule firewall set,
       lane 0 keys in every cycle, lane 1 at 0.7 with output ready 90 %, one 120-cycle stall
     - model at each read's token
   * - ``readback``
     - ``ReadRandomTest``
     - every read at its token and every status
     - 140 random steps of reads, writes, batches with reads beside them, failing batches that a READ
       ends, fences, flushes, MAP_WR, failed data writes and a held completion ring, into buffers above
       2^63, keys in every cycle of lane 0 and at 0.6 in lane 1, outputs ready 92 %, AWREADY 70 % and
       only once data waits, WREADY 80 %
     - model
   * - ``readback``
     - ``ReadBesideBatchTest``
     - reads right before and right after a batch in each lane seeing none and all of it, every table
       kind next to the batch in turn
     - 12 batches that rewrite a leaf row, the spare's root and a level-2 node, an overflow entry and the
       tree map, keys in every cycle of both lanes
     - model
   * - ``readback``
     - ``ReadCounterTest``
     - counter reads right before and after each FLUSH of the flow, each waiting for gaps in the banks
     - FLUSHes of one flow with reads around them in both lanes, keys of other flows in every slot of
       both lanes
     - model
   * - ``readback``
     - ``ReadStallTest``
     - reads of every kind completing while both outputs stall, counter reads counting the hits held in
       the result buffers
     - an 800-cycle stall of both outputs with full result buffers
     - model
   * - ``readback``
     - ``ReadErrorTest``
     - single and double errors in nodes, slots and roots read back unchanged with their class, one read-
       back event per row and lane with exact repeats, ECC_UNCORRECTED, clean after a rewrite
     - injection on rows that no key reads, each read twice in lane 0 and once in lane 1
     - model
   * - ``readback``
     - ``ReadScrubTest``
     - the planted or the corrected codeword of a node, a rule slot and an overflow entry, never the
       planted one again in that lane, the scrubber's corrections and ECC_CORRECTED (4) unchanged by the
       reads
     - single errors in rows that the scrubber corrects, read while it runs
     - model, scrub rule
   * - ``readback``
     - ``ReadLaneTest``
     - lane selection of table reads, the corrected codeword from lane 0 and the planted one from lane 1
     - a single error in a rule slot, keys on it in lane 0 only, SCRUB_PERIOD 0, reads in both lanes
     - model, scrub rule
   * - ``readback``
     - ``ReadCounterErrorTest``
     - counter banks with a single and a double error read raw with the class of each bank, events with
       the bank as slot, once per bank and read, lane 1 clean
     - rows of lane 0 planted through the counter macro models
     - model
   * - ``readback``
     - ``ReadOverflowTest``
     - overflow entries read around overflow writes, clean and with planted errors, 128 bytes written to
       a buffer aligned to 64 bytes and not to 128
     - overflow writes in both lanes, keys stopped for the errors
     - model
   * - ``readback``
     - ``ReadBusErrorTest``
     - BUS_ERROR with the READ's own command id and opcode after the error response, reads around it OK,
       CMD_ERRORS, IRQ bit 1
     - SLVERR on the first or the second 64-byte part of a data write
     - model
   * - ``readback``
     - ``ReadResetTest``
     - no write of an abandoned read after a reset, STATUS in the first cycle after it, reads of every
       kind afterwards
     - reset with 12 reads waiting for 300-cycle write responses, register accesses, a doorbell and keys
       in the first cycle after it
     - model
   * - ``readback``
     - ``ReadBatchTest``
     - BAD_BATCH for a chained READ and for a READ after one, two and a largest batch of chained writes,
       the batch aborted with no token, reads right before and after a good batch OK
     - bait writes that would turn keys into conflicts if applied, lane 0 stalled for 200 cycles
     - model
   * - ``write_errors``
     - ``CompletionWriteErrorTest``
     - CPL_TAIL, IRQ_STATUS bits 0, 1 and 4, ``irq``, CPL_WR_ERRORS, CPL_WR_ERR_INDEX, CMD_COUNT,
       CMD_ERRORS and ``STATUS.cmd_idle``, failed entries keeping their old contents in both passes of the
       ring, the counts of failed FLUSH completions lost, later commands, keys, records and flushes correct
     - 34 rounds of flushes, fences, rejected commands, batches, NOPs and rewrites under keys at 0.6 in
       both lanes and the sweep, with eight ring indices failed in every pass, one completion in five
       by ID, four DECERR in a row, and the completion of chosen commands failed
     - model
   * - ``write_errors``
     - ``ExportWriteErrorTest``
     - EXP_TAIL, IRQ_STATUS bits 3 and 5, ``irq``, EXP_WR_ERRORS and EXP_WR_ERR_FLOW, failed entries
       keeping their old contents, a FLUSH waiting for the error response of its flow's record and
       carrying none of its counts, no count of a failed record in a later record or flush
     - one flow's record failed with responses 200 cycles late, then 32 flows under keys at 0.3 with
       flushes beside the sweep for over one pass of the ring, four ring indices failed in every pass,
       one record in three by ID and five DECERR in a row, then the ring held full with one record in two
       failed
     - model
   * - ``write_errors``
     - ``ReadWriteErrorTest``
     - BUS_ERROR for every READ with a failed burst after both bursts were written, READ_WR_ERRORS by
       burst, IRQ_STATUS bit 6, ``irq``, reads of every kind correct afterwards
     - 64 reads of every kind among rewrites under keys at 0.7, with four buffers failed, one burst in
       four by ID and six DECERR in a row across overflow reads and consecutive reads
     - model
   * - ``write_errors``
     - ``MixedWriteErrorTest``
     - all of the above at once, every writer failed at least once
     - runs of six failures whatever the writer and one write in seven, on a write channel with AWREADY
       60 % and only once data waits and WREADY 70 %, keys at 0.3, reads, flushes, fences and the sweep
     - model
   * - ``write_errors``
     - ``WriteErrorClearTest``
     - an error taken in the cycle of a clear of bit 4 or 5, or later, setting the bit again and storing
       its own index or flow, an earlier one cleared with the bit
     - clears placed from 3 cycles before to 3 cycles after completion write errors, and from 2 before
       to 2 after export write errors, with responses 40 cycles after their data
     - model
   * - ``write_errors``
     - ``IndexFailsTwiceTest``
     - each failed write taken as lost and each good one as written by its phase alone, the second
       failure of an index found by the phase that the host wrote at the first, host memory, the
       registers and the counter invariant as in ``CompletionWriteErrorTest``
     - completion index 40 and export index 5 failed on the second and third passes of their rings,
       completion index 3 on the first two, under keys at 0.2 on 84 flows in three trees and a
       continuous sweep
     - model
   * - ``write_errors``
     - ``EntryInFlightTest``
     - an entry whose write waits for its response showing the old phase while ``CPL_TAIL``
       (``EXP_TAIL``) is below it, the tail passing it after the response, and the host taking the
       entry as written or, when the write failed, as lost
     - write responses 300 cycles after their data, eight single NOPs on the first and second passes of
       the completion ring and five records on the first and second passes of the export ring, four of
       the NOPs' completions and two of the records failed
     - model
   * - ``write_errors``
     - ``WriteChannelOrderTest``
     - the write channel rules of the host memory on every burst, each completion, the read data of
       every table, the two bursts of each overflow read, and records, counts and registers as in
       ``CompletionWriteErrorTest``
     - a host memory holding WREADY low for five cycles whenever write data follows a cycle without it,
       AWREADY high: 40 NOPs back to back, 24 reads with 12 of overflow entries among NOPs, then the
       sweep under keys at 0.5 with NOPs, rewrites and reads and WREADY 70 % on top
     - model
   * - ``soak``
     - ``RandomSoakTest``
     - every result, completion, read buffer, export record and flush count as in the ``readback``,
       ``stats_top`` and ``overflow_top`` suites (a key that reads a tree row with a single-bit error
       while an overflow entry fails may also get cause 3, once its lane has corrected the tree row,
       and never cause 1 for that row again), every batch meant to fail failing whole, LANE_KEYS,
       LANE_HITS, LANE_MISSES, LANE_ERRORS and LANE_TOKENS of both lanes, and progress within a cycle
       budget of 2,000 cycles a step, so that a hang fails the test
     - random steps of every host command: rule-slot rewrites with a read of the slot beside them,
       inserts that split leaves, deletes, batches of up to 14 tokens mixing rewrites and overflow
       writes and closed by a write, NOP, FENCE or FLUSH, failing batches of slot and overflow writes
       broken by a bad row, bad prefix, bad tree map, chained NOP or FENCE, a READ or one token too
       many, overflow writes, rebuilds into the spare and their swap, single and batched, tree-map
       writes, fences and flushes with both outputs stalled, one output held for 300 to 700 cycles
       while batches of 15 tokens and a failing batch of 16 pass, reads of every table (of a flow's
       counters only behind a flush made while the sweep is stopped, where the count is exact),
       single- and double-bit errors planted in rule slots, nodes and overflow entries and rewritten
       clean, error responses to completion, export and read data writes, the export ring held until
       full with flushes and a fence behind it, the completion ring filled behind a held head, the
       sweep started and stopped, TOKEN_SHARE, MAINT_SHARE and TS_PRESCALE written, key rates and
       output readiness changed per lane. The rule set is an ACL, firewall or IP-chain mix of at most 64 flows drawn
       from the seed. ``ERY_SOAK_STEPS`` sets the number of steps, 24 unless given
     - model at each key's and read's token, statistics model
   * - ``cmd_parse``
     - ``validation_rules_in_order``
     - every validation case in the order of the status table, with injection off and on, and overflow
       write pairs
     - the model's list of validation cases
     - model
   * - ``cmd_parse``
     - ``entry_order_and_bus_errors``
     - outcomes that depend on the entry before, and entries fetched with an error response
     - the model's sequence cases, then 400 random entries, 15 % of them with a bus error
     - model
   * - ``cmd_parse``
     - ``builder_streams``
     - every command of whole builder streams accepted, every token exact
     - the ten-rule example and ACL and IP-chain builds
     - model
   * - ``cmd_parse``
     - ``malformed_commands``
     - status and token of corrupted commands under backpressure, at least ten different statuses
     - 3,000 random writes, 60 % with one to three flipped bits, random FIFO space and completion ready
     - model
   * - ``cmd_parse``
     - ``injection_positions``
     - flips at both ends of the node and rule codewords, one or two positions, equal positions
       cancelling
     - writes with chosen positions and injection enabled
     - SECDED encoder of the model
   * - ``cmd_parse``
     - ``batches_commit_and_roll_back``
     - commit and rollback of the largest batch, of one token too long, of the largest batch closed by a
       NOP and by a FENCE, of batches failing in the middle and in their last command, chained NOP,
       FENCE, FLUSH and READ, MAP_WR in batches and an undefined opcode in a batch, at least six
       rollbacks
     - directed streams with FIFO space and completion ready at 100 % and 60 %
     - model
   * - ``cmd_parse``
     - ``batch_bus_errors``
     - batches cut by fetch errors
     - 40 random batches of 1 to 18 commands, 8 % of the entries fetched with an error response
     - model
   * - ``cmd_parse``
     - ``map_fence_flush_validation``
     - tree-map masks at and above ``trees``, reserved bits of MAP_WR, FENCE and FLUSH in every word,
       flush flows at and above ``flows``, fences back to back
     - directed commands, the fence release signal 1 to 30 cycles after each fence completion
     - model
   * - ``cmd_parse``
     - ``fence_holds_the_next``
     - the writes between two fences pushed and completed, the second FENCE and everything behind it
       held until the first is released
     - FENCE, 6 writes, FENCE, 6 writes with the release 300 cycles late, then 30 batches ended by
       fences under 60 % backpressure
     - model
   * - ``cmd_parse``
     - ``random_batches``
     - nothing lost, duplicated or reordered in random batch streams
     - 800 commands, 70 % chained, with fences, tree-map writes, NOPs and flushes, 5 % bit flips, runs
       of the largest batch length, random backpressure and fence release delays
     - model
   * - ``cmd_parse``
     - ``stalls_on_tokens_and_completions``
     - nothing lost, duplicated or reordered through long stalls
     - FIFO space or completion ready in 5 % or 10 % of cycles
     - model
   * - ``cmd_parse``
     - ``reset_in_traffic``
     - no push, commit or completion in reset, nothing from before the reset afterwards
     - reset in a stream under 50 % backpressure, then a fresh stream
     - model
   * - ``cmd_parse``
     - ``overflow_writes``
     - token data equal to bits [701:336] and the mask push to bits [335:0] of the model's codeword, one
       record per pair, BAD_ROW, BAD_FLOW, BAD_INJECT, BATCH_ABORTED, BATCH_TOO_LONG and BUS_ERROR seen
     - 480 random pairs of random profiles, 40 % chained, injection at 0, 335, 336, 688 to 691 and 700 to
       702, 3 % of entries with a fetch error, mask FIFO space at 30 % and 100 %, then the largest batch
       of pairs and one pair more
     - model
   * - ``cmd_parse``
     - ``reads``
     - token and read request of every read level, BAD_TREE, BAD_LEVEL, BAD_ROW, BAD_FLOW, RESERVED,
       BAD_BATCH for chained reads and reads in an open batch, the read request only with its token and a
       free read-back entry
     - 450 random reads, chained reads and writes, read-back ready at 100, 60 and 20 %, then a read
       behind the largest batch
     - model
   * - ``cmd_parse``
     - ``token_rates``
     - one token a cycle for writes and reads, one every two cycles for overflow writes
     - 200 of each with every port ready
     - 1 and 2 cycles a token
   * - ``cmd_parse``
     - ``reset_between_pair_entries``
     - an OVF_WR waiting for its second entry forgotten by a reset (a lone OVF_MASK in the first cycle
       after it gives BAD_OPCODE), overflow writes and reads working after resets with pairs, reads and
       batches in every stage
     - directed
     - model
   * - ``cmd_parse``
     - ``profile_in_slot_and_entry_data``
     - the profile from dw3 [18:17] in bits [394:393] of the rule data and [690:689] of the overflow
       data, in the exact codeword
     - a rule-slot write and an overflow write of each profile, valid and deleted
     - layouts and SECDED code of the specification, computed in the test, and the model
   * - ``cmd_parse``
     - ``profile_reserved_elsewhere``
     - RESERVED and no token for a nonzero profile field on NOP, NODE_WR, MAP_WR, READ, FLUSH, FENCE and
       on the OVF_MASK half of a pair, and for dw3 bits 19, 20 and 31 on SLOT_WR, OVF_WR and NODE_WR
     - directed commands, each beside the same command without the field
     - status table of the specification and the model
   * - ``cmd_parse``
     - ``profile_splits``
     - a split on dimension 13 accepted with thresholds 0 and 3, BAD_NODE with no token for thresholds
       4 and 0x80000000 and for dimensions 14 and 15
     - SPLIT_NODE and SPLIT_LEAF writes at the root and at level 1
     - node layout and SECDED code of the specification, and the model
   * - ``cmd_parse``
     - ``injection_at_the_new_widths``
     - flips at 404 and at 393 with 404 in the rule codeword, and at 701 and at 689 with 701 in the
       overflow codeword, accepted and exact; 405 and 702 rejected with BAD_INJECT and no token
     - rule-slot and overflow writes of profiles 0 and 3 with injection enabled
     - layouts and SECDED code of the specification, computed in the test, and the model
   * - ``cmd_fetch``
     - ``test_fetch_parser_stalls``
     - every command delivered once in ring order with its data and index, no read beyond ``CMD_TAIL``
       or out of its 512-byte group, and never more than 128 commands requested and not yet taken,
       with that bound reached
     - a 512-entry ring across a 4 MB line, 2,000 commands, the parser stalled for 200 to 700 cycles
       between runs of 20 to 300 commands, a completion credit of 4,000, read data 12 cycles after the
       address
     - host memory of the test
   * - ``cmd_fetch``
     - ``test_fetch_slow_memory``
     - as above
     - a 256-entry ring, 1,200 commands, read data 90 cycles after the address, credit 65,535, short
       parser stalls
     - host memory of the test
   * - ``cmd_cpl``
     - ``test_cpl_full_ring``
     - every completion written once in ring order with its phase, address, both halves of the data
       and the strobes of its half, never into a full ring, and the ring filled
     - a 16-entry ring, 800 records pushed at 90 % of cycles past the credit, ``CPL_HEAD`` held for 50
       to 400 cycles between reads of 1 to 16 entries by phase
     - host memory of the test
   * - ``cmd_cpl``
     - ``test_cpl_page_carry``
     - as above, across the 1 MB line of the address carry
     - a 512-entry ring at 0x2000FF000, 2,000 records, responses 60 cycles after the data,
       ``CPL_HEAD`` held for 300 to 1,200 cycles
     - host memory of the test
   * - ``cmd_cpl``
     - ``test_cpl_reads``
     - a READ completing only after its answer, OK or BUS_ERROR with its own id and opcode, answers in
       random order, two ``cpl_accepted`` pulses per overflow pair
     - 1,500 records, 30 % reads answered 1 to 200 cycles later (30 % of them with an error), 30 % pairs
     - host memory of the test
   * - ``cmd_cpl``
     - ``test_cpl_read_answered_late``
     - a read at the head holding every completion behind it
     - reads answered 500 to 800 cycles later
     - host memory of the test
   * - ``cmd_cpl``
     - ``test_cpl_reset_forgets_reads``
     - an answer taken before a reset not completing the read that takes its entry after it
     - directed
     - the test
   * - ``cmd_cpl``
     - ``test_cpl_fences_and_flushes``
     - a FENCE or FLUSH completing only after both lanes' releases and, for a flush, its counts
       (COUNT_ERROR, packets and bytes in the entry), ``barrier_done`` once per fence or flush
     - 2,000 records, one fence or flush open at a time, releases and counts 0 to 60 cycles after the
       record, 10 % reads
     - host memory of the test
   * - ``cmd_cpl``
     - ``test_cpl_write_errors``
     - a ``cpl_write_error`` pulse one cycle after each SLVERR or DECERR response and none after OKAY
       or EXOKAY, with the ring index of the answered entry, and ``CPL_TAIL`` moving on as after a good
       response
     - 1,500 records, 30 % of the responses an error, 10 % fences and flushes, 10 % reads
     - write rules of the specification
   * - ``leaf_stage``
     - ``latency_and_single_hit``
     - a written rule hit by the next key on its row exactly four cycles after it enters, and only then
     - one write and one key
     - the written rule
   * - ``leaf_stage``
     - ``prefix_match_per_field``
     - each field at lengths 0, 1, half, width less one and width, the last prefix bit deciding and lower
       bits never
     - keys inside each rule and with one bit changed at and below the prefix
     - leaf function of the model
   * - ``leaf_stage``
     - ``eight_slots_and_valid_bits``
     - eight rules in one row hitting each on its own, cleared slots never hitting, two flows in one row
       conflicting, one flow in two slots hitting
     - writes and keys on one row
     - leaf function of the model
   * - ``leaf_stage``
     - ``writes_against_reads_back_to_back``
     - a key right behind a write to its row seeing it, a key right ahead never seeing it
     - 300 write and key patterns on two rows, with writes to other trees and node writes between
     - leaf function of the model
   * - ``leaf_stage``
     - ``random_stream_with_errors``
     - hits, misses, conflicts and ECC errors, at least 20 of each
     - 4,000 random keys, writes, clears, init slots and codewords with one or two flipped bits on four
       hot rows
     - leaf function and SECDED decoder of the model
   * - ``leaf_stage``
     - ``reset_in_traffic``
     - init and a fresh stream after a reset behaving as from the start
     - reset in the middle of a stream
     - leaf function of the model
   * - ``leaf_stage``
     - ``scrub_read_check_and_write``
     - every slot's class in a scrub read, the lowest correctable slot and its codeword carried, rows
       past the table reported by nobody, scrub writes seen by the keys behind them
     - 250 rounds of writes with zero to three flipped bits, scrub reads, scrub writes and keys on four
       rows
     - the model's SECDED decoder
   * - ``leaf_stage``
     - ``read_tokens_capture_raw_codewords``
     - reads of this lane, tree and slot returning the raw codeword in force at their slot, errors
       included, reads of another lane, tree or level neither capturing nor writing
     - reads of this and of another lane, tree and level, back-to-back reads of different slots, reads
       beside scrub reads, on rows written with and without errors
     - the codewords written
   * - ``leaf_stage``
     - ``profile_selects_slot``
     - a key hits only the slot of its own profile, 43 hits and 9 misses exactly
     - one set of container bits written under profiles 1 and 2, then under all four, keys of every profile
     - model, and the test's own count
   * - ``leaf_stage``
     - ``conflict_within_profile``
     - two flows of profile 3 on the key's bits conflict, and a slot of profile 0 on the same bits neither
       adds a conflict nor hides one
     - rules of profiles 3 and 0 in one row, keys of profiles 0 and 3
     - model
   * - ``leaf_stage``
     - ``random_profiles``
     - every tree result of a random key stream against the model
     - random rules of all four profiles, keys of every profile, among them keys of a written rule under
       another profile
     - model
   * - ``ram``
     - ``macro_choice_and_tiling``
     - the macro that each RAM wrapper above the flop limit is tiled from, and its tile count
     - the block's array shapes at both sizes and some beside them
     - the selection rule, computed from the macro names
   * - ``ram``
     - ``words_read_back``
     - random words written to every shape and read back, first and last rows included
     - random rows and data
     - the words written
   * - ``stats``
     - ``hits_every_cycle``
     - one flow hit in every cycle of both banks, with a flush between, then the other flows
     - hits in every slot
     - counter model of the testbench
   * - ``stats``
     - ``forward_same_flow``
     - hits on one flow in read phases 0, 2 and 4 of one bank all counted (run n1)
     - three hits
     - counter model of the testbench
   * - ``stats``
     - ``forward_across_other_flow``
     - a hit on A, an operation on B and a hit on A in consecutive read phases, A counting two (run n2)
     - the sequence with and without gaps
     - counter model of the testbench
   * - ``stats``
     - ``clear_takes_hit_in_flight``
     - a clear that takes the hit in flight before it (run n4)
     - hits on F1 and F0 and a clear of F0 in consecutive read phases, as flush and as sweep
     - counter model of the testbench
   * - ``stats``
     - ``flush_second_bank``
     - the second bank of a flush cleared at a free read phase, or together with a hit on the flow
     - flushes under hits in one bank
     - counter model of the testbench
   * - ``stats``
     - ``random_clears_against_hits``
     - no increment lost or counted twice
     - hits on a few flows with random gaps, sweeps in free slots and flushes
     - counter model of the testbench
   * - ``stats``
     - ``poison_and_correction``
     - a double error stored as poison with the new increment, a single error corrected, each logged
     - errors planted in counter rows, found by hits and by clears
     - counter model of the testbench
   * - ``stats``
     - ``error_overwritten_in_flight``
     - an error in a row that an earlier operation is rewriting is neither seen nor logged
     - errors planted behind an update in flight
     - counter model of the testbench
   * - ``stats``
     - ``saturation``
     - counters that stop at their largest value and report the error
     - rows preloaded near the largest values
     - counter model of the testbench
   * - ``stats``
     - ``reset_in_traffic``
     - nothing from before a reset afterwards, operations from the first cycle after initialization
     - reset with operations in flight
     - counter model of the testbench
   * - ``stats``
     - ``first_cycle_after_reset``
     - a sweep request held from the first cycle after a reset and taken only after initialization, a hit
       taken in the cycle in which ``init_done`` rises, and hits and a counter read right behind it
     - resets of one and three cycles with writes in flight in every forwarding stage
     - counter model of the testbench
   * - ``stats``
     - ``reads_see_hits_ahead``
     - a counter read returns both banks with every hit ahead of it and none behind
     - reads among hits on their flow in every slot, and in consecutive read phases of one bank
     - counter model of the testbench
   * - ``stats``
     - ``read_waits_for_other_bank``
     - a read's second bank waits for a free read phase with a gap request, and the sweep does not pass
       it, four reads at once
     - hits on other flows in every slot
     - counter model of the testbench
   * - ``stats``
     - ``reads_around_flush``
     - reads ahead of a flush see the old counts, reads behind it the cleared rows
     - reads and flushes of one flow in either bank order, with the second clear held back
     - counter model of the testbench
   * - ``stats``
     - ``read_returns_stored_row``
     - a read returns a row with an error as stored and logs nothing, and a forwarded row corrected
     - single and double errors planted in both banks
     - counter model of the testbench, SECDED encoder of the model
   * - ``stats``
     - ``random_reads_hits_and_clears``
     - every read, sweep and flush answer
     - 4,000 cycles of random hits, reads, sweeps and flushes on four flows
     - counter model of the testbench
   * - ``read_back``
     - ``every_table_clean_and_in_error``
     - bursts, layout and status word of every level in both lanes, read-back events with their fields
     - rows clean, with one or two random flips and with flips in the first and last data bits, a check
       bit and the parity bit
     - SECDED decoder of the model
   * - ``read_back``
     - ``profile_bits_as_stored``
     - rule slots and overflow entries of profiles 0 to 3 written with their profile in codeword bits
       [394:393] and [690:689], in both lanes
     - clean rows and rows with a single error on a profile bit
     - formats and SECDED code of the model
   * - ``read_back``
     - ``entries_out_of_order_under_backpressure``
     - every read written once to its buffer and completed after its last response with the right error
       flag
     - up to four reads at once, data in any order, slave ready in 40 % and 50 % of cycles, 20 % error
       responses
     - SECDED decoder of the model
   * - ``read_back``
     - ``ready_only_with_a_free_entry``
     - the request ready falls with four reads outstanding and rises when one completes
     - four overflow reads with slow responses
     - entry count of the specification
   * - ``read_back``
     - ``bus_error_on_either_burst``
     - BUS_ERROR flag after an error response on either burst, both bursts always written, and one
       ``write_error`` pulse for each burst whose response has bit 1 set (six in the test)
     - forced responses on overflow and counter reads
     - write rules of the specification
   * - ``read_back``
     - ``reset_in_traffic``
     - no valid output in reset, reads from the first cycle after it
     - reset with reads and bursts in flight
     - SECDED decoder of the model
   * - ``err_log``
     - ``repeats_merge_and_order_holds``
     - one entry per location in order of arrival, exact repeat counts, ECC counts and the event pulse
     - events of ten locations, each on the input of its source and lane, several per cycle
     - log model of the test, events in order of arrival
   * - ``err_log``
     - ``full_log_drops_and_counts``
     - new locations dropped and counted once 16 are held, repeats of held ones still merged
     - events of 40 locations
     - log model of the test
   * - ``err_log``
     - ``pops_against_traffic``
     - pops in the cycles around events of the oldest location, back-to-back pops
     - 3,000 cycles of events and at least 300 pops
     - log model of the test
   * - ``err_log``
     - ``hot_location_after_full``
     - a location repeated in every cycle while the log is full gets an entry after a pop
     - 16 locations, then one location on two ports per cycle and a pop
     - log model of the test
   * - ``err_log``
     - ``reset_clears_everything``
     - an empty log and zero counts after a reset in traffic
     - reset during events
     - reset values of the specification
   * - ``err_log``
     - ``counts_saturate``
     - the repeat count of an entry and the dropped count stop at 0xFFFF
     - a full log, one held location in every cycle beside new locations, 65,551 cycles
     - log model of the test
   * - ``err_log``
     - ``pop_in_arrival_cycle``, ``pop_one_cycle_after_arrival``, ``pop_of_entry_not_yet_shown``
     - a pop accepted in an event's arrival cycle, one cycle after or two cycles after, while
       ``ELOG_STATUS`` counts no entry, is ignored and the event's entry stays, and a repeat that arrives
       after the ignored pop extends that entry
     - one event at an empty log, one pop, one repeat
     - the ``ELOG_POP`` rule and the arrival-cycle rules of the specification
   * - ``err_log``
     - ``pop_in_first_cycle_shown``
     - a pop accepted in the first cycle in which ``ELOG_STATUS`` counts an event's entry removes it
     - one event at an empty log and one pop
     - the ``ELOG_POP`` rule and the arrival-cycle rules of the specification
   * - ``err_log``
     - ``pops_near_empty``
     - pops that meet entries not yet counted in ``ELOG_STATUS``, back-to-back pops, pops of an empty log
     - 3,000 cycles of sparse events and pops in about one cycle in three
     - log model of the test
   * - ``err_log``
     - ``corrections_counted_in_the_register_cycle``
     - ``ECC_CORRECTED`` counts each correction in the cycle that the specification gives by slot and not
       one cycle earlier, and ``ECC_UNCORRECTED`` counts in the arrival cycle, checked in every cycle
     - scrub writes and overflow corrections of either lane, alone, in both lanes at once and back to
       back, beside uncorrectable events
     - the ``ECC_CORRECTED`` rule of the specification, taken to the log's input by the scrubber's
       delays that the architecture states
   * - ``admit``
     - ``saturated_keys_tokens_and_maintenance``
     - at least 7W/8 keys in W cycles, one maintenance slot per M ticks, gaps of both banks on their
       phase and in empty slots, scrub slots only when handed over, at M = 2 and 8
     - keys, tokens, overdue scrubs and gap requests in every cycle
     - slot scheduling rules of the specification
   * - ``admit``
     - ``free_slots_serve_maintenance``
     - scrubs and gaps only in slots that no key or token took
     - keys in 60 % of the cycles, no tokens
     - slot scheduling rules of the specification
   * - ``admit``
     - ``waits_for_every_table``
     - no key, scrub or gap before the other tables' walks are done
     - tables' init status held low past admission's own walk
     - reset and initialization rules
   * - ``admit``
     - ``saved_credit_bound``
     - at least 7W/8 − B − 1 keys in a window that starts with a full token credit
     - tokens held back for 400 cycles, then everything saturated
     - slot scheduling rules of the specification
   * - ``admit``
     - ``odd_token_share``
     - ticks alternating parity at an odd N, keys keeping N − 1 slots in N, at least 50 gaps for each
       bank
     - keys, tokens, overdue scrubs and gap requests in every cycle at N = 7 and M = 2, over 7,000 cycles
     - slot scheduling rules of the specification
   * - ``admit``
     - ``opportunities_beside_batches``
     - gaps granted only on their bank's phase and within 4·M·(N + 1) + B + 8 cycles, both banks and
       the scrub served, at least (N − 1)W/N − B − 1 keys
     - batches of the largest length, keys, overdue scrubs and gap requests in every cycle at N = 2 and
       M = 2, over 4,000 cycles
     - slot scheduling rules of the specification
   * - ``admit``
     - ``unused_reservation_goes_to_token``
     - no empty slot while keys and single tokens wait, also when a reserved slot's scrub request has gone
     - keys and single tokens in every cycle, overdue scrub requests present in half the cycles at random,
       M = 2, over 6,000 cycles
     - slot scheduling rules of the specification
   * - ``admit``
     - ``key_fields_reach_slot``
     - the profile, length and tag of every accepted key in its key slot, in acceptance order, at least
       500 checked slots of each profile
     - keys of random profile with extreme lengths and tags, every admission test also driving random
       profiles
     - the test's own stimulus
   * - ``admit``
     - ``sustained_key_rate``
     - at least W − ⌈W/N⌉ − B − 1 keys in every window of W cycles, for every W from 1 to 256 and for
       500, 1,000, 2,000, 6,000, 10,000, 50,000 and 100,000 cycles, and the keys per cycle logged
     - keys, overdue scrubs and gap requests in every cycle, a token FIFO that never empties with single
       tokens and largest batches mixed, N = 8 at M = 8 and 2, over 100,000 cycles each
     - slot scheduling rules of the specification
   * - ``admit``
     - ``withdrawn_reservations_keep_key_share``
     - the same windows as ``sustained_key_rate``, with reserved slots whose scrub request has gone
     - keys in every cycle, largest batches only, overdue scrub requests present in half the cycles at
       random, N = 8 and M = 2, over 20,000 cycles
     - slot scheduling rules of the specification
   * - ``admit``
     - ``random_updates_keep_key_share``
     - the same windows as ``sustained_key_rate``
     - keys and gap requests in every cycle, batches of random length from 1 to B, overdue scrub requests
       present in 70 % of the cycles at random, N = 8 and M = 3, over 30,000 cycles
     - slot scheduling rules of the specification
   * - ``admit``
     - ``scrub_write_held_back_by_token_on_its_row``
     - no scrub write granted in a cycle in which a token that writes its row is on the slot output, the
       slot going to the waiting token instead, and a scrub read of that row and a write of another row
       still granted beside the same tokens
     - no keys, a single token for row 90 waiting in every cycle, an overdue scrub write of row 90 for 240
       cycles, then a read of row 90 and a write of row 91, N = 8 and M = 2
     - scrub write rule and slot scheduling rules of the specification
   * - ``admit``
     - ``scrub_write_granted_beside_token_on_other_row``
     - a scrub write granted beside a token on the slot output that writes another row, also where the
       two rows differ only above the token tag's eight bits
     - no keys, a single token for row 90 waiting in every cycle, overdue scrub writes of rows 91, 218,
       346, 1,114 and 0 in turn, N = 8 and M = 2
     - scrub write rule and slot scheduling rules of the specification
   * - ``admit``
     - ``scrub_write_held_back_in_free_slot_behind_its_token``
     - no scrub write granted in the free slot that follows a token that writes its row, and the write
       granted in the next free slot
     - no keys, single node, rule-slot and overflow writes of random rows at random gaps, each followed by
       an overdue scrub write of its row, 48 trials, N = 8 and M = 2
     - scrub write rule and slot scheduling rules of the specification
   * - ``admit``
     - ``scrub_write_granted_beside_non_writing_token``
     - a scrub write granted beside read, fence and tree-map tokens whose row field holds its row, in a
       free slot and in a reserved slot
     - no keys for the free slots, keys in every cycle for the reserved slots of both parities, N = 8 and
       M = 2
     - scrub write rule and slot scheduling rules of the specification
   * - ``admit``
     - ``reserved_slot_refused_beside_token_on_its_row``
     - a reserved slot refused to its scrub write when a token that writes its row is on the slot output,
       the slot going to a waiting single token without spending credit or staying empty without earning
       any, against a trial on the neighbouring row that is granted
     - keys in every cycle, both parities, node, rule-slot and overflow writes, with and without a single
       token waiting, N = 8 and M = 2
     - scrub write rule, slot scheduling rules and token credit of the specification
   * - ``admit``
     - ``opportunity_left_to_tokens_beside_token_on_its_row``
     - no slot reserved for a scrub write whose opportunity is decided while tokens that write its row hold
       the slot output, the tick's credit letting one more token in, against a trial on the neighbouring
       row that is granted its reserved slot
     - keys and single tokens in every cycle, both parities, node, rule-slot and overflow writes, N = 8
       and M = 2
     - scrub write rule, maintenance opportunities and token credit of the specification
   * - ``admit``
     - ``withdrawn_reservation_goes_to_arriving_token``
     - a reserved slot whose scrub request has gone going to a single token that arrived in the cycles
       before it, as a free slot does, with ``tready`` held low for that reservation only
     - keys in every cycle and credit saved, scrub reads and writes withdrawn 0, 1 or 2 cycles and a token
       arriving 0, 1 or 2 cycles before the decision, both parities, 36 trials, N = 8 and M = 2
     - slot scheduling rules and token credit of the specification
   * - ``scrub``
     - ``every_error_logged_and_first_corrected``
     - one scrub event per failing row at each index with its class, the first correctable row rewritten
       with the clean codeword, no correctable row left after the passes, ECC_CORRECTED pulses per write
     - 120 rows of every table planted with zero to three flipped bits, then scrubbing at SCRUB_PERIOD 1
     - table model and SECDED decoder of the test
   * - ``scrub``
     - ``writes_to_the_row_cancel``
     - no scrub write after a token to the scrubbed index in any table between the read and the write,
       every other correction written
     - tokens aimed at the scrubbed index while scrubbing, at least 10 cancels
     - table model of the test, slot order
   * - ``scrub``
     - ``period_paces_reads``
     - scrub reads at least SCRUB_PERIOD cycles apart and none after it is cleared
     - SCRUB_PERIOD 57, then 0
     - pacing rule of the specification
   * - ``scrub``
     - ``hint_overtakes_waiting_walk_read``
     - a hint taken while a walk read waits for its slot is scrubbed ahead of it, the row written back
       within 4·M·(N + 1) + 2·B + 2·LAT + 8 cycles of the first error result
     - keys in every slot, only urgent requests granted, SCRUB_PERIOD 1,024, a single error planted in
       the root of tree 0 five cycles after the walk read starts to wait
     - hint rule of the specification, table model of the test
   * - ``scrub``
     - ``many_errors_drain_in_walk_order``
     - every failing row of one index logged, in walk order, the leaf row's events one per cycle; the walk
       order and the leaf events' cycles are also checked for every scrub of the other scrub tests
     - single and double errors planted in every level of every tree, the overflow entry and about 70 %
       of the leaf slots at index 1, then scrubbing at SCRUB_PERIOD 1
     - walk order of the specification, table model and SECDED decoder of the test
   * - ``overflow``
     - ``keys_against_random_entries``
     - hits, flows and conflicts of a linear search against valid and invalid entries with sparse and
       dense masks, 95 % of them in profile 0, writes back to back between keys, odd parity failing
       every key
     - 3,000 random steps of keys (80 % near an entry, 90 % of those in its profile), writes with flipped
       bits and read tokens
     - table model of the test
   * - ``overflow``
     - ``scrub_corrects_single_and_marks_double``
     - a single error corrected in place, a double or wrong-column error marked bad and keys reporting it
       uncorrectable, clean entries and indices past the table reported clean, a later write clearing the
       mark
     - entries written clean and with one, two and three flipped bits, a scrub read of every index and of
       four past the table with keys between, 200 keys, then rewrites
     - table model of the test
   * - ``overflow``
     - ``writes_cancel_correction``
     - a correction delayed by writes to other entries and cancelled, or its bad mark, by a write to the
       scrubbed entry, keys around the landing cycle seeing the entry as the slot order says
     - 300 scrubs, each followed by up to ten writes, keys and read tokens
     - table model of the test
   * - ``overflow``
     - ``reset_during_scrub``
     - no report, mark or stale result after a reset, every key answered clean by the table initialized
       again
     - 12 resets while a scrub of a single or double error decodes or its correction waits behind
       overflow writes
     - table model of the test
   * - ``overflow``
     - ``correction_waits_for_free_slot``
     - a correction landing after the first slot that writes nothing, keys inside the run still seeing
       the single error
     - 24 runs of 0 to 23 overflow writes to other entries behind a scrub read
     - table model of the test
   * - ``overflow``
     - ``double_error_fails_keys_at_once``
     - the key right behind a double-error write failed as uncorrectable, also when the entry no longer
       matches or newly matches it
     - 40 double errors written into random entries, no scrub read
     - table model of the test
   * - ``overflow``
     - ``marked_entry_never_corrected``
     - a marked entry's scrub reporting it uncorrectable, leaving the entry and the mark, and only a
       write clearing the mark
     - 40 entries marked for a double error, then a third bit flipped through the back door so that the
       syndrome names a single bit, the entry checked by a read token
     - table model of the test
   * - ``overflow``
     - ``entries_hit_only_their_own_profile``
     - one flow for the keys of each of profiles 0 to 2, a miss for profile 3, whose entry is invalid, and
       no conflict among entries of equal value and mask
     - 200 keys of random profiles matching the shared value, 20 % with one masked bit flipped
     - expected hit and flow given by the test, and the table model of the test
   * - ``ovf_mask_fifo``
     - ``commits_and_rollbacks``
     - only committed masks at the head, in order, ``push_ready`` exact
     - random batches committed or rolled back while the lane pops at random, down to a full FIFO
     - list of committed masks in the test
   * - ``ovf_mask_fifo``
     - ``largest_batch_uncommitted``
     - no head for a full FIFO of uncommitted entries, all of them in order after its commit
     - a whole FIFO of pushes, then a commit
     - list of committed masks in the test
   * - ``ovf_mask_fifo``
     - ``one_pop_per_cycle``
     - one pop a cycle once the head is filled
     - entries committed in every cycle
     - list of committed masks in the test
   * - ``ovf_mask_fifo``
     - ``reset_in_traffic``
     - an empty FIFO after a reset, working at once
     - reset with entries committed and pending
     - list of committed masks in the test
   * - ``export``
     - ``sweep_exports_every_hit``
     - every hit exported once
     - random hits in both lanes and random ring space, then a drain
     - bank model of the testbench
   * - ``export``
     - ``ring_full_holds_records``
     - the sweep waiting on a full ring and resuming
     - the host taking no record for a while
     - bank model of the testbench
   * - ``export``
     - ``flush_takes_over_sweep_counts``
     - flush completions and records adding up to the hits
     - flushes of hot flows while the sweep runs, the two lanes of a flush arriving apart by various
       distances
     - bank model of the testbench
   * - ``export``
     - ``flush_meets_sweep``
     - the same with flushes timed against the sweep's read of their flow
     - flushes before, during and after the read
     - bank model of the testbench
   * - ``export``
     - ``flush_opens_beside_sweep_actions``
     - a read taken in the flush's opening cycle treated as an answer due, a record that takes its index
       in that cycle waited for
     - the flush of a flow opened at every cycle from the sweep's first read of it to past the record's
       ring index
     - bank model of the testbench
   * - ``export``
     - ``flush_with_ring_full``
     - the flush of a record held on a full ring
     - the ring filled before the flush arrives
     - bank model of the testbench
   * - ``export``
     - ``saturated_lanes_use_gaps``
     - the sweep advancing only through granted gaps
     - hits in every read phase of both lanes
     - bank model of the testbench
   * - ``export``
     - ``sweep_pace_on_idle_lanes``
     - the pass time with free banks, a flow started every other cycle and at most 2.5 cycles a flow
     - no hits
     - bank model of the testbench
   * - ``export``
     - ``large_counts_carry_between_chunks``
     - carries between the 16-bit chunks of every level of the sum, a packet sum reaching the largest
       value without passing it
     - bank rows with packet and byte counts past 16 and 32 bits
     - bank model of the testbench
   * - ``export``
     - ``write_errors_name_their_flows``
     - a ``write_error`` pulse one cycle after each SLVERR or DECERR response with the flow of the
       answered record, ``EXP_TAIL`` and the flushes moving on as after a good response, every hit
       accounted for
     - half the record responses an error, ten flushes of hot flows
     - bank model of the testbench
   * - ``export``
     - ``record_sums_saturate``
     - a record's packet or byte sum past its field stops at the largest value and sets the error
     - bank rows whose packet sum passes 2^32 − 1 or whose byte sum passes 2^64 − 1, and a small flow
     - record rules of the interface specification
   * - ``export``
     - ``sweep_stop_ends_pass_at_flow_read``
     - the zero held until the pass ends, the flow being read finished with its record, no later flow
       read and the next pass started at flow 0
     - ``SWEEP_PERIOD`` written 0 and back to 1 within four cycles while a flow's reads wait for slow
       gaps under saturated hits
     - bank model of the testbench
   * - ``export``
     - ``sweep_stop_while_ring_full``
     - the pass ended with no flow being read, the held records written once the host consumes and flow
       0 read next
     - the same writes while the sweep waits on a full ring
     - bank model of the testbench
   * - ``export``
     - ``period_lowered_to_one_starts_pass``
     - the next pass requesting flow 0 within three cycles of the write
     - ``SWEEP_PERIOD`` 100,000 through a pass, then 1 once the pass has ended
     - sweep rules of the interface specification
   * - ``export``
     - ``period_lowered_below_elapsed_starts_pass``
     - the same
     - ``SWEEP_PERIOD`` 100,000 through a pass, then half the cycles since that pass started
     - sweep rules of the interface specification
   * - ``export``
     - ``period_raised_during_pass_delays_next``
     - passes starting 8,000 to 8,003 cycles apart
     - ``SWEEP_PERIOD`` raised from 64 to 8,000 early in a pass of about 2,600 cycles
     - sweep rules of the interface specification
   * - ``axi_wr_arb``
     - ``bursts_leave_whole_in_address_order``
     - every burst leaving whole, the data following the addresses, every response returning to its
       client by ID
     - three clients with bursts of one to four beats, random ready
     - the bursts offered
   * - ``axi_wr_arb``
     - ``single_beats_take_turns``
     - clients that always wait served in turn
     - single-beat bursts from every client in every cycle
     - the bursts offered
   * - ``axi_wr_arb``
     - ``data_never_waits_for_the_address``
     - the data offered without waiting for AWREADY
     - a slave that raises AWREADY only once it has seen WVALID of the burst
     - the bursts offered
   * - ``axi_wr_arb``
     - ``next_address_waits_for_the_data``
     - no address before the first beat of its burst, and none while a beat of an earlier burst is
       still to leave
     - three clients with one- and two-beat bursts back to back, AWREADY high, a slave that holds
       WREADY low for five cycles whenever data follows a cycle without it
     - the write channel rules of the interface specification
   * - ``axi_wr_arb``
     - ``next_address_waits_for_the_data_with_gaps``
     - as above, with at least 10 held beats
     - as above, with the clients offering in half the cycles
     - the write channel rules of the interface specification

Corner cases and review rows
----------------------------

Each row of the design review, each counterexample of the protocol models and each corner case of the
requirements has a covering test. Row 1 of the design review is covered
by ``OverflowBackToBackTest``, row 3 by ``BackpressureTest``, row 7 by ``StampWrapTest``, rows 2 and 11
by ``BatchTooLongTest``, ``LargestBatchesTest`` and ``FenceStallTest``, row 10 by ``WriteRateTest``,
``BurstyWriteRateTest`` and ``OverflowWriteRateTest``, and row 13 by ``OverflowLargestBatchTest``. Row
14 is covered by ``OverflowSingleErrorTest`` and ``OverflowDoubleErrorTest``, row 20 by
``FlushRateTest``, row 24 by ``OverflowSingleErrorTest``, row 26 by ``ReadBatchTest``, row 28 by
``OverflowDoubleErrorTest``, row 29 by the unit test ``marked_entry_never_corrected`` and row 30 by
``ScrubWalkFromResetTest``. The corner cases of a move between trees and of a double-bit error on a
key's leaf row are covered by ``TreeMoveTest`` and ``LeafDoubleErrorTest``, a leaf split under traffic by
``LeafSplitUnderTrafficTest`` and in its batch form by ``LeafSplitTest``, and a fence issued while both
lanes are stalled by ``FenceStallTest``. ``LeafSplitUnderTrafficTest`` and ``LeafDoubleErrorTest`` drive
keys in lane 0 alone. ``RandomSoakTest`` adds leaf splits and double-bit errors in rule slots under keys
in both lanes, though not with a key on the split or planted row in every cycle. The corner case of both
lanes hitting one flow in the cycle its counter is swept is covered by ``SweepHitTest`` and
``SweepSameCycleTest``. ``SweepHitTest`` shows that the flow's record was taken while both lanes hit it
in at least seven cycles of eight. ``SweepSameCycleTest`` finds, at the ports of the two statistics
units, the sweep's read of each of the flow's four banks in a cycle in which the other lane's bank of the
same parity takes a hit of the flow and a hit of the flow is still in the read bank's pipeline. Under
saturated keys both lanes take their gaps for the sweep in the same cycle, so that cycle does not occur
without help. The test therefore leaves a two-cycle hole in each lane's keys once per pass, timed from
the sweep's request for the flow before, and the lane reads the bank in that slot while the other lane
hits. Both tests check the counter invariant. The rules that decide each outcome are stated in the
interface specification, mostly under Ordering and Completions.

Rows 50 to 52 of the design review come from the key-profile change. Row 50 is covered by ``make
builder-full``, whose set of 65,536 single-tagged L2 megaflows builds at full size with one entry per
megaflow, and by the profile suites. Row 51, an untagged and a VID-0 tagged megaflow of one port and
MAC, is covered by ``VlanPresenceTest``, and row 52, splits on dimension 13, by
``ProfileNodeValidationTest`` and ``ProfileSplitTest``. ``ProfileSplitTest`` also writes a leaf split
under a node on the profile while keys of every profile enter both lanes in every cycle, and
``ProfileTreeMoveTest`` moves a megaflow between trees under the tunnel-outer profile.

A second FENCE or FLUSH that reaches the parser while the first is held by stalled outputs is covered
by ``FencePairTest``. The same rule is also checked in the units, where the ``cmd_parse`` unit test
``fence_holds_the_next`` holds the second fence and every command behind it until the first is done,
``test_cpl_fences_and_flushes`` (``cmd_cpl``) releases fences and flushes in ring order, and the merger's
assertion ``one_barrier_open`` checks in every top-level suite that no second fence or flush reaches the
merger while one is open. A double-bit error in the spare tree at the row that keys take in a live tree,
followed by a single-bit error in that live row, is covered by ``LeafEccTest``. ``FlushRateTest``
measures the flush rate of row 20 against the rate that the interface specification gives for a stream
of deletes and flushes, about LAT + 20 cycles a pair (44 at the reduced size). Because the figure is
approximate, the test accepts up to 10 % above it. The test fails, so it is marked as an expected
failure and listed among the known issues.

In its last run ``FlushRateTest`` measured one delete every 53.7 cycles in each lane at the reduced
size. Each flush took 46.9 cycles from its admission in the later lane to the issue of its completion
write, and the next flush entered 6.0 cycles after that. The same stream gave 49.0 cycles a pair when
every key missed and 47.0 with no keys, so most of the excess comes with hits. Under hits of every
rule a flush's clear of the second counter bank waits for a gap in that bank. The specification does
not say whether its figure holds under such hits.

The last cycle of the cancel window of row 4 of the design review, in which a scrub write's grant is
decided while a token that writes its row is on admission's slot output, is covered by the ``admit``
unit tests ``scrub_write_held_back_by_token_on_its_row``,
``scrub_write_granted_beside_token_on_other_row``, ``scrub_write_held_back_in_free_slot_behind_its_token``,
``scrub_write_granted_beside_non_writing_token``, ``reserved_slot_refused_beside_token_on_its_row`` and
``opportunity_left_to_tokens_beside_token_on_its_row``, which cover a free slot, a reserved slot and the
opportunity itself. The scrubber's assertion ``write_not_behind_its_row``
checks in the ``scrub`` suite and in every top-level suite that no scrub write is sent in a cycle in
which its correction is cancelled.

Cover points
------------

The top-level testbench samples these points with cocotb-coverage and writes them to a YAML file at the
end of each test (``coverage_top.yml``, or the file that ``ERY_COVERAGE_FILE`` names). The points are
defined in ``dv/tb/coverage_points.py``. Results, completions, batches and error log locations are
sampled from what the testbench sees at the ports and from the model. Only the full states and the
maintenance grants are sampled from ports of internal units (the token and mask FIFOs' ``push_ready``,
the completion writer's ``cpl_credit``, the read-back unit's ``read_req_ready``, each admission unit's
scrub and gap handshakes with ``phase_o`` and ``gap_bank``, and each lane's scrub events and
``scrub_corrected``), found by their port names below the top. A cross is written ``a × b``, and its
bins are every pair of the two points' bins. Each cross is built from points of its own (such as
``top.lane.lane`` and ``top.lane.status``), which are exported too and whose bins the cross covers.
Command statuses are the model's, which the host driver has checked against every completion, except
COUNT_ERROR, which the model does not give and ``CounterSaturationTest`` samples once it has checked it.

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - Cover point
     - Bins
     - Sampled at
     - Hit by
   * - ``top.result.status``
     - 0 miss, 1 hit, 2 error
     - every result
     - every top-level suite
   * - ``top.result.cause``
     - 0, 1, 2 and 3
     - every result
     - ``top``, ``overflow_top``, ``cover`` (``EccMatrixTest``)
   * - ``top.result.latency_checked``
     - true when no output stall fell in the key's flight, false otherwise
     - every result
     - ``top``, ``update``, ``stats_top``, ``readback``, ``overflow_top``, ``cover``
   * - ``top.lane.status_by_lane``
     - lane (0, 1) × status (0, 1, 2)
     - every result
     - ``top``, ``update``, ``overflow_top``, ``cover``
   * - ``top.lane.cause_by_lane``
     - lane (0, 1) × cause (0 to 3)
     - every result
     - ``top``, ``update``, ``overflow_top`` (cause 3 in lane 0), ``cover``
   * - ``top.command.opcode``
     - 0x00 to 0x08, and other
     - every completion
     - ``top`` (``ValidationTest``), ``cover`` (``OpcodeOutputsTest``)
   * - ``top.command.status``
     - 0x00 to 0x05, 0x07 to 0x0E, 0x11 and 0x12
     - every completion
     - ``top`` (0x04, 0x07, 0x08 and 0x0B only there), ``update``, ``overflow_top``, ``cover``
       (0x12 in ``CounterSaturationTest``)
   * - ``top.command.opcode_by_outputs``
     - opcode (0x00 to 0x08, other) × outputs (free, one stalled, both stalled), the outputs taken as
       stalled when their ``tready`` was low in a cycle from the command's submission to its completion
       write
     - every completion
     - ``cover`` (``OpcodeOutputsTest``)
   * - ``top.batch.length_by_lane``
     - lane (0, 1) × batch length in tokens (1, 2, 3 to B−1, B the largest, and B+1 refused)
     - the first result of the lane whose stamp is past the batch's last token, or for a refused batch
       past the tokens issued before it
     - ``update``, ``overflow_top``
   * - ``top.output.stall``
     - 1, 7 and 200 cycles
     - every output stall a test sets
     - ``top`` (``BackpressureTest``), ``update``, ``overflow_top``
   * - ``top.reset.phase``
     - traffic, first_cycle_key, first_cycle_cmd and first_cycle_reg
     - every reset a test applies, and the accesses in the first cycle after it
     - ``top`` (``MidTrafficResetTest``), ``regs`` (``FirstCycleAccessTest``)
   * - ``top.fence.outputs``
     - free, one stalled, both stalled, between the fence's submission and its completion write
     - every fence completion
     - ``update``, ``readback``, ``cover`` (``OpcodeOutputsTest``)
   * - ``top.full.state``
     - token FIFO (``push_ready`` low), mask FIFO (``push_ready`` low), completion buffer
       (``cpl_credit`` zero while the completion ring has room), completion ring (full as the host
       sees it), export ring (full as the host sees it), read-back entries (``read_req_ready`` low) and
       result credits (LAT+1 keys accepted and not yet answered in a lane)
     - every cycle out of reset, until each bin is hit
     - token FIFO in ``top``, ``update``, ``protect``, ``stats_top``; mask FIFO in ``overflow_top``;
       export ring in ``stats_top``; read-back entries in ``top``, ``readback``; completion ring in
       ``cover`` (``CompletionFullTest``); the others in most suites
   * - ``top.ecc.found``
     - table (root, node, leaf, overflow, counter) × class (single, double) × finder (lookup, scrub,
       read-back, statistics), less the exclusions below
     - every nonzero ``ELOG_LOC`` read
     - ``cover`` (``EccMatrixTest``, every bin), ``protect``, ``readback``, ``overflow_top``
   * - ``top.scrub.outcome``
     - corrected (``scrub_corrected`` of a lane), cancelled (a scrub finding of a correctable tree row
       with no correction within 4·LAT+32 cycles) and marked bad (a scrub event of an uncorrectable
       overflow entry in the log)
     - every cycle out of reset, and every ``ELOG_LOC`` read
     - cancelled in ``protect``, marked bad in ``overflow_top`` and ``cover`` (``EccMatrixTest``),
       corrected in most suites
   * - ``top.maint.grant``
     - kind (scrub, statistics gap) × parity (the slot's phase for a scrub, the bank for a gap)
     - every grant of admission, until each bin is hit
     - ``protect``, ``stats_top``, ``readback``
   * - ``top.elog.state``
     - full (16 entries held), dropped (a nonzero dropped count) and count saturated (``ELOG_COUNT``
       0xFFFF)
     - every ``ELOG_STATUS`` and ``ELOG_COUNT`` read
     - ``protect`` (``ErrorLogFullTest``), ``cover`` (``ElogSaturationTest``, the only one to saturate)
   * - ``top.irq.bit``
     - bits 0 to 6 of ``IRQ_STATUS``
     - every ``IRQ_STATUS`` read
     - ``top``, ``readback``, ``cover``, bit 3 in ``stats_top`` and bits 4 to 6 in ``write_errors``
   * - ``top.export.record``
     - counts, and error
     - every export record
     - ``stats_top``, and error in ``cover`` (``CounterSaturationTest``)
   * - ``top.move.double_hit``
     - one index (a hit on a key that two or more rules or overflow entries match in the model), two
       indices (a conflict result)
     - every result checked against the model
     - ``top``, ``update``, ``overflow_top``
   * - ``top.map.swap_in_flight``
     - lane 0, lane 1, for a tree-map token between two keys of the lane accepted with no slot between
       them but the tokens'
     - every result
     - ``update``, ``readback``
   * - ``top.leaf.split_under_keys``
     - lane 0, lane 1, for a SPLIT_LEAF node token between two hits of the lane accepted with no slot
       between them but the tokens', after a key in each of the four cycles before
     - every result
     - ``update``, ``readback``, and lane 0 in ``top``
   * - ``top.flush.meets_sweep``
     - true, when a record of the flow is written between a FLUSH's submission and its completion
     - the end of each test
     - ``stats_top``
   * - ``ext.scrub.outcome``
     - cancelled (a scrub finding without a correction), corrected
     - the end of each scrub race, and each correction that a ``protect`` test checks
     - ``protect``
   * - ``ext.sweep.hits_in_both_lanes``
     - true, when both lanes accepted a key of the flow in seven cycles in eight before its record
     - the record of ``SweepHitTest``
     - ``stats_top`` (``SweepHitTest``)
   * - ``ext.sweep.read_in_hit_cycle``
     - lane 0 bank 0, lane 0 bank 1, lane 1 bank 0, lane 1 bank 1, when the sweep's read of the bank
       meets a hit of the flow in the other lane and one in flight in its own
     - every sweep read of the flow in ``SweepSameCycleTest``
     - ``stats_top`` (``SweepSameCycleTest``)
   * - ``read.table``
     - root, node, leaf, counter, map and overflow
     - the completion of every read
     - ``readback``
   * - ``read.outcome``
     - ok and bus_error
     - the completion of every read
     - ``readback``
   * - ``read.class``
     - 0, 1 and 2, from bits [1:0] of the read status word
     - the completion of every read
     - ``readback``
   * - ``top.profile.kind_by_lane``
     - lane (0, 1) × profile (0 to 3) × kind (hit, miss, error, conflict), where error is cause 1 or 3
       and conflict is cause 2
     - every result, with the profile the key carried in ``tuser``
     - ``profile_random``
   * - ``top.profile.overflow_hit``
     - lane (0, 1) × profile (0 to 3)
     - every hit whose flow index the model finds in a matching overflow entry
     - ``profile_random``

Bins that no test can reach have no bin of their own, and the ``excluded`` section of each exported
file lists them with their reasons:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Cover point
     - Bins
     - Reason
   * - ``top.command.status``
     - 0x06 BAD_SLOT
     - the slot field is no wider than the eight slots of a leaf row
   * - ``top.command.status``
     - 0x0F BAD_LANE
     - the lane field of a READ is no wider than the two lanes
   * - ``top.command.status``
     - 0x10 NOT_SUPPORTED
     - the complete block never returns it
   * - ``top.ecc.found``
     - counter × lookup, counter × scrub (both classes)
     - a lookup reads no counter row, and the scrubber walks the lookup tables and never a counter bank
   * - ``top.ecc.found``
     - root, node, leaf and overflow × statistics (both classes)
     - the statistics unit logs counter rows only

Code coverage
-------------

``make coverage`` measures line and branch coverage of the RTL in ``rtl/`` with Verilator. Every suite
of ``dv/sim.mk`` but ``top_full`` and ``regs_full`` runs on a Verilator build with line coverage on, which
also counts branches. Those two are left out because the Verilator model of the full-size top had not
finished compiling after an hour, and the reduced top runs the same RTL at smaller parameters. Verilator
marks each point with its type, ``line`` for a block of statements and ``branch`` for each arm of an
``if`` or a conditional operator, and ``dv/coverage/report.py`` keeps the two apart. A source line counts
as covered when every line point on it was hit. The testbench wrappers in ``dv/unit`` and the memory
models in ``dv/sim_models`` are left out of the build's coverage. One build serves every suite of the
same toplevel, size and start state, so the top-level suites share one build per size. The data of all
runs is merged with ``verilator_coverage``. The script prints the line and branch figures of each RTL
file beside the total, lists every unhit line and branch in ``build/coverage/holes.txt`` and writes the
annotated sources to ``build/coverage/annotated``.

The target fails when the lines or the branches of ``rtl/`` as a whole fall below 90 %, when a suite
does not build, fails a test, exits with an error or leaves no coverage data, and when a file of
``rtl/ery_pce.f`` has no point in the merged data. It also merges the cover point files of the top-level
suites and fails on any bin that is neither hit nor listed with a reason in ``EXCLUDED`` of
``dv/tb/coverage_points.py``, and prints those bins. Every top-level suite writes its cover points to
``cover_points.yml`` in its own build folder.

Every exclusion is a row of ``dv/coverage/exclusions.tsv`` with its reason. A row names either the
assertion blocks under ```ifndef SYNTHESIS``, which are left out whole, or one source line by its text.
Only logic that no input can reach may be excluded by its text, such as a ``default`` arm that the enums
cannot take or a configuration check, and a row that a run hits fails the target. A row that matches no
point fails it as well, so the file keeps up with the RTL. A file that holds only instances and generate
blocks, with no statement that Verilator counts, is listed as such and fails the target once it has points.
Functions that only compute parameters while the design elaborates are excluded by name.

Verilator 5.052 never counts a ``case`` or ``if`` arm that returns from a function, even when the arm
runs, so such arms (``ery_pkg::key_dim`` among them) read zero in every run. They are not excluded and
count as unhit. A small example showed the same. Most of the unhit lines and branches are such arms, in
``ery_pkg::key_dim``, the event decode of ``ery_regs``, the check positions of ``ery_lane`` and the
syndrome class of ``ery_read_back``. Two more are the arms at which the scrubber's 32-bit elapsed and
waiting times stop at their largest value, which no test reaches in simulation time.

``overflow_full`` is left out as well. Its Verilator model took 877 s of CPU to build and 62 s to run,
and every line and branch point of that run is also in the run of the ``overflow`` suite, where each
point that it hit was hit too, so the figures do not change. The other full-size unit suite,
``stats_full``, stays in, because it hits one branch (``rtl/ery_stats.sv``, line 242) that ``stats``
misses.

Mutation testing
----------------

The mutation table is ``dv/mutants/mutants.tsv``. Its first 30 rows were drawn across the units of the
first build, and later draws added rows for each new unit and for the units that changed. Half of each
draw lies in control logic. A row gives its file, line, old text, new text and the test that must catch
it, which is a suite or, after a colon, the tests of that suite that run for the row
(``top:FetchBusErrorTest+RegisterAccessTest``). ``dv/mutants/draw.py`` draws the lines and picks each
fault from a fixed list of operators, and later draws only add rows. A row whose line is gone leaves the
table and one row is drawn in its place, as M05, M09, M15, M18 and M49 did. Rows M56 to M70 cover the
parser, the overflow table, read-back, the mask FIFO and the registers, and name the unit suites of the
first four and the ``regs`` suite. ``python3 -m dv.mutants.run`` applies each fault to its own copy of
the repository and runs that test, and ``make mutants`` runs every row. The run of a row stops once one
more test has failed than without the fault (``COCOTB_MAX_FAILURES``), because one test that passes
without the fault and fails with it kills the fault. The results name that test. ``dv/mutants/results.tsv`` keeps the last outcome of each fault, and ``dv/mutants/waivers.tsv`` gives the basis of each surviving fault:
proved equivalent, or waived with a reason, at most two.

Rows M71 to M74 were drawn on given lines (``draw.py --lines``) to aim at the key profile: the leaf
stage's compare of each slot's profile and the slot hit that uses it, the line of the overflow entry's
valid and profile compare, and the node stage's threshold compare that follows the dimension select.
Each names the quickest suite that was seen to kill it: ``leaf_stage`` for the two leaf rows, ``overflow``
for the overflow row and ``top_full`` (``FullSizeProfileTest``) for the node stage's row, whose fault none
of the unit suites reaches. Each also failed ``ProfileMixAclTest`` (``profile_random``). The operator drawn for the overflow line drops the valid
term, and the draw takes each line once, so the profile compare of an overflow entry has no row of its
own. The select of dimension 13 (``key_dim`` in ``ery_pkg``, called by the root and node stages) has no
row either, because no operator of the list applies to its lines. The overflow proof checks that each key's
compare sees its own profile, and the root and node stage proofs check that a split on dimension 13
compares the key's profile. In trials outside the table, a copy without the overflow entry's profile
compare failed ``entries_hit_only_their_own_profile`` (``overflow``), and a copy that forced the profile to
0 in the root or a level stage failed those stages' proofs.

Gate-level runs
---------------

``make gls`` runs two tests on the synthesized reduced top, one at a time, outside CI. The reset check
(``gls-reset``, ``reset_leaves_controls_known`` in ``dv/gls/test_reset_x.py``) starts every register
from an unknown value, holds ``rst_n`` low for four cycles and then checks for 4,000 cycles that every
valid and ready output, ``irq`` and the burst fields of each valid AXI4 channel are known. It reads
``STATUS`` once in the second half, so that the register port leaves its idle state, and fails if the read
gets no response. ``gls-table1`` runs ``Table1Test`` of the ``top`` suite on the netlist. The README gives
the last result of each.

Models and proofs
-----------------

The Murphi models of the token protocol, the statistics pipeline and the overflow table
(``dv/murphi/ovf_protocol.m``), and what they leave out, are described in the interface specification
under Protocol models. ``make model`` runs them.

``make formal`` proves the properties below with SymbiYosys at the formal size (``SIZE=2``): two trees
of depth three, two leaf rows, four flows, one overflow entry, a largest batch of two tokens, a mask
FIFO of two and a token FIFO of six, so that two batches, a fence and a flush fit in it together. The
formal size raises the flop limit of the RAM wrappers, so every array is held in the wrappers' flop
model. Each proof is a harness ``dv/formal/<unit>_props.sv`` with its ``<unit>.sby``. The harness
instantiates the unit, drives its inputs freely within the stated assumptions, and states each property
as an immediate assertion. It also states the invariants that make the properties inductive, and these
are proved with them. The proofs are unbounded (the write arbiter, the fence bound and the lane by PDR,
the others by k-induction with the yices or bitwuzla solver, the depth column giving k), except the
counter proof that CI runs, which is bounded. The statistics harness reaches into the unit's operation
select (``u_select``) and read-modify-write (``u_rmw``) submodules for its invariants. Reset is applied
in the first cycle only. Each harness also has a cover run (``<unit>_cover.sby``, 8 to 52 cycles from
reset) that must reach a stated scene, such as the last token of a batch leaving the lagging lane after
a rollback, so that no proof can pass on assumptions that leave no run. ``dv/formal/summary.py`` fails
the target on any proof whose status is not PASS, and a proof that does not build, times out
(``FORMAL_WALL_S``, 900 seconds) or is undecided counts as failed.

The write channel rules of the arbiter's proof fail on an arbiter that takes the next address while
the last beat of the burst ahead still waits. No other proof has found a counterexample in the RTL. The failures met while the harnesses were written were
induction steps that started from unreachable states, each closed by an invariant, and two faults of
the harnesses themselves: the completion harness forbade an issue in the cycle in which both write
channels take the watched write, and the fence harness lacked the parser's rule that only one fence or
flush is open at a time.

One fault was planted in a copy of each of the token FIFO (rollback leaves the write pointer), admission
(a run of reserved slots breaks for maintenance), statistics (no forwarding of the write in flight), the
completion writer (a record written into the buffer entry at the read pointer), the root stage (a key
takes the node fields one cycle late), a node stage (a key right behind another key reads the row of the
key ahead), the leaf stage (the same fault) and the lane (the second node level's slot tap one cycle
late), and each made its proof fail, admission in its induction step and the others with a
counterexample from reset, the stages' in bounded runs of two to four cycles and the lane's in seven.
Two faults each were planted in the overflow table and the merger's tree map. An overflow write that
takes its mask half from the FIFO head at the write, so that the first write of a batch of two takes the
second one's mask, failed the induction step and, in a bounded run of eight cycles, from reset in three.
A mask popped for any token slot behind an admitted overflow write failed from reset in one cycle. Hits
counted from trees that are not live failed the induction step and from reset in four cycles, and a live
mask written from the data of the slot ahead of the tree-map token failed from reset in two. The fence
bound was also run with one cycle less (LAT), which fails from reset in 46 cycles, so LAT + 1 is exact.
These runs were made by hand and are not part of the target.

The same properties run as concurrent assertions in simulation. ``dv/formal/<unit>_sva.sv`` holds a
checker module and binds it into the unit, and ``dv/sim.mk`` adds every such file to every suite.

The key profile added properties to five harnesses. The admission proof checks that the profile of each
key reaches its slot (``key_profile_kept``, ``key_profile_in_flight``), the root and node stage proofs
that a split on dimension 13 compares the key's profile, zero-extended (``profile_split``), and the lane
proof that each tree stage sees the profile of the key beside it (``profile_beside_key``). The lane proof
keeps the slot payloads as registers rather than free values, which lengthened it from about 30 s to
75 s. The leaf stage's proof takes a free key profile, and the overflow proof checks that each key's
compare sees its own profile.

.. list-table::
   :header-rows: 1
   :widths: 14 36 10 40

   * - Proof
     - Property
     - Depth
     - Free inputs and what is left out
   * - ``ery_token_fifo``
     - Both lanes' token FIFOs, fed by one push, commit and rollback, give out the committed tokens in
       commit order, whatever the drift between their pops. A token of a rolled-back or uncommitted
       batch never leaves. The first token of a batch carries the batch length and the others zero,
       the rest of a started batch waits at the head, and a head stays until it is popped.
       The order is proved for one symbolic watched token, which stands for every token. The occupancy
       register and the room flag behind ``push_ready`` always equal the committed and pending entries
       and whether they leave an entry free (``room_counted``). The RTL assertion
       ``occupancy_counted``, in the token FIFO and in the mask FIFO, is the simulation form.
     - k = 2
     - Push, token data, commit, rollback and the pops of each lane are free. Assumed from the parser:
       a push only when both FIFOs have space, never commit and rollback together, and at most the
       largest batch uncommitted. Reset in mid-run is left out.
   * - ``ery_admit``
     - Between the first and the last token of a batch every slot that enters the lane is a token of
       that batch, so no key, scrub or bubble enters in between. Every popped token enters the lane.
       The result credit count plus the results in flight always equals the loop length, so it never
       goes below zero or above the loop, and a key never takes a credit that is not there.
     - k = 8, since the owed maintenance slot keeps its owner for a few cycles, which k = 4 does not
       cover
     - Keys, result credit returns, token and maintenance shares, scrub and statistics gap requests
       and the token FIFO's head are free. The head follows the FIFO's proved behaviour: the rest of
       a batch waits at the head, only the first token carries the length, and a head stays until
       popped. Credits return only for keys taken, shares are at least two, and initialization stays
       done once done.
   * - ``ery_stats``
     - For a symbolic flow, its hits equal the counts of the flow in both banks plus every count that
       a clear (sweep, flush or a hit that takes a flush's clear) has returned. Each hit writes the
       count it found plus one and each clear returns exactly the count before it, in the unit's own
       order of operations, so no increment is lost against a clear and none is counted twice. The
       sweep response and the flush response (sum of both banks) carry those counts. The packet
       count is followed at full width, with saturation.
     - 20 cycles; k = 2 for ``ery_stats_unbounded``
     - Hits, flushes, counter reads and sweep requests are free, on any flow and in any phase. A
       flush is opened only while none is open and only for the watched flow (the flow is free, so
       every flow is covered, but two flushes of different flows never meet). Lengths and the time
       stamp are zero, so byte counts and last-hit times are not checked. No ECC error is planted.
       The bounded run covers 15 cycles of operations after the four-cycle initialization walk, so
       that every operation meets the three older ones of its bank that can be in flight (the
       forwarded write, the write kept for forwarding and the landed write) in every order of hits
       and clears, and a flush completes well inside it (its cover reaches a flush response in 16
       cycles). It cannot reach a saturated count. The unbounded proof
       (``ery_stats_unbounded.sby``, ``make formal FORMAL_LONG=1``) covers saturation and every
       length of run. It passed once in 6.5 minutes (2.6 minutes of solver time) and did not finish
       in 15 minutes in a second run on the same machine under a load of about 37 on eight cores,
       which is why CI runs the bounded one. After the unit was split into its select and
       read-modify-write submodules it passed again, in 9.2 minutes (5.5 minutes of solver time)
       under a load of about 14, which is still too long for CI.
   * - ``ery_merge``
     - A result credit returns only with an accepted result. The result buffer never overflows and
       never holds more results than the credit count, and the count of keys that the merger has
       taken and whose results are not accepted stays within the credits. With the admission proof
       this closes the credit loop on both sides. The RTL's own concurrent assertions
       (``result_buffer_never_overflows``, ``result_buffer_within_credits``, ``ahead_matches_stages``)
       are the simulation form.
     - k = 4
     - Slots, tree and overflow results and the output ready are free. A key reaches the merger only
       while fewer results than the credit count are in the merger and its buffer, which is what
       admission guarantees, because its credit count plus the results in flight equals the loop.
   * - ``ery_axi_wr_arb``
     - The data bursts leave in the order of their addresses and are never more than one burst
       apart from them, no address leaves before the first beat of its burst or while a beat of an
       earlier burst is still to leave, every beat of a burst comes from one client, and every write
       response goes to the client that owns its id and to no other.
     - PDR
     - Client addresses, data beats and last flags, response ready, the subordinate's ready signals
       and its responses are free. Clients hold valid until taken, and the subordinate answers only
       bursts whose address it took.
   * - ``ery_cmd_cpl``
     - Completions are written in ring order. For a symbolic record taken by the buffer, the n-th
       since reset, the n-th issue writes it: its command id and opcode leave the buffer head into ring
       entry n modulo the ring size, with the phase of its pass around the ring. No issue passes it
       over before its turn, and its address and entry stay on the write channels until both are
       accepted, with nothing else issued until then. Because every issue takes the next turn and the
       record of that turn, each record taken is written once, never twice, and no later record is
       written before it.
     - k = 4
     - Records, releases, flush counts, read answers, the head index and every AXI ready and response
       are free. The ring base, ring size and other settings hold still after reset, the size is 256
       to 65,536 entries, the base is 4 KB aligned and the head lies inside the ring, as the register
       block ensures. The status written and the flush counts are not checked, nor the credit and
       ``cpl_accepted`` pulses towards the fetch, nor that a record is eventually written (progress).
       The buffer has the formal size's 128 entries, so the pointer invariants use its power-of-two
       depth.
   * - ``ery_merge_fence``
     - A fence or flush that reaches the merger input while ``m_res_tready`` stays high from that
       cycle on is released within LAT + 1 cycles (22 at the formal size), k = 1, because at most
       LAT + 1 results are ahead of it and one is accepted in every cycle. Its release flag agrees
       with the merger's open barrier.
     - PDR
     - The merger harness of ``ery_merge`` with ``FENCE_CHECK`` set. A second fence or flush does not
       reach the merger until the open one is released, as the parser guarantees. The bound starts at
       the merger, so the time a fence waits in the token FIFO and the lane, and the flush's counter
       read, are not covered, and a stalled output delays the release without bound, as specified.
   * - ``ery_root_stage``, ``ery_node_stage``, ``ery_node_stage_last``, ``ery_leaf_stage``
     - The tree stages read and write their rows in slot order. For the root node, a symbolic node
       row, or a symbolic rule slot of a leaf row, a key that reads it gets the codeword that the last
       token write or initialization slot ahead of it left there, and nothing of a slot behind it,
       including a token in the very next slot. The root is checked on the fields its key takes (kind,
       threshold and child), the other stages on the codeword read.
     - k = 2
     - Slots, walks and keys are free, tree 0, node levels 1 and 3 (the last). A walk reads only beside
       a key's own slot, which the ``ery_lane`` proof shows, and every row named is inside its table.
       The overflow table, the merger's live mask and the decision a stage takes from the codeword it
       read are left out.
   * - ``ery_overflow``
     - Each overflow write takes one mask from the side FIFO, in the cycle in which admission issues it.
       A key's compare takes every entry as the last overflow write or initialization slot ahead of it
       left it, the value half from the token and the mask half from the mask taken at that write's
       admission, and nothing of a slot behind it, including a write in the very next slot. A key
       therefore sees both halves of every overflow write of a batch or none of them.
     - k = 2
     - The admitted slot stream, the mask FIFO's head and its valid flag are free, and the lane's first
       stage is a register behind admission, as in the lane. The FIFO holds a mask whenever admission
       issues an overflow write, and every entry named is in the table. Scrub reads are left out, and
       with them the in-place correction and the bad mark. The simulation form follows an entry again
       only from its next write after a scrub has read it, which also checks that the write cancels the
       correction. The compare's result and its delay to the merger are left out. A harness that also
       checked the hit and flow index passed, but took 7.5 minutes at the lane's result delay on a loaded
       machine, most of it in the 700-bit check trees. The unit suite and the RTL assertion
       ``overflow_result_only_for_keys`` cover them in simulation.
   * - ``ery_merge_map``
     - The live mask changes where a tree-map token passes the merger input. A key's hit, miss and error
       events, the flow index sent to the statistics unit and its formatted status, cause and flow index
       follow the classification of the specification with the mask that every slot ahead of it wrote
       and nothing of a slot behind it, so the hits, conflicts and errors of a tree that is not live are
       ignored.
     - k = 4
     - Slots, tree and overflow results and the output ready are free, with the credit rule of
       ``ery_merge``. The mask starts with every tree live except the spare. The result buffer and the
       output belong to ``ery_merge``, and the error location is not checked.
   * - ``ery_lane``
     - Every node and leaf stage of both trees reads for a key only in the cycle in which its own slot
       tap holds a key slot. The slot stream is free, so a walk running a cycle ahead of or behind its
       key would meet a slot of another kind, and the proof therefore shows that each stage's read is
       aligned with the key's own place in the slot stream. The RTL assertions ``only_keys_walk`` and
       ``only_keys_read`` are the simulation form.
     - PDR
     - The slot stream and every other input are free. The unit's own assertions, which expect
       admission's credit and slot rules, are removed, and the memories are cut (their read data is
       free), because the alignment does not depend on them. The key field each stage compares, the
       root stage, the overflow table and the merger are left out.

The third part of batch atomicity, that a key's result equals the answer of the tables either before
every write of a batch or after all of them, is proved in three steps. Admission's proof keeps every key
out of a batch in the slot stream. The lane proof shows that each node and leaf stage reads for a key
beside the key's own slot. The root stage, the overflow table and the merger need no such proof, because
each takes the key from the same tap of the slot chain that carries its writes. The stage proofs,
``ery_overflow`` and ``ery_merge_map`` then show that each of these reads sees every write of the slots
ahead of it and none behind it. A key behind a batch therefore sees all of its tree,
overflow and tree-map writes and a key ahead of it none, so a tree-map swap inside a batch takes effect
for exactly the keys that see the rest of the batch. The top-level scoreboard checks the whole property
in simulation.

Limits of the checks
--------------------

``ErrorResultsTest`` plants a double error, not a single one, in the rule slot that it checks. A lookup
of a row with a single error hands the row to the scrubber, which may correct it while the keys run, and
the test's scoreboard cannot tell from which key on the row is good again. Single errors on the lookup
path, with keys running until the scrubber rewrites the row, are checked by ``ScrubSingleErrorTest``
(``protect``).

The cycle in which ``ECC_CORRECTED`` counts a correction is checked only in the error log's unit test
(``corrections_counted_in_the_register_cycle``), from the specification's slot rule and the scrubber's
delays to the log. The top-level tests check the count after each scrub, not its cycle.

Error injection covers node, rule-slot and overflow writes. No command writes a counter row, so the
counter error tests plant their errors through the memory models, and the test of a third upset on an
overflow entry marked bad plants it through the unit testbench.

A table read can be told apart by lane only where the two lanes' copies differ (``ReadLaneTest``).
Counter reads are checked as the sum of both banks, because the split between the banks follows cycle
parity. Their last-hit times are checked against a window of the lane latency after the last hit
(``CounterReadTimeTest``) rather than against the exact cycle that the specification gives.

Counter wrap, the saturation of the flow counters, ``ELOG_COUNT`` and the dropped count of the error
log are reached by planting values near their limits through the memory models and the counter
registers, not by traffic.

Run time
--------

``.ci/run`` runs its six targets side by side, and they share one make job server of ``TEST_JOBS``
slots (the core count), from which the C++ compiles of the Verilator builds and the mutant runs also take
theirs. Each job prints its wall time and the CPU time of its processes when it ends, and each target
prints the same for all of its jobs on a line that begins with ``time:``, so a regression in run time
shows at once.

Each reduced top-level suite runs once, on the Verilator build with coverage on, and that run serves both
``make test`` and ``make coverage``. The builds make public only the signals that the testbench reaches
(``dv/coverage/public.vlt``), which cut a top-level run to between a third and a fifth of its CPU, and run
without Verilator's DFG passes, which halved the reduced top's build from an empty cache. The long suites
run as parts, the Verilator builds compile through ccache, a mutant row stops at its first killing test,
and the mutant target takes the baselines of the unit suites that its rows name whole from ``make test``
in the same call, where ``make test`` ran them on the same simulator as the rows. No test was shortened
for run time.

.. list-table::
   :header-rows: 1

   * - Run
     - Wall time
     - CPU (s): lint, elab, formal, test, coverage, mutants
     - Total CPU (s)
   * - ``.ci/run`` held to two cores (``taskset -c 0,1``), clean clone, empty ``HOME``
     - 68.9 minutes (4,123 s in make)
     - 192, 15, 377, 4,268, 1,102, 1,958
     - 7,912
   * - ``.ci/run`` on eight cores, clean clone, empty ``HOME``
     - 21.9 minutes (1,303 s in make)
     - 211, 18, 426, 3,846, 1,333, 3,047
     - 8,881
   * - ``.ci/run`` held to two cores, clean clone, empty ``HOME``, with key profiles
     - 100.2 minutes (6,001 s in make)
     - 294, 21, 626, 6,433, 1,634, 2,079
     - 11,087
   * - ``.ci/run`` held to two cores, clean clone, empty ``HOME``, tree of release 1.1
     - 71.7 minutes (4,299 s in make)
     - 166, 19, 367, 4,633, 1,092, 2,005
     - 8,282
   * - ``.ci/run`` on eight cores, clean clone, empty ``HOME``, tree of release 1.1
     - 25.5 minutes (1,525 s in make)
     - 198, 17, 393, 3,788, 1,011, 2,550
     - 7,960
   * - ``.ci/run`` held to two cores, clean clone, empty ``HOME``, with the mended arbiter and sweep
     - 30.4 minutes (1,821 s in make)
     - 110, 9, 237, 1,636, 540, 877
     - 3,409
   * - ``.ci/run`` on eight cores, clean clone, empty ``HOME``, with the mended arbiter and sweep
     - 11.1 minutes (663 s in make)
     - 115, 8, 244, 1,699, 598, 1,224
     - 3,888

Both runs passed, on the tree of commit ``b848fa2`` (two cores) and ``4cdc13a`` (eight cores), which
differ in documents only. In the two-core run, ``make test`` spent 790 s of CPU on the reduced top's
Verilator build from an empty cache, 693 s on the unit builds, 2,635 s on the reduced top-level suites
on Verilator and 842 s on the suites on the team's simulator. Other jobs ran on the machine's other cores
during that run, and the same top-level suites took 1,633 s in a run on six cores of an otherwise idle
machine. The longest top-level jobs are ``overflow_top`` and ``regs``, the next candidates for parts.

The third run passed on the tree of commit ``f8ffb09``, which adds the key profiles, and was over the
90-minute target. During most of it the machine's other six cores ran layouts, equivalence checks, the
gate-level runs and a second run of ``make test``, ``make coverage`` and ``make mutants``. In it
``make test`` spent 1,151 s of CPU on the reduced top's Verilator build and 6,433 s in all, against
4,268 s in the first run, of which the new suites ``profile`` (105 s), ``profile_random`` (188 s) and the
test ``FullSizeProfileTest`` (about 100 s) account for less than a fifth. The eight-core run was not
repeated on this tree.

The last two runs were made on the tree of commit ``b21aa7b``, the landed release 1.1, from a clean clone
with an empty ``HOME``: the eight-core run first, then the two-core run. Both passed with the results of
the third run (275 tests, 97.2 % of lines and 99.5 % of branches, 278 of 278 bins, 27 proof and cover runs,
58 mutant rows killed and 8 proved or waived). No layout, equivalence or gate-level job ran beside them,
but design work on the next feature kept other builds and simulations on the machine throughout, pinned
to cores 2 to 7 during the two-core run, at a load of about 17 on those six cores. With the cores shared in
the eight-core run, its CPU is close to the two-core run's. Against the third run, ``make test`` took
4,633 s of CPU in place of 6,433 s and the reduced top's Verilator build 719 s in place of 1,151 s on the
same tree, so the third run's excess came from the layouts and gate-level runs beside it. The two-core
run leaves about 18 minutes, or some 2,000 s of CPU, for later suites.

The two newest runs were made on the tree of commit ``ed46487``, which mends the write arbiter and the
export sweep and adds their tests, from clean clones with an empty ``HOME``: the eight-core run while unit
layouts ran beside it, then the two-core run while equivalence checks, the gate-level runs and a run of
``make release-top`` used the other six cores. Both passed with 284 tests, 97.2 % of lines and 99.5 % of
branches, 278 of 278 bins, 27 proof and cover runs, 58 mutant rows killed and 8 proved or waived. The
same targets took about half the CPU of the earlier runs, and no change to the builds or suites explains
it, so the machine is taken to differ and the figures are not compared with the rows above.
