Microarchitecture
=================

Eryngium-PCE classifies 336-bit keys against up to 65,536 non-overlapping megaflows. Each of the two
lanes is a pipeline that moves one slot per cycle from admission to the result buffer and never stalls.
A slot holds a key, an update token, a maintenance operation (initialization, scrub read or scrub write)
or a bubble. A statistics gap is a bubble that admission grants to the counter banks. Every key is
compared against every tree of its lane and against the lane's overflow table, and leaves after a fixed
number of cycles with a hit, a miss or an error. Table updates travel the same
pipeline as tokens and write at the stage that owns the table, so a key sees exactly the writes that
entered its lane ahead of it.

.. code-block:: text

                 +-----------+   +----------------------------------------+   +-----------+
     keys -----> | admission |-->| root | level 1..L | leaf  (per tree)   |-->| merger    |--> results
                 +-----------+   | overflow table (per lane copy)         |   | result buf|
                       ^         +----------------------------------------+   +-----------+
                       | tokens                                                  |
     command ring --> fetch --> parse/encode --> token FIFO                  token exits
     completion ring <-- completion writer <-------------------------------------+
                       registers (AXI4-Lite), counters, interrupt

Clock and reset
---------------

The block runs on one clock, 575 MHz at the slow corner of the ASAP7 PDK. The active-low asynchronous
reset is released through a two-stage synchronizer (``ery_rst_sync``). Its second stage holds one
register for each unit, all loaded from the one first stage, so every unit has a reset net of its own
and every unit leaves reset on the same edge. ``rst_n`` clears the first stage and every copy
directly, so a reset still takes effect without a clock. The copies carry the ``keep`` attribute, which
stops synthesis from joining them back into one net, and an assertion checks that they are equal in
every cycle.

Each of these units has its own copy: the registers, the timestamp counter, command fetch, the command
parser, the completion writer, read-back, export, the write arbiter and the error log, and in each lane
the token FIFO, the mask FIFO, admission, the lane pipeline (trees, overflow table, scrubber and merger)
and the flow counters.

Each valid and ready output is gated by a register of the unit that drives it (the registers for the
AXI4-Lite slave, command fetch for the read channels of the AXI4 master, the write arbiter for its write
channels, admission for ``tready`` and the lane for ``tvalid``). The register is cleared by that
unit's reset copy and set on the first edge after the release. No output therefore depends on a reset
net through logic, and a port opens only after the logic behind it has left reset.

Registers that hold only data have no reset: key, payload and result pipes, the result at the lane's
output, the flow and length of a statistics operation, and captured words and rows. Every reader
qualifies them with a valid bit or state that is reset, so an unknown value after reset reaches no
valid, ready, ``irq`` or AXI control output. Valid bits, states, counters, pointers and credits keep
their reset. So do the walk state that the tree stages carry beside a key, because its row is the next
RAM address, the root node registers, which are table rows that a reset clears, and the tree and
overflow results at the merger input, which the lane's assertions check against the slot kind from
the first cycle after a short reset.

After reset, admission issues initialization slots that write the all-zero codeword to every row of
every RAM of its lane. The key inputs and the command fetch stay idle until the initialization status
bit is set. The all-zero codeword is a valid SECDED codeword that decodes to an empty node, an invalid
rule slot or an invalid overflow entry.

Lane pipeline
-------------

The pipeline is generated from the configuration struct (``ery_pkg::ery_cfg_t``). Its latency is the
same for every key and is set by the number of SRAM levels.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Work
   * - admission
     - 2
     - input register, slot select
   * - root
     - 2
     - dimension select from the root register, compare
   * - each SRAM level
     - 3
     - node read, dimension select and ECC check, compare and next address
   * - leaf
     - 4
     - eight rule-slot reads, ECC check and prefix match, per-slot reduce, tree result
   * - merger
     - 3
     - live mask, classification, result format
   * - output
     - 1
     - result buffer head register
   * - total
     - 4 + 3L + 8
     - 45 cycles with 11 levels, 24 cycles with 4 levels

