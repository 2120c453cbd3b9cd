Koratla-LPM interface specification
===================================

Koratla-LPM answers longest-prefix-match route lookups for IPv4 and IPv6 in up to 1,024 VRFs. A
lookup request carries a VRF, an address family, a 128-bit address and a 16-bit flow hash. The block
returns, in request order, the action and next-hop index of the longest matching route in that VRF's
table, or the VRF's miss action when no route matches. The host changes the tables through commands
written to AXI4-Lite registers. The block keeps the exact prefixes in shadow records in host memory,
which it reaches through an AXI4 master port. The whole block runs on one clock (360 MHz target) with
one synchronous active-low reset.

This document specifies what is seen at the ports and registers. The internal formats, which a
testbench needs to load tables or inject errors through the RAM models, are given in the
microarchitecture document.

Parameters
----------

Memory sizes are parameters of ``kl_lpm``. The defaults are the full size. Testbenches and layout
use smaller stage memories, which changes only how many routes fit.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``ROOT_FENCE_LINES``
     - 2,048
     - Root fence lines
   * - ``ROOT_RUN_LINES``
     - 16,384
     - Root run lines (1,280 bits)
   * - ``STAGE_FENCE_LINES[8]``
     - 24K, 8K, 4K, 4K, 1K, 1K, 1K, 1K
     - Fence lines of walk stages 1 to 8
   * - ``STAGE_RUN_LINES[8]``
     - 96K, 32K, 32K, 32K, 12K, 12K, 8K, 8K
     - Run lines (512 bits) of walk stages 1 to 8
   * - ``STAGE_LEAF_LINES[8]``
     - one eighth of ``STAGE_RUN_LINES``, one quarter in stage 3
     - Leaf lines of walk stages 1 to 8, which back the first run lines of each stage
   * - ``RECORD_COUNT``
     - 655,360
     - Shadow records in host memory, of which the first 6,144 are top and run-list records
   * - ``BUILD_B``
     - 0
     - 1 adds the host-route table (build B)

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Block clock. Every port is synchronous to its rising edge.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset. Held low for at least one rising edge.

Lookup request
--------------

A request transfers at a rising edge at which ``i_req_valid`` and ``o_req_ready`` are both high. That
edge is the request's admission edge.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_req_valid``
     - in
     - 1
     - Request valid. Payload must be stable while valid is high and ready is low.
   * - ``o_req_ready``
     - out
     - 1
     - Block can admit a request this cycle. Does not depend on ``i_req_valid``.
   * - ``i_req_vrf``
     - in
     - 10
     - VRF number.
   * - ``i_req_family``
     - in
     - 1
     - 0 for IPv4, 1 for IPv6.
   * - ``i_req_addr``
     - in
     - 128
     - Destination address. An IPv4 address is placed in bits 127:96, and bits 95:0 are ignored.
   * - ``i_req_hash``
     - in
     - 16
     - Flow hash, used only to choose an ECMP member.

``o_req_ready`` is low during reset and during the initialization pass, low in one cycle of every
16 (the write slot), low in the cycle before each edge at which a recirculating lookup re-enters
(see Recirculation), and low whenever the 96-entry completion buffer has no free entry. Nothing else
lowers it. In particular route changes never stall admission.

Recirculation
~~~~~~~~~~~~~

The walk covers the first 80 address bits in one pass. An IPv6 lookup recirculates when the trie of
the table version it reads holds a prefix longer than 80 bits whose first 80 bits equal those of the
address, unless an uncorrectable error ends its walk earlier or, in build B, its address matches a
visible /128 route of the host-route table. A /128 in the host-route table therefore never makes a
lookup recirculate. Every other lookup, and every IPv4 lookup, is single-pass. A lookup admitted at
edge n that recirculates re-enters at edge n + 48. It takes that edge's admission, so
``o_req_ready`` is low in the cycle before it whatever else happens, and it never waits for a free
completion-buffer entry or for the response port.

With ``i_req_valid`` held high and ``i_rsp_ready`` always high, the completion buffer never fills
(every response then transfers within 92 cycles of its admission, and at most 87 requests are
admitted in any 92 consecutive cycles). The admissions and re-entries in any 16 consecutive cycles
then number exactly 15, so the requests admitted in them number 15 minus the recirculating lookups
admitted in the 16 cycles 48 edges earlier. When a share r of the admitted lookups recirculate over a run, the block
admits on average 15 / (1 + r) requests per 16 cycles, as the following table gives.

.. list-table::
   :header-rows: 1

   * - Recirculating share r
     - Requests admitted per 16 cycles
   * - 0
     - 15
   * - 1/4
     - 12
   * - 1/3
     - 11.25
   * - 1/2
     - 10
   * - 1
     - 7.5

Lookup response
---------------

