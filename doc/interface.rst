Interface
=========

``ery_pce_top`` is the whole classifier. Each of its two lanes takes one 336-bit key per cycle on an
AXI4-Stream input and returns one 72-bit result per key on its own AXI4-Stream output, in key order and
after a fixed latency. The host changes the tables by writing commands into a ring in its own memory.
The block fetches them through a 256-bit AXI4 master, turns each accepted command into an update token
that travels both lanes between the keys, and writes a completion for every command back to host memory.
Configuration, counters and interrupts sit behind an AXI4-Lite slave.

Configuration
-------------

The top-level parameter ``SIZE`` selects one of the two configurations below. Every format, field width
and register offset is the same in both, and only the array sizes and the latency change. ``SIZE`` = 2
selects a smaller size that serves only the formal proofs and is not specified here.

.. list-table::
   :header-rows: 1

   * - Item
     - ``SIZE`` = 0 (full)
     - ``SIZE`` = 1 (reduced)
   * - trees per lane (the last is the spare)
     - 9
     - 4
   * - SRAM levels below the root
     - 11
     - 4
   * - rows of level k (1 to levels)
     - min(2^k, 1024)
     - 2^k
   * - leaf rows per tree, slots per row
     - 1,280, 8
     - 32, 8
   * - flows
     - 65,536
     - 1,024
   * - overflow entries per lane
     - 128
     - 16
   * - token FIFO depth per lane
     - 128
     - 32
   * - overflow mask FIFO depth per lane
     - 64
     - 16
   * - largest batch (tokens)
     - 64
     - 16
   * - completion buffer entries
     - 128
     - 128
   * - latency LAT (cycles)
     - 45
     - 24
   * - result credits per lane
     - 46
     - 25
   * - live mask after reset
     - 0x0FF
     - 0x007

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - clock, 575 MHz
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asserted asynchronously and released through a synchronizer
   * - ``s0_key_tvalid``, ``s0_key_tready``
     - in, out
     - 1
     - lane 0 key handshake, ``tready`` is driven from a register
   * - ``s0_key_tdata``
     - in
     - 336
     - lane 0 key
   * - ``s0_key_tuser``
     - in
     - 32
     - lane 0 key profile [31:30], frame length in bytes [29:16] and tag [15:0]
   * - ``s1_key_*``
     - 
     - 
     - lane 1 key input, as lane 0
   * - ``m0_res_tvalid``, ``m0_res_tready``
     - out, in
     - 1
     - lane 0 result handshake
   * - ``m0_res_tdata``
     - out
     - 72
     - lane 0 result
   * - ``m1_res_*``
     - 
     - 
     - lane 1 result output, as lane 0
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master for the host rings and read-back buffers (table below)
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave for the registers (table below)
   * - ``irq``
     - out
     - 1
     - interrupt, level, high while any enabled interrupt status bit is set

The AXI4-Stream interfaces have no ``tlast``, ``tkeep`` or ``tid``. Every transfer is one key or one
result.

.. list-table:: AXI4 master (ID 4 bits, address 64 bits, data 256 bits)
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Use
   * - ``m_axi_awid``
     - out
     - 4
     - 1 completion, 2 read-back data, 3 export record
   * - ``m_axi_awaddr``
     - out
     - 64
     - byte address
   * - ``m_axi_awlen``
     - out
     - 8
     - 0 or 1
   * - ``m_axi_awsize``
     - out
     - 3
     - 4 (16 bytes) for completions, 5 (32 bytes) otherwise
   * - ``m_axi_awburst``
     - out
     - 2
     - INCR
   * - ``m_axi_awlock``
     - out
     - 1
     - 0
   * - ``m_axi_awcache``
     - out
     - 4
     - 0b0011
   * - ``m_axi_awprot``
     - out
     - 3
     - 0
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_wdata``
     - out
     - 256
     - write data
   * - ``m_axi_wstrb``
     - out
     - 32
     - byte strobes
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_bid``
     - in
     - 4
     - write response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - write response, bit 1 set is an error
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - write response handshake
   * - ``m_axi_arid``
     - out
     - 4
     - 0 command fetch
   * - ``m_axi_araddr``
     - out
     - 64
     - byte address
   * - ``m_axi_arlen``
     - out
     - 8
     - 1 to 15, two beats per command
   * - ``m_axi_arsize``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_axi_arburst``
     - out
     - 2
     - INCR
   * - ``m_axi_arlock``
     - out
     - 1
     - 0
   * - ``m_axi_arcache``
     - out
     - 4
     - 0b0011
   * - ``m_axi_arprot``
     - out
     - 3
     - 0
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_rid``
     - in
     - 4
     - read data ID
   * - ``m_axi_rdata``
     - in
     - 256
     - read data
   * - ``m_axi_rresp``
     - in
     - 2
     - read response, bit 1 set is an error
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of a burst
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake

.. list-table:: AXI4-Lite slave (address 12 bits, data 32 bits)
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Use
   * - ``s_axil_awaddr``, ``s_axil_awprot``
     - in
     - 12, 3
     - write address, protection is ignored
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - always OKAY
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_araddr``, ``s_axil_arprot``
     - in
     - 12, 3
     - read address, protection is ignored
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_rdata``, ``s_axil_rresp``
     - out
     - 32, 2
     - read data, response always OKAY
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake

Reset and initialization
------------------------

The block has one clock domain, so a reset of that domain is a reset of the whole block. ``rst_n``
resets the block asynchronously, and the synchronizer releases the internal reset of every unit on the
second rising edge of ``clk`` after ``rst_n`` rises. Every valid and every ready output of the block is
low while ``rst_n`` is low and until the third rising edge after it rises. No port accepts a transfer
while the logic behind it is in reset.

Once the internal reset is released, the block writes the all-zero codeword into every row of every
table and every counter, one row index per cycle in all tables at once. It then sets ``STATUS.init_done``.
A counter bank is written in parts of up to 2,048 rows at once, so the walk takes 2,048 cycles at full
size (3.6 µs), set by the counters, and 1,024 cycles at reduced size, set by the trees and the counters
alike. The all-zero codeword decodes as an empty node, an invalid rule slot, an invalid overflow entry and a
zero counter, so every key misses until commands fill the trees. The key inputs hold ``tready`` low and
the command processor does not fetch until ``init_done`` is set. The AXI4-Lite slave answers from the
first cycles after the internal reset is released, so software can set up the rings while the tables
initialize. Testbenches must poll ``init_done`` and not count cycles.

A reset abandons everything in flight:

* keys accepted without a result, and results not yet accepted at the outputs,
* commands fetched but not completed, their tokens, and any batch being assembled,
* AXI4 bursts in flight on the master, whatever their state,
* register accesses whose address the AXI4-Lite slave has taken and not yet answered, which get no
  response,
* table contents, counters, the error log and every register, which return to their reset values.

The ring indices restart at zero, so the host must reset its own ring state with the block. Because
the phase restarts at 1, the host must also write phase 0 into every entry of the completion and
export rings (or give the block freshly zeroed rings) after each reset and before it sets
``CTRL.enable``. Otherwise entries of the previous run show the phase of the first pass and are taken
for new ones. Because a reset can cut an AXI4 burst in the middle, and a response to a burst issued
before reset would be taken for a new one, the AXI4 master must be reset together with its
interconnect. Because a register access cut by a reset is never answered, the AXI4-Lite master and its
interconnect must be reset together with the block.

Keys and results
----------------

Key
~~~

The key is the packed struct ``key_t`` on ``s*_key_tdata``. IPv4 addresses are carried in IPv6 form
(``::ffff:a.b.c.d``), which the block does not check.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Bits of ``tdata``
   * - context (``ctx``)
     - 32
     - [335:304]
   * - source address (``src_addr``)
     - 128
     - [303:176]
   * - destination address (``dst_addr``)
     - 128
     - [175:48]
   * - source port (``src_port``)
     - 16
     - [47:32]
   * - destination port (``dst_port``)
     - 16
     - [31:16]
   * - protocol (``proto``)
     - 8
     - [15:8]
   * - traffic class (``tclass``)
     - 8
     - [7:0]

``tuser`` carries the key's profile (bits [31:30]), the frame length in bytes (bits [29:16]), which only
the byte counters use, and a tag (bits [15:0]), which is returned unchanged in the key's result.

Key profiles
~~~~~~~~~~~~

The profile says which header fields the host placed in the seven field containers of the key. Every rule
slot and every overflow entry holds a profile too, and a rule hits only keys of its own profile, so
megaflows of different profiles never overlap and one tree may hold several profiles. The block compares
container bits and the profile, and gives no meaning to what the containers hold. The layouts below are
the convention that the host's key builder and its tree builder share.

.. list-table::
   :header-rows: 1

   * - Container
     - Profile 0, IP
     - Profile 1, Ethernet only
     - Profile 2, tunnel outer
   * - context (32)
     - virtual port and tenant
     - virtual port and tenant
     - virtual port and tenant
   * - source address (128)
     - source address
     - source MAC in bits [127:80]
     - outer source address
   * - destination address (128)
     - destination address
     - destination MAC in bits [127:80]
     - outer destination address
   * - source port (16)
     - source port
     - innermost EtherType
     - VNI bits [23:8]
   * - destination port (16)
     - destination port
     - outer VLAN tag
     - outer UDP destination port
   * - protocol (8)
     - protocol
     - inner VLAN tag bits [15:8]
     - VNI bits [7:0]
   * - traffic class (8)
     - traffic class
     - inner VLAN tag bits [7:0]
     - outer traffic class

Profile 3 has no layout of its own and is compared like the others. A field is placed in its container
from the most significant bit down, and container bits that no field uses are zero in keys and outside
the prefix of every rule. A VLAN tag is carried as {present, VID[11:0], PCP[2:0]}, so an untagged frame
has a tag of zero and never matches a rule for a tag with VID 0, and a match on presence and VID with the
priority open is one prefix of length 13. DEI and the tag protocol identifier are not carried, so a host
that must tell 802.1Q and 802.1ad outer tags apart gives them different contexts. The EtherType is the
innermost one, after the tags.

A field split over two containers (the VNI, the inner tag) takes a prefix on each. A prefix of length L
on a field of w1 + w2 bits, w1 of them in the first container, is a prefix of min(L, w1) on the first
container and of max(0, L - w1) on the second.

Result
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits of ``tdata``
     - Field
     - Values
   * - [1:0]
     - status
     - 0 miss, 1 hit, 2 error (3 is never sent)
   * - [5:2]
     - cause
     - 0 none, 1 ECC error on a live tree, 2 conflict, 3 ECC error in the overflow table
   * - [7:6]
     - zero
     - 
   * - [23:8]
     - flow index
     - zero unless the status is hit
   * - [39:24]
     - tag
     - from the key's ``tuser``
   * - [71:40]
     - token stamp
     - tokens the lane admitted before the key