A key that reaches a leaf pointer or an empty node above the last level continues through the remaining
levels as a bubble and makes no RAM read. Each tree stage carries only the walk state of its tree (the
current row, the leaf flag and the first ECC error). The key itself rides one register chain per lane
that every tree reads from.

Tokens write at their stage in place of the read a key would make. A node write targets one level of
one tree (level 0 is the root register), and a rule-slot write targets one of the eight slot RAMs of a
tree's leaf stage. Because a slot RAM holds one slot of every row, a token writes its slot without a
write mask.

A read token reads its row where a write would write it and never writes. Every stage compares the
read's lane, tree and level (and the leaf its slot) with its own, so exactly one stage of the named lane
reads the row. The stage reports the raw codeword in the cycle in which it would report a scrub check of
that row, and the lane puts it in place of the token's data. The node stages and the leaf take the
codeword into the register that a scrub read loads from the RAM output. The capture therefore adds no
load to the RAM output, whose path into the leaf's partial syndromes is the slowest of the stage. The leaf picks
the named slot out of that register one cycle later. Once the data is replaced, the read no longer
carries its lane. The root of every tree therefore marks a read that names its lane in the walk state,
and the flag reaches the merger beside each tree's result.

Key profiles
------------

A key carries a 2-bit profile that names the layout of its field containers (IP, Ethernet only, tunnel
outer, and one left to software). The profile is a field of every rule slot and overflow entry and is
compared exactly, so rules of different profiles never overlap and the classification and double-hit
rules stay as they are. Admission takes the profile from ``tuser`` into the key slot, and it rides the
key chain with the key.

A node may split on the profile as dimension 13, zero-extended like the port fields, so a tree that holds
several profiles can separate them near its root. It is one more input of the dimension multiplexer of
the root and of every level. The leaf compares each slot's profile beside its seven prefix matches, and
the overflow table compares each entry's profile beside its masked value, both in the cycle of the
existing compare. The leaf registers each slot's profile match in the read cycle and joins it to the
slot's hit in the compare cycle, so the stage keeps its four cycles. The two bits sit above the valid bit in the rule and overflow formats, so the rule
codeword grows to 405 bits and the overflow codeword to 702, with the same number of check bits.

Admission and slot scheduling
-----------------------------

``tready`` is registered. A key accepted in cycle t is in the admission register in cycle t+1 and in
the first pipeline register in cycle t+2, whatever else is waiting. Tokens take a slot only where
``tready`` was held low or where no key arrived.

Tokens earn one credit every N cycles (N is the token share register, 8 after reset) and one credit for
every slot that nothing used. The earning tick alternates between even and odd cycles. Holding
``tready`` low for a token spends a credit. A token that fills an idle slot spends none. The credit is
capped at the largest batch, so a batch enters back to back once its whole length is covered.

Output backpressure is applied at admission through result credits. The number of credits equals the
length of the credit loop, from the key handshake through the pipeline, the result presentation and pop,
and the registered credit return to ``tready``. An output stall of s cycles therefore removes exactly s
admission slots and never leaves a queue in the result buffer, so every key keeps the fixed latency.
Tokens need no result credit and keep moving while the output is stalled. Output backpressure
therefore stalls a lane's keys and not its tokens or maintenance slots. A stall that stopped the whole
lane would stop the other lane's updates too once the token FIFO filled, and would hold back the
scrubber and the export sweep for as long as the host leaves the output stalled.

Maintenance slots are scheduled beside the tokens. A slot that no key or token takes goes to a statistics
gap of the matching phase or to the scrubber. An overdue request instead takes the credit of every M-th
tick (M is the maintenance share register), and admission then reserves the next slot of the parity it
needs, outside any batch. While that slot is owed, later opportunities leave their credit to the tokens,
and a reserved slot whose request has gone is treated as free. Such a slot earns no credit if it stays
empty, because its tick's credit already paid for it. A single token does not start a reservation of its
own in the cycle before a reserved slot, so that a token that arrives while the request goes away takes
the freed slot rather than a second slot held from the keys. The opportunities alternate between the two
parities, so neither statistics bank can be starved by keys and tokens that fall on the other.
Admission's own phase bit toggles in every cycle from reset and is given to the statistics units.

