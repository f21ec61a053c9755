Microarchitecture
=================

Eryngium-PCE classifies 336-bit keys against up to 65,536 non-overlapping megaflows. Each of the two
lanes is a pipeline that moves one slot per cycle from admission to the result buffer and never stalls.
A slot holds a key, an update token, a maintenance operation (initialization, scrub read or scrub write)
or a bubble. Every key is compared against every tree of its lane and against the lane's overflow table,
and leaves after a fixed number of cycles with a hit, a miss or an error. Table updates travel the same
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
reset is released through a two-stage synchronizer. After reset, admission issues initialization slots
that write the all-zero codeword to every row of every RAM of its lane. The key inputs and the command
fetch stay idle until the initialization status bit is set. The all-zero codeword is a valid SECDED
codeword that decodes to an empty node or an invalid rule slot.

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
Tokens need no result credit and keep moving while the output is stalled.

Merger
------

The merger masks each tree's result with the live mask, which is a register at the merger stage written
only by tree-map tokens. An ECC error on a live tree's path makes the result an error. Otherwise the
flow indices from the live trees, the slots of each leaf row and the overflow table are compared: no
index is a miss, one index is a hit even when it is seen several times, and two different indices are a
conflict error. The result carries the key's tag and its token stamp, the count of tokens that entered
the lane before the key.

Fences and flushes are released at the merger. A counter holds the number of keys that have entered
the merger and whose results are not yet accepted at the output. When a fence or flush token enters the
merger it takes that count, less a result accepted in the same cycle, and the lane releases the token
once as many results have been accepted, or in the next cycle when the count is zero. The release is a
one-cycle pulse per lane to the completion writer with the token's op and completion tag. Because the
command processor keeps at most one fence or flush open, one counter per lane is enough, and an
assertion checks that a second one never arrives while one waits. Other tokens are not released.

Command processor
-----------------

The fetch engine reads the command ring with AXI4 bursts of up to eight commands, keeping enough bursts
in flight to fetch at twice the write target with a host read latency of 256 cycles. It reserves room
for each burst in its command buffer before issuing it, so read data is always accepted, and it never
fetches a command that could not be given a completion. The parser validates every field, encodes the
row as a SECDED codeword (applying the error-injection field when enabled) and pushes one token into both
token FIFOs, one per lane, in the same cycle. Each token FIFO has a speculative write pointer and a
commit pointer, so that a batch becomes visible to admission whole or not at all. The check stage of the
parser sees the commands one at a time in ring order and keeps the token count of the open batch and a
flag for the rest of a failed batch. The last command of a batch commits it, also when that command is a
NOP that pushes nothing, and a failing command rolls back the tokens already pushed.

Admission needs the whole length of a batch at its first token, which was written before the length was
known. Each token FIFO therefore has a side store of one length per entry. A commit writes the number of
tokens it makes visible into the entry of the first of them. The read side counts each committed group
down, so the first token of a group carries the group's length to admission and every other token
carries zero.

The completion writer writes 16-byte completions in ring order from a buffer of 128 entries and stops the
fetch when the completion ring is full. The record of a command inside an open batch is marked as held
and is not written. The next record that is not held ends the batch and releases the held entries, or
marks them to be written as BATCH_ABORTED when it carries the abort flag. A fence or flush record waits
at the head of the buffer until both lanes have released its token, and a flush also until its counts
have arrived. The writer pulses ``barrier_done`` to the parser when it issues that completion, and the
parser holds a later fence or flush in its token stage until then, which holds every command behind it
too. A fence or flush that fails validation is not held.

Memories
--------

Arrays of 4,096 bits or less are flops behind the RAM wrapper. Larger arrays are tiled from the PDK's
single-port SRAM macros (``ery_ram_sp``) or its one-read one-write register files (``ery_ram_2p``).
The single-port wrapper picks the macro that needs the fewest tiles among those that waste at most a
quarter of the bits they allocate, and the fewest wasted bits among those on a tie. Where no macro is
that close, it picks the fewest wasted bits and then the fewest tiles. The two-port wrapper picks the
fewest wasted bits and then the fewest tiles. The macros cost about the same area per bit, so the tile
count mostly sets the wiring and the output mux.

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
     - rule codeword, 403 bits
   * - overflow
     - 128 entries per lane, in flops
     - entry codeword, 700 bits
   * - token FIFO
     - 128 per lane
     - token, 442 bits
   * - token FIFO batch lengths
     - 128 per lane, in flops
     - group length, 7 bits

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
use the reduced size, which keeps every format and changes only the array sizes.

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