The cause is zero unless the status is error. Each lane returns its results in the order of its keys.
The two lanes are independent, and no order holds between them.

Latency and backpressure
~~~~~~~~~~~~~~~~~~~~~~~~

``tready`` comes from a register. A key accepted in cycle t enters the lane's first pipeline register in
cycle t+2, whatever else is waiting, and its result's first ``tvalid`` is in cycle t+LAT when every
result ahead of it is accepted as soon as it is presented. The latency is the same for every key.

Output backpressure is applied at admission. Each lane holds LAT+1 result credits. A key takes one in
its handshake cycle and the credit returns in the cycle its result is accepted at the output. ``tready``
is high in a cycle only if a credit is left after the handshake and the return of the cycle before. A
stall of s cycles at the output therefore removes exactly s admission slots, results never queue behind
a stall once it ends, and every key accepted after the stall keeps the fixed latency. Update tokens and
maintenance slots need no credit and keep moving while the output is stalled. A stalled output holds
back updates only behind a second fence or flush, which waits for the open one (see `Ordering`_).

Slot scheduling
---------------

A lane admits one slot per cycle, which holds a key, an update token, a maintenance operation (scrub
read, scrub write or statistics gap) or nothing. A token takes a slot only where ``tready`` was held low
or where no key arrived. The register ``TOKEN_SHARE`` sets N (8 after reset), the reserved token share of
one slot in N.

Tokens are paced by a credit count:

* one credit is earned at each tick, and ticks fall in cycles k·N + (k mod 2) for an even N and k·N for
  an odd N, k = 0, 1, 2 and so on, counted from ``init_done``, so that the reserved slot alternates
  between even and odd cycles,
* one credit is earned for every idle slot, in which neither a key nor a token nor a maintenance
  operation entered and which was not reserved for maintenance,
* the count never exceeds the largest batch.

A write to ``TOKEN_SHARE`` takes effect at the next tick. The interval that is running keeps the old N,
and the intervals after that tick follow the new N. For an even N they keep alternating between N+1 and
N−1 cycles from where the old ones left off, and for an odd N every interval is N cycles.

A single token that finds an idle slot takes it and spends nothing. While a key is waiting, a single
token with a credit in hand takes a reserved slot, ``tready`` is held low for that cycle and one credit is
spent. A batch waits until the count covers its whole length, then ``tready`` is held low for exactly
that many cycles, its tokens enter back to back, and the count drops by the batch length. Tokens leave
the token FIFO in order, so a waiting batch also holds back the single tokens behind it.

Maintenance slots come from two places. A slot in which no key and no token enters goes first to a
single token, as above, then to a statistics gap request whose bank parity matches the slot, then to a
waiting scrub read or scrub write. Such a slot earns no token credit.

A request that has waited past its limit also takes reserved slots ahead of tokens, at most one reserved
slot in M (register ``MAINT_SHARE``, 2 to 255). Every M-th tick is a maintenance
opportunity, and successive opportunities serve even and odd slots in turn. At an opportunity, a waiting
statistics request whose bank parity matches, or an overdue scrub, takes the tick's credit in place of
the tokens, and ``tready`` is held low for the next slot of that parity that does not fall inside a
batch. When both can use the opportunity they take turns. An opportunity that no request can use leaves
its credit to the tokens. A request can be gone by the time its reserved slot comes (served in a free
slot, or a scrub write cancelled). The slot then goes to a single token, a gap or a scrub as a free slot
does, but it earns no token credit if it stays empty, because the tick's credit has already paid for it.
A write to ``MAINT_SHARE`` takes effect at once, so the next opportunity is
the first tick at which the ticks since the last opportunity reach the new M. A scrub read is overdue
once it has waited ``SCRUB_PERIOD`` cycles for a free
slot, and a scrub write is overdue at once. Every statistics gap request is served as overdue. When keys
are offered in every cycle, tokens and maintenance together take at most ⌈W/N⌉ + B + 1 slots in any window
of W cycles, where B is the largest batch, because the credit count can hold B credits saved while no
token waited. At N = 8 a lane therefore accepts at least 7W/8 − B − 1 keys in any window of W cycles,
seven keys in eight over a long run.

A key source that must lose no key while updates are saturated holds the keys that admission has not
yet taken. When the source offers one key per cycle in bursts of at most L cycles, and every burst is
followed by at least L/(N − 1) cycles without a new key, it must hold ⌈L/N⌉ + B + 1 keys. Within one
burst admission takes all but ⌈L/N⌉ + B + 1 of the keys by the bound above, and a gap of that length
lets admission take as many keys as a window that also spans the burst lends to tokens. The line rate
of 297.6 Mpps is 0.518 keys a cycle at 575 MHz. Bursts of 100 cycles with gaps of 93 cycles offer it,
and at N = 8 they need 30 keys of room at reduced size (B = 16) and 78 at full size (B = 64).

An opportunity that comes while an earlier opportunity's slot is still owed leaves its credit to the
tokens. A statistics request gets its slot within 4·M·(N + 1) + B + 8 cycles, because it can see two
opportunities of the other parity go by and yield one of its own to an overdue scrub, and its slot then
waits for the next slot of its parity outside a batch.

Lookup
------

Trees and dimensions
~~~~~~~~~~~~~~~~~~~~

Each lane holds its own copy of every tree, of the overflow table and of the live mask. A tree has a root
node in a register (level 0), one SRAM level per level 1 to ``levels``, and ``leaf_rows`` leaf rows of
eight rule slots. Decision nodes compare one of 14 dimensions of at most 32 bits, zero-extended to 32
bits. A prefix on an address is exactly a product of ranges on its four words, so nothing is lost by
splitting on words.

.. list-table::
   :header-rows: 1

   * - Code
     - Dimension
     - Width
   * - 0
     - context
     - 32
   * - 1 to 4
     - source address [127:96], [95:64], [63:32], [31:0]
     - 32
   * - 5 to 8
     - destination address [127:96], [95:64], [63:32], [31:0]
     - 32
   * - 9
     - source port
     - 16
   * - 10
     - destination port
     - 16
   * - 11
     - protocol
     - 8
   * - 12
     - traffic class
     - 8
   * - 13
     - key profile
     - 2

Codes 14 and 15 are invalid. The node and rule-slot contents follow the internal node and leaf node
structures of *MegaTurbo: A Scalable FPGA-based Engine for MegaFlow Classifier in Open vSwitch*, section
3.5, and the fixed-depth pipeline with bubbles follows its section 3.4.1.

Node
~~~~

A node is 49 data bits (``node_t``) stored as a 56-bit SECDED codeword with 7 check bits.

.. list-table::
   :header-rows: 1

   * - Data bits
     - Field
     - Meaning
   * - [48:47]
     - kind
     - 0 EMPTY, 1 LEAF, 2 SPLIT_NODE, 3 SPLIT_LEAF
   * - [46:43]
     - dim
     - dimension code
   * - [42:11]
     - threshold
     - compare value
   * - [10:0]
     - child
     - child base row

A key walks each tree from the root. At a node of level k:

* EMPTY ends the walk with a tree miss,
* LEAF sends the key to leaf row ``child`` without a compare,
* SPLIT_NODE sends the key to row ``child`` of level k+1 when its dimension value is at most the
  threshold and to row ``child + 1`` otherwise,
* SPLIT_LEAF makes the same compare and sends the key to leaf row ``child`` or ``child + 1``.

A key whose walk ends above the last level rides the remaining levels as a bubble. It reads nothing
there and carries its leaf row, or its tree miss, to the leaf stage. Validation keeps SPLIT_NODE out of
the last level. The rows a key reads in a tree are the root, one node in each level its walk passes, and
all eight slots of its leaf row, and only those rows are checked for that key.

Rule slot
~~~~~~~~~

A rule slot is 395 data bits (``rule_t``) stored as a 405-bit codeword with 10 check bits.

.. list-table::
   :header-rows: 1

   * - Data bits
     - Field
     - Meaning
   * - [394:393]
     - profile
     - key profile, compared exactly
   * - [392]
     - valid
     - slot holds a rule
   * - [391:376]
     - flow
     - flow index
   * - [375:40]
     - value
     - ``key_t``, value bit i at data bit 40+i
   * - [39:0]
     - lengths
     - prefix lengths, below

.. list-table:: Lengths word
   :header-rows: 1

   * - Bits
     - Field
     - Range
   * - [39:34]
     - context length
     - 0 to 32
   * - [33:26]
     - source address length
     - 0 to 128
   * - [25:18]
     - destination address length
     - 0 to 128
   * - [17:13]
     - source port length
     - 0 to 16
   * - [12:8]
     - destination port length
     - 0 to 16
   * - [7:4]
     - protocol length
     - 0 to 8
   * - [3:0]
     - traffic class length
     - 0 to 8

A field matches when its top ``len`` bits equal the top ``len`` bits of the same key field. A length of
zero matches every key, and value bits below the prefix are ignored, so they need not be zero. A slot
hits when it is valid, its profile equals the key's and all seven fields match. Megaflows never overlap, so a correct table gives at
most one flow index per key.

Overflow entry
~~~~~~~~~~~~~~

An overflow entry is 691 data bits (``ovf_entry_t``) stored as a 702-bit codeword with 11 check bits.

.. list-table::
   :header-rows: 1

   * - Data bits
     - Field
     - Meaning
   * - [690:689]
     - profile
     - key profile, compared exactly
   * - [688]
     - valid
     - entry holds a rule
   * - [687:672]
     - flow
     - flow index
   * - [671:336]
     - value
     - ``key_t``
   * - [335:0]
     - mask
     - ``key_t`` layout, 1 compares the bit

An entry hits when it is valid, its profile equals the key's and the key equals the value in every bit
the mask selects. Every entry
of the lane's overflow table, valid or not, is compared with every key and checked in full for every key.
An entry also fails its check while a scrub has marked it bad (see `Scrubbing and the error log`_). The
lookup compares the entry's bits as they are stored and never corrects them.

Classification
~~~~~~~~~~~~~~

Each lane's live mask (bit t for tree t) selects the trees whose results count. The results of a tree
that is not live, its ECC errors included, are ignored, although it is still walked and written. The
result is the first case that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - Cause
   * - a row the key read in a live tree fails its check
     - error
     - 1
   * - an overflow entry, valid or not, fails its check or is marked bad
     - error
     - 3
   * - the hits of the live trees, of the slots within each leaf row and of the overflow table carry
       two different flow indices
     - error
     - 2
   * - at least one hit, all with one flow index
     - hit
     - 0
   * - no hit
     - miss
     - 0

A check fails on any nonzero syndrome or parity. The lookup path never corrects. One flow index seen
several times is a hit, which is what a move between trees produces while both copies are in place.

The trees are live after reset except the last, which is the spare. A rebuild writes the spare with
ordinary tokens while it is not live and then swaps the mask with one tree-map write, after which the old
tree is the new spare.