Overflow table
--------------

Each lane holds its overflow table (``ery_overflow``) in flops at the second position of its slot chain,
one cycle behind the root. Overflow writes, initialization slots, level-15 read tokens and scrub reads
act on the table there, and keys are compared there, so a key sees exactly the overflow writes ahead of
it. The mask half of an overflow write is popped from the lane's mask side FIFO one slot earlier, as the
token leaves admission, so the table write starts from registers. Read tokens and scrub reads are slots
and never meet, so they share one 702-bit multiplexer into a capture register, from which the read-back
unit takes a read's codeword one cycle later. The multiplexer's one-hot select is decoded from the slot
one position earlier and registered, because the decode and its fan-out to 128 entries of 702 bits do
not fit the cycle of the multiplexer.

The compare and the check take four cycles. Every partial result is registered from the table in the
key's own cycle, so a write one slot behind the key cannot reach any part of its result. These four
cycles form their own unit (``ery_overflow_match``), which reads the table and the bad marks. The table,
its write port, the bad marks, the read multiplexer and the scrub decode stay in ``ery_overflow``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - per entry, (key ^ value) & mask reduced in four groups of 84 bits, each syndrome bit in eleven
       groups of 64 data bits and the codeword's parity in eleven groups of 64 bits, with the flow and
       the bad mark registered beside them
   * - 2
     - per entry, hit, syndrome, parity and class, then the OR and the AND of the hitting entries' flows
   * - 3
     - the lowest failing entry in each group of 16 entries
   * - 4
     - hit, conflict where the OR and the AND differ, error on any failing entry, and the lowest failing
       entry of the lowest failing group, with its class

The result then rides a register chain beside the slot chain (35 registers at full size, 14 at reduced
size) and reaches the merger in the same cycle as the trees' results.

Memory protection
-----------------

Every tree stage checks the SECDED code of each row it reads, for keys and for scrub reads alike. A key's
first failing row travels in its walk state with its class (``err_uncorrectable``) to the merger, which
reports it to the error log.

A scrub read is a slot whose payload holds a row index. Each tree stage reads that index in the cycle in
which it would serve a key and reports its check to the lane: the root one cycle later, the SRAM levels
two cycles later and the leaf three cycles later. The leaf holds all eight codewords of the row for one
cycle until the full syndrome is known, because choosing the slot in the read cycle would lengthen the
stage's worst path, which runs from the RAM output into the partial syndromes. At each report the lane
writes the first correctable codeword, with its tree, level and slot, into the scrub read's own payload
if it is still empty, so the find rides the slot chain to the end of the lane without a register chain
of its own. The reports' error bits gather in the scrubber in one vector of stage, tree and slot, which
drains one event per cycle into the error log. A registered flag per stage and tree picks the first
pending group, whose eight slot bits move into a drain register, and the next group moves in the cycle
in which the last event of the previous one leaves.

The scrubber (``ery_scrub``, one per lane) paces its walk with ``SCRUB_PERIOD``, asks admission for a
free slot and marks the request overdue after another period. The register unit keeps a flag beside
``SCRUB_PERIOD`` that says whether it is non-zero, so that the walk request depends on registers alone
and not on a compare of the 32-bit period. The merger's correctable lookup events also reach the scrubber
as hints: one hint is held, and its index is scrubbed next as an overdue read, also in place of a walk
read that still waits for its slot, without moving the walk, so that an upset in a root or an upper level
fails the lane's keys only for about two maintenance waits and a lane trip. When its read reaches the end
of the lane with a correctable row, the scrubber decodes and re-encodes it over two cycles and asks for a
scrub write slot, which is always overdue. From the cycle after the scrub read leaves admission until the
cycle in which the scrub write would leave it, every writing token on the lane's slot output is compared
with the row index, and a match drops the correction. In the last cycle admission makes the same
comparison itself, between the token on its slot output and the row of the write request, and does not
grant a request that it matches. The scrubber sees the same match in that cycle and drops the correction
from the next cycle on. The write request therefore reaches admission from the scrubber's registers, and
no path runs from admission's slot output through the scrubber's compare back into admission's token pop.
The scrub write carries the token layout and is written by the stages exactly as a node or rule-slot
token, but it is not counted, stamped or sent to the command processor.