Responses leave in request order. A response transfers at a rising edge at which ``o_rsp_valid`` and
``i_rsp_ready`` are both high.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``o_rsp_valid``
     - out
     - 1
     - Response valid. Once high, it and the payload hold until the transfer.
   * - ``i_rsp_ready``
     - in
     - 1
     - Receiver can take a response.
   * - ``o_rsp_action``
     - out
     - 2
     - 0 forward, 1 drop, 2 punt.
   * - ``o_rsp_next_hop``
     - out
     - 16
     - Next-hop index. For an ECMP route, the chosen member's next-hop index. Zero on a miss.
   * - ``o_rsp_match``
     - out
     - 1
     - 1 when a route matched, including a default route (/0). 0 on a miss.
   * - ``o_rsp_length``
     - out
     - 8
     - Length of the matched prefix (0 to 32 for IPv4, 0 to 128 for IPv6). Zero on a miss.
   * - ``o_rsp_ecc_error``
     - out
     - 1
     - An uncorrectable memory error affected this lookup. The action is then punt.

A miss is told apart from a default-route match by ``o_rsp_match``. A default route reports
``o_rsp_match`` = 1 and ``o_rsp_length`` = 0.

The response is formed as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Next hop
     - Match
     - Length
     - ECC error
   * - Uncorrectable error in a word the lookup used
     - punt
     - 0
     - 0
     - 0
     - 1
   * - No route matched (or the VRF is not configured)
     - VRF miss action
     - 0
     - 0
     - 0
     - 0
   * - Longest match is a next-hop route
     - action of that next hop
     - route's next-hop index
     - 1
     - prefix length
     - 0
   * - Longest match is an ECMP route
     - action of the chosen member's next hop
     - member's next-hop index
     - 1
     - prefix length
     - 0

A next-hop entry whose action was never written reads as drop. A VRF that was never configured has
the miss action drop.

ECMP member choice
~~~~~~~~~~~~~~~~~~

An ECMP group holds a last-member number L (0 to 63, so L + 1 members), 63 cumulative 8-bit weight
boundaries b[0] to b[62], and 64 next-hop indices. The hash is folded to eight bits,
``h = hash[15:8] ^ hash[7:0]``. The chosen member is the number of boundaries b[i] with i < L and
b[i] <= h. The host keeps b[0] <= b[1] <= ... <= b[L-1]. Member m then receives the fold values from
b[m-1] (0 for m = 0) up to b[m] - 1 (255 for m = L), so weights have a resolution of 1/256.

Latency
~~~~~~~

A single-pass lookup admitted at edge n transfers its response at edge n + 44 when ``i_rsp_ready``
is high and every earlier response has transferred by edge n + 43. A recirculated lookup admitted at
edge n transfers its response at edge n + 92 when ``i_rsp_ready`` is high and every earlier response
has transferred by edge n + 91. Otherwise a response is presented in the cycle after the previous
response transfers. Because responses are in request order, a lookup behind a held response or
behind a recirculated lookup waits for it, so with mixed traffic many single-pass lookups respond
later than 44 cycles. With the response port always ready, every response transfers within 92
cycles of its admission.

Host control (AXI4-Lite slave)
------------------------------

The slave has a 12-bit byte address and 32-bit data. Accesses must be aligned 32-bit words.
``AWPROT`` and ``ARPROT`` are ignored. A write with ``WSTRB`` other than all ones is ignored and
answered with SLVERR. An access to an address not in the register map is answered with SLVERR (a
read returns zero). The slave accepts one read and one write at a time. Read and write channels are
independent, so their order is free when both arrive together.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``i_s_axil_awvalid``, ``o_s_axil_awready``
     - in, out
     - 1
   * - ``i_s_axil_awaddr``
     - in
     - 12
   * - ``i_s_axil_awprot``
     - in
     - 3
   * - ``i_s_axil_wvalid``, ``o_s_axil_wready``
     - in, out
     - 1
   * - ``i_s_axil_wdata``
     - in
     - 32
   * - ``i_s_axil_wstrb``
     - in
     - 4
   * - ``o_s_axil_bvalid``, ``i_s_axil_bready``
     - out, in
     - 1
   * - ``o_s_axil_bresp``
     - out
     - 2
   * - ``i_s_axil_arvalid``, ``o_s_axil_arready``
     - in, out
     - 1
   * - ``i_s_axil_araddr``
     - in
     - 12
   * - ``i_s_axil_arprot``
     - in
     - 3
   * - ``o_s_axil_rvalid``, ``i_s_axil_rready``
     - out, in
     - 1
   * - ``o_s_axil_rdata``
     - out
     - 32
   * - ``o_s_axil_rresp``
     - out
     - 2

Interrupt
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Registered.

Host memory (AXI4 master)
-------------------------