Token stamp
~~~~~~~~~~~

Every token a lane admits counts one, whatever its command, and maintenance slots do not count. The
32-bit stamp of a result is the number of tokens the lane admitted before the key, counted from reset.
Both lanes admit the same token sequence, the tokens of the accepted commands in ring order. A key with
stamp s in either lane was therefore looked up in the tables produced by the first s tokens of that
sequence. The stamp wraps at 2^32, and a model of a longer run must unwrap it.

SECDED code
-----------

Every node, rule slot, overflow entry and counter row is held as an extended Hamming codeword. For k data
bits, r is the smallest integer with 2^r ≥ k + r + 1, and the codeword has r + 1 check bits above the
data.

.. list-table::
   :header-rows: 1

   * - Row
     - k
     - r
     - Codeword bits
   * - node
     - 49
     - 6
     - 56
   * - rule slot
     - 395
     - 9
     - 405
   * - overflow entry
     - 691
     - 10
     - 702
   * - counter
     - 129
     - 8
     - 138

The codeword is {check[r:0], data[k-1:0]}, so data bit j is codeword bit j and check bit i is codeword
bit k+i. Data bit j is given column c_j, the (j+1)-th integer from 3 upward that is not a power of two
(3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17 and so on). Check bit i (0 ≤ i < r) is the XOR of the data
bits whose column has bit i set. Check bit r is the overall parity, the XOR of every data bit and check
bits 0 to r-1. All-zero data gives the all-zero codeword.

For example, node data 1 gives codeword 0x86000000000001, and the node {SPLIT_NODE, dim 9, threshold
0x3FF, child 0}, data 0x14800001FF800, gives codeword 0x774800001FF800.

A decoder recomputes check bits 0 to r-1 from the data and XORs them with the stored ones to form the
syndrome s, and takes p as the XOR of the whole codeword.

.. list-table::
   :header-rows: 1

   * - s
     - p
     - Class
   * - 0
     - 0
     - clean
   * - 0
     - 1
     - single error in the overall parity bit, correctable
   * - c_j
     - 1
     - single error in data bit j, correctable
   * - 2^i
     - 1
     - single error in check bit i, correctable
   * - any other value
     - 1
     - uncorrectable
   * - nonzero
     - 0
     - double error, uncorrectable

Error-injection positions (below) number the codeword bits in the same way, 0 to k-1 for data and k to
k+r for check bits.

Command ring
------------

The host owns three rings in its memory, each a power of two of entries at a 4 KB aligned base: commands
(64-byte entries), completions (16-byte entries) and export records (32-byte entries). Entry i of a ring
is at the ring base plus i times the entry size.

For the command ring the host writes entries and then writes the producer index to ``CMD_TAIL``. The
ring is empty when ``CMD_HEAD`` equals ``CMD_TAIL``, so the host keeps one entry free. The block reads
only entries between its consumer index and ``CMD_TAIL``, and ``CMD_HEAD`` advances as each entry is
taken for parsing, after which the host may reuse it. Fetching runs while ``CTRL.enable`` and
``STATUS.init_done`` are both set, and the block never fetches a command that could not be given a
completion entry.

Entry layout
~~~~~~~~~~~~

An entry is sixteen little-endian 32-bit words, dw0 at bytes 0 to 3. Bit b of the entry is bit b mod 8 of
byte b/8, and on the bus bytes 0 to 31 are the first beat. Reserved bits must be zero, and every field
that a command does not use is reserved.

.. list-table:: Common words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - dw0
     - [7:0]
     - opcode
   * - dw0
     - [8]
     - chain, the batch continues with the next command
   * - dw0
     - [31:16]
     - command id, echoed in the completion
   * - dw1
     - [3:0]
     - tree
   * - dw1
     - [7:4]
     - level
   * - dw1
     - [23:8]
     - row (entry for the overflow table)
   * - dw1
     - [26:24]
     - slot
   * - dw1
     - [27]
     - lane (read only)
   * - dw2
     - [9:0]
     - inject position 0
   * - dw2
     - [25:16]
     - inject position 1
   * - dw2
     - [31:30]
     - inject count, 0 none, 1 flips position 0, 2 flips positions 0 and 1, 3 invalid
   * - dw3
     - [15:0]
     - flow index
   * - dw3
     - [16]
     - valid
   * - dw3
     - [18:17]
     - key profile

dw0 [15:9], dw1 [31:28], dw2 [15:10] and [29:26], and dw3 [31:19] are always reserved.

.. list-table:: Opcodes and the fields they use
   :header-rows: 1
   :widths: 8 12 40 40

   * - Code
     - Opcode
     - Fields of dw0 to dw3
     - Payload
   * - 0x00
     - NOP
     - opcode, chain, command id
     - none
   * - 0x01
     - NODE_WR
     - common, tree, level, row, inject
     - dw4 threshold, dw5 [1:0] kind, [7:4] dim, [26:16] child
   * - 0x02
     - SLOT_WR
     - common, tree, level (zero), row, slot, inject, flow, valid, profile
     - bytes 16 to 57 value, bytes 58 to 62 lengths
   * - 0x03
     - OVF_WR
     - common, row (entry), inject, flow, valid, profile
     - bytes 16 to 57 value
   * - 0x04
     - OVF_MASK
     - opcode only
     - bytes 16 to 57 mask
   * - 0x05
     - MAP_WR
     - common
     - dw4 [8:0] live mask
   * - 0x06
     - FENCE
     - common
     - none
   * - 0x07
     - READ
     - common, tree, level, row, slot, lane
     - dw4 [31:6] and dw5, host buffer address
   * - 0x08
     - FLUSH
     - common, flow
     - none

"Common" stands for opcode, chain and command id. Any other opcode is invalid.

A node write writes one node of one tree. Level 0 is the root register, whose only row is 0, and levels
1 to ``levels`` are the SRAM levels. The node's data is {kind, dim, threshold, child} from the payload.

A rule-slot write writes one slot of one leaf row. Its data is {profile, valid, flow, value, lengths}. The value
occupies bytes 16 to 57 little-endian (byte 16 bit 0 is key bit 0), and the lengths word bytes 58 to 62
little-endian. A delete is a rule-slot write with valid clear, and its other fields can be zero.

An overflow write takes two ring entries and makes one token. The first entry (OVF_WR) carries the entry
number in the row field, the flow index, valid, the profile and the value, and the entry's data is
{profile, valid, flow, value, mask}. The entry after it in the ring is always
taken as its second half and must be an OVF_MASK, which carries the mask in bytes 16 to 57 and nothing
else, its chain and command id included. The pair gets one completion, with the first entry's command id
and opcode 0x03. The mask is a ``key_t`` image, 1 comparing the bit. The block checks the pair only once
it has both entries, so a ``CMD_TAIL`` that stops between them leaves the pair waiting for the next
doorbell.

A failed fetch of either entry of a pair fails it. If only the OVF_MASK entry failed, the pair gets one
completion with BUS_ERROR, command id 0 and opcode 0, and it is taken as chained like any failed entry,
whatever the OVF_WR's chain flag. If the OVF_WR entry failed, its opcode is not known, so it completes
alone with BUS_ERROR, and the OVF_MASK after it, if fetched without error, then completes with
BATCH_ABORTED, command id 0 and opcode 0x04, because a failed entry is taken as chained (see
`Validation and status`_).

A tree-map write sets the live mask of both lanes to dw4 [8:0]. A fence has no fields. A flow flush names
one flow index.