The overflow table checks every entry in full for every key. The syndrome and parity trees of 128
entries of 702 bits take about half a million XOR gates per lane, which is small beside the SRAM macros,
and they are cut into groups of 64 bits so that they fit the cycle beside the compare. A scrub read of an
entry is decoded once more from the capture register over three cycles (partial syndromes, syndrome and
parity, flip), on a copy of that register. A single error is corrected through the table's one write port
in the first cycle after the decode in which no slot writes the table, and a double or other uncorrectable
error sets the entry's bad mark. A slot that writes the entry first cancels either, and only a write
clears the mark. An entry with a bad mark is never corrected, because a further upset can make it look
like a single error and the correction would then write a clean codeword of wrong data.
The unit reports each scrub read once to the scrubber, in the cycle after the correction has landed or
been dropped. The scrubber holds the tree rows' events of that read until the report arrives, so the
overflow event reaches the log first. Because the correction needs no scrub write slot, one scrub can
correct the overflow entry and one tree row. An overflow error on a key that the full decode finds
correctable reaches the scrubber as a hint, as a correctable tree row does.

The scrubber registers each correction on its way to the error log, so a correction reaches the log one
cycle after the scrub write leaves the lane, or two cycles after an overflow entry's correction lands.
The log registers it once more before it adds it to ``ECC_CORRECTED``, which therefore counts it two
cycles after its arrival, one cycle later than an uncorrectable event counts in ``ECC_UNCORRECTED``.

The error log (``ery_err_log``) is one unit for both lanes, with an input register, a compare stage and
an update stage. The compare stage compares each event with the 16 entries and with the events in the
update stage, whose entries are written only at the end of that cycle. Each source of each lane has its
own input, so the events of one cycle never share a location, which an assertion checks. The update stage merges an event into its entry, or places it after the other new
events of the cycle, or drops and counts it when the log is full. A pop masks the oldest entry in the
compare stage at once and removes it in the next cycle, so no event lands in an entry that has gone.

Merger
------

The merger masks each tree's result with the live mask, which is a register at the merger stage written
only by tree-map tokens. The overflow table's result arrives in the same cycle as the trees' results and
is never masked. An ECC error on a live tree's path makes the result an error with cause 1, and an
overflow error one with cause 3. Otherwise the flow indices from the live trees, the slots of each leaf
row and the overflow entries are compared: no index is a miss, one index is a hit even when it is seen
several times, and two different indices are a conflict error. The result carries the key's tag and its
token stamp, the count of tokens that entered the lane before the key.

The lookup event of an error names the lowest live tree with an error, or the overflow entry
(level 15, tree 0, slot 0) when no live tree has one. An overflow event is uncorrectable when the
entry carries a bad mark or does not hold a single error, and the hint of a correctable entry goes to
the scrubber.

A read token that names the lane leaves the merger one cycle after it arrives, on its own exit to the
read-back unit with its op, completion tag and data. It never waits for the results ahead of it,
because a read changes nothing that a result depends on. A read of the tree map takes the live mask in
that cycle into bits [8:0] of its data, so it sees every tree-map write ahead of it and none behind it.
A read of a flow's counters also sends a statistics operation with the read flag, its flow and its
completion tag, at the same point in the pipeline as a flush, and the statistics unit returns both
banks' rows to the read-back unit. A read of another lane passes the merger as any other token.