The master reads and writes shadow records in host memory. It uses 64-bit addresses, 128-bit data,
INCR bursts of 16-byte beats (``AxSIZE`` = 4) that never cross a 4 KB boundary, and IDs 0 to 7. It
has at most eight reads and eight writes outstanding. Read data of different IDs may be interleaved
by the slave at burst granularity. A read covers beats of one 16-beat group of a record. A write
covers one or more whole groups (16 to 256 beats), and its beats that carry no dirty data have all
strobes low. ``AxCACHE``, ``AxPROT``, ``AxQOS`` and ``AxLOCK`` are driven as
constants (0011, 000, 0000, 0). A response of SLVERR or DECERR on a read fails the route change that
issued it, unless the read fetches a record beat that a record write only partly covers. Record
writes follow a change that may already be published, so such a read is retried like a write. A
write burst is retried whole, and after eight failed attempts of one read or write the block stops
accepting route changes with the fatal host-memory status, while lookups go on. Route changes in
flight then complete with ``FATAL``. One that was already published when its record writes failed
stays published, and the records no longer follow the tables, so the block must be reset and
reloaded.

.. list-table::
   :header-rows: 1

   * - Port group
     - Signals (prefix ``o_m_axi_`` for outputs, ``i_m_axi_`` for inputs)
   * - Read address
     - ``arvalid``, ``arready``, ``arid[2:0]``, ``araddr[63:0]``, ``arlen[7:0]``, ``arsize[2:0]``,
       ``arburst[1:0]``, ``arcache[3:0]``, ``arprot[2:0]``, ``arqos[3:0]``, ``arlock``
   * - Read data
     - ``rvalid``, ``rready``, ``rid[2:0]``, ``rdata[127:0]``, ``rresp[1:0]``, ``rlast``
   * - Write address
     - ``awvalid``, ``awready``, ``awid[2:0]``, ``awaddr[63:0]``, ``awlen[7:0]``, ``awsize[2:0]``,
       ``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``, ``awqos[3:0]``, ``awlock``
   * - Write data
     - ``wvalid``, ``wready``, ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``
   * - Write response
     - ``bvalid``, ``bready``, ``bid[2:0]``, ``bresp[1:0]``

The record area starts at ``RECORD_BASE`` and must hold ``RECORD_COUNT`` records of 4 KB. Host
software must not touch it while the block runs. Its content after a reset is ignored: the block
reads no record before it has written it since the reset.

Register map
------------

All registers are 32 bits. Reset values apply after every reset. Counters saturate at their maximum
value and are cleared by a write of any value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4B4C504D
     - Block identifier.
   * - 0x004
     - ``VERSION``
     - RO
     - see below
     - Bits 7:0 minor, 15:8 major, bit 16 set in build B.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 initialization done. Bit 1 fatal host-memory error. Bit 2 fatal free-list error.
       Bit 3 fatal record error. Bits 22:16 command FIFO level. Bits 30:24 completion FIFO level.
   * - 0x00C
     - ``CONTROL``
     - RW
     - 0x1
     - Bit 0 scrubber enable. While it is set and the initialization pass has ended, the
       scrubber reads every line of the lookup memories in idle write slots and rewrites the words
       that had a single-bit error.
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - Bit 0 completion available (follows the completion FIFO, not cleared by a write). Bit 1
       uncorrectable memory error. Bit 2 fatal status. Bit 3 command FIFO overflow.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enable per ``IRQ_STATUS`` bit.
   * - 0x018
     - ``RECORD_BASE_LO``
     - RW
     - 0
     - Host-memory base of the record area, bits 31:12 (bits 11:0 read as zero).
   * - 0x01C
     - ``RECORD_BASE_HI``
     - RW
     - 0
     - Host-memory base of the record area, bits 63:32.
   * - 0x020 to 0x03C
     - ``CMD_WORD0`` to ``CMD_WORD7``
     - RW
     - 0
     - Staging words of the next command.
   * - 0x040
     - ``CMD_PUSH``
     - WO
     - 
     - A write of any value pushes the eight staging words into the command FIFO. When the FIFO is
       full the command is dropped, the write answers SLVERR and ``CMD_OVERFLOW`` counts it.
   * - 0x044
     - ``CMD_FREE``
     - RO
     - 64
     - Free command FIFO entries.
   * - 0x048
     - ``CPL_WORD0``
     - RO
     - 0
     - Head of the completion FIFO, word 0 (zero when empty).
   * - 0x04C
     - ``CPL_WORD1``
     - RO
     - 0
     - Head of the completion FIFO, word 1.
   * - 0x050
     - ``CPL_POP``
     - WO
     - 
     - A write of any value removes the head completion. Answers SLVERR when the FIFO is empty.
   * - 0x054
     - ``CPL_COUNT``
     - RO
     - 0
     - Completions waiting.
   * - 0x060
     - ``ECC_CORRECTED``
     - RC-W
     - 0
     - Reads with a corrected single-bit error.
   * - 0x064
     - ``ECC_UNCORRECTABLE``
     - RC-W
     - 0
     - Uncorrectable errors seen by any reader.
   * - 0x068
     - ``ECC_LAST``
     - RO
     - 0
     - Memory number (bits 31:24) and line (bits 23:0) of the last uncorrectable error.
   * - 0x070
     - ``CMD_ACCEPTED``
     - RC-W
     - 0
     - Commands taken from the FIFO.
   * - 0x074
     - ``CMD_FAILED``
     - RC-W
     - 0
     - Completions posted with a status other than OK.
   * - 0x078
     - ``CMD_OVERFLOW``
     - RC-W
     - 0
     - Commands dropped at a full FIFO.
   * - 0x07C
     - ``HOST_ERRORS``
     - RC-W
     - 0
     - AXI master responses of SLVERR or DECERR.
   * - 0x080
     - ``FLIPS``
     - RC-W
     - 0
     - Descriptor bank flips published.
   * - 0x084
     - ``UNIT_LEAKS``
     - RC-W
     - 0
     - Units that route changes left allocated because the word naming them read uncorrectable:
       one for each unit-list entry skipped (memory 52), and for the fence line of a replaced node
       each entry in an uncorrectable word, unless a clean entry before it is unused. The fence
       count can exceed the run lines lost.
   * - 0x090
     - ``FREE_SELECT``
     - RW
     - 0
     - Allocation class whose counts ``FREE_COUNT`` and ``DEFERRED_COUNT`` show: 5s to 5s + 4
       for walk stage s + 1 (quarter, half, line, leaf-backed line, fence), 40 to 43 for the root
       (quarter, half, line, fence), 44 for record numbers. Values 45 to 255 read zero.
   * - 0x094
     - ``FREE_COUNT``
     - RO
     - 0
     - Quarter class: free quarters of the stage's run-line pool, a whole line counting 4. Half
       class: free aligned halves in partial lines. Line class: whole free lines without a leaf
       line. Leaf-backed class: whole free leaf-backed lines. Fence and record classes: free units,
       never-used ones included. Units held in the allocator's offered buffers are not free.
   * - 0x098
     - ``DEFERRED_COUNT``
     - RO
     - 0
     - Quarter class: deferred quarters of the pool. Fence and record classes: deferred units.
       Half, line and leaf-backed classes: 0.
   * - 0x0A0
     - ``ECC_LOOKUP_CORRECTED``
     - RC-W
     - 0
     - Lookup reads with a corrected word that the lookup uses.
   * - 0x0A4
     - ``ECC_LOOKUP_UNCORRECTABLE``
     - RC-W
     - 0
     - Lookup reads with an uncorrectable word that the lookup uses.
   * - 0x0A8
     - ``ECC_LOOKUP_LAST``
     - RO
     - 0
     - Memory number (bits 31:24) and line (bits 23:0) of the last read counted by
       ``ECC_LOOKUP_UNCORRECTABLE``.