A read copies one row of the named lane's tables into a 64-byte aligned host buffer at
{dw5, dw4 [31:6], 6'b0}. The level field selects the table:

.. list-table::
   :header-rows: 1

   * - Level
     - Table
     - Fields used
     - Data written
   * - 0 to ``levels``
     - node
     - tree, row
     - 64 bytes
   * - 12
     - rule slot
     - tree, row, slot
     - 64 bytes
   * - 13
     - counters of one flow, both banks
     - row (flow index)
     - 64 bytes
   * - 14
     - live mask
     - row (zero)
     - 64 bytes
   * - 15
     - overflow entry
     - row (entry)
     - 128 bytes, as two 64-byte bursts

The slot field is ignored unless the level is 12, and the tree field is ignored for levels 13 to 15. A
row is written as the raw stored codeword, check bits and any error included, with codeword bit i at bit
i mod 8 of byte i/8. A counter read places the codeword of bank 0 at bit 0 and that of bank 1 at bit 256,
and a tree-map read places the live mask at bits [8:0]. The last 32-bit word of the data (bytes 60 to
63, or 124 to 127 for an overflow entry) is a status word, and every other bit is zero.

.. list-table:: Read status word
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - class of the row, or of bank 0 for counters: 0 clean, 1 correctable, 2 uncorrectable
   * - [3:2]
     - class of bank 1 for counters, otherwise zero
   * - [31:4]
     - zero

The class follows `SECDED code`_. A tree-map read is always class 0. A row with an error is written
as it is stored, and the read also logs a read-back event for it (see `Scrubbing and the error log`_).

Batches
~~~~~~~

A batch is a run of commands in which every command but the last has its chain flag set. Its tokens enter
each lane back to back with no key between them, or not at all. The largest batch is counted in tokens,
and an overflow write counts one. Node, rule-slot, overflow and tree-map writes may carry the chain flag.
NOP, FENCE and FLUSH may end a batch but may not carry the flag. A FENCE or FLUSH that ends a batch is
its last token and counts towards its length. A batch is committed to both token FIFOs when its last
command passes validation, and a batch ended by a NOP is committed without a token of the NOP.

A READ is never part of a batch and is never counted in one. It may not carry the chain flag, and a READ
that follows a command with the flag set fails with BAD_BATCH, so the open batch fails with it, even when
that batch already holds the largest batch.

If any command of a batch fails validation, the whole batch is dropped with no side effect. Its tokens
are rolled back from both token FIFOs when the failing command is parsed. The failing command gets its
own status and every other command of the batch gets BATCH_ABORTED, those after it without being
checked, except that an entry whose fetch failed completes with BUS_ERROR as `Validation and status`_
states. The batch ends at the first command whose chain flag is clear, even if that command failed.
The completions of a batch are held until its last command has been parsed or one of its commands has
failed. Commands of the batch after the failing one complete as they are parsed.

Error injection
~~~~~~~~~~~~~~~

While ``CTRL.inject_en`` is set, a node, rule-slot or overflow write can flip one or two codeword bits
after encoding, so that tests can plant errors. The inject count selects the flips. Positions number the
codeword bits as in `SECDED code`_ and must be below the codeword width (56, 405 or 702). Positions that
the count does not select are ignored. Two equal positions cancel, and the row is written clean. The row
is written as flipped in both lanes, and read-back returns it unchanged.

Validation and status
---------------------

The parser checks each command in the order of the table and reports the first rule it breaks. A
command that fails issues no token and has no side effect. OK, BATCH_ABORTED and COUNT_ERROR are not
checks and close the table, and code 0x10 is never returned. A READ whose data write receives an error
response completes with BUS_ERROR and its own command id and opcode.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Status
     - Rule
   * - 0x11
     - BUS_ERROR
     - the fetch of the entry, or of either entry of an overflow write, returned an error response on
       either beat. The completion then carries command id 0 and opcode 0, and the entry or pair is taken
       as if its chain flag were set, even when only the second beat failed. The commands after it, up to
       and including the next one with the chain flag clear, complete as the rest of a failed batch (see
       `Batches`_)
   * - 0x01
     - BAD_OPCODE
     - undefined opcode, an OVF_MASK that is not the second half of an overflow write, or an overflow
       write whose second entry is not an OVF_MASK
   * - 0x02
     - RESERVED
     - a reserved bit, or a field the opcode does not use, is nonzero (in either entry of an overflow
       write)
   * - 0x03
     - BAD_TREE
     - tree ≥ trees (except in a read of level 13, 14 or 15, which ignores the tree field), or a
       tree-map write with a bit set at or above ``trees``
   * - 0x04
     - BAD_LEVEL
     - node write with level > ``levels``, rule-slot write with level ≠ 0, read with a level that is not
       0 to ``levels``, 12, 13, 14 or 15
   * - 0x05
     - BAD_ROW
     - row ≥ rows of the level (root row ≠ 0), leaf row ≥ ``leaf_rows``, overflow entry ≥
       ``ovf_entries``, or a tree-map read with row ≠ 0
   * - 0x06
     - BAD_SLOT
     - slot ≥ 8 (cannot occur with eight slots)
   * - 0x07
     - BAD_NODE
     - dim > 13 on a split node, nonzero dim or threshold on a LEAF or EMPTY node, nonzero child on an
       EMPTY node, SPLIT_NODE at the last level, or a threshold above the width of its dimension (above 3
       for the profile)
   * - 0x08
     - BAD_CHILD
     - LEAF with child ≥ ``leaf_rows``, SPLIT_LEAF with child+1 ≥ ``leaf_rows``, SPLIT_NODE at level k
       with child+1 ≥ rows of level k+1
   * - 0x09
     - BAD_PREFIX
     - a prefix length above its field width
   * - 0x0A
     - BAD_FLOW
     - valid set with flow ≥ ``flows``, a flush of flow ≥ ``flows``, or a counter read (level 13) whose
       row is ≥ ``flows``
   * - 0x0B
     - BAD_INJECT
     - inject count 3, a nonzero count while ``CTRL.inject_en`` is clear, or a selected position at or
       above the codeword width
   * - 0x0C
     - BATCH_TOO_LONG
     - the command's token would make its batch longer than the largest batch (never a READ)
   * - 0x0E
     - BAD_BATCH
     - NOP, FENCE, READ or FLUSH with the chain flag set, or a READ that follows a command with the
       chain flag set
   * - 0x0F
     - BAD_LANE
     - a read of a lane the block does not have (cannot occur with two lanes)
   * - 0x00
     - OK
     - accepted
   * - 0x0D
     - BATCH_ABORTED
     - another command of the same batch failed
   * - 0x12
     - COUNT_ERROR
     - a flush completed, but a counter row of the flow was uncorrectable or saturated (see
       `Flow statistics and export`_)

Completions
-----------

The block writes one 16-byte completion per command, an overflow write's two entries giving one, in ring
order whatever the order in which the commands finish.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - dw0
     - [15:0]
     - command id
   * - dw0
     - [23:16]
     - status
   * - dw0
     - [30:24]
     - opcode, bits [6:0]
   * - dw0
     - [31]
     - phase, 1 on the first pass through the ring, toggling at each wrap
   * - dw1
     - [31:0]
     - packets (flush only, else zero)
   * - dw2, dw3
     - [63:0]
     - bytes (flush only, else zero)

A command completes at the point below. Commands of a failed batch, and every rejected command, complete
when parsed.

.. list-table::
   :header-rows: 1

   * - Command
     - Completes when
   * - NOP
     - parsed
   * - node, rule-slot, overflow and tree-map writes
     - their token (their batch, inside a batch) is committed to both token FIFOs
   * - FENCE
     - it has left both lanes and every result ahead of it in each lane has been accepted at that lane's
       output
   * - READ
     - its data write to the host buffer has received its response
   * - FLUSH
     - as a fence, and both lanes' counters of the flow have been read and cleared, and any export record
       of the flow already issued has received its response

Completions wait in a buffer of 128 entries until every completion ahead of them has left it. A
completion frees its entry when the write path takes it, and at most two completions taken that way wait
for their address handshake on the AXI4 master. The fetch promises each command an entry in the buffer
and in the completion ring before it reads the command, and stops when every free entry of either is
promised to a command already fetched. The buffer must hold more entries than the largest batch, and the
configuration check enforces this. A failing batch keeps the completions of all its commands until the
command that fails it has been parsed, and the longest failing batch is a largest batch and one command
more. With a buffer only as large as the largest batch, that last command is never fetched and the
command path hangs.

The completion ring is full when (``CPL_TAIL`` + 1) mod size equals ``CPL_HEAD``. The block then holds
its completions in the buffer. ``CPL_TAIL`` advances when a completion write receives its response.
Completion writes are single-beat 16-byte writes (``awlen`` 0, ``awsize`` 4) with the entry in both
halves of ``wdata`` and the strobes set on the half that the address selects. A completion write that
receives an error response is handled as `Write responses`_ describes.

Flow statistics and export
--------------------------

Every hit result counts one packet and the key's frame length in bytes for its flow, in the lane that
returned it. Misses and errors count nothing. Each lane holds its counters in two single-port banks, even
and odd, which take alternate slots. Each flow also keeps the time of its last hit, taken from a
32-bit timestamp that counts once every ``TS_PRESCALE`` + 1 cycles from reset. A hit stores the
timestamp of cycle t + LAT − 1 for a key accepted in cycle t.

The timestamp and a prescale count are both zero in the first cycle after the internal reset is
released. In every cycle in which the prescale count is at least ``TS_PRESCALE``, the timestamp
increments in the next cycle and the count returns to zero, and in every other cycle the count
increments. The count is compared with the new value of a ``TS_PRESCALE`` write from the cycle after
the write is accepted. A write neither restarts the count nor drops a tick. An increment that the old value makes due
in the cycle in which the write is accepted still takes place in the next cycle. Otherwise, when the
new value is no more than the count in the cycle after the write is accepted, the timestamp increments
in the cycle after that, and when it is larger the running period is stretched to the new length.

A bank holds one counter row per flow as a SECDED codeword (see `SECDED code`_) with the data bits below.
A sweep or flush clear returns the row and leaves it zero.

.. list-table:: Counter row
   :header-rows: 1

   * - Bits
     - Field
   * - [31:0]
     - packets
   * - [95:32]
     - bytes
   * - [127:96]
     - timestamp of the last hit
   * - [128]
     - error, set when the row was uncorrectable or a counter saturated since the last clear

The export sweep visits the flows in ascending order from flow 0, reads and clears the flow's counters
in all four banks of the two lanes, and writes a record when the summed packet delta is nonzero or the
flow has an error. A pass starts when ``CTRL.enable`` and ``STATUS.init_done`` are set, ``SWEEP_PERIOD``
is nonzero, the previous pass has ended and at least ``SWEEP_PERIOD`` cycles have passed since the
previous pass started, counted against the value that the register holds in each cycle. Clearing
``CTRL.enable`` lets the running pass finish. Writing zero to ``SWEEP_PERIOD`` ends the running pass
after the flow being read, or at once while no flow is being read, even if another value is written
before that flow is done. The next pass starts again at flow 0. When the export ring is full the sweep
waits and the counters keep counting.

A bank takes one operation in each of its read phases, chosen in this order: the slot's hit, flush or
counter read, then a flush's clear waiting for that bank, then a counter read waiting for that bank, and
last a sweep read. The chosen operation also serves every clear or counter read that waits for that bank
on its flow. A sweep read therefore never enters while a flush or counter read waits for the bank. With
free banks a pass takes about 2.5 cycles a flow. Under keys that hit in every slot of both lanes, every
read waits for a gap that admission grants at a maintenance opportunity of the bank's parity, which comes
every 2·N·M cycles (N and M from ``TOKEN_SHARE`` and ``MAINT_SHARE``), and a bank is asked again only
once its last gap has had D + 2 cycles to reach it, where D = LAT − 3 is the delay from admission to the
counters. A pass of F flows then takes about F · 2NM · ⌈(D + 2) / 2NM⌉ cycles, twice that while overdue
scrubs take turns at the opportunities. At N = 8 and M = 2 that is 32 cycles a flow at the reduced size
and 64 at the full size (4.2 M cycles, 7.3 ms, a pass). A record's sums saturate only after 2^32 − 1
packets of one flow between two of its reads, which takes 3.7 s at a hit in every cycle of both lanes, so
``SWEEP_PERIOD`` is best kept below 2^31 cycles. Longer periods can give saturated records with the error
set.

The sums of a record stop at the largest value of their field (packets 32 bits, bytes 64 bits) and then
set the error, as a flush sum does. The last-hit time of a record is the latest among the banks that
counted a packet. Two times are compared on their difference, so the choice is right while the banks'
times lie within 2^31 timestamp ticks of one another.

.. list-table:: Export record (32 bytes)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - dw0
     - [15:0]
     - flow index
   * - dw0
     - [16]
     - error, a counter row of the flow was uncorrectable or saturated since the last record
   * - dw0
     - [30:17]
     - zero
   * - dw0
     - [31]
     - phase, as for completions
   * - dw1
     - [31:0]
     - packets since the last record of the flow
   * - dw2, dw3
     - [63:0]
     - bytes since the last record of the flow
   * - dw4
     - [31:0]
     - timestamp of the last hit (zero when the delta is zero)
   * - dw5 to dw7
     - 
     - zero

A record is one full 32-byte beat at the export ring base plus 32 times its index (``awlen`` 0,
``awsize`` 5). ``EXP_TAIL`` advances when the write receives its response, whatever its response code
(see `Write responses`_), and IRQ_STATUS bit 3 is set then. The ring is full when (``EXP_TAIL`` + 1 + w)
mod size equals ``EXP_HEAD``, where w counts the
records issued and not yet answered, so a record never overwrites an entry the host has not consumed.

An uncorrectable counter row is never re-encoded as good data. The hit that finds it stores its own
increment with a sticky poison bit and logs the event, and the flow's next record or flush completion
reports the error with the counts gathered since. A sweep or flush clear that finds it returns zero
counts with the error set. A counter that reaches its largest value stops there and is reported in the
same way, so no counter wraps silently. The error is set only by an update that would carry past the
largest value, so counts reported without the error are exact. A flush sum stops at the largest value
of its field in the same way. A single-bit error is corrected, the corrected row is written back with
the update, and the event is logged as correctable. A statistics event is logged with source 3, level
13, tree 0, the bank as slot and the flow index as row. An operation whose row is still being rewritten
by an earlier operation on the same flow takes that operation's result instead of the row it read, and
its read is neither checked nor logged, because the rewrite replaces the row.

A counter read (READ of level 13) takes the flow's row in both banks of the named lane through the same
pipeline and changes neither. It counts every hit of a key ahead of the read token in that lane and
none of a key behind it, and a read behind a flush of the flow sees the rows as the flush left them. A
row that an earlier operation is still rewriting is returned as that operation's result, encoded again,
so it is always clean. A row taken from the bank is returned as stored, errors included, and is not
corrected or logged by the statistics unit. The read-back unit classifies it and logs the read-back
event. While keys of other flows take every read phase of the second bank, the read waits for a gap in
that bank as a flush's second clear does.

A flow index can be reused once its old counts are out. The host deletes the flow's rules and then issues
a flow flush. The flush completion carries every count of the flow not yet exported, summed over both
lanes, including any deltas the sweep had already read for the flow but not written.

Because at most one fence or flush is open at a time, a flush holds back every command behind it for at
least one trip through both lanes and the statistics units, about LAT + 20 cycles with both outputs
ready, plus the write response of any export record issued before it opened. The write target of the
requirements applies to streams of table writes (node, rule-slot, overflow and tree-map writes). A
stream that alternates deletes and flushes runs at one flush per such trip, about 65 cycles at the full
size with the outputs ready and no record outstanding, and about the host's write latency more when a
record is outstanding.

Scrubbing and the error log
---------------------------

Each lane has a scrubber that reads one row index in every table of the lane (levels, leaf slots, the
root at index 0 and the overflow entry of that number) in a free or reserved slot. It walks the indices
from 0 to the last row of the largest table (1,279 at full size, 31 at reduced size) and starts again.
A walk read is sent at least ``SCRUB_PERIOD`` cycles after the previous walk read, and only once the
previous scrub has finished and every event of its read has reached the error log. A value of zero stops
the walk after the scrub in progress.

``SCRUB_PERIOD`` is 1,024 after reset, so the walk runs from the end of initialization without any
setup and rows that no key reads (the spare tree, unused leaf rows and overflow entries) are scrubbed
too. With no key or token waiting for a slot, a pass over R row indices takes at most
R · (``SCRUB_PERIOD`` + 2·LAT + 8) cycles from ``STATUS.init_done``, because each walk read waits for
the period and for the previous scrub, which takes at most 2·LAT + 8 cycles while its read finds no more
than LAT failing rows. A scrub read that finds more keeps the log's scrub input busy for one cycle a
row, and the next walk read waits for that too. At the reset value that
is 1,436,160 cycles (2.5 ms at 575 MHz) at full size (R = 1,280, LAT = 45) and 34,560 cycles (60 µs)
at reduced size (R = 32, LAT = 24). Under keys and tokens in every slot each walk read also waits for a
maintenance opportunity (see `Slot scheduling`_). Testbenches that depend on exact slot timing write
zero to ``SCRUB_PERIOD`` before their first key.

A lookup that meets a correctable row also hands the row index of its event to its lane's scrubber,
which scrubs that index next, ahead of the walk, whatever ``SCRUB_PERIOD`` holds. The request is overdue
at once, and the walk position does not move. A hint for the index of the scrub in progress is dropped,
and a later key that still meets the row gives a new one. While no other scrub is in progress, keys
admitted later than 4·M·(N + 1) + 2·B + 2·LAT + 8 cycles after the first error result of a correctable
row read the corrected row, where B is the largest batch. The bound covers two waits for a maintenance
opportunity, each behind at most a batch, one trip of the scrub read through the lane and the latency
of the first key behind the scrub write. A scrub already in progress adds its own duration.

A scrub read checks each row in the slot cycle in which a key would read it and logs every failing row,
correctable or not, as one event. The events of one scrub reach the log in the order of the walk: the
overflow entry first, then the root, the levels in order and the leaf last, the lowest tree within a
level and the lowest slot within a leaf row. The scrub read carries the first correctable tree row in
that order to the end of the lane. One scrub corrects at most one tree row, so other correctable tree
rows at the same index wait for the next scrub of that index. The scrubber then decodes that codeword and
encodes its data again, and a scrub write slot writes the whole codeword back, so that a flipped check
bit is mended as well. One scrub is outstanding per lane.

The overflow entry of the index is decoded in full beside the table and needs no scrub write slot, so
one scrub can correct the overflow entry and one tree row. Counted in slots behind the scrub read in
that lane:

* a single error is corrected in place after the first slot, from the fourth on, that writes no overflow
  entry,
* an entry that fails in any other way (a double error, or a syndrome that names no codeword bit) is
  marked bad after the third slot,
* an overflow write to the entry in an earlier slot cancels the correction or the mark, and the write's
  data stays,
* an entry that is marked bad is never corrected, and its scrub reports it as uncorrectable,
* a write to an entry clears its bad mark, and nothing else does.

Keys behind the correction read the corrected entry. Keys behind the mark fail the overflow check until
the entry is written, and a lookup event that names the entry gives it as uncorrectable. Scrubbing never
changes a key's result otherwise.

``ECC_CORRECTED`` counts each scrub write and each in-place correction of an overflow entry, in a cycle
stated by slot. Slot t is the slot that a key accepted in cycle t takes, and a maintenance slot has the
number of a cycle in which ``tready`` was low or no key arrived. A key in slot t presents its result first
in cycle t+LAT when every result ahead of it is accepted at once. A scrub write in slot t leaves the lane
in cycle t+LAT−4, and a read of ``ECC_CORRECTED`` accepted in cycle t+LAT−1 or later counts it. An
overflow correction that lands after slot t is first read by the key in slot t+1, and a read of
``ECC_CORRECTED`` accepted in cycle t+7 or later counts it. A read accepted earlier returns the count
without the correction.

The error log records lookup, scrub, read-back and statistics events. An event at a location that an
entry still in the log already holds adds one to that entry's repeat count. An event that finds the log
full (16 entries) is dropped and counted. Software reads the oldest entry in the log window and removes
it by writing ``ELOG_POP`` (see `Registers`_). A lookup event names the first
failing row of the key, which is the lowest live tree with an error, and within it the first row of the
walk (the lowest slot in a leaf row), with that row's class. An overflow error is named only when no
tree has one, as the lowest failing entry, and it is uncorrectable when that entry is marked bad or
does not hold a single error. Otherwise its index goes to the scrubber as the hint of a correctable row.

A read-back event names the row that a read returned with its class, in the named lane, with tree 0 for
counters and overflow entries. A counter read gives one event per failing bank, with the bank as slot
and the flow index as row, bank 0 first and bank 1 in the next cycle. The events reach the log before
the read's data write is issued, and a tree-map read logs none.

The log takes every event of every cycle, up to a lookup, a scrub and a statistics event from each lane
and a read-back event. An event reaches the log in the cycle in which its source presents it at the
log's input, called its arrival cycle below. The rules of the log are stated against that cycle:

* Events are taken in arrival order. The new entries of one arrival cycle are placed by source (lookup,
  scrub, statistics, read-back) and within a source lane 0 before lane 1, and when the log fills, the
  later ones of that order are dropped.
* A new entry is counted in ``ELOG_STATUS`` and shown in the log window from the third cycle after the
  arrival of its first event, and a repeat is counted in ``ELOG_COUNT`` from the third cycle after its
  own arrival.
* A write to ``ELOG_POP`` accepted in cycle P that removes the oldest entry removes it for every event
  whose arrival cycle is P + 1 or later. Such an event no longer finds that entry and can take its
  place, even when the log was full. Events that arrived up to cycle P still extend the entry.
* An entry keeps the timestamp of the cycle two cycles after the arrival of its first event.
* A new entry's repeat count is zero. No two events of one arrival cycle share a location, because
  source and lane are part of it and each source of each lane has its own input.
* Repeats that arrive between software's read of ``ELOG_COUNT`` and its pop are not reported.
  ``ECC_UNCORRECTED``, which counts every uncorrectable event in its arrival cycle, still counts them.

.. list-table:: Error log location (``ELOG_LOC``)
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - [1:0]
     - source
     - 0 lookup, 1 scrub, 2 read-back, 3 statistics
   * - [2]
     - class
     - 0 correctable, 1 uncorrectable
   * - [3]
     - lane
     - 
   * - [7:4]
     - tree
     - zero for a counter bank or an overflow entry
   * - [11:8]
     - level
     - 0 to 11 node level, 12 leaf, 13 counter bank, 15 overflow
   * - [14:12]
     - slot
     - leaf slot, counter bank 0 (even) or 1 (odd), otherwise zero
   * - [31:16]
     - row
     - node or leaf row, overflow entry or flow index

Registers
---------

The registers are 32 bits wide at 4-byte offsets. Address bits [1:0] are ignored and byte strobes apply.
The slave takes one read and one write at a time and accepts a write's address and data in the same
cycle. Reads of unmapped offsets return zero, writes to them and to read-only registers are ignored, and
every response is OKAY. A write that the table says is ignored leaves the register unchanged and, for a
doorbell, rings nothing. Bits outside the fields of the table read as zero and are ignored on write. A
rule that accepts or ignores a write tests the whole 32-bit value after the byte strobes, in which a byte
whose strobe is clear keeps the register's present contents. A write of 0x102 to TOKEN_SHARE is
therefore ignored.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x45525950
     - "ERYP"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - 
   * - 0x008
     - CONFIG0
     - RO
     - 0x050008B9, 0x00200844
     - [3:0] trees, [7:4] levels, [15:8] leaf slots, [31:16] leaf rows
   * - 0x00C
     - CONFIG1
     - RO
     - 0x00804010, 0x0010100A
     - [4:0] log2 flows, [15:8] largest batch, [31:16] overflow entries
   * - 0x010
     - CTRL
     - RW
     - 0
     - [0] enable (command fetch and sweep), [1] inject_en
   * - 0x014
     - STATUS
     - RO
     - 0x2
     - [0] init_done, [1] cmd_idle
   * - 0x018
     - TOKEN_SHARE
     - RW
     - 8
     - [7:0] N, writes of a value outside 2 to 255 are ignored
   * - 0x01C
     - MAINT_SHARE
     - RW
     - 8
     - [7:0] M, writes of a value outside 2 to 255 are ignored
   * - 0x020
     - LIVE_MASK0
     - RO
     - 0x0FF, 0x007
     - [8:0] lane 0 live mask
   * - 0x024
     - LIVE_MASK1
     - RO
     - 0x0FF, 0x007
     - [8:0] lane 1 live mask
   * - 0x028
     - LATENCY
     - RO
     - 45, 24
     - [7:0] LAT in cycles
   * - 0x040
     - CMD_BASE_LO
     - RW
     - 0
     - [31:12] base, [11:0] read as zero
   * - 0x044
     - CMD_BASE_HI
     - RW
     - 0
     - [31:0] base bits [63:32]
   * - 0x048
     - CMD_SIZE
     - RW
     - 6
     - [4:0] log2 entries, 6 to 16
   * - 0x04C
     - CMD_TAIL
     - RW
     - 0
     - [15:0] producer index, doorbell
   * - 0x050
     - CMD_HEAD
     - RO
     - 0
     - [15:0] consumer index
   * - 0x060
     - CPL_BASE_LO
     - RW
     - 0
     - [31:12] base, [11:0] read as zero
   * - 0x064
     - CPL_BASE_HI
     - RW
     - 0
     - [31:0] base bits [63:32]
   * - 0x068
     - CPL_SIZE
     - RW
     - 8
     - [4:0] log2 entries, 8 to 16
   * - 0x06C
     - CPL_HEAD
     - RW
     - 0
     - [15:0] host consumer index, doorbell
   * - 0x070
     - CPL_TAIL
     - RO
     - 0
     - [15:0] producer index
   * - 0x080
     - EXP_BASE_LO
     - RW
     - 0
     - [31:12] base, [11:0] read as zero
   * - 0x084
     - EXP_BASE_HI
     - RW
     - 0
     - [31:0] base bits [63:32]
   * - 0x088
     - EXP_SIZE
     - RW
     - 7
     - [4:0] log2 entries, 7 to 16
   * - 0x08C
     - EXP_HEAD
     - RW
     - 0
     - [15:0] host consumer index, doorbell
   * - 0x090
     - EXP_TAIL
     - RO
     - 0
     - [15:0] producer index
   * - 0x0A0
     - IRQ_STATUS
     - W1C
     - 0
     - [0] completion written, [1] command error, [2] ECC event, [3] export record written, [4] completion
       write error, [5] export write error, [6] read-back write error
   * - 0x0A4
     - IRQ_ENABLE
     - RW
     - 0
     - [6:0], bits as in IRQ_STATUS
   * - 0x0C0
     - SCRUB_PERIOD
     - RW
     - 0x400
     - [31:0] cycles between walk scrub reads, 0 stops the walk
   * - 0x0C4
     - SWEEP_PERIOD
     - RW
     - 0
     - [31:0] cycles between sweep passes, 0 stops the sweep
   * - 0x0C8
     - TS_PRESCALE
     - RW
     - 0
     - [31:0] timestamp period less one, in cycles
   * - 0x100 + 0x20·lane
     - LANE_KEYS
     - RO
     - 0
     - keys classified
   * - 0x104 + 0x20·lane
     - LANE_HITS
     - RO
     - 0
     - hit results
   * - 0x108 + 0x20·lane
     - LANE_MISSES
     - RO
     - 0
     - miss results
   * - 0x10C + 0x20·lane
     - LANE_ERRORS
     - RO
     - 0
     - error results
   * - 0x110 + 0x20·lane
     - LANE_TOKENS
     - RO
     - 0
     - tokens that reached the end of the lane
   * - 0x140
     - CMD_COUNT
     - RO
     - 0
     - completions written, rejected commands included
   * - 0x144
     - CMD_ERRORS
     - RO
     - 0
     - completions written with a status other than OK
   * - 0x148
     - ECC_CORRECTED
     - RO
     - 0
     - rows corrected by scrubbing, a tree row by its scrub write and an overflow entry in place
   * - 0x14C
     - ECC_UNCORRECTED
     - RO
     - 0
     - uncorrectable events, repeats and dropped events included
   * - 0x150
     - CPL_WR_ERRORS
     - RO
     - 0
     - completion writes with an error response
   * - 0x154
     - EXP_WR_ERRORS
     - RO
     - 0
     - export record writes with an error response
   * - 0x158
     - READ_WR_ERRORS
     - RO
     - 0
     - read-back data bursts with an error response
   * - 0x15C
     - CPL_WR_ERR_INDEX
     - RO
     - 0
     - [15:0] ring index of the completion write that set IRQ_STATUS bit 4
   * - 0x160
     - EXP_WR_ERR_FLOW
     - RO
     - 0
     - [15:0] flow index of the export record write that set IRQ_STATUS bit 5
   * - 0x200
     - ELOG_STATUS
     - RO
     - 0
     - [4:0] entries held, [31:16] dropped events, saturating
   * - 0x204
     - ELOG_POP
     - WO
     - 
     - a write removes the oldest entry, whatever its data and strobes, as stated below, and a read
       returns zero
   * - 0x208
     - ELOG_LOC
     - RO
     - 0
     - oldest entry location (table above), zero when empty
   * - 0x20C
     - ELOG_COUNT
     - RO
     - 0
     - [15:0] repeats of the oldest entry, saturating, zero when empty
   * - 0x210
     - ELOG_TIME
     - RO
     - 0
     - timestamp of the oldest entry's first event, zero when empty

Where two reset values are given, the first is for the full size and the second for the reduced size.
Writes to a ring's base or size registers are ignored while ``CTRL.enable`` is set or
``STATUS.cmd_idle`` is clear, because fetched commands and pending completions still use the old ring.
The export ring's base and size registers are also ignored while a sweep pass runs or a record write
awaits its response.
Writes of an out-of-range size are ignored, and so is a size whose ring would not hold that ring's
present producer or consumer index. A doorbell (``CMD_TAIL``, ``CPL_HEAD``, ``EXP_HEAD``) whose value is not below the
ring size is ignored. The ring indices are cleared only by reset, so the rings are normally set up once,
before the first enable. Clearing ``CTRL.enable`` stops new fetches and new sweep passes, and the
commands already fetched are still parsed and completed.

``STATUS.cmd_idle`` is set when no command is held anywhere in the block, from an outstanding fetch to a
completion waiting for its write response. Tokens of completed writes may still be in the lanes. The
lane counters count at the end of each lane, a few cycles before the result reaches the output.
``LANE_TOKENS`` counts every token there, fences and flushes included, when the token reaches the end
of the lane and not when a fence or flush is released, so a fence held at the end of a lane whose output
is stalled is already counted. Every counter is 32 bits and wraps.

A write to ``ELOG_POP`` removes the oldest entry only if ``ELOG_STATUS``, read in the cycle in which the
write is accepted, would have counted that entry. A write accepted while ``ELOG_STATUS`` counts no entry
does nothing, and an entry first counted in a later cycle stays, so software never loses an event that
it could not have read.

Interrupts
~~~~~~~~~~

An interrupt status bit is set by its event and cleared by a write of one to it with the strobe of byte
0 set. Bits 0, 1 and 3 to 6 take their event in the cycle after the handshake of its write response, and
bit 2 in the first cycle in which the error-log registers reflect the event. A bit that takes its event
in cycle t reads as set, and drives ``irq``, from cycle t + 1. An event taken in the cycle in which the
clearing write is accepted, or later, leaves the bit set. ``irq`` is high while any bit is set in both
IRQ_STATUS and IRQ_ENABLE. It is decoded from the two registers with no register of its own, so it
follows a write to either in the cycle after the write is accepted.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - 0
     - a completion write receives its response
   * - 1
     - a completion with a status other than OK receives its response
   * - 2
     - the error log adds an entry or drops an event
   * - 3
     - an export record write receives its response
   * - 4
     - a completion write receives an error response
   * - 5
     - an export record write receives an error response
   * - 6
     - a read-back data burst receives an error response

Use of the AXI4 master
----------------------

Command fetches are INCR bursts of up to eight commands (16 beats) that never leave an aligned group of
eight entries, so they never cross 512 bytes. Up to 128 fetched commands may be outstanding or buffered.
Read-back data is written as two-beat bursts of 32 bytes per beat with every strobe set, and export
records and completions as single beats. A read writes one burst at its buffer address, or for an
overflow entry two bursts, at the buffer address and 64 bytes above it. Both bursts are written even when
the first receives an error response. The read completes after the response of its last burst, with
BUS_ERROR when any of its responses had bit 1 set. Four reads can be outstanding from the parser to their
completion, and a later READ waits in the parser until one of them completes. The first ``wvalid`` of a
write is raised no later than its ``awvalid`` and never waits for ``awready``. Each function uses its own
ID, so responses of one function return in order and no order holds between functions. ``rready`` and
``bready`` are high in every cycle from the one after the internal reset is released, because the block
reserves room for every response when it issues the request.

The write channel carries one burst at a time. A burst's address and all of its data beats leave before
the next burst's address, and completions, read-back data and export records take turns in round-robin
order when more than one is waiting. The first ``wvalid`` of a burst never waits for ``awready``, so a
slave may hold ``awready`` low until it sees the burst's data. At most 128 completion writes and 128
export record writes await their responses at a time, and a further write of either kind waits for a
response.

Write responses
~~~~~~~~~~~~~~~

A write response with ``bresp`` bit 1 set (SLVERR or DECERR) is an error response. The block never
writes a completion, an export record or read-back data again, and it never waits for a good response,
so an error response costs no progress. The response is taken exactly as a good one would be, and in
addition:

.. list-table::
   :header-rows: 1

   * - Write
     - On an error response
   * - completion
     - IRQ_STATUS bit 4 is set, ``CPL_WR_ERRORS`` counts one and, when bit 4 was clear, the entry's ring
       index is stored in ``CPL_WR_ERR_INDEX``.
   * - export record
     - IRQ_STATUS bit 5 is set, ``EXP_WR_ERRORS`` counts one and, when bit 5 was clear, the record's
       flow index is stored in ``EXP_WR_ERR_FLOW``.
   * - read-back data burst
     - IRQ_STATUS bit 6 is set and ``READ_WR_ERRORS`` counts one. The READ completes with BUS_ERROR, as
       stated above.

Taken as a good response means that ``CPL_TAIL`` and ``EXP_TAIL`` advance past the entry, IRQ_STATUS
bits 0, 1 and 3 are set, ``CMD_COUNT`` and ``CMD_ERRORS`` count the completion, and a FLUSH waiting for
the response of an export record stops waiting. The write-error counters count in the cycle in which
their IRQ_STATUS bit takes the event. The command whose completion failed keeps its effect, and the
counts of a failed FLUSH completion are lost with it. The counts of a failed export
record were cleared from the counters when the sweep read them, so they are lost too, and a later
record or flush of the flow does not carry them.

The host memory at a failed entry may keep its old contents. A host tells a failed entry from a
written one by its phase bit, and for that it follows two rules. It reads ``CPL_TAIL`` (``EXP_TAIL``)
first and then only the entries below it, because an entry whose write is still in flight also shows
the old phase. When it consumes an entry with the wrong phase, it writes the phase of the pass that it
is consuming into that entry before it moves its head on, so that the entry can never show the right
phase on a later pass after a second failure.

``CPL_WR_ERRORS`` and ``EXP_WR_ERRORS`` count every failure. A capture register keeps its value while
its IRQ_STATUS bit is set, so it names the first failed write since the bit was last cleared, and a
second failed record before the host clears bit 5 is counted but its flow is not named. Clearing the
bit leaves the value in place until the next error response of that kind stores its own index. An
error taken in the cycle in which the clearing write is accepted sets the bit again and stores its own
index. Only reset returns a capture register to zero. The counts of a failed export record are the one
case in which counted hits never reach the host, and ``EXP_WR_ERRORS`` is then nonzero.

Ordering
--------

Every case in which two requests can meet on one row, counter, buffer or port is listed here with its
outcome, or is stated to have a free order.

Key and token on one row
   A key sees the write of every token its lane admitted before it and of none admitted after it, and
   the stamp counts the tokens before it. A key never shares a slot with a token. A token writes in the
   slot cycle in which a key would read, so a key one slot ahead of a write reads the old row and a key
   one slot behind it reads the new one, in the root register as in the RAMs.

Two tokens on one row
   Both lanes apply tokens in ring order, so the later command's data stays.

One token stream in two lanes
   The command processor writes each token into both lanes' token FIFOs in the same cycle, and only when
   both have space. An overflow write also writes its mask into both lanes' mask FIFOs in that cycle, and
   only when both of these have space as well. Both lanes apply the same tokens in the same order, though
   not in the same cycle. A lane may run ahead of the other by up to the token FIFO depth, and by at most
   the mask FIFO depth in overflow writes, and the command processor stalls while a FIFO that its next
   token needs is full in either lane. A key in each lane is answered from that lane's own copy at its
   own stamp, so the drift never shows in a result.

Batch
   A lane admits only committed tokens. A commit makes every token of the batch visible in both FIFOs in
   the same cycle, and a rollback removes only uncommitted tokens, so a rollback needs no handshake with
   either lane whatever their drift. A lane admits the tokens of a batch in consecutive slots, with no
   key, maintenance slot or bubble between them. No key of either lane therefore lies between two tokens
   of one batch, and a batch enters each lane whole or not at all. An overflow write is one token, so no
   key ever sees half an entry. A token FIFO as deep as the largest batch is enough for progress, and
   the configured FIFOs are deeper for throughput.

Tree-map write
   The live mask changes where the token passes the merger stage, so keys ahead of it use the old mask
   and keys behind it the new one, consistently with their stamps.

Fence and flush against results
   When a fence or flush token passes the merger stage of a lane, the lane counts the keys ahead of it
   whose results have not yet been accepted at its output, in the merger and in the result buffer. It
   releases the token once that many results have been accepted, at once if there are none. A fence is
   done in a lane when it is released there. A flush is done in a lane when it is
   released and its counter read is back, in either order. Either completes when it is done in both
   lanes (see `Completions`_). A fence issued while an output is stalled therefore waits for the stall.
   Once it has completed, no result of a key admitted before it is still to come in either lane, and the
   host may reuse any row or flow index that the commands before it freed.

Two fences or flushes
   At most one fence or flush is open at a time, from the cycle its token is written to the token FIFOs
   until its completion leaves the completion buffer for the write path. That happens once it is done,
   every completion ahead of it has left the buffer and the completion ring has room. The command
   processor holds a later FENCE or FLUSH, and every command behind it, until then, so no token of them
   enters either lane before the open one completes. The completion's ``awvalid`` can follow some cycles
   later, so the token of the later FENCE or FLUSH can enter the lanes before it. Whether a FENCE or
   FLUSH that fails validation is held in the same way is free, because its completion waits for the
   open one in any case.

Read-back
   A read returns the named lane's row as it stands at the read token's position in that lane, after
   every earlier token and before every later one, whatever the other lane is doing. A read of the tree
   map returns the live mask after every tree-map write ahead of it, and a counter read is ordered as
   `Flow statistics and export`_ states. A read writes no row, and a scrub or a key beside it is not
   affected. A read does not wait for the results of the keys ahead of it, so its data can reach host
   memory before their results leave the block.

Scrub write against a token
   A lane cancels a correction when it admits a writing token aimed at the scrubbed row index, in any
   table of the lane, from the admission of the scrub read up to the admission of the scrub write. The
   correction is then dropped without a scrub write slot, and the row is scrubbed again on a later pass
   if it is still in error, so the token's data always stays. A scrub read admitted behind a token that
   rewrote its row reads the token's codeword, so an error that the token overwrote is neither logged nor
   corrected. Each lane has one scrub outstanding, from the
   admission of its scrub read until its scrub write has left the lane. A scrub write otherwise lands in
   slot order like a token. The overflow entry's own correction and bad mark follow the slot rules in
   `Scrubbing and the error log`_.

Hit, sweep clear and flush on one counter
   Hits, sweep clears and flush clears of one flow in one counter bank pass through one
   read-modify-write pipeline in slot order. Forwarding covers every write of the flow still in flight
   when a later operation reads, and a clear takes the forwarded value as a hit does. No increment is
   lost or counted twice, even with hits on one flow in every cycle of both lanes. Every hit is either
   in the counters or in exactly one export record or flush completion.

Flush in a lane
   A flush reads and clears the flow's counters in both banks of a lane as it leaves that lane. Hits by
   keys ahead of it in the lane therefore go to the flush, and hits by keys behind it count towards the
   next use of the index.

Export against flush
   While a flush of a flow is open, the sweep skips that flow. For the sweep the flush opens in the
   cycle in which it reaches the counters of either lane, so a record of the flow can still be written
   after the FLUSH command was fetched. Deltas the sweep already holds for it, including those of a
   record it is still gathering from the flow's banks, are added to the flush and their record is
   cancelled, and the sweep reads none of the flow's remaining banks in that pass. A record counts as
   issued once it has taken its ring index, a few cycles before its write starts. The flush completion
   waits for the responses of every record issued before the flush opened, whatever their flow. In the
   cycle the flush opens, a sweep read of the flow that a bank takes is an answer due to the flush, and
   a record of the flow that takes its ring index counts as issued before the flush. No export record
   with counts from before a flush is written after that flush's completion.

Completions
   Completions are written in ring order, always. A fence, read or flush holds back the completions
   behind it until it is done.

Read data and its completion
   The read data write receives its response before the read's completion is written.

Register accesses
   A read accepted in the cycle of a write to the same register returns the value before the write. A
   doorbell is seen by the fetch or the writers in the cycles after the write, and nothing orders it
   against traffic on the streams. A counter read returns the count before any event in the same cycle.

Two lanes at the outputs
   The order between the two lanes' results is free.

Writes on the AXI4 master
   Completion, read-back and export writes are issued in a free order relative to one another, except as
   the rules above require.

Protocol models
---------------

The token protocol, the overflow table's write and scrub paths and the statistics pipeline are each
checked by a Murphi model in ``dv/murphi``, at the smallest sizes at which requests collide. ``make
model`` runs all three outside CI and fails on any error, broken invariant or deadlock. All three pass
at the sizes below, and no larger size was checked. The token and overflow models ran on eight threads
of a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Model
     - Sizes
     - States
     - Verifier time
   * - ``token_protocol.m``
     - 2 lanes, 2 rows, token FIFOs of 3, largest batch 2, result buffers of 2, completion buffer of 3,
       4 commands and 2 keys per lane in each run, 1 single-bit upset
     - 11,045,810
     - 142 s
   * - ``ovf_protocol.m``
     - 2 lanes, 2 overflow entries, token FIFOs of 3, mask FIFOs of 2, largest batch 2, 3 commands
       per run, 3 single-bit upsets per run
     - 5,490,165
     - 39 s
   * - ``stats_rmw.m``
     - 1 counter bank, 2 flows, write 3 cycles after the read, 3 hits per run
     - 4,991
     - under 1 s

Token model
~~~~~~~~~~~

The model contains the command processor with single writes, batches that commit or roll back, fences,
flow flushes and completions in ring order from a bounded buffer. The two token FIFOs are written in one
step and show only committed entries, and the two lanes step independently, so every drift that the
FIFOs allow occurs. Each lane has a one-slot pipeline (table access, then exit), a result buffer with
result credits, an output that can stall in any step, the release of fence and flush exits, the flush's
counter read, and a scrubber over a two-row table. A run is finite and starts over once everything has
drained, so a state that can never drain is reported as a deadlock. Every receiver treats a message that
its state does not expect as an error.

The model checks that:

* each lane applies exactly the tokens the processor wrote, in order, with no gap or repeat, so both
  lanes apply the same tokens in the same order,
* a lane applies only committed tokens, and every committed token has been applied in both lanes when
  a run ends,
* a lane with an open batch always has the next token of that batch committed,
* no key reaches the table between two tokens of a batch,
* a scrub write never lands on a row that a token rewrote after the scrub read,
* a fence or flush completes only when every earlier token has been applied in both lanes, no earlier
  key is left in a lane and every earlier result has been accepted at its output, judged from marks on
  the keys and not from the merger's count,
* no FIFO, result buffer or completion buffer overflows, and no state deadlocks.

It leaves out read tokens and their return buffer, overflow writes and the mask side FIFO (see
`Overflow model`_), tree-map writes, the token credits and the one-in-N share (a lane may admit a token
in any step), maintenance priority, key contents and answers, the SECDED code (a row is only marked as
in error), the scrubber's walk, completion ring wrap and the host's consumer index (the host takes
completions at any time, including not for a while), and reset. The model lets one fence and one flush
be open together. The block keeps at most one of either open, which lies within what the model explores.

Overflow model
~~~~~~~~~~~~~~

The model follows overflow writes from the parser into each lane's overflow table, and the scrub decode
of an entry, cycle by cycle. The parser issues single writes and batches that commit or roll back, made
of overflow writes and tree writes, which stand for every token without a mask half. An overflow write
is pushed into both token FIFOs and both mask FIFOs in one step, and only when all four have room,
while a tree write needs room in the token FIFOs alone. The next command of a batch is chosen before the
parser looks for room, as a fetched command is. Each lane steps on its own through two slot positions,
the root and the overflow table. A token leaves the token FIFO for the root, pops its mask as it moves
to the table position, and writes its entry there. A lane admits the tokens of a batch in consecutive
slots, and otherwise a token, an empty slot (a key or a bubble) or a scrub read of an entry that holds
an error.

An entry is held as the write whose data it carries and its number of flipped bits. An upset adds one,
and a write or a correction clears them. A run has three upsets, and a third flip is placed only on an
entry already marked bad, where it is taken to decode as a single error, because SECDED promises nothing
for three flips in an entry that no scrub has marked. A scrub read starts the decode at the table
position. Counted in slots behind it, a double error marks the entry bad after the third slot,
and a single error is corrected after the first slot from the fourth on that writes no overflow entry.
An overflow write to the entry before then cancels either. An entry that is marked bad when its decode
ends is marked again and never corrected. The decode then reports to the scrubber, which sends no scrub
read until the report of the one before. A run is finite and starts over once everything has drained,
so a state that can never drain is reported as a deadlock. A scrub read while a decode runs, a mask pop
from an empty or uncommitted mask FIFO and a report without a scrub read are errors.

The model checks that:

* each lane applies exactly the committed overflow writes, in order, each to its own entry with its own
  mask, and both lanes hold the same entries when a run ends,
* every committed overflow write has been applied in both lanes when a run ends,
* each mask FIFO holds the masks of the overflow writes in its lane's token FIFO and root slot, in order,
  and exactly the committed ones are visible,
* no token FIFO or mask FIFO overflows,
* a correction never lands on an entry that a token wrote after the scrub read, so an entry with no
  flipped bits holds the data of the last write to it,
* no mark lands on data written after the scrub read that found the error, and a marked entry always
  holds two or more flipped bits,
* a correction never lands on a marked entry, where it would miscorrect a third flip,
* no state deadlocks.

It leaves out keys and their results (the full check and the compare), read tokens and the read-back
capture, fences, flushes and completions, tree rows and their scrub write slots, the token credits and
the one-in-N share, maintenance priority, the scrubber's walk and hints (any entry with an error may be
read), error injection by writes, the SECDED code beyond a count of flipped bits, three flips in an
unmarked entry, the error log and ``ECC_CORRECTED``, and reset. A run holds three commands, so two
batches never meet in one run. Runs of four commands also pass (34,852,548 states in 247 s), but they
come too close to five minutes to be part of ``make model``.