Fences and flushes are released at the merger. A counter holds the number of keys that have entered
the merger and whose results are not yet accepted at the output. When a fence or flush token enters the
merger it takes that count, less a result accepted in the same cycle, and the lane releases the token
once as many results have been accepted, or in the next cycle when the count is zero. The release is a
one-cycle pulse per lane to the completion writer with the token's op and completion tag. Because the
command processor keeps at most one fence or flush open, one counter per lane is enough, and an
assertion checks that a second one never arrives while one waits. Other tokens are not released.

Flow statistics
---------------

Each lane has its own statistics unit (``ery_stats``) with two single-port counter banks, each holding a
row for every flow. Admission keeps a one-bit phase that toggles in every cycle, and a slot that leaves
admission with phase p is counted in bank p. The merger hands each slot's operation (a hit with its flow
and frame length, or a flush) to the unit a fixed number of cycles later, so the unit knows the bank of
every arriving operation from the current phase. A bank reads only in the cycles of its own phase and
writes only in the other bank's phase, so each bank takes one read-modify-write every two cycles and the
two banks together keep up with a slot in every cycle.

Both banks share one pipeline, which carries the bank with each operation. The operation select at t,
with the waiting flush clear and the counter read entries, is a unit of its own (``ery_stats_select``),
and so are the check, forwarding, add and write-back from t+3 to t+6 (``ery_stats_rmw``). The banks, the
initialization walk, the bank read and capture, the sweep response and the flush sum stay in
``ery_stats``. The read-modify-write unit is instantiated once, because its stages alternate between the
banks from cycle to cycle, and a copy per bank would be idle in every other cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - select the slot's operation, a waiting flush clear, a waiting counter read or a sweep request
   * - t+1
     - bank read
   * - t+2
     - read data capture
   * - t+3
     - SECDED check and correction, forwarding match
   * - t+4
     - forwarding select, 32-bit adds of packets and the low half of bytes, increment of the upper half
   * - t+5
     - carry select for the upper half, saturation, error bit, check bits
   * - t+6
     - bank write, sweep response, counter read data
   * - t+6, t+7
     - for the second clear of a flush, sum of the two banks, response at t+8

Reads of one bank come two cycles apart and a write lands five cycles after its read. An operation
therefore reads stale data when either of the two earlier operations of its bank touched the same flow.
The unit keeps the row being written and the one written two cycles before, and the add takes the younger
matching one in place of the read data. A clear takes the forwarded value as a hit does. A read that was
forwarded is not checked, since the write in flight replaces the row.

A sweep read-and-clear enters in a read phase of its bank that holds no hit or flush. A flush clears the
flow in its own bank in its slot, and the other bank at that bank's next read phase without a hit or
flush. A hit on the flushed flow in that bank before then carries the clear with it, returning the old
counts to the flush and restarting the row with its own increment, so hits behind the flush count towards
the next use. While the second clear waits, the unit asks the export unit for a gap in that bank, and
the clear has priority over the sweep in it.

A counter read is handled like a flush that clears nothing. It reads its own bank in its slot and the
other bank later, and it writes no row, so it is not a forwarding source. The second bank is served by
the next operation on the read's flow in that bank, whose value before its own change the read takes,
or by an idle read phase, which a waiting second clear takes first and the sweep only after the read.
Each read holds one of four entries (as many as the read-back unit has) with its flow, waiting bank,
completion tag and the two codewords, and an operation serves every waiting entry of its bank and flow
at once. A read admitted while a flush of its flow waits for its second clear must see the cleared
row, so its entry is marked and the operation that carries that clear returns zero to it. The value
comes out at t+6 as the raw codeword captured at t+2, or when it was forwarded as the forwarded counts
encoded again, and the two banks leave together once both are in. A waiting read asks for a gap through
the same request as a waiting second clear.

Each bank is built from parts of up to 2,048 rows (32 parts at full size), and a row is read or written
only in the part that holds it. After reset the unit writes the all-zero codeword into every part of
both banks at once, one row per cycle, and then sets its ``init_done``, which admission waits for. The
walk therefore takes 2,048 cycles at full size instead of 65,536.