``RC-W`` means read-only, cleared by a write. The C header ``include/kl_lpm_regs.h`` gives the same
map for software.

A write to a read-only register is ignored and answered with OKAY, and a read of ``CMD_PUSH`` or
``CPL_POP`` returns zero. Reserved bits read as zero and ignore writes. ``FREE_SELECT`` has eight
bits. The record number that the routes longer than 8 under one /8 of a VRF's family take together
(the /8 sub-record) is kept until reset, also after the last of those routes is deleted, so it stays
out of ``FREE_COUNT`` for class 44, and a later route under the same /8 uses it again. A misaligned
address is treated as unmapped. When a counter is cleared in the cycle of an event, the event is
counted after the clear, and when a ``IRQ_STATUS`` bit is written in the cycle that sets it, the set
wins. Counters, ``ECC_LAST`` and ``ECC_LOOKUP_LAST`` follow their events within three cycles.
``STATUS`` bits 1 to 3 hold until reset, and ``IRQ_STATUS`` bit 2 is set when a fatal status first
rises, so an acknowledged fatal interrupt stays clear while the status persists. A push is checked
against the FIFO level before the push, so a command taken by the dispatcher in the same cycle does
not make room for it. A push written while the initialization pass is still clearing the command
FIFO's RAM is answered once that RAM is clear (64 cycles after reset).

ECC counters
~~~~~~~~~~~~

A read of an internal RAM is an ECC event when a word that it counts was corrected or is
uncorrectable. ``ECC_CORRECTED`` counts the events with a corrected word and ``ECC_UNCORRECTABLE``
the events with an uncorrectable word, of every reader: lookups, the update side, the scrubber and
the command FIFO. A read with both kinds of word counts once in each. A read by any reader other than
a lookup counts every word it returns. ``ECC_LOOKUP_CORRECTED`` and ``ECC_LOOKUP_UNCORRECTABLE``
count the events of lookups alone, each of which the all-reader counters count as well. The lookup
counters are kept apart because a lookup's reads follow from its key and the tables alone, so
software and a testbench can predict them exactly while route changes and the scrubber run, which
the reads of the update side do not allow.