Statistics model
~~~~~~~~~~~~~~~~

The model follows one single-port counter bank and two flows cycle by cycle. The bank reads in even
cycles and writes in odd cycles. An operation reads in cycle t, corrects the row at t+1, adds at t+2 and
writes at t+3, and at the add it takes the value from a forwarding register instead of the read data
when the register holds the previous cycle's write of the same flow. Each read phase carries a hit or a
flush clear from the lane's slot, or the export sweep's read-and-clear when the slot leaves the bank
idle. The sweep holds a nonzero delta while the export ring is full, then issues its record write and
counts the delta as exported at the write response. A flush takes over a record the sweep holds for its
flow, waits for a record write already issued, and completes, after which the flow index is used again.

The model checks that every hit sees the count it must see, that every clear takes exactly the count it
must take, and that the bank holds the right count of each flow when nothing is in flight. In every
state and for each use of a flow index, the hits equal the count in the bank and in flight, plus the
counts carried by clears in flight, the sweep's held record, the exported records and a completed flush.
A record of an old use that reaches the ring after its flush has completed breaks this sum. The model
also checks that the bank is never read in a write phase, written in a read phase, or read and written
in one cycle.

It leaves out the lane's second bank, the other lane's banks, the sweep's sum over the four banks,
bytes and last-hit time (which ride with packets), ECC errors and the poison bit, counter wrap, the
sweep's gap requests and admission, and the export ring's AXI4 writes beyond their issue and response.
It assumes that the host has deleted the flow's rules before the flush, so no key hits the flow while
the flush is open.