Statistics export
-----------------

.. code-block:: text

     merger ---hits, flushes---> counter banks (2 per lane) ---counts---> export sweep
                                       ^                                   |     |
                                       +--------- sweep reads -------------+     |
     admission <------------------------------- gap requests --------------------+
     completion writer --+
     read-back ----------+--> write arbiter --> AXI4 write channel
     export records -----+

One export unit (``ery_export``) serves both lanes. The sweep asks each lane's statistics unit for the
even bank of a flow and then the odd one, and moves on to the next flow once all four banks have taken
the request, so the two lanes read in parallel and a new flow can start every other cycle. The answers
come back a fixed six cycles after each request and are gathered in four entries indexed by the low bits
of the flow. Every bank answers in request order, so the entries complete in flow order and leave from
the head. An entry whose four deltas are all zero leaves without a record.

An entry that needs a record takes the next export ring index as it leaves, and only while the ring has
room for it beside every record already issued. It then passes a sum tree (``ery_export_sum``) of three
levels that adds the four deltas in seven cycles. Each level adds the packets and bytes in 16-bit chunks,
each with and without a carry in, in one cycle, and the carries pick the chunks in the next, so no adder
is wider than 17 bits. The last stage saturates the sums and forms the record, which waits in an
eight-entry queue for the write channel. A credit count keeps the queue from overflowing, so the tree
never stalls. The ring indices, the output queue, the record writes and their responses sit in the record
writer (``ery_export_write``), which tells the export unit whether a record may take an index.

A flush opens in the cycle it reaches either lane's statistics unit. The unit takes over the gathering
entry of the flow, if there is one, together with the answers still due to it, and the sweep withdraws a
request for the flow and skips it until the flush completes. The flush enters the same sum tree with the
two lanes' flush counts and the deltas it took over. Its result waits until every record issued before
the flush opened has been answered, which is counted and not searched, and then goes to the completion
writer.

A lane whose request has waited 16 cycles for a free read phase, for the sweep or for a flush's second
clear, asks admission for a gap in that bank. While that gap is on its way the lane asks at once for a
gap in the other bank, which the sweep needs next, so under saturated hits the sweep moves at the rate
at which admission grants gaps (``ery_export_gap``). A bank is not asked for again until its last grant
has had the statistics delay to reach it, so at N = 8 and M = 2 a flow takes 32 cycles at the reduced
size, where the delay (21 cycles) is shorter than the 32 cycles between opportunities of one parity, and
64 cycles at the full size, where it is 42.

The completion writer, read-back and the export unit share the AXI4 write channel through a
round-robin arbiter (``ery_axi_wr_arb``). A client keeps the channel from its address to its last data
beat, the address and data are registered on the way out, and responses return to their client by ID
with ``bready`` held high, because every client reserves room for its responses before it issues. A
burst's address and first beat enter the two output registers together, and only once both are free,
so the address of a burst never leaves before its data has started or while the last beat of the burst
ahead still waits for ``wready``.

A write response with ``bresp`` bit 1 set is taken like any other, and its client also registers a
write-error pulse in the cycle after the handshake. The completion writer sends the ring index of the
answered entry with its pulse. The export unit sends the flow of the answered record, which it keeps in
a 128-entry queue of the records sent on the channel, since export responses return in order. A record
waits in the output queue while that queue is full, so at most 128 records await their responses.
Read-back sends one pulse for each burst, beside the BUS_ERROR it already reports to the completion
writer. The pulses and values cross to the registers in the register status struct, and there each
pulse counts, sets its interrupt status bit and, when that bit is clear or being cleared, loads the
capture register, all at one clock edge. The errors therefore reach IRQ_STATUS in the same cycle as the
completion and record events of the same responses.

Read-back
---------