A lookup counts only the words that its response depends on, which are the words in which an
uncorrectable error turns the response into a punt. They are the following, one event per memory
read. Once a lookup has read an uncorrectable word that it uses, no later read of it counts. The
direct root and the root fence line are read at the same edge, and both count.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words that a lookup counts
   * - Descriptors
     - The descriptor of its VRF and family.
   * - Direct roots
     - The entry at key bits 127:112, when the descriptor names a direct root.
   * - Root fence lines, walk fence lines
     - All four words.
   * - Root run lines, walk run lines
     - The node's words: one for a quarter node, two for a half node, four for a line node and for
       the run line under a fence node. A run line under a fence node is read only when the fence
       line selects an entry.
   * - Walk leaf lines
     - The word of the selected entry, when that entry is a child with leaf and the node's words of
       the run line are not uncorrectable. The leaf line read beside any other run line counts
       nothing.
   * - ECMP boundaries
     - All eight words.
   * - ECMP members
     - The chosen member's word, when no boundary word is uncorrectable.
   * - Next hops
     - The next-hop word.
   * - Host-route ways (build B)
     - Both words of the candidate line, one event per way, for a first-pass lookup whose walk met
       no uncorrectable word up to and including walk stage 8.

Every lookup that punts with ``o_rsp_ecc_error`` set therefore adds at least one to
``ECC_LOOKUP_UNCORRECTABLE``, and every read it counts belongs to such a lookup. A lookup read
sampled at edge d after the admission edge (the sampling offsets of the microarchitecture
specification, including those of the second pass) is reported at edge d + 2, and a read of the
host-route ways at edge n + 39. ``ECC_LOOKUP_LAST`` names the last reported lookup event with an
uncorrectable word, and of several reported at one edge, the one with the lowest memory number.
``ECC_LAST`` is set in the same way by the events with an uncorrectable word of every reader, and of
several reported at one edge it keeps one of them.

With the scrubber enabled, a single-bit error in a lookup memory is rewritten within one scrubber
pass, and no read counts it after that. An uncorrectable word is never rewritten by the scrubber, so
it is counted, and sets ``ECC_LAST`` and ``IRQ_STATUS`` bit 1, once in every pass for as long as it
stays, and lookups that use it keep punting. The host-route ways are not scrubbed. Memory numbers
are the following.

.. list-table::
   :header-rows: 1

   * - Number
     - Memory
   * - 0
     - Descriptors
   * - 1, 2
     - Root fence lines, root run lines
   * - 3 to 6
     - Direct roots 0 to 3
   * - 8 + 2(k - 1), 9 + 2(k - 1)
     - Walk stage k fence lines, run lines
   * - 24, 25
     - ECMP members, ECMP boundaries
   * - 26
     - Next hops
   * - 27
     - Command FIFO
   * - 28
     - Record cache
   * - 29 to 33
     - Write-slot scheduler payload queues, lanes 0 to 4
   * - 34 + (k - 1)
     - Walk stage k leaf lines
   * - 42
     - Free lists of the node allocator
   * - 43
     - Cluster builder's working memories
   * - 44
     - Root publisher's descriptor copy
   * - 45
     - Root publisher's run-list buffer
   * - 46
     - Root publisher's transaction chains
   * - 47 to 50
     - Host-route table ways 0 to 3 (build B)
   * - 51
     - Host-route table's published generations (build B)
   * - 52
     - Change contexts' unit lists
   * - 53
     - Record cache beat states
   * - 54
     - Root publisher's drain run buffer

Commands
--------

Software writes the eight 32-bit words of a command to ``CMD_WORD0`` to ``CMD_WORD7`` and then
writes ``CMD_PUSH``. The staging words keep their value, so a sequence of similar commands only
rewrites the words that change.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - Opcode
   * - 0
     - 15:8
     - Prefix length
   * - 0
     - 31:16
     - Tag, returned in the completion
   * - 1
     - 9:0
     - VRF
   * - 1
     - 10
     - Family (0 IPv4, 1 IPv6)
   * - 1
     - 28:12
     - Result: bit 28 set for an ECMP group, bits 27:12 the next-hop index or group number
   * - 2
     - 31:0
     - Operand (low)
   * - 3
     - 31:0
     - Operand (high)
   * - 4 to 7
     - 31:0
     - Address, word 7 holding bits 127:96 (the IPv4 address)