Two rules came up while the statistics model was written and lie outside it. A flush must clear both
banks of its lane, and it must take over the deltas of a record that the sweep is still gathering from
the flow's banks (see `Ordering`_). ``FlushHitTest`` and ``FlushPartialSweepTest`` cover them.

Rules settled by the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The models could only be written once the following had been decided. Each decision is a rule of this
specification and is stated in full in the section named.

.. list-table::
   :header-rows: 1
   :widths: 66 34

   * - Rule
     - Section
   * - a token is written into both token FIFOs in one cycle, and only when both have space
     - Ordering, One token stream in two lanes
   * - a commit shows a whole batch in both FIFOs at once, and a rollback removes only uncommitted tokens
     - Ordering, Batch
   * - a batch enters a lane in consecutive slots with nothing between its tokens
     - Ordering, Batch
   * - a token FIFO as deep as the largest batch is enough for progress
     - Ordering, Batch
   * - a failing batch is rolled back when its failing command is parsed, and its other commands complete
       with BATCH_ABORTED
     - Batches
   * - the completion buffer holds more entries than the largest batch
     - Completions
   * - a write completes when its token, or its batch, is committed to both FIFOs, and completions are
       written in ring order
     - Completions
   * - a fence or flush is released in a lane once the results ahead of it have been accepted, and a
       flush also waits for its counter read
     - Ordering, Fence and flush against results
   * - at most one fence or flush is open at a time
     - Ordering, Two fences or flushes
   * - a correction is cancelled by a write to its row index from the scrub read's admission to the
       scrub write's admission
     - Ordering, Scrub write against a token
   * - an overflow write waits until both token FIFOs and both mask FIFOs have room
     - Ordering, One token stream in two lanes
   * - the mask FIFOs are committed and rolled back with the token FIFOs and hold a largest batch
     - Microarchitecture, Command processor
   * - an overflow entry's correction lands after the first slot from the fourth on that writes no
       overflow entry, its mark after the third slot, and a write to the entry before then cancels either
     - Scrubbing and the error log
   * - a lane decodes one overflow scrub read at a time and reports it before the next is sent
     - Scrubbing and the error log
   * - an entry marked bad is never corrected, and only a write clears its mark
     - Scrubbing and the error log
   * - a scrub read behind a write to its row finds nothing, and each lane has one scrub outstanding
     - Ordering, Scrub write against a token
   * - forwarding covers every counter write in flight, for clears as for hits
     - Ordering, Hit, sweep clear and flush on one counter
   * - the sweep writes no record for a zero delta and counts a record as exported at its write response
     - Flow statistics and export
   * - a flush takes over the deltas the sweep holds for its flow and waits for a record write already
       issued, and the sweep skips the flow meanwhile
     - Ordering, Export against flush