The read-back unit (``ery_read_back``) has four entries. The parser takes one with each read it
pushes, holding the read's fields and buffer address, and the entry is found again by the read's
completion tag when its data arrives: from the named lane's read exit for tables and the tree map, from
the overflow table's capture for an overflow entry, or from the statistics unit for counters. The exit
of an overflow or counter read is ignored. Filled entries are written in round-robin order, one at a
time. The unit copies the entry into a write buffer, registers the syndromes of the row's SECDED code in
the next cycle, because the 702-bit overflow code takes most of a cycle, and forms the status word and
the error-log events in the cycle after. These two steps sit in the decoder (``ery_read_back_decode``),
and the write buffer's state machine steps it through them. A syndrome is correctable when the parity is odd and the check
sum is at most the highest data column of the code. Every check bit's power of two lies below that
column, so one compare replaces a search of the columns.

Each burst's address is loaded with its first data beat, and a queue of the issued bursts names the
entry of each write response, since responses of one ID return in order. The entry is freed at the
response of its last burst, in the cycle in which the completion writer is told the read is done.

Command processor
-----------------

The fetch engine reads the command ring with AXI4 bursts of up to eight commands, keeping enough bursts
in flight to fetch at twice the write target with a host read latency of 256 cycles. It reserves room for
each burst in its command buffer before issuing it, so read data is always accepted, and it never fetches
a command that could not be given a completion. The parser validates every field, encodes the row as a
SECDED codeword (applying the error-injection field when enabled) and pushes one token into both token
FIFOs, one per lane, in the same cycle. Each token FIFO has a speculative write pointer and a commit
pointer, so that a batch becomes visible to admission whole or not at all. Its room flag is a register,
loaded with whether the occupancy after the cycle's push, pop and rollback leaves an entry free, so the
parser's push starts at a register in each lane and not behind an add and compare there. The check stage
of the parser sees the commands one at a time in ring order and keeps the token count of the open batch
and a flag for the rest of a failed batch. The last command of a batch commits it, also when that command
is a NOP that pushes nothing, and a failing command rolls back the tokens already pushed.

Admission needs the whole length of a batch at its first token, which was written before the length was
known. Each token FIFO therefore has a side store of one length per entry. A commit writes the number of
tokens it makes visible into the entry of the first of them. The read side counts each committed group
down, so the first token of a group carries the group's length to admission and every other token
carries zero.

The parser's stages are input, check, encode, token and completion, one cycle each. The input stage, its
register with the field decode and checks, forms its own unit (``ery_cmd_check``), and so do the token
and completion stages (``ery_cmd_token``), which take the encoded record through a valid and ready
handshake. The parser (``ery_cmd_parse``) keeps the stage flow, the overflow pair, the check stage with
the batch state and the encode stage. An OVF_WR leaves the input stage for a first-half register without
waiting for the check stage, and the entry after it joins it there, so a pair enters the check stage as
one command and overflow writes reach one token every two cycles while every other command keeps one a
cycle. The 702-bit overflow codeword is too deep to encode in one cycle at 575 MHz. Its check bits are
therefore computed in four parts on the way into the check stage, each over a quarter of the data with
the rest held at zero, and the parts are XORed in the check stage beside the node and rule encoders. The
token carries codeword bits [699:336] and the lane's mask side FIFO (``ery_ovf_mask_fifo``) bits [335:0].
The mask FIFOs are written in the token's cycle and committed and rolled back with the token FIFOs, and
each holds a largest batch. Their room flag is a register in the same way. A lane pops its mask FIFO for
each overflow write it admits. A read is pushed only in a cycle in which the read-back unit has a free
entry, and its request goes to that unit in the same cycle.

The completion writer writes 16-byte completions in ring order from a buffer of 128 entries and stops the
fetch when the completion ring is full. The record of a command inside an open batch is marked as held
and is not written. The next record that is not held ends the batch and releases the held entries, or
marks them to be written as BATCH_ABORTED when it carries the abort flag. A fence or flush record waits
at the head of the buffer until both lanes have released its token, and a flush also until its counts
have arrived. The writer pulses ``barrier_done`` to the parser in the cycle after that completion
leaves the buffer, and the parser holds a later fence or flush in its token stage until then, which
holds every command behind it too. A fence or flush that fails validation is not held.