Reserved bits must be zero. A command with a reserved bit set, an unknown opcode, or a field out of
range fails with ``BAD_COMMAND`` and has no effect. Word 0 bits 7:4 and word 1 bits 11 and 31:29 are
reserved for every opcode. In an operand word that the opcode uses, every bit not assigned to a field
below is reserved. Words that the opcode does not use are ignored. Opcode 0 is unknown.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields used
     - Effect and failures
   * - 0x1
     - ``ROUTE_ADD``
     - VRF, family, length, address, result
     - Adds the prefix. Length is at most 32 for IPv4 and 128 for IPv6. Address bits beyond the
       length must be zero. An ECMP group number must be below 4,096. Fails with ``EXISTS`` if the
       prefix is present.
   * - 0x2
     - ``ROUTE_MODIFY``
     - as add
     - Changes the result of a present prefix. Fails with ``NOT_FOUND`` otherwise.
   * - 0x3
     - ``ROUTE_DELETE``
     - VRF, family, length, address
     - Removes a present prefix. Fails with ``NOT_FOUND`` otherwise.
   * - 0x4
     - ``NEXT_HOP_WRITE``
     - operand bits 15:0 next-hop index, bits 17:16 action
     - Writes the action of a next hop. Action 3 is ``BAD_COMMAND``.
   * - 0x5
     - ``ECMP_MEMBER_REPLACE``
     - operand bits 11:0 group, bits 17:12 member, operand high bits 15:0 next-hop index
     - Replaces one member's next-hop index in one write of the group line. The member may be
       above the group's last member (it is kept for later weight writes).
   * - 0x6
     - ``ECMP_WEIGHT_WRITE``
     - operand bits 11:0 group, bits 17:12 last member, bits 19:18 chunk, bit 20 apply; address
       words hold 16 boundaries, boundary 16 x chunk + i in address bits 8i+7:8i
     - Stores 16 boundaries of the chunk in a staging line. With apply set, the staged boundaries
       and the last member are written to the group line in one write, members unchanged.
       Boundaries that decrease below the last member fail with ``BAD_COMMAND`` and write nothing.
       Boundary 63 (chunk 3, byte 15) is ignored. One staging line serves all groups. Reset clears
       it, and an apply leaves it unchanged.
   * - 0x7
     - ``VRF_CONFIGURE``
     - VRF, operand bit 0 enable, bit 1 direct, bits 3:2 direct root (must be zero when bit 1
       is clear), bits 5:4 miss action
     - Enables or disables the VRF's table of the family in word 1 and sets its root kind and miss
       action (drop or punt only). Each family of a VRF is configured by its own command.
       The root kind can change only while both families' tables of the VRF are empty, and a
       direct root can be given only while no other VRF or family holds it and its last drain and
       grace period have ended, and no VRF is configured while it has an open transaction.
       Otherwise the command fails with ``BUSY``. A direct-root table emptied by deletes fails so
       until its overlay has drained into the direct root, which the refused command starts, and a
       later command gives the root up.
   * - 0x8
     - ``TXN_BEGIN``
     - VRF
     - Opens a transaction on the VRF. Fails with ``TXN_ORDER`` if one is open, and with ``BUSY``
       when four transactions are open. A transaction counts as open from its begin until its
       commit completes, so a begin taken while a commit of another VRF waits for its flip may fail
       with ``BUSY`` or succeed.
   * - 0x9
     - ``TXN_COMMIT``
     - VRF
     - Publishes every change staged in the VRF's transaction at one instant. Fails with
       ``TXN_ORDER`` if none is open.

A route add, modify or delete of a VRF whose table of that family is not enabled fails with
``BAD_COMMAND``, although a disabled table keeps its routes. A prefix of length 0 is the VRF's
default route. It is added, modified and deleted like any other.

Completions
-----------

Every command taken from the FIFO posts exactly one completion of two words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - Tag of the command
   * - 0
     - 19:16
     - Opcode of the command
   * - 0
     - 23:20
     - Status
   * - 1
     - 31:0
     - Detail (zero unless stated)

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0x0
     - ``OK``
     - Done.
   * - 0x1
     - ``BAD_COMMAND``
     - A field is out of range, a reserved bit is set, or the opcode is unknown.
   * - 0x2
     - ``EXISTS``
     - Add of a present prefix.
   * - 0x3
     - ``NOT_FOUND``
     - Modify or delete of a missing prefix.
   * - 0x4
     - ``CAPACITY``
     - No room: an add or modify whose worst budget, with the budgets that changes in flight
       hold, would leave fewer free lines than the reserve that a node memory (or the leaf-backed
       lines of a stage) keeps for deletes, decided when the change is issued, or in the root node
       memory when its publication job reserves; a compact root or overlay that would need
       more than 512 runs; a staged change that finds too little room on its transaction's chain;
       or in build B a host route's modify that finds no place for its new copy. A delete fails
       for lack of node units only as the ordering row on a delete that needs units says.
   * - 0x5
     - ``TXN_ORDER``
     - Begin while a transaction is open, or commit without one.
   * - 0x6
     - ``HOST_MEMORY``
     - A record read returned SLVERR or DECERR. The change had no effect.
   * - 0x7
     - ``BUSY``
     - The VRF or direct root cannot be reconfigured yet, or in build B a fourth VRF would stage
       host-route changes in an open transaction.
   * - 0x8
     - ``FATAL``
     - Route changes are stopped by a fatal status. A route change published before its record
       writes failed is in effect, any other had no effect.
   * - 0x9
     - ``ECC``
     - The command's FIFO entry had an uncorrectable error. The tag in the completion may be wrong.

A route change posts its completion after the publication that makes it visible, or, inside a
transaction, once it is staged. A failed command posts its completion after its effects (none) are
settled. A commit posts its completion after the flip that publishes the transaction.

Ordering
--------