Counterexamples
~~~~~~~~~~~~~~~

Each run below is a shipped model with one rule removed or weakened. Every counterexample is kept as a
directed test, which the test plan describes.

.. list-table::
   :header-rows: 1
   :widths: 8 28 42 22

   * - Run
     - Change
     - Shortest trace found
     - Test
   * - c2, m4
     - completion buffer of 2, as large as the largest batch
     - deadlock, because a failing batch writes both its tokens and fills the buffer, and the command
       that fails the batch is never fetched
     - ``BatchTooLongTest``
   * - m3b
     - token FIFO of 1, shallower than the largest batch
     - deadlock, because the first token of a batch fills the FIFO and the second never fits
     - ``LargestBatchesTest``
   * - m1
     - no scrub cancel
     - upset in row R, scrub read of R, token to R admitted, and the scrub write overwrites the token's
       data
     - ``ScrubDuringReadTest``, ``ScrubOtherRowTest``
   * - m7
     - cancel only after the scrub read has returned
     - token to R admitted while the scrub read of R is in flight, then the same overwrite
     - ``ScrubDuringReadTest``
   * - m9
     - cancel only while the scrub read is in flight
     - token to R admitted after the scrub read of R has returned, then the same overwrite
     - ``ScrubBeforeWriteTest``
   * - m2
     - fence and flush released as they leave the lane
     - a key and a fence behind it, and the fence completes while the key's result is still in a
       stalled output
     - ``FenceStallTest``
   * - m10
     - flush alone released as it leaves the lane
     - the same with a flush, after both counter reads have returned
     - ``FlushStallTest``
   * - m5
     - keys admitted between the tokens of a batch
     - key between the tokens of a batch: batch committed, first token admitted, key admitted
     - ``LeafSplitTest``
   * - m6
     - first token of a batch committed on its own
     - a lane admits the first token while the second is uncommitted
     - ``BatchAbortTest``
   * - o1
     - no cancel of an overflow correction
     - upset in entry E, scrub read of E, overflow write to E in the next slot, and the correction
       writes the old data over the write
     - ``OverflowScrubRaceTest``, unit ``writes_cancel_correction``
   * - o2
     - overflow correction cancelled only in the three decode slots
     - the same with the write to E in the fourth slot, which delays the correction by one slot
       instead of cancelling it
     - unit ``writes_cancel_correction``
   * - o3
     - bad mark not cancelled
     - double error in E, scrub read of E, overflow write to E in the next slot, and the mark lands on
       the new data
     - unit ``writes_cancel_correction``
   * - o4
     - mask side FIFO of 1, shallower than the largest batch
     - deadlock, because the first overflow write of a batch fills the mask FIFO and the second never
       fits
     - ``OverflowLargestBatchTest``
   * - o5
     - mask side FIFO not rolled back
     - a batch of an overflow write and a tree write is rolled back, and the overflow write's mask stays
       in both mask FIFOs, ahead of the mask of the next overflow write
     - ``OverflowRollbackTest``
   * - o6
     - overflow write pushed on token FIFO room alone
     - three single overflow writes before either lane admits a token overflow the mask FIFOs
     - ``OverflowWriteRateTest``
   * - o7
     - marked entry corrected
     - double error in E marked by a scrub, a third upset in E, and the next scrub of E corrects it as a
       single error and writes wrong data
     - unit ``marked_entry_never_corrected``
   * - n1
     - no forwarding
     - hits on one flow in read phases 0, 2 and 4 lose an increment
     - ``CounterForwardTest``
   * - n4
     - forwarding for hits only
     - hits on F1 and F0 and a flush of F0 in consecutive read phases, and the clear misses the hit in
       flight
     - ``SweepHitTest``, ``FlushHitTest``
   * - n2
     - write at t+5 with one forwarding register
     - hit on A, operation on B and hit on A in consecutive read phases lose an increment
     - ``CounterForwardDeepTest``
   * - n3
     - flush does not take over the sweep's held record
     - hit on F, the sweep clears F while the ring is full, and the flush of F completes without the
       held delta
     - ``FlushHeldRecordTest``
   * - n5
     - flush does not wait for an issued record write
     - hit on F, the sweep clears F and issues its record, and the flush of F completes before the
       write response
     - ``FlushIssuedRecordTest``

Four other runs pass: a token FIFO as deep as the largest batch (7.0 million states), a statistics
pipeline that writes at t+5 and forwards the writes of the last three cycles, youngest first (30,657
states), a sweep that does not skip a flow under flush (6,169 states, because one bank does not need the
skip), and four hits per run (14,071 states). The skip stays in the design because the sweep reads a
flow's four banks in different cycles.

The counter pipeline of the RTL has the form of the passing t+5 run. It reads at t, adds at t+3 and t+4
and writes at t+5, and it forwards the writes of the two earlier operations of its bank that are still in
flight, the younger first.