Every token carries the index of its record in the completion buffer as its completion tag, which the
parser counts as it hands the records over. The read-back unit answers a read with that tag, and the
writer keeps the answer in a done and an error flag of that buffer entry until the read's record reaches
the head, so reads may finish in any order. The fetch promised a completion to both entries of an
overflow write, and their one record returns the second promise with an extra ``cpl_accepted`` pulse in
the next cycle without a pulse of its own.

Memories
--------

Arrays of 4,096 bits or less are flops behind the RAM wrapper. Larger arrays are tiled from the PDK's
single-port SRAM macros (``ery_ram_sp``) or its one-read one-write register files (``ery_ram_2p``).
The single-port wrapper picks the macro that needs the fewest tiles among those that waste at most a
quarter of the bits they allocate, and the fewest wasted bits among those on a tie. Where no macro is
that close, it picks the fewest wasted bits and then the fewest tiles. The two-port wrapper picks the
fewest wasted bits and then the fewest tiles. The macros cost about the same area per bit, so the tile
count mostly sets the wiring and the output mux. The mux's one-hot read-row register has one copy per
column of macros, each driving the read-data bits of its own column. A single copy drove all 405 bits of
a rule RAM, and its fan-out of about 430 pins, with the mux and one check group's syndrome tree behind it,
was the latest path of the reduced top by the synthesis estimate, which missed the clock by 6 ps on it.

.. list-table::
   :header-rows: 1

   * - Table
     - Rows per tree per lane (full size)
     - Row
   * - root
     - 1, in flops
     - node codeword, 56 bits
   * - level k (1 to 11)
     - min(2^k, 1024)
     - node codeword, 56 bits
   * - leaf slot (8 RAMs)
     - 1,280
     - rule codeword, 405 bits
   * - overflow
     - 128 entries per lane, in flops
     - entry codeword, 702 bits
   * - token FIFO
     - 128 per lane
     - token, 445 bits
   * - overflow mask FIFO
     - 64 per lane
     - mask half of an overflow write, 336 bits
   * - command buffer
     - 128, shared by both lanes
     - command entry, 512 bits
   * - counter bank (2 per lane)
     - 65,536 in each bank, not per tree
     - counter codeword, 138 bits
   * - token FIFO batch lengths
     - 128 per lane, in flops
     - group length, 7 bits

Two arrays sit in flops inside their units rather than behind the RAM wrapper: the completion buffer
(128 entries of 31 bits) in the completion writer, and the record writer's queue of the flows of sent
export records (128 entries of 16 bits). Each is under the wrapper's flop limit of 4,096 bits.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Figure
   * - key demand per lane
     - 297.6 Mpps at 575 MHz is 0.518 slot per cycle
   * - write target
     - 100 M writes per second is one token every 5.75 cycles in each lane
   * - keys with updates saturated
     - 7 slots in 8 with N = 8
   * - command fetch at twice the write target
     - 0.70 of a 256-bit beat per cycle, about 90 commands in flight at 256-cycle latency
   * - lane latency
     - 45 cycles at full size, limit 48
   * - token FIFO
     - deeper than the largest batch (128 for 64 tokens)

Configurations
--------------

One configuration struct sets every size. The full size is the product. Simulation and the layout run
use the reduced size, which keeps every format and changes only the array sizes. A third, formal size
(``SIZE`` 2, two trees and three levels with every array in flops) serves only the proofs.

.. list-table::
   :header-rows: 1

   * - Field
     - Full
     - Reduced
   * - trees (last is the spare)
     - 9
     - 4
   * - SRAM levels
     - 11
     - 4
   * - leaf rows
     - 1,280
     - 32
   * - flows
     - 65,536
     - 1,024
   * - overflow entries
     - 128
     - 16
   * - token FIFO depth
     - 128
     - 32
   * - largest batch (tokens)
     - 64
     - 16
   * - lane latency (cycles)
     - 45
     - 24