Every rule below holds while lookups run at full rate.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two changes to one prefix
     - Applied and completed in command order.
   * - Two changes of one node (lengths above 16)
     - Applied and completed in command order. The node of a change is the cluster that holds its
       prefix, named by the VRF, the family and the prefix's first 8k + 8 address bits for a length
       from 8k + 9 to 8k + 16. A prefix of length L = 8k + 16 belongs instead to the node one level
       down, named by its own L address bits (the cluster below it, whether or not that cluster
       exists), where the family has that level (IPv4 /24, IPv6 /24 and /32 to /120). Changes of
       different nodes are ordered only as the rows below say.
   * - Changes of different nodes, including sibling clusters under one /16 and a cluster and its
       ancestors
     - Processed in parallel. The order of their completions is free. Every published version holds
       each change whole or not at all, and a version that holds a change holds every earlier change of
       the same node.
   * - A change whose node is busy
     - Waits aside. Later commands of other nodes and other VRFs keep being processed, up to 16
       commands waiting aside at once. With 16 waiting, the next command that would wait stops the
       command FIFO until one of them is issued.
   * - Root-level changes (lengths 0 to 16) of one VRF, both families
     - Applied and completed in command order for that VRF.
   * - A begin or commit and any other command of the same VRF
     - A begin or commit is carried out only after every earlier command of its VRF has completed (a
       change inside a transaction completes once it is staged), so an earlier change is never
       captured by the transaction. Every later command of the VRF waits until the begin has
       completed, or until the commit has completed, which is after its flip. Commands of other VRFs
       are not held.
   * - VRF configuration after any other command
     - Applied after every earlier command has completed, and before any later command starts.
   * - A next-hop or ECMP write after any other command
     - Applied after every earlier command has completed and after every lookup admitted before the
       last earlier publication has made its next-hop read, and before any later command starts. A lookup
       that matched a route before a modify therefore never reads the rewritten next hop.
   * - A command that fails its field checks or reads uncorrectable from the FIFO
     - Completed after every earlier command has completed.
   * - A lookup after a next-hop or ECMP write's completion was readable in ``CPL_WORD0``
     - Sees the write.
   * - Next-hop and ECMP writes inside a transaction
     - Applied at once as above. They are not versioned and are not held for the commit.
   * - A lookup during a change
     - Sees the table either before or after the change, never a mix. A lookup admitted after the
       change's completion was readable in ``CPL_WORD0`` sees the change.
   * - Lookups of one VRF
     - Never see a newer version and then an older one, in admission order.
   * - A lookup during a next-hop or ECMP write
     - Reads the whole entry either before or after the write.
   * - Two adds that meet near a node memory's reserve
     - An add completes with ``CAPACITY`` when its worst budget, together with the budgets that
       the changes in flight hold, would enter the memory's reserve at its issue. Which of the
       two succeeds, or whether both do, depends on timing.
   * - A delete that needs more node units than a memory has free or waiting for their grace
       period
     - Set aside with no effect, and later commands of other nodes and other VRFs keep being
       processed, while later commands of its node and VRF wait as for any command that has not
       completed. It is carried out again after a route change completes or units come back from
       a grace period. At most 16 route changes are in progress or set aside at once, and while 16
       are, no further route change starts. A delete set aside completes with ``CAPACITY`` and no
       effect only when no route change has been in progress, no root publication or overlay
       drain has been pending, and no node unit or record number has waited for its grace period,
       for 64 consecutive cycles after every delete set aside has been carried out once more
       since the last route change completed or the last grace period ended. One delete set aside
       then fails, which one is free, and the rule is applied again to the others. A delete also
       completes with ``CAPACITY`` and no effect when it is set aside 2 x 2^20 to 3 x 2^20 cycles
       (2,097,152 to 3,145,728) after it was first set aside, or is set aside when that time
       ends, whatever runs beside it. A delete inside
       a transaction builds its new nodes beside the live ones, which the commit frees, so it can
       fail by this rule when the table after the commit would fit. The commit then publishes the
       deletes staged before it that completed with ``OK``.
   * - A command pushed during initialization
     - Held in the FIFO and processed after the pass ends.
   * - A lookup request during initialization
     - Not admitted (``o_req_ready`` is low).
   * - A CSR access during initialization
     - Answered normally.

A lookup's response equals the longest match in some version of its VRF's table that existed between
its admission and its response.

Host routes (build B)
---------------------

Build B keeps IPv4 /32 and IPv6 /128 routes in an exact-match host-route table of 65,536 slots,
searched beside the trie by every lookup. A /32 takes one slot and a /128 two. Every route command
of length 32 (IPv4) or 128 (IPv6) goes to the table first, and where the route ends up follows these
rules.

.. list-table::
   :header-rows: 1

   * - Command
     - Outcome
   * - Add, the route present in the table
     - Fails with ``EXISTS``.
   * - Add, while no host route is held by the trie
     - Placed in the table when one of the four slots (or slot pairs) that its key hashes to is free,
       or can be made free by moving at most eight other host routes to another of their own places.
       Otherwise it is added to the trie as in build A, and fails with ``CAPACITY`` only when the
       trie has no room either.
   * - Add, while the trie holds at least one host route (of any VRF)
     - Added to the trie as in build A, so that a route held by the trie is found there and never
       added a second time to the table.
   * - Modify or delete
     - Applied in the table when the route is there, and otherwise passed to the trie, which ends it
       with ``NOT_FOUND`` when the route is in neither.
   * - Modify of a route in the table whose new copy finds no place within eight moves
     - Fails with ``CAPACITY`` and leaves the route unchanged.
   * - Any host-route change inside a transaction, when three other VRFs already have host-route
       changes staged in open transactions
     - Fails with ``BUSY`` and has no effect.
   * - Any host-route change inside a transaction, when the open transactions of all VRFs together
       already hold 15 host-route changes
     - Fails with ``BUSY`` and has no effect.

Every host-route change inside a transaction counts toward the 15 until its transaction commits,
whatever its status and wherever the route ends up, except one that fails with ``BUSY``,
``BAD_COMMAND`` or ``FATAL``. Changes outside transactions are never refused for this limit.

A route therefore lives in exactly one of the two places, and a delete finds it by trying the table
and then the trie. Where a host route lives is not visible at the ports, except through
recirculation: an IPv6 /128 held by the trie makes the lookups under its first 80 bits recirculate
as described under Recirculation, and one held by the table never does. Host-route commands are
carried out one at a time, in command order with every other change of the same node, and the
dispatcher takes no later command while one is in the table.

The lookup side treats the table as part of the VRF's table version.

- A visible host route that equals the address is the longest match, with ``o_rsp_length`` 32 or 128.
- A host-route change outside a transaction becomes visible at one instant, after its writes to the
  table and before its completion. Inside a transaction it becomes visible with the commit's flip,
  together with the trie changes of the transaction. The ordering rules above hold unchanged, so a
  host route deleted and added again, or modified twice, before the previous version has left the
  pipeline is never seen out of version order.
- A host route stays visible for as long as it is in the table, whatever the number of later changes
  of its VRF.
- An IPv6 lookup that matches a /128 in the table does not recirculate, so it responds like a
  single-pass lookup.
- Every lookup reads the eight slot words of its four candidate places. An uncorrectable error in
  any of them turns the response into a punt with ``o_rsp_ecc_error`` set, because the lookup cannot
  tell whether the damaged word held its route.
- A host-route change treats a slot word that it reads uncorrectable as holding no route: the word
  is never taken for the change's own route, never used as a free place, and never moved or
  rewritten. A change whose route is in such a word is carried out as if the route were absent
  from the table: a modify or delete is tried in the trie, and an add places a new copy. The word
  stays until reset, so every lookup of the route's VRF and address punts, whatever the change did,
  as does every lookup whose candidate lines hold the word. The change's read
  is counted by ``ECC_UNCORRECTABLE`` and sets ``ECC_LAST`` and ``IRQ_STATUS`` bit 1, which is how
  software learns of it.
- ``FLIPS`` counts descriptor flips only. A host-route change outside a transaction publishes
  without a descriptor flip.

Reset and initialization
------------------------

The block has one clock domain and one reset. While ``i_rst_n`` is low no port accepts a transfer:
``o_req_ready``, ``o_s_axil_awready``, ``o_s_axil_wready``, ``o_s_axil_arready`` and every master
valid are low, and ``o_rsp_valid``, ``o_s_axil_bvalid``, ``o_s_axil_rvalid`` and ``o_irq`` are low.
A reset drops every lookup in flight (their responses are never given), every command in the FIFO,
every completion, every open transaction, every register, and every table. No AXI master transaction
survives a reset, so the host-memory slave must be reset with the block. The slave then gives no
read data and no write response for a request it accepted before the reset, and the block's
behaviour is not defined if one arrives. A write that was in flight at the reset may or may not have
reached host memory, which makes no difference because the record area is ignored after a reset.
The AXI4-Lite slave likewise drops every address and write data that it accepted before ``i_rst_n``
fell and answers none of them, so the AXI4-Lite master must have no access outstanding when
``i_rst_n`` falls, or be reset with the block.

After reset the initialization pass writes every line of every internal RAM with an empty value and
good check bits, one line per cycle in every RAM at once. It takes as many cycles as the deepest RAM
has lines (98,304 at the full size). ``STATUS`` bit 0 rises when it ends, and ``o_req_ready`` may rise
in the next cycle. After the pass every VRF is disabled with miss action drop, every next hop has
action drop, and every ECMP group has one member with next hop 0. CSR accesses are answered during the
pass, and commands pushed during it wait in the FIFO.

Limits
------

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
   * - Runs of one cluster (one 8-bit stride node)
     - 256, so every cluster fits
   * - Run lines of fence nodes that hold a child with a leaf of its own
     - ``STAGE_LEAF_LINES`` per walk stage
   * - Runs of one compact root or overlay
     - 512
   * - Direct roots
     - 4
   * - Next hops
     - 65,536
   * - ECMP groups, members per group
     - 4,096, 64
   * - Commands in the FIFO, completions waiting
     - 64, 64
   * - Lookups in flight (completion buffer)
     - 96
   * - Host-route slots (build B), relocations per add
     - 65,536 (a /128 takes two), 8
