Koratla-LPM microarchitecture
=============================

The lookup side is a fixed pipeline of SRAM reads. Every lookup reads the same memories at the same
offsets after its admission edge, so latency is fixed and each memory sees at most one lookup read
per cycle. The update side never rewrites a line that a lookup can reach. It writes new lines into
free space and makes them reachable with one descriptor bank flip. All types named here are defined
in the package ``kl_pkg``.

Pipeline
--------

A free-running 4-bit slot counter advances every cycle. The front end admits a lookup at any edge
whose preceding cycle has a slot counter other than 15. The empty admission in slot 15 travels down
the pipeline, so each memory has one cycle in 16 in which no lookup reads it. That cycle is the
memory's write slot.

Each dependent read takes two cycles. At edge A the RAM samples the address. At edge A+1 the raw
codewords are registered after the bank multiplexer. In the cycle after A+1 the data is corrected,
compared and selected, and the result is the address that the next RAM samples at edge A+2.

.. list-table:: Sampling offsets (edges after the admission edge n)
   :header-rows: 1

   * - Memory
     - Offset d
     - Slot counter of the write-slot cycle, (15 + d) mod 16
   * - Descriptors (and the bank-select flip)
     - 1
     - 0
   * - Root fence lines, direct roots
     - 3
     - 2
   * - Root run lines
     - 5
     - 4
   * - Walk stage k fence lines (k = 1 to 8)
     - 3 + 4k
     - 6, 10, 14, 2, 6, 10, 14, 2
   * - Walk stage k run lines
     - 5 + 4k
     - 8, 12, 0, 4, 8, 12, 0, 4
   * - ECMP group lines
     - 39
     - 6
   * - Next hops
     - 41
     - 8
   * - Host-route ways (build B)
     - 36
     - 3

The admission register is loaded at edge n. The response register is loaded at edge n + 43, and the
response transfers at edge n + 44. The completion buffer holds a response whose turn has not come.

The 128-bit key holds an IPv4 address in bits 127:96 with bits 95:0 cleared by the front end. The
root consumes bits 127:112. Pass-1 walk stage k consumes bits 111 - 8(k - 1) down to 104 - 8(k - 1)
and its prefix lengths start at base 16 + 8(k - 1), so the stage's key byte is always the eight bits
below the base (bits 127 - base down to 120 - base). The recirculated IPv6 pass walks stages 1 to 6
over bits 47:0 with bases 80 to 120 (stage k consumes bits 47 - 8(k - 1) down to 40 - 8(k - 1)).

Token
~~~~~

A ``walk_token_t`` leaves each stage in the cycle before the next stage's first sampling edge. It
holds the lookup (``lookup_t``: completion-buffer index, epoch, VRF, family, pass, key, hash), the
VRF's miss action, the best match so far (valid, result, length), the pointer of the next node (with
``walk_active``), the ECC-error flag and the descriptor's generation. The root stage copies the
generation from the descriptor it read. In build B the token that enters walk stage 8 has it replaced
by the host-route generation of its VRF (see the host-route table), and only that unit reads it. A
recirculated token carries generation 0, which nothing reads. A stage whose token has ``walk_active`` low, or has the ECC
error set, reads nothing and passes the token on unchanged.

Recirculation
~~~~~~~~~~~~~

A token that leaves walk stage 8 valid, with ``walk_active`` set, no ECC error, family IPv6 and
pass 0 still holds a child pointer, and recirculates. The front end's recirculation buffer
(``kl_recirculation``) captures it in the cycle in which the result stage would take it, and the top
level clears the token's valid bit on the way to the result stage, so that stage writes no response
and releases no in-flight count for it. The buffer keeps a ``recirculation_t``: the
completion-buffer index, the epoch tag, the flow hash, key bits 47:0, the miss action, the best match
and the child pointer.

The lookup admitted at edge n re-enters at edge m = n + 48 (``RECIRCULATION_DELAY``). Because 48 is
a whole number of frames, edge m has the slot of edge n, so it is never the write slot and every
memory sees the second pass at the offsets of an ordinary admission at m. In the cycle before edge m
the buffer holds ``o_req_ready`` low, and the admission register stays empty, so the root stage reads
nothing in that slot. The buffer presents the token to walk stage 1 in the cycle before edge m + 7,
where the root stage has no token, with pass set, its VRF field zero and key bits 127:48 zero.
Stages 7 and 8 pass it through, and the result stage treats it as any lookup.

.. list-table:: Recirculated lookup (edges after the admission edge n)
   :header-rows: 1

   * - Event
     - Edge
   * - Token leaves walk stage 8 and is captured
     - n + 39 (cycle before)
   * - Re-entry, ``o_req_ready`` low in the cycle before
     - n + 48
   * - Token joins walk stage 1
     - n + 55 (cycle before)
   * - Walk stage k fence and run reads, k = 1 to 6
     - n + 51 + 4k, n + 53 + 4k
   * - ECMP group and next-hop reads
     - n + 87, n + 89
   * - Response register loaded, in-flight count released
     - n + 91
   * - Response transfers (port ready, no earlier response waiting)
     - n + 92

The buffer has one entry per slot value. An entry is written when its lookup is captured, read into
the buffer's output register 15 cycles later and presented to stage 1 one frame after the capture,
so it is never rewritten before it is read. The entry due for re-entry is the one written nine cycles
earlier, which gives the ready gate from registers only. A re-entry never waits: its slot is fixed
when its lookup is admitted, a full completion buffer stops only new requests, and the response port
affects only the completion buffer.

The second pass could begin as early as edge n + 40, but any delay that is not a whole number of
frames can land on the write slot and would need an arbiter and a variable latency. Three frames
give a fixed latency of 92 cycles, inside the 96 allowed.

Nodes of both passes share the stage memories: walk stage k holds the nodes of level k (first pass)
and level k + 8 (second pass). The full-length prefix of a stage-8 cluster (a /80) over a child
becomes the header of the second-pass stage-1 node, with length 80.

Descriptors
-----------

One descriptor per VRF and family is held in each of two banks. The descriptor RAM has 4,096 lines
of one 64-bit word, addressed by ``{bank, vrf, family}``. A register of 1,024 bank-select bits in
the root stage (``bank_select_r``) names each VRF's active bank, and a flip inverts one bit in the
descriptor memory's write slot. ``descriptor_t`` holds the valid bit, the root kind (compact, or
direct with a direct-root number), the root node pointer and its valid bit, the default route, the
miss action, and the build-B generation.

Root stage
----------

The root node memory holds compact roots and overlays in the four node formats, with 80-bit
``root_entry_t`` entries and 16-bit boundaries. A root run line is 1,280 bits of 16 entries in four
quarters of 320 bits. A root fence line has the same width and holds 32 ``root_fence_entry_t`` of 40
bits, entry i in bits 40i + 39 down to 40i, so word q of the line holds entries 8q to 8q + 7. A root
fence node therefore covers up to 32 run lines and 512 runs. The first entry of every root node has
boundary 0.

.. list-table:: ``root_fence_entry_t``
   :header-rows: 1

   * - Bits
     - Field
   * - 39:33
     - Reserved, written as zero
   * - 32
     - Valid
   * - 31:16
     - Boundary, the boundary of the first entry of its run line
   * - 15:0
     - Run line (``ROOT_LINE_W`` = 16)

The fence read at offset 3 selects, among the 32 valid entries, the one of highest index with
boundary at or below key bits 127:112, and the run read at offset 5 searches that run line's 16
entries, so a compact root of 512 runs costs the same two reads and the latency stays 44 cycles. The
32-way compare adds one level to the fence select after correction, and the root stage's synthesis
at the full size must show it within the clock period.

A direct root is a RAM of 65,536 ``direct_entry_t`` (48 bits) indexed by key bits 127:112. It holds
the child pointer of the stage-1 node and the leaf of the longest prefix of length 1 to 16 covering
that /16, with its length.

Root combine
~~~~~~~~~~~~

Let D be the direct entry (empty for a compact VRF) and R the selected root entry: the entry of
highest index whose kind is not empty and whose boundary is at or below key bits 127:112. When the
descriptor has no root node, or no entry qualifies, R is treated as a pass entry.

.. list-table::
   :header-rows: 1

   * - R kind
     - Leaf
     - Child
   * - Pass
     - D's leaf
     - D's child
   * - Override
     - R's leaf (which may be invalid) when D has no leaf or D's leaf length is at or below R's scope
       length, otherwise D's leaf
     - Child mode pass: D's child. Replace: R's child. Clear: none.

A root fence read uses all four words of the fence line, and a root run read uses the node's
quarters, as in the walk stages. A compact root holds only override entries with scope length 16, so
its entries define leaf and child alone. When the combined leaf is invalid and the descriptor has a default route, the best match is
the default route with length 0. When the descriptor is not valid the lookup misses.

Walk stages
-----------

A walk node holds one cluster: the prefixes whose length ends inside the stage's 8 bits, expanded over
its 256 addresses and merged into runs. A 32-bit ``walk_entry_t`` holds an 8-bit boundary, a kind
and a 21-bit payload. The payload is a ``walk_leaf_t`` (17-bit result and 4-bit relative length) or a
``node_ptr_t`` (format, line, quarter).

.. list-table:: Entry kinds
   :header-rows: 1

   * - Kind
     - Meaning
   * - Empty
     - Unused slot. Never selected.
   * - No match
     - The run has no prefix of this cluster. The best match is kept and the walk ends.
   * - Leaf
     - The run's longest match. Best match becomes the leaf, with length base + relative length,
       and the walk ends.
   * - Child
     - The run continues in the child node. When the entry just below it is attached with the same
       boundary, that leaf becomes the best match first.
   * - Attached
     - The leaf of a run that also has a child, in a quarter, half or line node. It is placed
       immediately below its child entry, with the same boundary. Never selected by itself.
   * - Child with leaf
     - Fence nodes only. The run continues in the child node, and its own match, from a shorter
       prefix of the cluster, is the leaf at the same entry index of the leaf line at the run line's
       address. That leaf becomes the best match before the walk continues.
   * - Header
     - Entry 0 of a quarter, half or line node. Its leaf (the parent cluster's full-length prefix
       over this child, relative length 0) becomes the best match before the node's runs apply.

Run-memory lines are 512 bits of 16 entries, entry i in bits 32i+31:32i, stored as four 128-bit
quarters with SECDED each. A quarter node holds entries 0 to 3 of one quarter (pointer quarter
0 to 3). A half node holds the entries of quarters q and q+1 (q is 0 or 2), a line node all 16.
A fence node is a fence line (``walk_fence_line_t``: 16 fence entries of valid, 8-bit boundary and
17-bit run line, and a header) over up to 16 run lines. The fence boundary of run line j equals the
boundary of that line's first entry.

The stage selects, among the node's entries that are neither empty, attached nor header, the one of
highest index with boundary at or below the key byte. In a fence node the fence entry is selected the
same way first, and its run line's 16 entries are then searched. When nothing qualifies the key lies
in the implicit leading run without a match, so the best match is kept (after the header) and the
walk ends.

A fence read uses all four quarters of the fence line. A run read uses the node's quarters: one for a
quarter node, two for a half node, four otherwise. An uncorrectable error in a used quarter sets the
token's ECC error, and the walk ends.

Result stage
------------

A lookup without a match, or with an ECC error, reads neither the ECMP nor the next-hop memory. When
the best match is an ECMP result, the ECMP group line at the group number is read at offset 39.
It is held in two RAMs read together: 64 member words of 16 bits (word m is member m's next hop) and
eight boundary words of 64 bits
(``ecmp_line_t`` bits 511:0, boundary word w in bits 64w+63:64w, with the last-member field in word 7).
The member is found from the one-hot edge of the boundary compares. The next-hop RAM (65,536 words of
4 bits, ``next_hop_entry_t``) is read at offset 41 with the chosen index. The lookup uses all eight
boundary words and the chosen member word of an ECMP line, and the next-hop word. An uncorrectable
error in any of them turns the response into a punt with the ECC-error flag. The lookup's in-flight
count is released at edge n + 43, after its next-hop read, or at edge n + 91 for a recirculated
lookup.

Host-route table (build B)
--------------------------

``kl_host_table`` holds the /32 and /128 routes of build B in four ways of ``LINES`` lines (8,192 at
the full size). A line is two slot words of 99 bits with SECDED each, so a way holds 16,384 slots. A
/32 takes either word of a line and a /128 takes the whole line, its first word in word 0. The ways
are searched by every lookup in one fixed cycle pair, and a visible hit replaces the trie's best
match. With ``BUILD_B`` = 0 the generate block of ``kl_lpm`` leaves the unit out and the token leaving
walk stage 8 goes straight to the front end and the result stage.

.. list-table:: Slot words
   :header-rows: 1

   * - Field
     - Bits
     - Head word (IPv4, or IPv6 word 0)
     - Tail word (IPv6 word 1)
   * - Kind
     - 98:97
     - 1 IPv4, 2 IPv6 head (0 empty)
     - 3 IPv6 tail
   * - VRF
     - 96:87
     - VRF
     - address bits 95:0 in bits 95:0, bit 96 reserved
   * - Permanent
     - 86
     - visible in every generation once added
     -
   * - Removed
     - 85
     - a remove generation is set
     -
   * - Add generation
     - 84:67
     - generation that adds the route
     -
   * - Remove generation
     - 66:49
     - generation that removes the route
     -
   * - Result
     - 48:32
     - ``result_t``
     -
   * - Address
     - 31:0
     - IPv4 address, or IPv6 address bits 127:96
     -

Hashes
~~~~~~

The key is the 139-bit value ``{vrf, family, address}``, with address bits 95:0 zero for IPv4. Bit j
of the line index in way w (j = 0 to 15, of which the low log2(``LINES``) are used) is the parity of
the key bits selected by the mask M[w][j]. The masks come from xorshift32 (``x ^= x << 13; x ^= x >>
17; x ^= x << 5``) started at 0x2545F491 + w. For each way the sequence is run for j = 0 to 15 in
order, and each mask takes five successive outputs, the first in mask bits 31:0 and the fifth in bits
138:128 (its upper 21 bits dropped). Parity trees of at most 139 inputs fit one cycle, and the
testbench computes the same masks from this text.

Lookup
~~~~~~

The unit registers the token entering walk stage 8 at edge n + 35 and computes the four line indices
from it. The ways sample them at edge n + 36 (write-slot cycle, slot counter 3), and the codewords
are registered at edge n + 37. In the next cycle the words are corrected and every way is checked
for a word with the lookup's kind, VRF and address that is visible at the token's generation. The
hit, its result and any uncorrectable word are registered at edge n + 38 and applied to the token
that leaves walk stage 8 in the cycle before edge n + 39. The ways' ECC events are registered at
edge n + 38 as well and reported in the cycle before edge n + 39. A lookup's events are then dropped when the
token carries the ECC-error flag from walk stage 8 or before, because the unit leaves that token
alone and the lookup's response does not depend on the ways. A token that enters walk stage 8 with
the flag does not read the ways, but one that walk stage 8 itself ends with the flag does, because
the stage finds the error after the ways' sampling edge.

A head word is visible at generation L when it is permanent or L has reached its add generation,
and it is not removed with L at or past its remove generation. Generations compare modulo 2^18,
where a reaches b when (a - b) mod 2^18 is below 2^17. A hit sets the best match (result, length 32
or 128) and clears ``walk_active``, so an IPv6 hit does not recirculate. Any uncorrectable word among
the eight read sets the ECC-error flag and clears ``walk_active``. A token that arrives with the
ECC-error flag set, or in its second pass, is left alone. Two copies of one route can be visible for
a few frames while a relocation is written, and they are equal.

Update side
~~~~~~~~~~~

The table has its own write-slot cycle (slot counter 3, the ways' offset) and its own writer, so it
does not use the write-slot scheduler. The slot memories would need a sixth lane and a new member
order in ``kl_slot_pkg`` and the scheduler's tests, and nothing else writes the ways. In every write
slot the unit makes at most one access: a read of one line in each way, or a write of one line of
one way with a mask per word. A read returns its corrected words and a per-word uncorrectable flag two
edges later. ``kl_host_update`` serves one request or one rewrite at a time, and
``kl_host_rewrite`` keeps the rewrites owed and the generations published.

.. list-table:: Request port (``host_request_t``)
   :header-rows: 1

   * - Signal or field
     - Meaning
   * - ``i_request_valid``, ``o_request_ready``
     - Transfer at an edge with both high. Ready is high only while the updater is idle, no rewrite
       is offered, the initialization pass is over and the rewrite queue has two free entries.
   * - ``tag``
     - 3 bits returned with the completion, such as the change context.
   * - ``op``
     - Insert, modify or delete.
   * - ``vrf``, ``family``, ``address``
     - The route's key. IPv4 address bits 95:0 must be zero.
   * - ``result``
     - Result of an insert or modify.
   * - ``staged``
     - Inside a transaction. The table does not use it, because the generation alone decides
       visibility.
   * - ``probe``
     - An insert that only looks for the key: it ends with ``EXISTS`` when the key is visible and
       with ``CAPACITY`` otherwise, and writes nothing.
   * - ``generation``
     - Generation of the flip that will publish the change, the VRF's current generation plus one.
   * - ``o_done_valid``, ``i_done_ready``, ``o_done_tag``, ``o_done_status``
     - Completion, held until taken, after every write of the request has been performed.

.. list-table:: Outcomes (g is the request's generation)
   :header-rows: 1

   * - Request
     - Status
     - Writes
   * - Insert of a key visible at g
     - ``EXISTS``
     - None
   * - Modify or delete of a key not visible at g
     - ``NOT_FOUND``
     - None
   * - Insert
     - ``OK``
     - New head with add generation g, after any relocations. A settle rewrite is queued.
   * - Delete
     - ``OK``
     - Removed bit and remove generation g in the head. A clear rewrite is queued.
   * - Modify of a route whose add generation is g and not yet permanent
     - ``OK``
     - New result in place, since no lookup can see it yet
   * - Other modify
     - ``OK``
     - A new copy with add generation g is placed first, then the old head is marked removed at g.
       Both rewrites are queued.
   * - Insert or modify with no place within ``RELOCATIONS`` moves
     - ``CAPACITY``
     - None

The command dispatcher calls the table before the trie for a host route (see Dispatching host routes
below): an insert that ends with ``CAPACITY`` goes to the trie, and a modify or delete that ends with
``NOT_FOUND`` is tried in the trie. A modify that ends with ``CAPACITY`` completes with that status.
The generation g is published only after the completion.

Relocation
~~~~~~~~~~

An insert reads the four candidate lines of the new route. A free place is an empty word for a /32
and an empty line for a /128, not reserved by the path so far and not read uncorrectable. When none
exists, a victim is chosen in one of the four lines, starting at a way picked by an LFSR. A /32
displaces a settled /32. A /128 displaces a settled /128, or a settled /32 whose line partner is
empty. The victim's key is taken from its words, its own candidate lines (except the way it leaves)
are read in the next write slot, and the search goes on with the victim as the route to place. Only
settled routes (permanent and not removed) move, so a route that still owes a rewrite stays where the
rewrite queue recorded it, and the route that a modify replaces is reserved as well. Places already
on the path are reserved, so no route is moved twice.

Once a free place is found, the path is written back from its end: the last victim is copied to the
free place, each earlier victim over the place of the victim it displaced, and the new route last.
Every route is therefore written to its new place before the write that clears its old one, and a
lookup, which reads all four ways in one cycle, finds it in one or the other. The path holds at most
``RELOCATIONS`` (8) moves. An insert without relocation takes two write slots, and one with k moves
takes 2k + 2, so a request ends within about (2 x 8 + 3) x 16 cycles.

Rewrites and generation wrap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Generations are 18 bits and wrap, so an entry must not keep its add or remove generation for long. A
settle rewrite sets the permanent bit of an added route, and a clear rewrite empties a removed route's
word (both words for a /128). Each is made once its generation is published and the grace period of
that publication has passed, so no lookup that read an older descriptor can still reach the table.
The rewrite reads the line and writes only when the word still holds the route that it was queued
for (kind, VRF, and the permanent bit clear with the same add generation, or the removed bit set with
the same remove generation), so a cleared and reused slot is never touched. A word read uncorrectable
is neither rewritten nor moved. It punts every lookup that reads it until a reset.

``kl_host_rewrite`` holds up to ``REWRITES`` (32) rewrites in a ring of flops. Its own memory of 1,024
generations, written by every generation event from ``i_flip_valid``, ``i_flip_vrf`` and
``i_flip_generation``, says which generations are published. The head of the ring is examined in
three cycles: when its generation has been published it is stamped with the number of steps counted
so far, and when the grace period of that count has passed it is offered to the updater. Any other
head goes back to the tail, so rewrites of different VRFs never wait behind each other. Grace periods
are tracked by step count: each step records its number against the epoch current at the step
(``i_epoch``), and a drain report of an epoch (``i_drain_valid``, ``i_drain_epoch``) marks every step
up to that epoch's last one as past its grace period. A release, the only event that makes
generation 0 current, is not counted, because it is no epoch flip. Counted, it would stamp the
rewrites examined after it with a number that only the next epoch flip can drain, and that flip may
wait for one of those rewrites. An epoch can close without a flip, or on a descriptor flip that
steps no generation, so every epoch starts with the step count seen before it, and the mark only
moves forward. Offered rewrites go ahead of requests.

A freed slot therefore becomes free only after the grace period of the removal that freed it. A
relocation frees no slot: the place that a moved route leaves is taken by the next route of the path
in a later write slot, and the one copy of the route that a lookup can find carries the same
generations, so no lookup sees it vanish.

A pass of the ring takes at most about 11,400 cycles: 32
examinations, after each of which a request of at most 320 cycles may start, and 32 rewrites of two
write slots each. A rewrite is stamped in the first pass after its flip, its grace period ends within
about 200 cycles of the stamp, and it is offered in the next pass. The bound is derived, not
measured. Generations never wrap in the table, because ``kl_host_generation`` returns a VRF to
generation 0 only after every rewrite of that VRF is made (see Generations). The unit's
``GENERATION_BITS`` parameter narrows every compare for tests. The unit testbench runs 4-bit
generations through 20 wraps with its own generation counter, and the top-level testbench builds
``kl_lpm`` with 4-bit generations.

.. list-table:: Ports besides the request port
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_slot``, ``i_init_active``, ``i_init_index``
     - Slot counter and initialization pass, as for the other units. The ways and the generation
       memory are written with zeros during the pass.
   * - ``i_token``, ``i_last_token``, ``o_last_token``
     - Tokens entering and leaving walk stage 8, and the token leaving it with the host hit applied
   * - ``i_flip_valid``, ``i_flip_vrf``, ``i_flip_generation``
     - Every generation event of ``kl_host_generation``, with the generation it makes current
   * - ``i_epoch``, ``i_drain_valid``, ``i_drain_epoch``
     - The epoch tracker's current epoch and drain reports
   * - ``i_owed_vrf``, ``o_owed``
     - One VRF per entry of ``kl_host_generation`` (``QUERIES``, 4), and for each a bit that is set
       while a rewrite of that VRF is queued or being made. The bit is registered, so it answers the
       query of the previous cycle.
   * - ``o_idle``
     - No request in progress and no rewrite owed. The testbenches read it, ``kl_lpm`` does not.
   * - ``o_ecc``
     - Events of the four ways (memory numbers 47 to 50) and of the generation memory (51)

Generations
~~~~~~~~~~~

The descriptors' generation field is not used in build B. ``kl_host_generation`` keeps the
generation of the few VRFs whose host routes still owe a publication or a rewrite, in ``ENTRIES`` (4)
entries of flops. Every other VRF is at generation 0, where every one of its routes is permanent. A
lookup reads its VRF's entry in the cycle in which the root stage reads its descriptor and bank
select (edge n + 1), and the value travels beside the token in a line of 34 registers to replace the
token's generation as it enters walk stage 8. Steps are made only in the descriptor slot, in which
no lookup reads, so a lookup sees a step exactly when it sees the bank flip made in the same slot.

.. list-table:: Entry states
   :header-rows: 1

   * - State
     - Meaning
   * - Free
     - Holds nothing.
   * - Armed
     - Holds a VRF, its generation (from 0) and an open bit. The first host-route request of a VRF
       arms a free entry at generation 0. A request is sent to the table with the generation plus
       one.
   * - Cooling
     - Released, and free after 64 cycles, once every lookup that carried the old generation has
       passed the compare (38 edges after its descriptor read). A request of the VRF waits.

An armed entry steps in three ways.

- A request outside a transaction that ends with ``OK`` steps its VRF in the next descriptor slot
  without a descriptor flip (``o_step``), and only then reports its completion. A step is an
  epoch flip for the epoch tracker and the dispatcher's barrier, so its grace period is tracked like
  any other.
- The first request inside a transaction sets the open bit, and the flip of that VRF from the
  write-slot scheduler, which can only be the commit's, steps it in the same edge as the bank select.
  Later requests of the transaction use the same generation plus one.
- Other descriptor flips of the VRF leave it alone, because a change outside a transaction has
  already published itself.

An armed entry without the open bit is released while no request holds an entry and the table owes
its VRF no rewrite (``o_owed``), so every route of the VRF is permanent or cleared. Rewrites owed to
other VRFs do not delay the release. A staged rewrite of another VRF waits for that VRF's commit, and
the dispatcher can hold the commit behind a request that waits for this release. The one-cycle delay
of ``o_owed`` is harmless, because a rewrite of a VRF is queued only during a request of that VRF,
which completes at least two cycles after its last push. The release writes generation 0 for the
VRF into the rewrite queue's generation memory. A request outside a transaction whose VRF has reached
2^(``GENERATION_BITS`` - 1) - 1 waits for that release and a fresh entry, so no compare ever spans
half the range. A request inside a transaction that would arm a fourth open entry fails with
``BUSY``, so one entry is always left for changes outside transactions, which release on their own.
Every request waits while its VRF has no entry and none is free.

A staged request queues up to two rewrites (a relocating modify queues a settle and a clear), and
they stay in the rewrite queue until the commit publishes their generation. Each entry counts the
requests of its open transaction, and the commit's flip clears the count. A request inside a
transaction fails with ``BUSY`` when the counts of all entries add up to ``STAGED_CHANGES``, that is
(``REWRITES`` - 2) / 2 = 15. Staged rewrites therefore never fill more than 30 places, and the two
places that a request needs are left once the published rewrites have been made. Those are made
without any further command, so the dispatcher's head never waits for room that only a commit queued
behind it could free. Every staged request counts, including one that queues no rewrite, so that a
driver can keep to the limit.

Dispatching host routes
~~~~~~~~~~~~~~~~~~~~~~~

In build B (``BUILD_B`` = 1) an IPv4 /32 or IPv6 /128 route command whose VRF family is enabled is
a host route. It is ordered like any other route change: when its first lock is held or a waiting
entry is ahead of it, it is placed in the waiting set, marked as a host route, and later commands
keep issuing. Once it is first in the order of its node, from the head or as the waiting candidate,
it moves into the dispatcher's host register, which sends it to ``kl_host_generation`` instead of a
change context and waits for its status. The register holds one route, so host routes are carried
out one at a time, and a waiting host route that finds it taken is marked blocked. A host route
takes no lock. Instead, while the register holds a route, the head is not decided, no command is
taken from the FIFO and every waiting entry with a later sequence number is marked blocked, so no
later change of its node or fence of its VRF can start. Earlier waiting entries keep issuing. When
the register empties, every blocked bit is cleared.

``OK``, ``EXISTS``, ``BUSY`` and a modify's ``CAPACITY`` are completed at once, in the head's place
of the completion queue, which the head cannot use while it waits. An add that ends with
``CAPACITY`` and a modify or delete that ends with ``NOT_FOUND`` stay in the register as ordinary
route changes and are issued from it to the next idle context (after any waiting entry issued in
the same cycle), and their context is marked as holding a host route. Their first lock is free,
because nothing of their node was ahead of them and nothing later has been examined since. A
17-bit count of host routes held by the trie is raised by such an add that completes with ``OK``
and lowered by such a delete that completes with ``OK``. While it is not zero every host-route add
is sent as a probe, so a route that the trie holds is never placed in the table as well. With
``BUILD_B`` = 0 no command takes this path.

Memories and the RAM wrapper
----------------------------

Every RAM is a ``kl_ram``: one port, per-word write enables and poison, a registered read after the
bank multiplexer, and SECDED per word. An array of up to 4,096 bits is a flop array. A larger one is
built from one of the platform's SRAM macros, the one with the smallest footprint including its
placement halo. Each word takes its own columns of macros (the codeword padded to a whole number of
macro widths), and the lines are split into banks of the macro's row count. The address picks a
bank and a row, a bank's columns are enabled for a read or for a write of their word, and the bank
number is registered beside the macro read so that it drives the bank multiplexer in the next
cycle.

SECDED code
~~~~~~~~~~~

For K data bits, r is the smallest integer with 2^r >= K + r + 1, and the check width is C = r + 1. A
codeword is ``{check[C-1:0], data[K-1:0]}``. Hamming positions run from 1 to K + r. Check bit j
(j < r) sits at position 2^j, and the data bits d0, d1, ... fill the other positions in order (3, 5,
6, 7, 9, ...). Check bit j is the XOR of the data bits whose position has bit j set. Check bit C-1 is
the XOR of all data bits and check bits 0 to r-1. A poisoned word is written with check bits 0 and 1
inverted, so it always decodes as uncorrectable.

Simulation array
~~~~~~~~~~~~~~~~

Simulation builds the same banks, columns, enables and bank multiplexer as synthesis. Only the
macro itself differs: without ``SYNTHESIS`` defined, each macro column is a behavioural model in
``kl_ram`` that returns the addressed row after the sampling edge of a read and an undefined value
after a write or an idle cycle. The models keep their rows in one array for the whole RAM, so a
``kl_ram`` of DEPTH lines, WORDS words and WORD_W data bits per word holds its contents in
``mem_r[DEPTH]``, a module-scope array of ``WORDS * (WORD_W + C)`` bits per line, whether it is a
flop array or built from macros. Word w occupies bits ``w * (WORD_W + C)`` upwards. Line l is row
``l % R`` of bank ``l / R`` for a macro of R rows, and the pad bits above a codeword are not stored
there. Testbenches load tables and inject errors through ``mem_r`` by hierarchical reference. A
flop array reads its line in the cycle after the address edge, so a change to ``mem_r`` in that
cycle reaches the read in flight. The instances are the following.

.. list-table::
   :header-rows: 1

   * - Memory
     - Instance under ``kl_lpm``
     - Lines
     - Words x bits
   * - Descriptors
     - ``u_root_stage.u_descriptor_ram``
     - 4,096
     - 1 x 64
   * - Bank select
     - ``u_root_stage.bank_select_r`` (flops)
     - 1,024
     - 1
   * - Root fence lines
     - ``u_root_stage.u_root_fence_ram``
     - ``ROOT_FENCE_LINES``
     - 4 x 320
   * - Root run lines
     - ``u_root_stage.u_root_run_ram``
     - ``ROOT_RUN_LINES``
     - 4 x 320
   * - Direct root i
     - ``u_root_stage.g_direct[i].u_direct_ram``
     - 65,536
     - 1 x 48
   * - Walk stage k fence lines
     - ``g_walk[k-1].u_walk_stage.u_fence_ram``
     - ``STAGE_FENCE_LINES[k-1]``
     - 4 x 128
   * - Walk stage k run lines
     - ``g_walk[k-1].u_walk_stage.u_run_ram``
     - ``STAGE_RUN_LINES[k-1]``
     - 4 x 128
   * - Walk stage k leaf lines
     - ``g_walk[k-1].u_walk_stage.u_leaf_ram``
     - ``STAGE_LEAF_LINES[k-1]``
     - 4 x 84
   * - ECMP members
     - ``u_result_stage.u_ecmp_member_ram``
     - 4,096
     - 64 x 16
   * - ECMP boundaries
     - ``u_result_stage.u_ecmp_boundary_ram``
     - 4,096
     - 8 x 64
   * - Next hops
     - ``u_result_stage.u_next_hop_ram``
     - 65,536
     - 1 x 4
   * - Command FIFO
     - ``u_csr.u_command_ram``
     - 64
     - 8 x 32
   * - Host-route way w (build B)
     - ``g_host.u_host_table.g_way[w].u_way_ram``
     - 8,192
     - 2 x 99
   * - Published generations (build B)
     - ``g_host.u_host_table.u_rewrite.u_generation_ram``
     - 1,024
     - 1 x 18
   * - Pool m free masks (m = 0 to 7 stages, 16 root)
     - ``u_node_alloc.g_pool[m].u_mask_ram``
     - pool lines / 16, rounded up
     - 1 x 64
   * - Pool m summary
     - ``u_node_alloc.g_pool[m].u_summary_ram``
     - pool lines / 1,024, rounded up
     - 6 x 64

The full-size defaults of ``kl_lpm`` hold the capacity shape of the verification plan with the pool
margins and reserves, and also the random and blocks placements there, apart from the compact roots
of the random placement (``make capacity``). They differ from the earlier sizes in three places.
Stages 5 and 6 grow to 12,288 run lines because their IPv6 nodes, with margin, reserve and deferred
units, need 9,168 and 8,202 lines. Stage 3 has a leaf line for a quarter of its run lines instead of
an eighth, because IPv6 /33 to /39 routes over /48 children need 4,762 leaf-backed lines beside the
reserve of 256. ``RECORD_COUNT`` grows to 655,360 because the random placement needs 543,289 record
numbers. Stage 1 keeps 98,304 run lines, which hold the random placement's 95,954 lines with its
margins.

.. list-table:: Full-size defaults
   :header-rows: 1

   * - Parameter
     - Value
   * - ``STAGE_RUN_LINES``
     - 98,304, 32,768, 32,768, 32,768, 12,288, 12,288, 8,192, 8,192
   * - ``STAGE_LEAF_LINES``
     - 12,288, 4,096, 8,192, 4,096, 1,536, 1,536, 1,024, 1,024 (an eighth of the run lines, a
       quarter in stage 3)
   * - ``STAGE_FENCE_LINES``
     - 24,576, 8,192, 4,096, 4,096, 1,024, 1,024, 1,024, 1,024
   * - ``ROOT_RUN_LINES``, ``ROOT_FENCE_LINES``
     - 16,384, 2,048
   * - ``RECORD_COUNT``
     - 655,360

Write-slot ports
----------------

Every memory of the lookup side has a write-slot port, driven by the write-slot scheduler. An access
on it must be presented in the memory's write-slot cycle and is sampled at the edge that ends that
cycle. A read's data, corrected, with per-word uncorrectable and corrected flags, is returned in the
cycle after the next edge, together with a valid strobe.

.. list-table::
   :header-rows: 1

   * - Signal (prefix ``i_<memory>_slot_`` or ``o_<memory>_slot_``)
     - Width
     - Meaning
   * - ``valid``
     - 1
     - Access this write slot. Allowed only in the memory's write-slot cycle.
   * - ``write``
     - 1
     - Write when set, read otherwise.
   * - ``addr``
     - line address
     - Line.
   * - ``wdata``
     - line
     - Data.
   * - ``wmask``
     - words
     - Per-word write enable.
   * - ``poison``
     - words
     - Per-word poison.
   * - ``rvalid`` (out)
     - 1
     - Read data valid.
   * - ``rdata`` (out)
     - line
     - Corrected read data.
   * - ``rerror`` (out)
     - words
     - Per-word uncorrectable flag.
   * - ``rcorrected`` (out)
     - words
     - Per-word flag of a single-bit error corrected in this read.

Write-slot scheduler
--------------------

The scheduler keeps a queue of four requests for every memory and issues the head of each queue in
that memory's write slot. Request ports are ranked: node writes, ancestor-copy reads, the drain,
ECMP and next-hop traffic, and the scrubber, which enters only an empty queue. Memories whose slots
differ share a payload RAM (a lane), so one read of the lane's RAM per slot is enough. A leaf memory
has the write slot of its stage's run memory, so leaf memories 1 to 4 and 5 to 8 share the lanes of
fence memories 1 to 4 and 5 to 8. The root fence lines are as wide as the root run lines and share
the wide lane of the descriptors, root run lines, ECMP groups and next hops. In a request (``slot_request_t``) for a leaf memory, leaf word w is in
data bits 84w + 83 down to 84w, and its write enable and poison are bit w of the mask and poison
fields. A request
issues at the earliest four cycles after it is accepted, and a read returns three cycles after its
slot cycle. All reads of one slot cycle return together, so a port gets at most one read per slot
cycle and the lane that goes first rotates every frame. A read response (``slot_response_t``)
carries the tag, the data and the per-word ``rerror`` and ``rcorrected`` flags of the memory. A
scrubber write-back is dropped unless the scrubber's last read of that memory was the same line and
nothing else wrote the line since. Every other port must hold a refused request, while the
scrubber's request is an offer that it withdraws when it is refused. A scrubber write-back is
offered only in the last cycle from which it goes out in its slot. It takes no cycle of the lane's
payload RAM, because its data stays on the scrubber's port until the write leaves its queue three
cycles later and is taken from there.

A lane takes at most one write per cycle. The accepted payload waits in the lane's stage register
and is written to the payload RAM in the next cycle without a payload read, so the port arbitration
and the SECDED encoder are in different cycles. The payload of a write at the head of its queue is
read three cycles before its slot, and the lane refuses writes in that cycle. A write accepted in
the cycle before its own payload read is still in the stage. It is then written to the RAM in place
of the read and taken from the stage two cycles later, so the lane also refuses writes in the cycle
after that read. The lane's slot hits are registered from the slot counter one cycle ahead, so the
slot input reaches no payload or issue path.

Every write except a scrubber write-back carries the group of the next flip. A write-back leaves the
line's value unchanged, so no flip waits for it. A flip leaves in the descriptor slot once every write
of its group has issued, so a flip never overtakes a write accepted before it, writes accepted at the
same edge count as earlier, and flips can follow each other every 16 cycles. The flip pulse drives
both the root stage's bank select and the epoch tracker.

Scrubber
--------

``kl_scrubber`` reads every line of every memory that has a write-slot port and writes back the
words that the read corrected. It keeps one cursor for each of the eight write-slot cycles of the
frame, and each cursor walks the memories of its cycle in turn, in ``slot_memory_e`` order, one
line per frame. The cursor of the memories whose slot is cycle s offers its request in cycle s - 4,
the last cycle from which a request still goes out in that slot, and withdraws it if the scheduler
refuses it. The read data returns in cycle s + 3.

The write mask of a write-back holds the words whose ``rcorrected`` flag was set and whose
``rerror`` flag was clear, so a word that read uncorrectable keeps its stored check bits and goes on
reading uncorrectable. A line without corrected words is not written. A line with corrected words is
held in the scrubber's single write-back buffer and offered as a write in the cursor's next frame,
with the corrected data of the read, no poison, and the tag of the cursor. The buffer keeps that data
for the three cycles after the write-back is accepted and takes no new line meanwhile, because the
scheduler reads the data from the scrubber's port in the cycle before the slot. The scheduler drops the
write-back if anything wrote the line since the read, which leaves the line's newer content in
place. When the buffer is taken by another cursor, the line is read again in the next frame. The
cursor moves to the next line once the write-back has been taken or when no write-back was needed.

A cursor that has finished its memories waits until every cursor has finished, and then all
cursors start again at line 0, so one pass reads every line once. The scrubber offers nothing while
``CONTROL`` bit 0 is clear or before the initialization pass has ended. Clearing the bit stops the
offers from the next cycle, leaves the cursors and the write-back buffer as they are, and the pass
goes on where it stopped when the bit is set again. A reset puts every cursor back at line 0.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_slot``
     - in
     - Slot counter.
   * - ``i_init_done``
     - in
     - The initialization pass has ended.
   * - ``i_enable``
     - in
     - ``CONTROL`` bit 0.
   * - ``o_req_valid``, ``i_req_ready``, ``o_req``
     - out, in, out
     - Scheduler port ``SLOT_PORT_SCRUB``. The request is offered for one cycle.
   * - ``i_rsp_valid``, ``i_rsp``
     - in
     - Read responses of that port.

Memories are grouped by write-slot cycle as follows, with their line counts at the full size.

.. list-table::
   :header-rows: 1

   * - Slot cycle
     - Memories
     - Lines
   * - 0
     - Descriptors, walk run and leaf lines of stages 3 and 7
     - 50,176
   * - 2
     - Root fence lines, direct roots, walk fence lines of stages 4 and 8
     - 269,312
   * - 4
     - Root run lines, walk run and leaf lines of stages 4 and 8
     - 62,464
   * - 6
     - Walk fence lines of stages 1 and 5, ECMP groups
     - 29,696
   * - 8
     - Walk run and leaf lines of stages 1 and 5, next hops
     - 185,344
   * - 10
     - Walk fence lines of stages 2 and 6
     - 9,216
   * - 12
     - Walk run and leaf lines of stages 2 and 6
     - 46,080
   * - 14
     - Walk fence lines of stages 3 and 7
     - 5,120

A pass therefore lasts as long as slot cycle 2 needs for its lines. With no changes it takes
269,312 frames, 4,308,992 cycles or 11.97 ms at 360 MHz. Every slot of cycle 2 that the update side
uses, and every write-back in that cycle, adds one frame. At 250,000 changes per second there are 90
frames per change, so a change that uses u slots of cycle 2 stretches the pass to
269,312 x 90 / (90 - u) frames. With u = 2 (a root fence line and a drain write per change, which
is an allowance and not a measurement) the pass takes 275,433 frames, 4,406,928 cycles or 12.24 ms.
At the testbench's sizes the slowest cycle is again cycle 2, with 262,912 lines.

Update traffic loses no slot to the scrubber. A request of another port that can still go out in
slot s must be accepted by cycle s - 4. If it was accepted earlier, the queue is not empty and the
scrubber's offer is refused. If it arrives in cycle s - 4, it outranks the scrubber's offer. A
request accepted later cannot go out before slot s + 16, whether or not the scrubber used slot s.
A scrubber write-back uses neither the lane's payload RAM nor a flip group, so it never makes the
lane refuse a write of another port and never holds back a flip. Lookups are not affected, because
the scrubber uses write slots only.

ECC events
----------

Every unit reports the reads of its RAMs as ``ecc_event_t`` values: a corrected flag, an
uncorrectable flag, the memory number, the line, and ``lookup``, which is set for a read by a lookup
and clear for every other reader. A unit drives one event for each RAM, or for a group of RAMs of
which at most one is read in a cycle, and sets the flags only in the cycle in which the read data is
decoded. For a lookup the flags cover the words that the interface specification lists under ECC
counters: the root and walk stages mask the run line's flags with the node's words, walk stage k
reports the leaf word only for a selected child with leaf, and the result stage reports the member
word at the chosen member's edge, and nothing of the member RAM when a boundary word is
uncorrectable. For a read through a write-slot port, or by the update side, the flags cover every
word returned. A lookup read and a slot read of one RAM never share a cycle, because a lookup never
reads in the write slot.

``kl_csr`` registers every event at the edge that ends its cycle (edge d + 2 for a lookup read sampled
at edge d, and edge n + 39 for the host-route ways), sums the flags of all sources and of the lookup events alone in the next cycle, and adds
the sums to the four counters at the edge after that. ``ECC_LAST`` and ``ECC_LOOKUP_LAST`` take the
uncorrectable event of the lowest source index among those registered at one edge. ``kl_lpm``
connects the sources that lookups read in ascending memory number (root stage, the fence and run
lines of walk stages 1 to 8, result stage, the leaf lines of walk stages 1 to 8, and the host-route
ways after every other source), so that ``ECC_LOOKUP_LAST`` keeps the lowest memory number, and
an assertion in ``kl_csr`` checks that order.

Initialization
--------------

After reset the front end runs an index from 0 to the deepest RAM's line count minus one, one step
per cycle, on ``o_init_active`` and ``o_init_index``. Every unit writes the empty value of each of its
RAMs at that index while it is below the RAM's depth. The empty values are zero, except that a
descriptor is written with miss action drop and a next hop with action drop.

Update path
-----------

Commands leave the command FIFO through ``kl_cmd_dispatch``, which decodes and checks them, orders
them per node, and hands each to the unit that carries it out. Route changes go to one of eight change
contexts in ``kl_change_engine``. VRF configuration and transaction begin and commit go to
``kl_root_publisher``. Next-hop and ECMP writes go to ``kl_result_writer``. Every unit reports back
to the dispatcher, which posts the completion. Types shared by these units are in ``kl_update_pkg``.

Dispatch and ordering
~~~~~~~~~~~~~~~~~~~~~

The dispatcher takes commands in FIFO order. One command at a time sits in its head register. The
field checks of the command table are made as the command enters the head, and the decision is made
in the next cycle from the head and the dispatcher's own state. A command leaves the head when it is
issued to a change context, when it is placed in the waiting set, when its completion is posted, when
a host route of build B moves into the host register, or, for a command that runs alone, when its
unit reports done. The next command can enter at the same edge, so a route change leaves the head in
two cycles.

Route changes are ordered per node. Changes that lock the same node are carried out and completed in
command order, and changes of different nodes run in parallel in up to eight contexts and complete in
any order. A change whose first lock is held never stops the dispatcher. It is placed in the waiting
set and later commands keep issuing. Every command posts one completion, in the order its work ends.

Node names
^^^^^^^^^^

A node is one cluster of the walk, or the root level of a VRF. Its name (``node_name_t``, 135 bits)
is the VRF, the family, the level and the address bits above the cluster's stride, with the lower
address bits zero. Level k (1 to 14 for IPv6, 1 and 2 for IPv4) holds the prefixes of lengths 8k + 9
to 8k + 16, so the name of a level-k cluster keeps the first 8k + 8 address bits. Level 0 is the root
level of a VRF (lengths 0 to 16). Its name has the family and every address bit zero, so root-level
changes of both families of a VRF share one name.

.. list-table:: ``node_name_t``
   :header-rows: 1

   * - Bits
     - Field
   * - 134:125
     - VRF
   * - 124
     - Family (zero at level 0)
   * - 123:120
     - Level
   * - 119:0
     - Address bits 127:8, of which the first 8 × level + 8 are kept and the rest are zero (all
       zero at level 0)

The dispatcher forms the first lock of a route change from its length L and address.

.. list-table:: First lock of a route change
   :header-rows: 1

   * - Change
     - First lock
   * - L of 16 or less
     - Level 0 of the VRF
   * - L above 16 with L = 8t + 16 and t below the family's last level (IPv4 /24, IPv6 /24, /32 up
       to /120)
     - The child's name, level t + 1 with the first L address bits, whether or not the child exists
   * - Any other L above 16
     - The target cluster, level t = (L - 9) / 8 with the first 8t + 8 address bits

The full-length prefix of a cluster at an address with a child is stored as the header leaf of that
child, and the child's name is known at dispatch whether or not the child exists, so such a change
locks below its own target first. The first lock is always the deepest node on the change's path.
All the locks a change ever holds are on that one path, so the dispatcher keeps only the change's
path (VRF, family and address bits 127:8) for its context and a lock is named by its level.

Issue
^^^^^

A route change at the head is issued at once when it is first in the order of every node whose
record or header it changes (no context holds a place in that order and no entry of the waiting set
is ahead of it, see below), no reservation is due for a retry, and a context is idle. A change takes
a place in the order of its target cluster, and a change to a cluster's full-length prefix over a
child also in the order of that child. The lowest idle context is chosen and the places are entered
for it in the same edge. The change then reserves (see Reservation checks) and asks for its first
lock only once its reservation is granted. Meanwhile it holds no lock, and another change may take
its node's lock as an ancestor lock. A context is idle when the dispatcher holds no command for it
and its ``i_context_busy`` bit is low. A change whose only obstacle is the lack of an idle context
waits at the head, because every later change would need a context too. A change that is not first
in the order of one of its nodes is placed in the waiting set, where it reserves nothing. Within one
cycle the dispatcher issues at most one change, and a ready entry of the waiting set goes before the
head, and a due entry of the aside set goes before both (see Deletes set aside), which also limits
the changes issued while deletes wait aside. A change of a VRF with an open transaction is issued
with its staged flag set. The dispatcher
keeps the path, first level, tag and opcode of each context, and when the engine reports the context
done it posts the completion with the engine's status and clears the context's locks.

Waiting set
^^^^^^^^^^^

The waiting set holds 16 entries (``WAIT_ENTRIES``), two for each context. It needs at least one per
context, so that a change queued behind every busy node can sit aside while the others run, and the
second eight let a fence and the changes of its VRF behind it wait without stopping the other VRFs.
An entry costs about 200 flip-flops, so 16 entries are 3,200.

.. list-table:: Waiting entry
   :header-rows: 1

   * - Field
     - Content
   * - ``valid``, ``running``
     - Entry in use, and for a fence, sent to the publisher
   * - ``command``
     - The decoded command (tag, opcode, VRF, family, length, address, result)
   * - ``sequence``
     - 7-bit sequence number given to the command as it entered the head
   * - ``level``
     - Level of the first lock (its name follows from the command's address)
   * - ``behind``
     - One bit per entry: the entries it must follow
   * - ``blocked``
     - Its first lock was found held at its last examination

A command's ``behind`` bits are set when it enters the waiting set and cleared as those entries leave.
A route change is behind every entry with the same first lock and every fence of its VRF. A fence is
behind every entry of its VRF. Entries with no ``behind`` bit set are examined one a cycle, oldest
sequence number first among those not blocked. A change is issued when its first lock is free and a
context is idle, and otherwise it is marked blocked. A fence is sent to the publisher when no context
runs a command of its VRF. Every release of a lock clears every ``blocked`` bit, so the next
examinations find the freed node in command order. Sequence numbers are compared modulo 128, which is
safe because at most 25 commands (eight contexts, 16 entries and the head) hold one. The host
register of build B adds none, because its route leaves the head or the waiting set, and neither
takes a command while the register is full.

A head command with a ``behind`` bit set, or a route change whose first lock is held or asked for,
goes to the waiting set. Issue stops only when the waiting set is full and the head must go aside,
while a command that runs alone waits, and, for commands later than it, while a host route of build
B is in the host register (see Dispatching host routes).

Fences
^^^^^^

Transaction begin and commit are fences of their VRF. A fence always takes an entry of the waiting
set, and keeps it from the head until its completion. It is sent to the publisher once every earlier
command of its VRF has completed, which for a change inside a transaction is once it is staged. A
delete of the VRF in the aside set has not completed. Every
later command of the VRF is behind the fence, so it waits aside until the begin completes or the
commit has flipped. Commands of other VRFs keep issuing, and so do fences of other VRFs. A fence goes
to the publisher through one request register, and a fence that finds the register taken is examined
again later without being marked blocked. The publisher's done pulse names the VRF
(``i_control_vrf``), which identifies the running entry, because a VRF has at most one fence at the
publisher. Each fence at the publisher keeps one place in the completion queue for its done pulse.
Commits of different VRFs can therefore reach the publisher back to back and flip in consecutive
write slots. A begin while the VRF's transaction is open,
and a commit while it is not, complete with ``TXN_ORDER`` when they would be sent, and are never sent
to the publisher. The dispatcher keeps the open-transaction bit of every VRF (1,024 bits), cleared by
reset, set by a successful begin and cleared by a successful commit.

Commands that run alone
^^^^^^^^^^^^^^^^^^^^^^^

VRF configuration and next-hop and ECMP writes are barriers and run alone. Such a command waits at
the head until the waiting set is empty, no context holds a command, every ``i_context_busy`` bit is
low and ``i_publisher_idle`` is high, and no later command is decided before its completion is
posted. A configuration's completion carries the publisher's status. The dispatcher keeps the enable
bit of every VRF and family (2,048 bits), cleared by reset. A configuration that completes with
``OK`` sets the enable bit of its VRF and family to the command's enable bit, and a command that
fails leaves it unchanged.

Deletes set aside
^^^^^^^^^^^^^^^^^

A delete whose node units are not there gives up its context and waits in the aside set
(``kl_cmd_aside``, 16 entries, ``ASIDE_ENTRIES``) while later commands run. Its context ends the
change with the internal status ``RETRY`` when the allocator answers a level's exact ask with
``CAPACITY`` or the publisher answers its root edit with ``RETRY``. Before that report the context
aborts the parked level, frees every unit it built, which nothing can reach, and gives back its
budget. The dispatcher posts no completion for it. The change goes into a free aside entry, and its
lock moves from the context's row of the lock table to the entry's own row (rows 8 to 23) in the
same edge, so later changes of its node stay behind it. With locks per /16 the row holds the
change's only lock. A change of its VRF also counts as running for the fences, and a command that
runs alone waits for the aside set to empty, as for a context. An entry holds no unit, no budget
and no shared resource, so no change in a context waits for it.

.. list-table:: Aside entry
   :header-rows: 1

   * - Field
     - Content
   * - ``valid``
     - Entry in use
   * - ``due``
     - The change is to be issued again
   * - ``change``
     - The change as issued (tag, opcode, VRF, family, staged flag, length, address, result) and
       the spill flag of build B

A wake sets every entry's ``due`` bit. It is a drain report of the epoch tracker or a context
reporting done with any status but ``RETRY``. A context remembers whether a wake came while it
held its change, and that bit becomes the new entry's ``due`` bit, so a wake between the refusal
and the report is not lost. A change set aside is not a wake, although it frees what it built,
because two refused deletes would otherwise wake each other without end. A due entry is issued to
the lowest idle context before the waiting set and the head, its lock moving back to the context's
row, and it walks and asks again from the start. Its staged flag is kept, because the commit of its
VRF cannot pass it. Aside entries take no sequence number and are not compared with the waiting
set, because their lock alone keeps them ahead of later changes of their node.

Every change in a context can be set aside, so a change is issued from the head, the waiting set
or the host register only while the held contexts and the aside entries together are fewer than 16.
Otherwise the change waits where it is, and a waiting entry is marked blocked. While the set holds
an entry and the allocator holds deferred units, the dispatcher asks the epoch tracker to close the
open epoch, so deferred units come back without a flip.

The set is quiet in a cycle when it holds no due entry, no context is busy or holds a change, the
issue register (the change handed to the engine and not yet taken) is empty, the host register
holds no route at the table, ``i_publisher_idle`` is high, the publisher has no overlay drain
pending or open, and the allocator reports no deferred unit in any memory. A route change that
could issue in such a cycle would make a context busy within a few cycles, so after 64 quiet cycles
(``ASIDE_QUIET``) only the changes in the set could still free units. The first time after a wake,
every entry is made due once more, which covers units that a change set aside freed. The next time,
the entry with the lowest index completes with ``CAPACITY``, its lock row is released and the
waiting set is examined again. A fatal status completes the entries with ``FATAL``, one a cycle once
no context holds a change, so they complete after every earlier change. The set posts only in a
cycle in which neither the waiting set nor the head posts, so the completion queue's room for three
pushes beside its kept entries still holds.

Every entry also has a two-bit age, which a tick of a free-running 20-bit counter raises. A context
keeps the age of its change while it runs, so retries do not make a change young. A change issued
from the head starts at age 0, and a change issued from the set keeps the entry's age. An entry of
age 3 (``ASIDE_AGE_LIMIT``) is never issued again and completes with ``CAPACITY`` without waiting
for a quiet set, the lowest such entry first. An entry therefore completes within 2 x 2^20 to
3 x 2^20 cycles of being first set aside, even while changes of other VRFs keep the set from being
quiet.

A waiting delete is tried again once per wake, and the wakes end once no change runs and every
grace period has ended. A transaction's staged deletes that need units that only its commit frees
end with ``CAPACITY``, and the commit then runs.

Lock table
^^^^^^^^^^

The lock table (``kl_node_locks``, inside the dispatcher) holds every lock that a context can hold.
Because the locks of a change lie on one path, one row per context is enough: the path, a held bit
per level (levels 0 to 14) and an asked level with its valid bit. The table therefore holds the 120
locks of eight contexts on the deepest IPv6 path (14 cluster levels, or level 0 for a root-level
change) in eight rows of 131 path bits, 15 held bits and 5 asked bits.

A name N of level l is held by a context when the context's held bit l is set, its VRF matches, and
for l above zero its family and first 8l + 8 address bits match. The compare forms the equality of
the VRF and family and of the first two address bytes and each later byte (15 groups), takes the
running AND of the groups up to the name's level, and selects the held bit of that level. Per row
this is 131 XNOR gates, an AND tree of four levels of 4-input gates, a 15-to-1 select and the
final AND, about twelve gate levels. The eight rows are ORed in two more levels. The table has three
such compare ports: the head's first lock against held and asked levels, the waiting candidate's
first lock against held levels, and a context's ancestor request against held levels, 3,144 XNOR
gates in all. The head's compare with the 16 waiting entries' names (2,160 XNOR gates) gives its
``behind`` bits. At about 60 ps a gate level at the slow corner each compare takes about 0.7 ns, so it
fits one cycle of 2,777.8 ps after its registered inputs. The choice of the oldest waiting candidate
(a tree of 7-bit compares over 16 entries) is registered one cycle ahead of its compare, so that a
grant in one cycle is seen by the next examination.

Lock key in the RTL
^^^^^^^^^^^^^^^^^^^

The change contexts do not yet ask for ancestor locks, so the RTL locks per /16. Its lock table
(``kl_node_locks``) holds one key per context from issue to the engine's done report, and one per
aside entry (24 rows), and the key
(``lock_key_t`` in ``kl_update_pkg``) is the VRF, the family and address bits 127:112 for a change
above /16, and the VRF alone for a change of length 16 or less, shared by both families. The
waiting set (``kl_cmd_waiting``) and the lock table compare whole keys, so the node name of the
first lock can later replace the key without changing either. Until then, changes of sibling
clusters under one /16, and changes of a cluster and of its ancestors, run one at a time in
command order, and the ``i_lock_*`` ports and ``o_change_level`` are not built.

Fences of different VRFs are at the publisher together, as the Fences section describes, because
the publisher's done pulse names the VRF.

Ancestor locks
^^^^^^^^^^^^^^

A context asks for one lock at a time, always of a level above every lock it holds, and only while
it holds no shared unit (builder, node port, allocator walk class or record mutex). It asks by level
on the ``i_lock_*`` port, and the dispatcher forms the name from the context's path. Requests of
different contexts are examined one a cycle, oldest sequence number first, together with the waiting
candidate. A request whose node is free is granted with a pulse on ``o_lock_grant`` and the held bit
is set. A request whose node is held stays asked and blocked until a lock is released. A context
releases all its locks at once, with ``i_lock_release``, and keeps running until its publication.

No wait cycle can form. A waiting entry and a change whose reservation waits hold no lock, only
their places in the order of their nodes, and a reservation waits only for deferred units, for units
that granted reservations give back, or for an owner that waits in the same way. A granted change
never waits for a reservation, so the units it holds come back without any lock wait. A context that
waits for a lock waits for a level above every lock it holds, or, for its first lock, holds none, so
along a chain of waits the level strictly falls, and level 0 and level 1 locks wait for no lock.
Shared units are asked for only with no lock request pending and are released without a lock wait,
and the publisher, the scheduler and the epoch tracker never wait for a lock. The publisher builds
a change's root from the root share that comes with its edit, so it never waits for units while a
context holds locks. Taking the first lock before the reservation deadlocks when the free units
cannot hold every context's budget at once: a change holding its first lock waits for units that a
granted change holds while that change waits for the lock (``nodes_lock_then_reserve`` in the
protocol models).

.. list-table:: Lock port between the dispatcher and the change engine
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``i_lock_valid``
     - ``CONTEXTS``
     - In
     - Context c asks for one lock. Held high until granted.
   * - ``i_lock_level``
     - ``CONTEXTS`` × ``LEVEL_W``
     - In
     - Level asked for, below the context's shallowest held level and 1 or more.
   * - ``o_lock_grant``
     - ``CONTEXTS``
     - Out
     - One-cycle pulse: the asked lock is held from the next edge. At most one bit a cycle.
   * - ``i_lock_release``
     - ``CONTEXTS``
     - In
     - One-cycle pulse: every lock of the context is freed at this edge.
   * - ``o_change_level``
     - ``LEVEL_W``
     - Out
     - With ``o_change``, the level of the first lock, already held.

A next-hop or ECMP write also waits for the drained flag. The flag is set by reset, cleared by
every flip, and set again when the epoch tracker reports the drain of the epoch that was current at
the last flip. The epoch is recorded at the flip, and the flag is set by the drain report that
carries that number. Reports of older epochs cannot carry it, because live epochs form one window of
at most four, and the flag never compares epoch numbers later. A flip in the same cycle as a
matching report clears the flag. The write is then handed to the result writer, and its completion
carries the writer's status. Flips from background work while the write waits also clear the flag,
so the wait ends only when the pipeline has been free of flips for one grace period.

Commands that fail at the dispatcher post their completion without reaching a unit.

.. list-table::
   :header-rows: 1

   * - Case
     - Status
     - Posted
   * - FIFO entry read with an uncorrectable error
     - ``ECC``
     - After every earlier command has completed
   * - Field check of the command table failed
     - ``BAD_COMMAND``
     - After every earlier command has completed
   * - Route change of a VRF and family that is not enabled
     - ``BAD_COMMAND``
     - At once
   * - Route change while ``i_fatal`` is high
     - ``FATAL``
     - After every earlier command has completed
   * - Begin with the transaction open, commit without one
     - ``TXN_ORDER``
     - When the fence would be sent to the publisher

The field checks cover the reserved bits of words 0 and 1 for every opcode, and for each opcode the
fields it uses. Opcode 0 and opcodes above 9 are unknown. A route change must have a length of at
most 32 (IPv4) or 128 (IPv6) and no address bit set below its prefix, and an add or modify with an
ECMP result must name a group below 4,096. In a used operand word every bit not assigned to a field
is reserved, so a next-hop write needs operand bits 31:18 clear and an action other than 3, a member
replacement operand bits 31:18 and operand high bits 31:16 clear, a weight write operand bits 31:21
clear, and a configuration operand bits 31:6 clear, a miss action of drop or punt, and a direct-root
number of 0 when the direct bit is clear. Words that an opcode does not use are not checked, so the
host can leave old values in the staging words. The ECC case keeps the tag and opcode as read,
which may be wrong.

A failed command waits for the earlier commands so that its completion keeps command order. A route
change of a disabled VRF can complete at once because no context or waiting entry can hold a
change of that VRF and family: the configuration that disabled it ran alone. ``i_fatal`` is checked
when a route change is decided at the head and again when its waiting entry is issued, so a change
issued before the fatal status rose completes with the engine's status. A change refused for
``i_fatal`` stays at the head, or in its waiting entry, until no context and no waiting entry holds
an older command. A free first lock is not enough, because an earlier change of the node releases
its locks before it is published. Commands other than route changes are not affected by ``i_fatal``.

Completions from the engine, the head and the publisher can arrive in the same cycle, so they enter
a queue of eight entries in front of ``o_cpl``. The publisher's and the writer's done pulses have no
ready, so the queue keeps one free entry for every fence at the publisher and for a command that runs
alone. ``o_done_ready`` is high while the free entries outnumber those kept. A completion from the head
or the waiting set is posted, a fence is sent or a command that runs alone is started only while
they outnumber them by two, because the engine, a fence's done pulse, the waiting set and the head
can each post in one cycle. A held completion port therefore stops the dispatcher without losing a
completion.

.. list-table::
   :header-rows: 1

   * - Port group
     - Transfer
   * - ``i_cmd_valid``, ``o_cmd_ready``, ``i_cmd``, ``i_cmd_ecc_error``
     - From ``kl_csr``, at an edge with valid and ready high
   * - ``o_cpl_valid``, ``i_cpl_ready``, ``o_cpl``
     - To ``kl_csr``, held stable until taken
   * - ``o_change_valid``, ``i_change_ready``, ``o_change_context``, ``o_change``,
       ``o_change_level``
     - To the change engine, held stable until taken; the context is idle while offered
   * - ``i_done_valid``, ``o_done_ready``, ``i_done_context``, ``i_done_status``
     - From the change engine, for a context that holds a key
   * - ``o_control_valid``, ``i_control_ready``, ``o_control``, then ``i_control_done`` with
       ``i_control_vrf`` and ``i_control_status``
     - To the publisher, done as a pulse in the cycle of the handshake or later, naming the VRF
       of the fence or configuration it ends
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``, then ``i_result_done`` with
       ``i_result_status``
     - To the result writer, done as a pulse in the cycle of the handshake or later
   * - ``i_flip``, ``i_epoch``, ``i_drain_valid``, ``i_drain_epoch``
     - From the scheduler's flip pulse and the epoch tracker's ``o_epoch`` and drain report
   * - ``i_lock_valid``, ``i_lock_level``, ``o_lock_grant``, ``i_lock_release``
     - From the change engine, one request per context held until granted (see the lock port)
   * - ``i_publisher_idle``, ``i_context_busy``, ``i_fatal``
     - Levels
   * - ``i_units_deferred``, ``i_publisher_draining``, ``o_aside_waiting``
     - Levels: the allocator holds a deferred unit, the publisher has an overlay drain pending or
       open, and the aside set holds a delete (which with ``i_units_deferred`` closes the epoch)

Result writer
~~~~~~~~~~~~~

``kl_result_writer`` carries out one next-hop or ECMP write at a time through scheduler port
``SLOT_PORT_RESULT``. A next-hop write is one write of the next-hop word with the command's action.
A member replacement reads the group line, replaces the member's next-hop word and writes all 72
words back in one write. A weight write stores its 16 boundaries in a staging line of 63 boundaries
(byte 15 of chunk 3 is dropped) and, with apply set, checks the staged boundaries, reads the group
line, replaces all boundaries and the last member, and writes the line back in one write. Words of
the line that read uncorrectable and are not replaced are written poisoned. The staging line is
shared by all groups, is cleared by reset, and keeps its values after an apply, a failed one
included.

The apply fails with ``BAD_COMMAND`` and writes nothing when a staged boundary b[i] with 0 < i < L is
below b[i - 1], where L is the apply command's last member. After its write the writer reads the
same line once more and reports done when that read returns. The scheduler serves each memory's
queue in order, so the write has been performed by then, and a lookup admitted after the
completion reads the new value.

Shadow records
~~~~~~~~~~~~~~

A record is 4 KB, 1,024 words of 32 bits, with word w in bits 32(w mod 4) + 31 down to 32(w mod 4)
of beat w / 4. Every record has the same layout.

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - 0
     - Node word (``node_word_t``): the walk node that holds this cluster.
   * - 1
     - Parent record (``record_word_t``). In a top record, the default route (``position_word_t``).
   * - 2 to 511
     - Position words (``position_word_t``). The prefix of relative length l (1 to 8) with value v
       (the first l bits of the key byte) is at word 2^l + v.
   * - 512 to 767
     - Child node words (``node_word_t``), one per key byte.
   * - 768 to 1,023
     - Child record words (``record_word_t``), one per key byte.

Record numbers 0 to 2,047 are the top records, one per ``{vrf, family}``, which hold the default route
and the prefixes of lengths 1 to 8 and point at the /8 sub-records.
A /8 sub-record holds lengths 9 to 16 and points at the stage-1 cluster records of its /16s. It is
never removed, so once linked it keeps its record number until reset, also after the last route
under its /8 is deleted. A stage-k cluster record holds the lengths of walk stage k and points at
the stage-(k + 1) records.
Record numbers 2,048 to 6,143 are the run-list records of the root publisher, two per ``{vrf,
family}``, holding the current compact root or overlay as run r (``root_entry_t``) in bits 79:0 of
beat r of record 2,048 + {vrf, family} for runs 0 to 255, and of beat r - 256 of record 4,096 +
{vrf, family} for runs 256 to 511. Record numbers from 6,144 up are allocated from the record list. A new record is opened
empty in the cache and is not read from host memory.

Record agent
~~~~~~~~~~~~

The record agent (``kl_record_agent``) keeps 32 records in a write-back cache. A slot's 256 beats
sit in the record cache RAM (memory 28), and every beat has a valid and a dirty bit, which give it
one of four states.

.. list-table:: Beat states
   :header-rows: 1

   * - Valid
     - Dirty
     - State
     - A read of the beat
   * - 0
     - 0
     - Not cached
     - fetches it from host memory
   * - 1
     - 0
     - Clean
     - returns the cached data
   * - 1
     - 1
     - Dirty
     - returns the cached data
   * - 0
     - 1
     - Empty
     - returns zero without a RAM read

A slot opened for a new record, or for a top record that has not been written since reset, starts
with every beat empty, so it needs no RAM cycles to clear.

The beat states are kept in the beat-state RAM (memory 53), one 32-bit word per slot and group of 16
beats (512 lines), and are used through a line cache of 16 lines in flops (``kl_record_slots``).
Client requests, fills, write-back reads and drops read and change the state of their beat in the
line cache in the cycle they act, exactly as they would in registers. A request whose line is not
held waits while the line is loaded. The line cache writes an unused line back to the RAM and reads
the wanted one, which takes about four cycles, one load at a time. Fills are served first, because
read data waiting for its line holds up the read data channel, then write-back reads, the execute
stage's beat and the group it prefetches. A line is never evicted while a request waits for it or
within three cycles of a client read of one of its beats, so the drop of a beat read uncorrectable
always finds its line. A flag in flops for every slot and group says whether the group holds a dirty
beat, and follows the line cache. Opening a slot marks its 16 lines stale, so they are next loaded
as not cached or as empty without a RAM read. After reset every line is stale.

A line loaded with an uncorrectable word is reported with memory number 53 and line {slot, group}.
When the group's dirty flag is clear, its beats are loaded as not cached and are read again from
host memory, as a clean beat with an uncorrectable data word is dropped. When the flag is set the
group may hold the only copy of a beat, so changes stop with the fatal record status, as they do
for an uncorrectable word in a dirty beat.

Client requests are served by one execute stage, which takes a client in round robin order and its
request against the slot state, and by the record cache RAM, which fills, write-back reads and the
execute stage share. A read span streams its cached beats at one beat per cycle. After a read beat
that is cached and not the last of its span, the execute stage takes the same client's next beat
in the next cycle, ahead of the round robin, and that beat has the record cache RAM ahead of fills
and write-back reads. The stream ends at the span's last beat or at a beat that is not cached or
whose line is not held, and the round robin goes on. A stream therefore keeps other clients, fills
and write-back reads waiting for at most 256 cycles. A line that a read span will need is loaded
while the span's earlier groups stream, because the execute stage asks for the line of the group it
prefetches. The cluster builder's read of a record's 192 position and child beats, which the
context has read once just before, therefore returns one beat per cycle after its first.

A slot is written back when fewer than four slots are free or clean, when an open waits for a slot,
or after 16 cycles without a client request. A slot that a client holds is not started. The
write-back scans the slot's 16 group flags and sends one AXI4 INCR burst for every run of
consecutive groups that hold a dirty beat, from the first beat of the run to its last (16 to 256
beats). A record is one aligned 4 KB page, so no burst crosses a 4 KB boundary or exceeds the 256
beats of an AXI4 INCR burst. Each beat's state is looked up when the write data channel needs the
beat. A dirty beat is read from the cache and written with the strobes of its correctable words, an
empty beat is written as zeros (in host memory and in the cache), and a clean or uncached beat is
sent with all strobes low. A beat sent without strobes reads nothing, so it does not wait for the
record cache RAM. A written beat becomes clean. A client may write a beat of the slot
while its write-back runs, and the beat is then written again by a later write-back.

A burst answered with SLVERR or DECERR is sent again. Its dirty beats became clean when they were
first sent, so a repeated burst writes every cached beat of its span, which is correct because a
cached beat is never older than host memory. The eighth failure of one burst stops changes with the
fatal host-memory status, and the slot is never reused. A record is not read from host memory while
its write-back is in flight.

Change contexts
~~~~~~~~~~~~~~~

A context is issued its change with its places in the order of its nodes. It first reserves the
budget of its change with its worst growth (see Reservation checks), waits holding nothing else
while the answer is ``WAIT``, ends with ``CAPACITY`` when the allocator refuses the growth, and
takes its first lock once the reservation is granted. It then walks the records from the top record
down, reading one child record word per level, to the record of the target cluster. The walk holds
no ancestor's lock, so what it reads of an ancestor is only a guess, used to find the records and to
start reading early. What it reads at and below the first lock is final, because the words that name
a node (its parent's child record word and child node word, and the full-length position word over
it) are written only by holders of that node's lock, and a node with a child is never removed.
Creating a /8 sub-record reads and writes the top record's child record word under one mutex shared
by all contexts. The target record's position word decides between ``EXISTS``, ``NOT_FOUND`` and the
change.

A new /8 sub-record is pending until its change is published or staged. Every other change whose
length is above 8 and whose {VRF, family, first key byte} names a pending sub-record waits after its
top-record read until the sub-record settles, and then reads the top record again. A change that
fails while its sub-record is pending unlinks it under the mutex by clearing the top record's child
record word, and frees its record number. The sub-record stays pending until no change of the /8 is
between its top-record read and that check, so no change enters an unlinked record. A failed add
therefore leaves no empty sub-record linked. If the unlinking write fails, the record number stays
allocated.

For a length above 16 the context then builds its levels from the deepest up. Before it builds an
ancestor level it asks the dispatcher for that level's lock, and once it is granted it reads the
ancestor's child record word and child node word in the parent record again (for level 1, in the /8
sub-record). They give whether the ancestor exists, its record number and its newest node, which may
not be published yet. From these the context plans the level again: create it (with a new record
number) when it is missing, rebuild it from its record when its child appears or disappears or its
full-length prefix over the child changes, remove it when it becomes empty, and otherwise copy its
newest node with one child pointer replaced. The reservation covers the worst of these plans. A
level that is created or removed changes its parent's child entry, so its parent is rebuilt rather
than copied. The parent's lock is the next one up the path and is taken anyway.

The context loads a rebuilt cluster into the cluster builder from its position words (with the
changed word substituted) and child node words, and the header from the parent record's full-length
position word at the cluster's address (none at stage 1). It emits the new node into allocated lines
through the node port of the write-slot scheduler. When the changed prefix has the cluster's full
length and its address has a child, the child is rebuilt instead, because the leaf is its header.
The new stage-1 pointer is sent to the publisher as an edit with scope 0 and child mode replace, or
clear when the cluster became empty. Every edit carries the number of units in the context's
unlinked list (at most 238), which a staged edit will hand over to the transaction's chain.

For a length of 16 or less the context holds its VRF's level-0 lock and no other. It edits the
position word in the top record or the /8 sub-record and sends the publisher an edit over the
prefix's range with scope equal to the length, and the prefix's own leaf for an add or modify or the
leaf of the longest shorter present prefix for a delete, found by reading the position words of the
shorter lengths. A length of 0 is a default route edit.

The publisher answers an edit twice: accepted, once it has applied the edit to its pending copy and,
for a stage-1 cluster created or removed, written the /8 sub-record's child words, and published or
staged later. A refused edit (``CAPACITY``) makes the change fail. After the acceptance the context
writes its records: the position and node words of every level it rebuilt and the child words that
each of its levels changes in its parent. It then waits until the scheduler has performed every node
write it queued, so that a later change copying one of its nodes reads the new line, and releases
all its locks. The context frees the lines it unlinked when the edit is published, deferred, or hands
them to the transaction's chain when staged, and then reports done. A line that a later change
unlinks before the earlier change's flip is freed under the later flip, which is never earlier. A
failed change frees its new lines at once, writes no record and releases its locks. The record agent
never fails a record write on a host-memory error, because it reads a partly written beat again until
the read succeeds or the fatal host-memory status stops changes, so until that stop the records
name the newest version of every node. Word writes into one beat are masked, so holders of
different locks can write different words of one record.

A record write therefore fails only once the agent has stopped. The context then writes no further
record of its change, frees the units it unlinked as above, keeps the record numbers that the
change emptied (their parents may still name them) and completes with ``FATAL``, although the
change is published. A record access that the stopped agent refuses before publication ends the
change with ``FATAL`` and no effect.

The publisher publishes edits in the order it accepted them and answers them in that order, and the
engine reports contexts done in the order of those answers. Every published version therefore holds
whole changes, and changes of one node complete in command order even when one flip publishes
several of them. A change that ends without an edit (``EXISTS``, ``NOT_FOUND``, ``CAPACITY`` at
issue, ``HOST_MEMORY`` in the walk, or ``RETRY`` for a delete set aside) takes its place in the
same order when it ends, and is
reported only after every edit accepted before then has been answered. An earlier change of its node
may have released its locks and still wait for its flip, and a completion posted before that flip
would let a lookup admitted after it miss the earlier change.

The design gives no bound in cycles on the duration of one change, because a record read waits on
host memory, whose latency the block does not bound, and a reservation can wait for grace periods
and for the budgets of granted changes. Every chain of lock waits falls in level and ends, but how
long a change waits depends on the changes ahead of it on its path. A testbench therefore sets its
command watchdog from its own host-memory model: the limit on cycles without a completion is at
least twice the duration of the deepest IPv6 change measured with all eight contexts busy at the
model's slowest latency.

A context is built from a few parts. ``kl_change_control`` sequences the change and holds its
reservation. ``kl_change_walk`` walks the records down to the target, and ``kl_change_level`` builds
one node at a time from the deepest level up, copying it in ``kl_change_level_sequence`` or
rebuilding it from its record in ``kl_change_level_rebuild``. ``kl_change_publish`` forms the root
edit and the record writes that follow its acceptance, and ``kl_change_lists`` holds the created and
unlinked unit lists and drives the free port. Every record access is a job of open, one read
span or one beat write, and close, so a context holds one cache slot at a time (two jobs of one
level share the open). The walk reads at most four single beats per level: the child node word,
the child record word and the full-length position word over the child, and at the target the
changed prefix's position word. After each ancestor lock it reads the two child words of that
level again, one beat each. A new record number is taken, and the new record opened empty with
its parent word written, under the mutex. A new /8 sub-record is also linked into the top record at
once, after the top record's child word has been read again inside the mutex. Its record number is
not entered in the created list. It stays pending as described above, and a change that fails
unlinks it under the mutex before its record number is freed, so a linked sub-record is never free.

A node is rebuilt when it is the deepest node of the change, when its child appears or disappears,
or when it is the target of an add or delete whose full-length prefix sits over a child (the
attached leaf of that address changes). Otherwise it is copied. Before a rebuild the context reads
the record's 192 position and child beats once without the builder, so that the streamed read that
follows finds them cached, and holds the builder only from that read to the node's last line. A
cluster whose record the change opened new starts empty, so its rebuild reads nothing: the context
clears the builder and loads only the beats of the changed position word and child word. A copy
holds the builder's copy path instead of the builder, so a copy of one context and a rebuild of
another proceed together. It reads the old lines one at a time through the ancestor port. A run
line below ``STAGE_LEAF_LINES`` is replaced by a new leaf-backed run line and its leaf line is
copied unchanged. A copy that the builder answers with a rebuild, or a leaf line with an
uncorrectable word, hands its new units to a rebuild of the node from its record. The rebuild takes
one of these units whenever it needs a unit of the same memory and kind, allocates only when none
is left, and frees the unused ones at once. A rebuild that must itself be repeated does the same, so
a level never holds more than one node's units of a kind.

The old fence line of a replaced node is read once, and a fence line with an uncorrectable word is
rebuilt from the record rather than copied. Its entries that lie wholly in clean words are unlinked
as usual. An entry that touches an uncorrectable word names a run line that is not known, so the
run line stays allocated and the entry is counted in ``UNIT_LEAKS``. Run lines fill the entries
from entry 0, so an entry after a clean unused entry is not counted. The count is therefore exact
when a clean entry after the damaged word is in use, and an upper bound otherwise.

The budget and growth of a change are given under Reservation checks. A context gives back the
unused budget of a level once that level's plan is known after its lock, hands the root share to the
publisher with its edit, gives back what is left at its end, and releases its growth when its edit
is published or the change fails. The deepest node is one level below the target when the changed
prefix has the full length of its cluster and the walk may continue (IPv4 stops at level 2).

A context lists the units it creates and the units it unlinks in two lists, each in its own
``kl_ram`` with a memory number and an ``alloc_unit_t`` per entry (see the allocator's ports). The
lists are sized for the worst case of an IPv6 change, which builds and unlinks a
fence node with 16 run lines at each of 14 levels. The unlinked list therefore holds 238 entries
(``UNLINKED_DEPTH``), and the created list 253 (``CREATED_DEPTH``), with room for the 15 record
numbers of an add of a /128. A list is written while the change builds and read back one entry per
three cycles when it frees. An entry read uncorrectable is skipped, so its unit stays allocated
and ``UNIT_LEAKS`` counts one. The error is reported with memory number 52 and line {context, list,
entry} (list 1 for the unlinked units). The builder, its copy path, the allocator's unit requests
in the walk memories and the mutex with the record numbers are each held by one context at a time,
granted round robin. A rebuild holds the builder and a copy the copy path until the node's last line
has left, and either holds the allocator only while it takes the node's units. The node port is
granted for one line at a time among the holders of the builder and the copy path.

Reservations in the pool allocator
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The RTL builds the pools of Node memory allocation with a reservation rule that differs from the one
under Reservation checks. A change asks for a budget per class, and the allocator holds it per
class, so each class's offered buffer is filled against that class's own held budget. A pool's
quarter, half and line budgets share its plain lines and its leaf-backed budget needs lines of
category L. The allocator answers ``GRANT`` when every pool and list fits the request, ``WAIT`` when
every one covers it, and otherwise ``CAPACITY``. For a pool with held plain and leaf-backed budgets
H_P and H_L, pieces U_P and U_L in its offered buffers, whole free lines W_F and W_L, deferred whole
lines D_F and D_L, and a request of N_P plain and N_L leaf-backed units:

.. list-table:: Pool answer
   :header-rows: 1

   * - Term
     - Condition
   * - Fits
     - (H_L - U_L) + N_L <= W_L and (H_P - U_P) + (H_L - U_L) + N_P + N_L <= W_F + W_L
   * - Covers
     - N_L <= W_L + D_L and N_P + N_L <= W_F + W_L + D_F + D_L
   * - Covers, checked
     - The pool's leaf-backed reserve is added on the left of the first covers inequality, and its
       line reserve on the left of the second

A pool class's unit on the allocator's ports, in the change contexts' lists and on the
transaction chains is {line, quarter} of its node (quarter 0 for a line node and a fence node's run
line), and a fence line's or record number's unit is its number. Every unit of a budget counts as a
whole line, however small the piece. A list fits when its free
units not held by budgets cover the request and covers when its free and deferred units do, with its
reserve added when checked. The reserves enter only the covers terms, so they decide capacity, and a
grant needs both fits and covers. A buffered piece has already taken its line, and a plain class lends
category L only when F has no fitting piece, so every granted budget finds its units.

A reservation is decided on the counts of the cycle that presents it. Every allocation, grant,
return, free and bitmap write-back of the edges before that cycle is counted, and those of the edge
that takes it count from the next reservation on. The answer is registered, and the next reservation
can be presented in the cycle that shows it. A pool keeps the fits terms without an adder chain from
its ports: the whole free lines less the held budgets are a register that takes each edge's change
one cycle late, and the check adds that change and the buffer terms from registers. A list's
available count is formed without the grant, which only selects between two sums.

An add or modify asks at issue with the check and its worst budget: per level on its path one
quarter, one half, 16 lines, 16 leaf-backed lines and one fence line of the level's stage, and its
record numbers. A ``CAPACITY`` answer fails it. A delete reserves nothing before its walk, so a
delete of a missing prefix ends with ``NOT_FOUND`` whatever the allocator holds. After the walk it
asks once, without the check, for one unit of each old node's class on its path, and for a fence
node also 16 lines and 16 leaf-backed lines. A ``CAPACITY`` answer to that ask leaves the delete
without budget, and each of its levels then asks for its exact need. Every level compares what it
is about to take with the
budget left in its classes, a copy before it asks for the copy path and a rebuild once the builder
has given the new node's format and run lines. A level that needs more parks holding no shared
unit, the context gives back the budget it has left and asks for exactly the level's need, and a
grant lets the level go on (a parked rebuild starts again from its warm read). A ``WAIT`` answer
is asked again after a pause, and because the pool covers the ask with deferred units and the
budgets of granted changes, the wait ends. A ``CAPACITY`` answer aborts the parked level, which
frees its spare units, and the change is set aside as Deletes set aside describes. Because
the run lines of a stage are one pool, a level whose node moves up a format step, or merges into a
smaller one, asks for a piece that any whole free line of the stage can give.

Every pool and fence list keeps a reserve for unchecked requests, one worst budget of a delete in
that memory. Stages 1 to 6 count two levels, because an IPv6 path has a level of each pass there,
and stages 7 and 8 one. The leaf-backed reserve is one level's 16 lines in every stage, because a
delete needs more only when two of its levels in one stage are fence nodes over leaf-backed lines,
and a larger reserve at the testbench's 128 leaf-backed lines per stage refused adds that fit.

.. list-table:: Reserves
   :header-rows: 1

   * - Memory
     - Line reserve
     - Leaf-backed reserve
     - Fence reserve
   * - Stages 1 to 6
     - 68
     - 16
     - 2
   * - Stages 7 and 8
     - 34
     - 16
     - 1
   * - Root
     - 102
     - none
     - 3
   * - Record numbers
     - none
     - none
     - none

A checked request is refused when its budget and the reserve exceed the whole free and deferred
lines. Its budget may then hold lines of the reserve until its levels give back what they do not
use, so a delete waits at most for granted changes, which never wait for units. What an add really
takes is checked against the free lines less the reserve only at its own issue, so the adds in
flight together can bring the free lines below the reserve by what they build. Once the budgets of
granted changes have come back and deferred lines have drained, a memory has its reserve less that
growth in whole free lines, and a delete's ask is granted.

At the root the publisher asks with the check for an edit job that holds an add or a modify, and
without it for a job whose members are all deletes. The root reserve is three rebuilds of at most
32 run lines, a quarter and a half (the job being built and two flips that wait), and a root fence
line each. When the exact root reservation of an edit job is refused, its deletes are answered
``RETRY`` and its other members fail with ``CAPACITY``. A delete answered ``RETRY`` is set aside.

The reserve is kept against adds, not against deletes. A delete that splits a run grows its node,
and a staged delete keeps its new nodes until the commit frees the old ones, so deletes together
can take more than a memory's reserve. Such a delete waits in the aside set, and it completes with
``CAPACITY`` only when nothing left can give units back.

Root publisher
~~~~~~~~~~~~~~

The publisher (``kl_root_publisher``) keeps its own copy of every descriptor together with the run
count of its compact root or overlay, and its own copy of the bank-select bits. It builds one job at
a time, which is an edit, a group of folded edits or a control request, and every job starts by
reading both families' copy entries of its VRF. An edit loads the run list from the run-list record
into ``kl_root_builder``, applies the edit, emits the new root node into allocated root lines through
the node port, writes the list back to the run-list record, writes the edited family's descriptor
into the pending bank, and asks the scheduler for the flip. The flip, the report and the deferred
free of the replaced root lines are then left to a waiter while the next job builds (see Group
publication and overlap below). A staged edit writes the pending descriptor and reports done without
a flip, and its replaced root lines go on the transaction's chain. A commit hands its flip to a
waiter in the same way, and the waiter frees the transaction's chain deferred after the flip,
closes it and then reports done. The commit writes no descriptor, because its staged edits wrote
the pending descriptors and the rewrite after the VRF's last flip wrote the rest. Only a word that
the copy reads uncorrectable makes it write both, poisoned, so that its flip waits for no write.

.. list-table:: Steps of a run-list edit
   :header-rows: 1

   * - Step
     - Action
   * - Copy read
     - Both families' copy entries of the VRF, two cycles.
   * - Reserve
     - The units of the largest root the job can build, before anything is opened: a group adds at
       most two runs per edit, so the bound is the run count (1 for the empty list) plus
       2 x ``FOLD``, at most 512. One unit of every root class up to the bound's format is
       reserved, because merged runs can leave the new root in any smaller format: a quarter, a
       half above 4 runs, a line above 8, and above 16 one fence unit and one line unit per run
       line. The allocator's wait answer is retried while the job holds nothing else.
   * - Open
     - ``RECORD_OPEN`` of record ``RUN_LIST_RECORD_BASE + {vrf, family}``, as a new record when the
       run count is 0. Runs 256 to 511 live in record ``RUN_LIST_RECORD_BASE + 2,048 + {vrf,
       family}``. Only one of the two is open at a time: when a read or write needs the other one,
       the open record is closed and the other opened first, in the load, the write-back and the
       drain. The second record is opened as a new record whenever the old run count is 256 or
       less, because then it holds no run of the list.
   * - Load
     - ``RECORD_READ`` of beats 0 to runs - 1 into the builder, one read per record. A run count of
       0 loads the empty list instead: one override run of scope 16 with no leaf and child mode
       clear for a compact root, or one pass run for an overlay. The load is skipped when the
       builder still holds this list from the previous successful edit.
   * - Edit
     - ``kl_root_builder`` edit. More than 512 runs (``MAX_RUNS``) fails with ``CAPACITY`` and
       changes nothing.
   * - Allocate
     - The units of the new node: one quarter, half or line, or one fence line and one line per run
       line (up to 32). The rest of the bound goes back on the allocator's return port in the same
       cycle as the allocation starts, and all of it when the job fails before then.
   * - Emit
     - Run lines and then the fence line on the node port (``SLOT_MEM_ROOT_RUN`` and
       ``SLOT_MEM_ROOT_FENCE``), each line's runs written to the record beside it.
   * - Close
     - ``RECORD_CLOSE`` of the open record.
   * - Publish
     - Copy entry written, the edited family's descriptor written to ``{~bank, vrf, family}`` with
       ``SLOT_MEM_DESCRIPTOR``, flip requested once it was accepted, and the job handed to a
       waiter when the scheduler takes the request.
   * - Retire
     - Replaced root units freed deferred by the waiter after ``i_flip_valid`` for the VRF, or
       pushed on the chain when staged.

The publisher's own reservation of the bound is checked without ``i_reserve_check``, so it waits and
never fails. Once the root share is built (see Reservation checks), a job takes its units from the
shares of the edits it folds and returns the rest in its report step, and the reserve step remains
only for control requests.

The copy is one ``kl_ram`` of 1,024 lines of two 74-bit words (the descriptor and a 10-bit run count),
word f for family f. A valid bit per descriptor, held in flops and cleared by reset, marks the words
written since reset, and a word without it reads as the empty descriptor (not valid, miss action
drop, no default route, no root). The copy needs no initialization pass for that reason. A word read
uncorrectable is written back and to the pending bank poisoned, so its family punts instead of
misforwarding, and it stays poisoned until reset.

A run-list record holds run r in bits 79:0 of beat r. When the root is a fence node, bits 95:80 of
beats 0 to 31 of the first record also hold the numbers of its run lines in order, so a later edit knows which lines it
replaces without reading the root fence line. An edit writes back only the beats of runs whose
boundary is at or above the first address of the edit's range, because runs below it keep their
index and content, together with the first beats that carry run-line numbers. Each record write is one request
and its acknowledgement, so an edit that moves most of 512 runs spends several cycles per run on
record writes.

A list that an edit returns to the empty list leaves the family without a root: the descriptor's
``root_valid`` is cleared, the run count becomes 0, the quarter allocated for the new node is never
written and is freed at once (not deferred), and the replaced root is freed deferred as usual. A
family is empty when its run count is 0 and it has no default route.

.. list-table:: Control requests
   :header-rows: 1

   * - Request
     - Outcome
   * - Configure
     - ``BUSY`` when the VRF has an open transaction, when the direct root asked for is held by
       another VRF or family, or when the root kind changes while either family of the VRF is not
       empty (see Giving up a direct root below). Otherwise the copy takes the enable bit, root
       kind and miss action, the family's pending descriptor is written and the VRF flips.
       Disabling keeps the table.
   * - Begin
     - ``TXN_ORDER`` when the VRF has an open transaction, ``BUSY`` when four are open. Otherwise a
       chain is opened. No flip.
   * - Commit
     - ``TXN_ORDER`` without an open transaction. Otherwise the flip is handed to a waiter. After
       the flip both descriptors are rewritten into the new pending bank, every chain unit is freed
       deferred, the chain is closed and the commit reports.

A chain is a FIFO of ``CHAIN_DEPTH`` units (memory and ``alloc_unit_t``) in one ``kl_ram`` of
``CHAINS * CHAIN_DEPTH`` words, with a VRF tag per chain. The engine hands units over on ``i_chain``
at any time outside a commit, and the chain port stalls while the chain is full. Per chain the
publisher counts the units promised by accepted staged edits and not yet handed over, raised by an
edit's unlinked count when it is accepted and lowered by each unit taken on ``i_chain``. A staged
run-list edit is refused with ``CAPACITY`` unless the chain's free entries, less the promised units,
hold its own unlinked count and the root lines it replaces (at most 33, 32 run lines and a fence
line). Every unit handed over then finds room, so no context stalls on a full chain. ``CHAIN_DEPTH``
is 271, the 238 units that a change can unlink (``UNLINKED_DEPTH``) and 33 root lines, so an empty
chain takes any change. A unit handed over for a VRF without an open transaction is taken and
dropped, and an assertion reports it. A chain unit read uncorrectable at commit is not freed, and
the ECC event
reports it.

The builder's list RAM failing uncorrectable during an edit makes the publisher load the list from
the record again once, and a second failure ends the edit with ``FATAL``. A record response with
``RECORD_HOST_ERROR`` ends an edit with ``HOST_MEMORY``, and any other failed response with
``FATAL``. A failure after the new lines were emitted frees them deferred and publishes nothing.

The publisher's own memories report ECC events with memory numbers 44 (descriptor copy), 45 (builder
list) and 46 (chains), and a direct entry that the drain reads with an error reports memory 3 with
``{root, entry}`` as its line. ``o_idle`` is high while no job is in progress, ready or waiting
for its flip. The walk of a drain does not hold it low. ``o_draining`` is high while a drain is
pending or open.

``kl_root_publisher`` holds only the connections of its parts: the job sequencer
(``kl_root_sequencer``), the flip waiters with the reports and the free port
(``kl_root_waiters``), the descriptor copy and bank-select copy (``kl_root_copy``), the run-list
record client (``kl_root_list_port``), the retire lists (``kl_root_retire``, one for the running job
and one inside each waiter), the transaction chains (``kl_root_chain``), the builder
(``kl_root_builder`` with ``kl_root_edit``), the root lines and node port (``kl_root_lines``), the
drain engine (``kl_root_drain``) and the direct entry rebuild (``kl_root_rebuild``). The sequencer's
states and job kinds, and the rule that applies a run to a direct entry, are declared in
``kl_root_pkg``.

A direct-root VRF and family is edited like a compact root, in an overlay whose empty list is one
pass run. The publisher keeps the owner of each of the four direct roots, and the drain counts the
entries of each root that hold a leaf or a child (see Giving up a direct root below).

Group publication and overlap
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Once the builder has applied an edit, and before the new lines are allocated, the publisher takes the
edit waiting on its port when it is for the same VRF and family, is not staged and does not change
the default route, and applies it on top of the first. Up to four edits (``FOLD``) share one
rebuild, one record write-back and one flip. The write-back starts at the lowest first address of
the folded edits. A folded edit that the builder refuses for capacity ends with ``CAPACITY`` and
leaves the list as the earlier edits made it, and the rest of the group is still published. Any
other failure ends every edit of the group with the group's status. A list RAM error in a group of
more than one edit ends it with ``FATAL`` instead of loading the record again, because the folded
edits cannot be replayed. The edits of a group report one a cycle after the flip, in order of
acceptance.

Every job that flips, a commit included, hands its publication to one of two waiters (``WAITERS``)
at the edge at which the scheduler takes its flip request, and the sequencer goes on with the next
job. A waiter holds the VRF, the contexts and statuses to report, the replaced root units (for a
commit, the number of its transaction's chain) and both descriptors from the copy. When the VRF's
flip leaves the scheduler, the waiter reports and frees the replaced units deferred, and the
sequencer writes both descriptors into the VRF's new pending bank before it takes another job of
that VRF. A job of another VRF offered at the same time goes first, and its flip request then
reaches the scheduler before the rewrite's writes, so it waits for none of them. A
commit's waiter instead frees the chain's units deferred, one a cycle on the free port, closes the
chain when it is empty and only then reports, so a later begin never finds the chain still
open. Up to two flips of different VRFs can therefore wait in the scheduler while a
third job builds, and a job that reaches its flip request with both waiters in use waits for the
older one. Flips of different VRFs can then go out in consecutive write slots, provided each job
has reached its flip request in time. The ordering rules are kept as follows.

- A job of a VRF that a waiter holds is not taken, so the jobs of one VRF build and flip in order,
  and the rewrite of a VRF's pending descriptors comes before its next job.
- Every flip is followed by that rewrite, so the family that a job does not edit already has a
  pending descriptor equal to its active one. A job therefore writes only its own family's
  descriptor, and both when the copy reads the other family uncorrectable.
- The scheduler releases a flip only after every write that it took before the flip request, which
  includes the job's root lines and descriptor. The rewrite is issued only after the flip has been
  seen, so it never lands in the active bank.
- The replaced root units are freed after the flip, so the free list tags them with the epoch
  current at the flip or a later one.
- Reports leave in order of acceptance. A job that reports without a flip of its own (a staged
  edit, a failure or a begin) waits until every waiter has reported, and makes the oldest waiter's
  rewrite meanwhile when it is due, because the waiter behind it reports only after it has left.
- A waiter's walk takes the free port only while the running job offers no free. Only the oldest
  waiter walks, so at most one chain is freed at a time, and pushes onto the chains wait while it
  is.

The capture and the publication of a drain also wait until no waiter holds their VRF.

Overlay drain
^^^^^^^^^^^^^

An edit of a direct-root overlay that is published by its own flip (not staged) and leaves the
overlay with more than ``DRAIN_THRESHOLD`` runs (128) queues a drain of that VRF and family. A
commit queues one for every direct-root family of its VRF whose overlay ends above the threshold,
the family 0 drain first and the family 1 drain after it. One drain is queued and one is open at a
time. A request that finds another drain queued, or its own table already draining, is dropped,
and the next edit of that table above the threshold asks again.

A drain has three parts. A short capture job copies the overlay's runs into the drain's run buffer,
the walk then writes the direct entries in the background while the publisher takes other jobs,
and a publication job, like an edit, replaces the overlay once the walk is done. Other VRFs and the
drained table itself keep changing during the walk. Jobs of a queued capture or a finished walk go
ahead of new jobs at the publisher's intake.

.. list-table:: Steps of a drain
   :header-rows: 1

   * - Step
     - Action
   * - Capture
     - A job: copy read as for an edit, which ends the drain without effect when the VRF has an
       open transaction, the family is no longer direct or its overlay is empty. Otherwise the
       drain opens, the run-list records are opened and read as for a load, and the runs are
       written in order into the run buffer of ``kl_root_drain`` (one ``kl_ram`` of ``MAX_RUNS``
       words of ``root_entry_t``) instead of the builder.
   * - Grace
     - Wait until the epoch that was current at the last flip seen before the capture ended has
       drained (``i_drain_epoch_valid`` with that epoch). Every captured run was published by that
       flip or an earlier one, so no lookup still in flight can combine an older overlay with a
       drained entry. Later flips do not move the target.
   * - Walk
     - The runs are read from the buffer in order. A run's range ends at the next run's boundary
       minus 1, or at 0xffff for the last run, so each run is applied once the next one has been
       read. Every override run goes to the entry engine of ``kl_root_drain``, which reads each
       direct entry of its range on the drain port, applies the run and writes the entry back.
       Pass runs are skipped. A run read uncorrectable from the buffer ends the walk, and the
       publication then ends the drain without effect.
   * - Rebuild
     - A step of the publication job, after its copy read. Every entry that the walk read
       uncorrectable is rebuilt from the shadow records and written again (see Direct entry rebuild
       below). When the rebuild list had no room for one of them, the walk runs again from that
       entry and the job ends.
   * - Publication
     - A job, taken only while the VRF has no open transaction. A commit of the VRF lets it be
       taken again. The list is loaded and passed through the builder as an edit over the whole
       range that changes no run but settles it (see below), then allocated, emitted, written back
       and published like an edit. A list that settles to the empty list leaves the family
       without a root.
   * - Retire
     - The replaced overlay's root lines are freed deferred by the waiter.

An edit of the drained table while its drain is open marks every run in its range (bit
``DRAIN_MARK`` of the run's reserved field, which lookups do not read). Runs outside an edit's range
keep their value, so an unmarked run at publication still equals the captured run over its range,
and the walk has written that run into the entries under it. The settling pass turns every unmarked
run into a pass run, clears the marks and merges equal neighbours. A marked run is kept. Applying
a kept run to an entry that the walk wrote gives the same entry as applying it to the entry before
the walk, because a run composed on top of a captured run covers its effect and applying a run twice
changes nothing. A marked and an unmarked run never merge, and a drain that ends without
publication leaves its marks, which only keep runs in a later drain.

A run is applied to an entry by the root combine's rule. The entry's leaf is replaced by the run's
leaf (or cleared when the run has none) unless the entry holds a leaf longer than the run's scope,
and its child pointer is set by child mode replace, cleared by clear and kept by pass. Applying a run
twice gives the same entry, so a drained entry under the same run still in the overlay returns the
same result, and a lookup sees the same result before, during and after the drain. After the
publication's flip the settled overlay passes through every entry that no edit touched during the
walk.

``kl_root_drain`` keeps two entries in flight, tagged 0 and 1. Writes go ahead of reads, so at most
one read and one write are queued in the scheduler at a time. Each drained entry costs two accesses
of the direct-root memory in its write slot (a read and a write), so 32 cycles when the drain port
wins every direct-root slot, and the publication adds one descriptor write and one flip, plus the
rebuild below when an entry read uncorrectable. A run over a prefix of length L covers 2^(16 - L)
entries, and a stage-1 pointer change covers one. The run buffer reports ECC events with memory
number 54.

``kl_root_drain`` also counts, for each direct root, the entries that hold a leaf or a child. Every
write of an entry after reset is the drain's read-modify-write, so the count follows each response:
up by one when the applied run fills an empty entry and down by one when it empties one. An entry
read uncorrectable marks its root's count unknown until reset, because its old value is lost. A
root is clean while its count is zero and known.

Direct entry rebuild
^^^^^^^^^^^^^^^^^^^^

An entry that the drain reads uncorrectable is written back poisoned at once (``poison`` set), so
lookups punt on it while the drain goes on. Its number and the run over it are also placed in a
rebuild list of ``REBUILDS`` places (4), held in flops and emptied at every capture. In the
publication job, before the list is loaded, the publisher rebuilds the listed entries one at a time
in ``kl_root_rebuild`` and writes each one again with ``poison`` clear.

An entry read uncorrectable while the list is full is only written back poisoned, and the lowest
such entry number of the pass is kept. Once the listed entries are rebuilt, the publication job
ends and the walk runs a further pass over the run buffer that starts at that entry: runs that end
below it are skipped and the run over it starts there. The publication is taken again when that
pass is done. The pass reads the entries it passed over poisoned,
which decode uncorrectable, and lists them in turn, so every entry that the drain meets
uncorrectable is rebuilt, ``REBUILDS`` per pass. Entries drained twice are unchanged by the second
pass, because applying a run is idempotent, and the overlay is not published before the last pass
ends. Each entry read poisoned again reports its ECC event again. The shadow records hold everything an entry contains. For entry e with first byte b0 and
second byte b1 the words below are read.

.. list-table:: Record words read to rebuild direct entry e
   :header-rows: 1

   * - Record
     - Words
     - Content
   * - Top record ``TOP_RECORD_BASE + {vrf, family}``
     - 2^l + (b0 >> (8 - l)) for l = 1 to 8
     - Prefixes of lengths 1 to 8 over e
   * - Top record
     - 768 + b0
     - Record number of the /8 sub-record of b0
   * - /8 sub-record
     - 2^l + (b1 >> (8 - l)) for l = 1 to 8
     - Prefixes of lengths 9 to 16 over e
   * - /8 sub-record
     - 512 + b1
     - Node word of the stage-1 cluster of e's /16

Every word is read as one beat (beat w / 4) by ``RECORD_READ`` with first and last beat equal, so
an entry takes two opens, at most 18 reads, two closes and one write slot of the direct-root memory.
The sub-record is not opened when the top record's child record word is not present. The rebuilt
leaf is the present position word of greatest length, with that length, and the entry has no leaf
when no word is present. The default route is not part of the entry, because the descriptor holds
it. The child is the sub-record's node word when it is present, and cleared otherwise. The run kept
with the entry is then applied by the rule above, and the result is written on the drain port.

The rebuild is a step of its own in the publication job (``STATE_REBUILD``), after the walk has
finished, and it takes the publisher's record port and drain port only for that step, so neither
port is shared. A record response other than ``RECORD_OK`` ends the
rebuild of that entry and leaves it poisoned, and the rebuild goes on with the next one. The memory
error is reported by the ECC event of the drain read in every case. The reads of one entry are
issued one at a time, so four listed entries cost up to 8 opens and 72 reads, about 28,800 cycles at
400 cycles a record miss, during which no other publisher job runs.

Applying the run makes the rebuild independent of how far the change contexts have written their
records. Records are written only after the publisher has reported a change published (a new /8
sub-record linked at once holds only empty words among those read here, which give the same entry
as an absent one), and a drain is neither captured nor published while its VRF has an open
transaction, so the records hold no change that the direct entries and the overlay lack. A change
published during the walk is in a marked run, which the publication keeps. They can lack the record writes of changes that were published
but whose contexts have not yet written them. Each such change published since the last drain flip
is still in the overlay, where its run covers e with a scope at least as long as the prefix it
changed, and with child mode replace or clear when it changed the stage-1 pointer. The prefixes
longer than the run's scope are therefore the same in the records as in the table, and the rebuilt
entry after the run is the same whichever of those record writes have landed.

A change published before an earlier drain's publication passed its run out is no longer covered
by a run, so its records must have landed. The dispatcher gives the publisher the contexts that hold a change
(issued and not yet done, which includes the record writes). When a drain's publication writes its
list (``STATE_COPY_WRITE``), every context held at that edge is marked, and the mark is kept until
the context is no longer held. While any context is marked, an entry that the drain reads
uncorrectable is not listed and stays poisoned, so its lookups punt instead of following older
records. A context marked by a drain of another VRF also holds the rebuild back, which costs only
poisoned entries.

Giving up a direct root
^^^^^^^^^^^^^^^^^^^^^^^

A direct root is given up by a configuration that changes its owner's root kind, which the rule for
empty tables allows only once both families of the owner are empty. The entries are not cleared
when the root is given up, so a direct-root family counts as empty only when its root is clean (see
the entry count above), its overlay holds no run, it has no default route, and no drain of it is
queued or open. The next owner then starts from empty entries under an overlay of one pass run.

A table emptied by deletes still holds their override runs in its overlay, and its entries may
hold routes that an earlier drain wrote. A configuration refused with ``BUSY`` while a family's
overlay holds runs therefore queues a drain of that family, whatever its run count, and the host
configures again once it has been published. A table whose routes were all deleted drains to empty
entries and to the empty list, so a later configuration succeeds. The grace period after the last
drain write needs no wait of its own, because the next owner's drains wait for the grace period of
the flip that gave the root up, and until then its lookups only read entries that hold nothing. A
root whose count became unknown is not given up before reset.

Node memory allocation
~~~~~~~~~~~~~~~~~~~~~~

``kl_node_alloc`` hands out the units of every node memory. The run lines of each walk stage form one
pool shared by every node size, and so do the root run lines. Quarter and half nodes are carved from
pool lines as they are asked for, and a line whose pieces are all free again is a whole free line
once more, so no node size runs out while its stage has free space. Walk fence lines, root fence
lines and record numbers are single-size units and keep FIFO free lists (see Free lists below).

.. list-table:: Allocator memories
   :header-rows: 1

   * - Memory m
     - Units
     - Kept as
   * - 0 to 7: run lines of walk stage m + 1
     - Quarter, half, line and leaf-backed line
     - Pool
   * - 8 to 15: fence lines of walk stage m - 7
     - Fence line
     - FIFO free list
   * - 16: root run lines
     - Quarter, half and line
     - Pool
   * - 17: root fence lines
     - Fence line
     - FIFO free list
   * - 18: record numbers
     - Record number
     - FIFO free list

Pool state
^^^^^^^^^^

Every pool line has a 4-bit free mask, bit q set when quarter q is free and may be handed out. A
quarter that is allocated, written or waiting for its grace period has its bit clear. Pieces are
never queued in a free list, so a line is whole and free exactly when its mask is 1111, and no piece
of it can be handed out twice (review of the first build, merged lines). Each line is in one of six
categories, given by its mask and, for a whole line, by whether it has a leaf line.

.. list-table:: Line categories
   :header-rows: 1

   * - Category
     - Free mask
     - Free singles
     - Free aligned halves
   * - A
     - 0001, 0010, 0100, 1000
     - 1
     - 0
   * - D
     - 0101, 1010, 1001, 0110
     - 2
     - 0
   * - B
     - 0011, 1100
     - 0
     - 1
   * - C
     - 0111, 1011, 1101, 1110
     - 1
     - 1
   * - F
     - 1111, line at or above ``STAGE_LEAF_LINES``
     - Whole line
     - Whole line
   * - L
     - 1111, line below ``STAGE_LEAF_LINES`` (leaf-backed)
     - Whole line
     - Whole line

A line of mask 0000 is in no category. An aligned half is quarters 0 and 1 or quarters 2 and 3, and
a single is a free quarter that is not part of a free aligned half. The root pool has no leaf-backed
lines and no category L.

The masks and two levels of summary bitmaps are held as follows. At the full size every pool has at
most 131,072 lines (``LINE_W`` is 17), so level 2 never exceeds 128 bits per category.

.. list-table:: Pool bitmap levels
   :header-rows: 1

   * - Level
     - Storage
     - Contents
     - Full size, stage 1 (98,304 lines)
   * - 0
     - ``kl_ram`` of ceil(lines / 16) words of 64 bits
     - The free masks of lines 16w to 16w + 15 in word w, line 16w + i in bits 4i + 3 down to 4i
     - 6,144 words
   * - 1
     - ``kl_ram`` of ceil(lines / 1,024) words of 6 x 64 bits
     - For each category, bit j of word g set when mask word 64g + j holds a line of that category
     - 96 words
   * - 2
     - Flops, 6 x ceil(lines / 1,024) bits
     - For each category, bit g set when level-1 word g has that category's bit set anywhere
     - 6 x 96 bits

Every level is written by the initialization pass: each line below the pool's size is free, in
category F or L, and the bits of lines past the size are clear. The pool keeps counters of its whole
free lines in F and L, its free singles and its free aligned halves, and its deferred quarters. They
are updated from the old and new category of the line that each operation changes, and give the
CSR counts and the reservation checks without reading the RAMs.

Search pipeline
^^^^^^^^^^^^^^^

Every pool operation (an allocation of a quarter, half, line or leaf-backed line, a free of a piece,
or the release of a deferred piece) runs through one pipeline of fixed depth 5, as below, with E0
the edge that accepts it. A RAM read takes two edges as in the lookup pipeline.

.. list-table:: Pool pipeline
   :header-rows: 1

   * - Edge
     - Action in the cycle before the edge, and at the edge
   * - E0
     - The operation is accepted.
   * - E1
     - The category is chosen from the nonzero level-2 bitmaps in the order of the table below and
       its level-2 bitmap is priority-encoded. A free or release takes the group of its own line.
       The level-1 word g is sampled.
   * - E2
     - Level-1 word registered.
   * - E3
     - Word corrected, and the category's 64 bits priority-encoded. Mask word 64g + j is sampled.
   * - E4
     - Mask word registered.
   * - E5
     - Word corrected. The first line of the category in the word is chosen (a free names its own
       line), its new mask and category are formed, and the grant is registered. The mask word and
       the level-1 word are written back, the level-2 bits of the old and new categories are
       updated, and so are the counters.

Because every operation writes the bitmaps that the next one reads, one operation is accepted every
five cycles per pool. A stage's run memory takes at most one line write per 16-cycle frame, so the
pool is never the limit of a change. Allocations take priority over deferred releases, and frees over
both, because a free is handed over from a list that must drain. There is no loop over a RAM: each
operation reads one word of each level once.

.. list-table:: Best-fit carving
   :header-rows: 1

   * - Request
     - Categories tried, in order
     - Quarter or half taken
   * - Quarter
     - A, D, C, B, F, then L when lending is allowed
     - In A or D the lowest free quarter. In C the single outside the free half. In B, F or L
       quarter 0 of the free half (lowest).
   * - Half
     - B, C, F, then L when lending is allowed
     - The lowest free aligned half.
   * - Line
     - F, then L when lending is allowed
     - Whole line.
   * - Leaf-backed line
     - L
     - Whole line.

Plain requests take category F first and lend category L only when F has no fitting piece, and a
leaf-backed line comes only from L. Lending is not limited by a count, because the capacity check
keeps the leaf-backed lines apart (see Reservation checks). A leaf-backed line handed out for another
node is an ordinary line until it is whole again, when it returns to L.

Frees and deferred pieces
^^^^^^^^^^^^^^^^^^^^^^^^^

A free names a node pointer (format, line and quarter). A quarter sets one mask bit, a half two, and
a line or fence run line four. An immediate free goes straight through the pipeline. A deferred
free is appended, with the epoch of its free, to the pool's deferred FIFO (``DEFERRED_DEPTH``
entries of a node pointer), and its bits stay clear, so a line with a deferred piece is never whole.
When an epoch and every older one have drained, the entries up to the tail recorded at that
epoch's close are released one by one through the pipeline and set their bits then. A deferred
FIFO that holds more than ``DEFERRED_DEPTH`` - 256 entries asks the epoch tracker to close the open
epoch, by the rule of a waiting reservation, and holds the free port while it is full, so it never
overflows and always empties within two grace periods.

Reservation checks
^^^^^^^^^^^^^^^^^^

A change reserves a budget of units at issue, before its first lock, and the allocator answers
``GRANT`` or ``WAIT``. A reservation never fails. Capacity is decided once, when an add or a modify
is issued, on the worst growth of the change, and a delete is refused only as Deletes set aside
describes. The budget covers the
worst plan of every level the change may touch before its publication, and its unused part of a
level goes back as soon as that level's plan is known. The growth is charged at issue and released
once, when the change is published or fails.

Budgets and growths are given per class slot (``i_reserve_count[c]``, ``i_reserve_growth[c]``,
numbered as ``FREE_SELECT`` below). In a pool every unit of any of its piece classes costs one
leaf-capable line of budget, so the allocator adds the four piece slots of a stage (three for the
root) into one line budget, and an allocation of any piece lowers that memory's held budget by one.

.. list-table:: Budget of one change
   :header-rows: 1

   * - Change
     - Budget
   * - Length above 16, each level on the path from 1 to the deepest node
     - 16 in the leaf-backed slot and 1 in the fence slot of the level's stage
   * - Add of length above 16
     - Target level + 1 record numbers
   * - Add of length 9 to 16
     - 1 record number
   * - Every change below or at /16 (root share)
     - 32 root run lines and 1 root fence line, one compact-root or overlay rebuild
   * - Delete of length 16 or less
     - The root share only

A level reserves 16 leaf-backed lines and a fence line, not 16 plain lines beside them, because a
leaf-backed line serves as a plain one. Levels k and k + 8 share stage k, so a deep IPv6 change asks
a stage for 32 lines and 2 fence lines.

A grant needs, in every memory with budget, for H the budget that granted reservations still hold,
U the units in that memory's offered buffers, N the new budget, W_F and W_L the whole free lines of
categories F and L, and a list's free units (never-used ones included):

.. list-table:: Grant condition
   :header-rows: 1

   * - Memory
     - Condition
   * - Pool
     - (H - U) + N <= W_L and (H - U) + N <= W_F + W_L
   * - List
     - H + N <= free units

Buffered units are not counted in W_F or W_L, because their mask bits are already clear.

The capacity check is made only when ``i_reserve_check`` is high, which a context sets on the first
ask of an add or modify and clears on retries, on deletes, and on the publisher's own reservations.
The answer is ``CAPACITY`` when in some memory m

  supply_m - charged_m - growth_m < ``RESERVE_m``

and, for the leaf-backed lines of a pool alone,

  W_L + deferred whole leaf-backed lines - charged_L - growth_L < ``RESERVE_L_m``.

A pool's supply is W_F + W_L plus the deferred whole lines (deferred quarters and halves are not
counted, because they may never merge), and its growth is the sum of the four piece slots in lines.
A list's supply is its free plus deferred units. charged_m is the growth of admitted changes not yet
returned, and growth_L the leaf-backed slot alone. A ``CAPACITY`` answer charges and holds nothing.
Otherwise the growth is charged and the budget is checked for the grant. Occupancy therefore never
enters the reserve, so the budgets that the reserve covers always fit once deferred units and the
budgets of granted reservations come back.

.. list-table:: Worst growth of an add or modify with target level t
   :header-rows: 1

   * - Memory
     - Growth
   * - Stage of each level k from 1 to t, and t + 1 when the change rewrites a child's header
     - 1 line (leaf-backed slot when k < t, or k = t and the length is not the level's full length,
       else the line slot) and 1 fence line
   * - Record numbers (add only)
     - t + 1
   * - Root pool and root fence lines, every add or modify (root-level changes included)
     - 1 run line and 1 fence line
   * - Delete
     - None

A level grows by at most two runs, which moves a node up by at most one format step, and a created
level starts as a quarter. The root gains at most two runs, one run line and, past 16 runs, its
fence line.

``RESERVE_m`` is eight worst reservations of one change in memory m, given by ``kl_lpm`` from the
context count and the level map. Stages 1 to 6 host two levels of an IPv6 path and stages 7 and 8
one.

.. list-table:: Reserve per memory
   :header-rows: 1

   * - Memory
     - ``RESERVE_m``
     - Full size: memory
     - Testbench: memory
   * - Run lines of stages 1 to 6 (also ``RESERVE_L_m``)
     - 8 x 2 x 16 = 256
     - 98,304 (stage 1), 32,768 (2 to 4), 8,192 (5, 6); leaf-backed 12,288, 4,096, 1,024
     - 1,024, of which 128 leaf-backed
   * - Run lines of stages 7 and 8 (also ``RESERVE_L_m``)
     - 8 x 16 = 128
     - 8,192, leaf-backed 1,024
     - 1,024, of which 128 leaf-backed
   * - Fence lines of stages 1 to 6
     - 8 x 2 = 16
     - 24,576, 8,192, 4,096, 4,096, 1,024, 1,024
     - 256
   * - Fence lines of stages 7 and 8
     - 8
     - 1,024
     - 256
   * - Root run lines
     - 8 x 32 = 256
     - 16,384
     - 1,024
   * - Root fence lines
     - 8
     - 2,048
     - 256
   * - Record numbers
     - 8 x 15 = 120
     - 524,288 less the fixed records
     - the same

At the testbench's sizes the leaf-backed reserve of stages 1 to 6 (256) is larger than their 128
leaf-backed lines, so the leaf-backed check refuses every add with a level there. The testbench
therefore needs more leaf-backed lines or a reserve computed for fewer contexts (design review, row
58). Deadlock freedom needs a reserve of only one worst reservation per memory, because a waiting
reservation holds no lock (see the protocol models). The reserve of eight lets eight changes at full
load hold their budgets at once.

Each memory has an owner register. A reservation answered ``WAIT`` becomes the owner of every memory
in which it is short, if that memory has no owner. A reservation of another requester with budget in
an owned memory is answered ``WAIT`` without a check and takes no ownership, so an owner is never
held back by a later owner and owners form no cycle. The owner is cleared when its requester is
granted, and every reservation that waits is then answered again before a new one is checked, so no
waiting reservation is overtaken by more changes than there are other contexts. A wait holds back
later reservations only in the memories where it is short. A ``WAIT`` also asks the epoch tracker
to close the open epoch, so deferred units come back without a flip.

The root share goes with the change's edit to the root publisher. The publisher builds the folded
rebuild of its flip from the shares of the edits it folds and returns what the rebuild does not use,
so it never waits for root lines while a context holds locks behind it. A root-level change reserves
the same share at issue. Until the share is built, the publisher keeps its own root reservation,
which waits and never fails.

The supply term counts only free and deferred units, so a change in flight is counted twice while it
holds units that it has allocated and not yet published: once in its charged growth and once as
allocated units. An add can then fail with ``CAPACITY`` while its growth fits (design review, row 56).

Ports
^^^^^

.. list-table:: ``kl_node_alloc`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``i_reserve_valid``, ``o_reserve_ready``
     - In, out
     - 1
     - Reservation handshake. One reservation is answered at a time.
   * - ``i_reserve_requester``
     - In
     - 4
     - Context 0 to 7, or 8 for the root publisher.
   * - ``i_reserve_count``
     - In
     - ``NUM_CLASSES`` x ``RESERVE_W``
     - Budget per class slot. The piece slots of a pool are summed into one line budget.
   * - ``i_reserve_growth``
     - In
     - ``NUM_CLASSES`` x ``RESERVE_W``
     - Worst growth per class slot, charged when the check passes.
   * - ``i_reserve_check``
     - In
     - 1
     - Check capacity: first ask of an add or modify.
   * - ``o_reserve_granted``, ``o_reserve_wait``, ``o_reserve_capacity``
     - Out
     - 1 each
     - The answer. ``CAPACITY`` only with ``i_reserve_check`` high.
   * - ``i_return_valid``, ``i_return_count``, ``i_return_growth``
     - In
     - 1, ``NUM_CLASSES`` x ``RESERVE_W`` twice
     - Unused budget given back, and the charged growth released once when the change is published
       or fails.
   * - ``o_unit_valid``, ``o_unit``
     - Out
     - ``NUM_CLASSES``, ``NUM_CLASSES`` x ``UNIT_W``
     - The unit offered per class. A pool class offers the piece in its one-entry buffer.
   * - ``i_alloc``
     - In
     - ``NUM_CLASSES``
     - The offered unit is taken at this edge.
   * - ``i_free_valid``, ``o_free_ready``
     - In, out
     - 1
     - Free handshake.
   * - ``i_free_class``, ``i_free_unit``
     - In
     - ``CLASS_W``, ``UNIT_W``
     - The unit freed. A fence format frees one fence line, and every run line is freed on its own.
   * - ``i_free_deferred``
     - In
     - 1
     - The unit was reachable and waits for the grace period of the current epoch.
   * - ``i_epoch``, ``i_drain_valid``, ``i_drain_epoch``
     - In
     - ``epoch_t``, 1, ``epoch_t``
     - Epoch tracker state.
   * - ``o_advance_request``
     - Out
     - 1
     - Close the open epoch (a waiting reservation or a nearly full deferred FIFO).
   * - ``o_deferred_any``
     - Out
     - 1
     - Some class holds a deferred unit (registered), for the dispatcher's aside set.
   * - ``i_select``, ``o_free_count``, ``o_deferred_count``
     - In, out
     - 8, 32, 32
     - CSR counts by class number (``FREE_SELECT`` below).
   * - ``o_corrected``, ``o_fatal``
     - Out
     - 1
     - A corrected word, or an uncorrectable word in a mask, summary or list RAM, which stops changes
       with the fatal status.

A pool carves an entry into a class's buffer only while the budget that granted reservations hold
in that memory exceeds the units already in its buffers, so a buffered unit never takes space that no
reservation covers. When returns make the held budget smaller than the buffered units, a buffered
unit goes back to the pool through the pipeline as a free. Plain classes take category F first and
lend L, and the leaf-backed class takes only L.

A unit (``alloc_unit_t``, 21 bits) is a ``node_ptr_t`` in memories 0 to 17 and a record number in
memory 18, in bits 19:0 with bit 20 zero. Record numbers need ``RECORD_W`` (20) bits, because
``RECORD_COUNT`` is 655,360 at the full size, and the 17-bit line field of a node pointer would cut
them. ``node_ptr_t`` is used only for node memories.

.. list-table:: ``FREE_SELECT`` values (class numbers of ``kl_update_pkg``)
   :header-rows: 1

   * - Value
     - ``FREE_COUNT``
     - ``DEFERRED_COUNT``
   * - 5s, walk stage s + 1 (s = 0 to 7), quarter class
     - Free quarters of the pool, a whole line counting 4
     - Deferred quarters of the pool
   * - 5s + 1, half class
     - Free aligned halves in partial lines
     - 0
   * - 5s + 2, line class
     - Whole free lines of category F
     - 0
   * - 5s + 3, leaf-backed line class
     - Whole free lines of category L
     - 0
   * - 5s + 4, fence class
     - Free fence lines, never-used ones included
     - Deferred fence lines
   * - 40, 41, 42 (root quarter, half, line)
     - As for a stage: free quarters, free aligned halves in partial lines, whole free lines
     - Deferred quarters, 0, 0
   * - 43 (root fence)
     - Free root fence lines, never-used ones included
     - Deferred root fence lines
   * - 44 (record numbers)
     - Free record numbers, never-used ones included
     - Deferred record numbers
   * - 45 to 255
     - 0
     - 0

Conservation
^^^^^^^^^^^^

For every memory, allocated plus free plus deferred plus buffered equals capacity, counted in
quarters for a pool and in units for a list, at every edge. Free is the number of set mask bits,
deferred the quarters in the deferred FIFO, buffered the quarters in the offered buffers, which count
as held by reservations, and allocated the quarters taken and not yet freed. Conservation, single
allocation and reuse only after the grace period are proved with carving and merging at a small size
(``make formal``), once the pool is built.

Fragmentation margin
^^^^^^^^^^^^^^^^^^^^

A pool can refuse a line while it holds free quarters in partial lines. The capacity check counts
only whole lines, and deferred whole lines, as supply, so quarters and halves freed from partial
lines add to it only once their line is whole again. The capacity model counts quarter and half
nodes packed four and two to a line and adds a fragmentation margin of one eighth of those lines.
Beside the nodes, every memory keeps its reserve ``RESERVE_m`` (in a walk stage's pool these are
leaf-backed lines, counted once for both limits) and room for the units that one grace period
defers, which are the same units again because a change unlinks at most what it rebuilds. The
margin is an allowance, not a bound (design review, row 41). The full-size defaults are chosen so
that the capacity shape fits with these margins (see the verification plan's Capacity section).

Publication and reclamation
---------------------------

The update side is described here as far as its rules bind the lookup side and the tests. Units that
are not built yet are listed in the README's known issues.

Versions
~~~~~~~~

Every table version of a VRF is published by one bank flip, which switches both families. A change
writes every line it alters into free lines, from its own cluster up to the compact root or overlay,
and the flip makes them reachable together. Reachable walk lines, compact roots and overlays are never
rewritten. Next-hop and ECMP lines are not versioned and change by single writes. The write-slot
scheduler releases a flip only after every line that the flip makes reachable has been written.

Epochs
~~~~~~

The epoch tracker keeps four epochs and an in-flight counter for each. A lookup is counted in the
current epoch from its admission until its next-hop read. After a flip the tracker advances to the
next epoch as soon as that epoch's count is zero, without waiting for another flip, and flips never
wait. Live epochs therefore form one contiguous window, and an epoch that is no longer current drains
within 91 cycles, the recirculated lookup's last read, because the pipeline never stalls. A
recirculating lookup is not released at the end of its first pass, so no line that either pass can
read is reused before its next-hop read.

A reservation that the allocator answers with wait, from a change context or from the publisher,
also makes the tracker advance, by the same rule as a flip (only into an epoch whose count is zero),
so an epoch can close without a flip. The request is held like a flip's until the advance is made. Units
freed deferred after the last flip sit in the open epoch, and without this they would wait for the
next flip, which the waiting change itself may be holding back. Closing an epoch early is safe
because a deferred free is presented only after the flip that unlinked the unit, so every lookup
that can still reach the unit was admitted in that epoch or an earlier one. A unit that tracks
flips by epoch must therefore start every epoch with the flips seen before it, so that the drain of
an epoch without a flip never reports an older count.

Free lists
~~~~~~~~~~

Walk fence lines, root fence lines and record numbers each have a FIFO free list filled behind a
watermark of units never used, so a list never overflows and needs no initialization. The record
list's entries, those waiting for their grace period included, are ``RECORD_W`` (20) bits wide. A
unit
unlinked by a flip is appended to its list's tail. Entries are not compared with epoch tags when
they are allocated, because a tag is reused every four epochs and a unit freed long ago could carry
the number of the current epoch and look busy while traffic keeps that epoch's count above zero.
Instead, when an epoch closes, the tail of every list and of every pool's deferred FIFO is recorded,
and when that epoch and every older one have drained, the list's safe pointer moves to the recorded
tail. List entries ahead of the safe pointer can be allocated, and deferred FIFO entries ahead of it
are released into their pool.

The allocator's answers, and the reserves that decide ``CAPACITY``, are given under Reservations in
the pool allocator. ``CAPACITY`` is also returned by the root builder for a run list of more than
512 runs, and by the publisher for a staged edit whose chain lacks room. A deferred free is
presented no earlier than the edge that writes the flip which unlinked the unit. A unit that was
never reachable (from a failed change) is freed at once.

Decisions from the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The models of the publication protocol (``doc/protocol_model.rst``) needed these rules. A change
takes its places in the order of its nodes at issue, in command order, including a change that still
reserves and one that ends in a capacity error, because otherwise a later delete can overtake an
earlier add. A change issues, and reserves, only when it is first in the order of every node whose
record or header it changes, because a change that holds a budget while it waits for its place
deadlocks against the change ahead of it that needs that budget. Its first lock is taken only after
its reservation is granted. After each lock a change reads the node's existence and newest pointer
again, and releases its locks only after its records and node writes are done, because a change that
planned from its walk creates a cluster twice, and one that copies a line still queued puts back an
old version. The allocator never hands out a line whose previous write is still queued. The drained
state used by the next-hop barrier and by a released direct root is a flag set when that epoch
retires, never a later comparison of epoch numbers. Nodes built and then replaced inside one
transaction also go on the transaction's chain. A reservation that waits holds no lock, because a
lock holder that waits for units which a granted change holds while that change waits for the lock
is a deadlock. When an owner is cleared, every waiting reservation is answered again before a new
one, because otherwise a later reservation can overtake a waiting one without bound. The root share
travels with the edit, because a publisher that reserves its own root lines waits while contexts
hold locks behind it. A change that ends without an edit is reported in the order of the publisher's
answers, because it otherwise completes before an earlier change of its node is published. A /8
sub-record that a failed change linked keeps its record number until it is unlinked, because until
then the top record names it.

Transactions
~~~~~~~~~~~~

A begin takes effect only after every earlier command of its VRF has completed, and later commands
of the VRF wait aside until it has taken effect (see the fences of the dispatcher). Inside a transaction a change is built normally and staged in
the pending descriptor, compact root or overlay, and it releases its lock and context and posts its
completion once staged. A live node that a staged change replaces is still reachable from the live
root until the commit flip, so it is kept on a per-transaction chain (in host memory) and counted as
allocated. After the commit flip the chain is moved to the free lists under the epoch current at that
flip. Commands of the VRF after a commit wait aside until its flip.

Direct roots
~~~~~~~~~~~~

A direct-root VRF changes its direct entries only through its overlay. Once a flip's grace period has passed, a background
drain applies each overriding run to the entries under it by read-modify-write in write slots, which
changes no lookup's result, and a later overlay rebuild drops the drained runs.

A change of a prefix P of length L becomes an override over P's range with scope L, and a leaf that
is P's own for an add or modify and the next shorter covering prefix's (possibly none) for a delete.
A stage-1 pointer change of one /16 becomes an override with scope 0, no leaf and child mode replace
or clear. When a newer override N lands on an older run O, the two compose into one run: the scope is
the larger of the two, the leaf is N's where O has no leaf or O's leaf length is at or below N's
scope and O's otherwise, and the child is N's unless N's mode is pass. A pass run composes as an
override with scope 0, no leaf and child mode pass. Equal neighbouring runs are merged, and an edit
that would leave more than 512 runs is refused with ``CAPACITY`` and changes nothing. A compact root
is the same list with every run at scope 16. A direct root stays owned by its VRF and family, with
its last overlay, until the VRF's tables are empty, every overriding run has drained and no entry
holds a leaf or a child. A VRF configuration that would give the root to another VRF or family, or
change the VRF's root kind, before then fails with ``BUSY``, and a refusal for the runs of an
overlay queues its drain, so the host can configure again once the drain has published (see Giving
up a direct root in the root publisher).

No drain is captured or published while the VRF has an open transaction, so every staged edit of a
direct-root VRF stays in its overlay until the commit. An edit adds at most two runs. A drain
captured before the begin can still be walking, and its publication then waits for the commit, so
the overlay can hold more than ``DRAIN_THRESHOLD`` (128) runs when a transaction begins. A staged edit is refused with ``CAPACITY``, and changes nothing, when the
overlay would pass 512 runs or when the chain lacks room for its units as above, whichever comes
first. Once the overlay is a fence node, each staged edit puts up to 33 replaced root lines on the
chain beside its unlinked units, so at ``CHAIN_DEPTH`` 271 the chain is the limit that a transaction
meets, and the run limit is reached only with a deeper chain. The change whose edit is refused
fails as any failed change does,
and the edits staged before it are published by the commit.

Host routes (build B)
~~~~~~~~~~~~~~~~~~~~~

Host routes are versioned by generation instead of by copying, as the host-route table section
describes. The publisher writes its descriptors as in build A, and ``kl_host_generation`` steps a
VRF's host-route generation with the commit flip that publishes its staged host routes.

Cluster formats and leaf lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every cluster of an 8-bit stride fits in one node, whatever its mix of runs, children and covering
matches. The builder counts the entries that the packed formats need: one per run, one more for each
run that has both a child and a match from a shorter prefix of the cluster (the attached entry), and
one for the header. Up to 4 entries give a quarter node, up to 8 a half node, and up to 16 a line
node. A larger cluster becomes a fence node, which takes exactly one entry per run, so its at most
256 runs always fill at most 16 run lines of 16 entries. The header of a fence node is kept in the
fence line.

A fence node whose runs include a child with a match of its own stores that match outside the run
line, because an attached entry would cost a second slot. Each walk stage has a leaf memory of
``STAGE_LEAF_LINES`` lines, read at the run offset with the same line address as the run memory. A
leaf line holds 16 ``walk_leaf_t`` values, leaf i for entry i of the run line at that address, in
four 84-bit words with SECDED each (word q holds leaves 4q to 4q + 3, leaf i in bits 21(i mod 4) + 20
down to 21(i mod 4)). Only run lines 0 to ``STAGE_LEAF_LINES`` - 1 have a leaf line (leaf-backed run
lines). A run line of a fence node that holds at least one child with leaf is allocated as a
leaf-backed line, and its whole leaf line is written with it, by the builder or by an ancestor copy
alike. The other run lines of the node, and every other node, are allocated as ordinary lines or
pieces and never touch the leaf memory, even when the pool lends them a leaf-backed line. Leaf-line writes go through the node port of
the write-slot scheduler like run-line writes, so a flip is never released before them. A header is
counted only when the parent cluster has a prefix of its full length over the child, so a cluster
of 16 runs without one is a line node.

A lookup reads the leaf line in the same cycle as the run line and uses it only when the selected
entry is a child with leaf, in which case the word that holds that entry's leaf is checked and an
uncorrectable error in it ends the walk with the ECC-error flag. An error in any other word of the
leaf line is neither used nor counted as a lookup error. The leaf memory has its own write-slot port
with the same write-slot cycle as the run memory of its stage. A selected child with leaf always lies
in a run line below ``STAGE_LEAF_LINES``, and the walk stage asserts it.

The leaf memory was chosen over a leaf line beside every run line because it adds storage only where
dense clusters need it. The alternative costs 336 data bits beside every 512-bit run line, which
raises the coded run memory by about two thirds, while leaf memories of one eighth of the run lines
add about 8% to it, and the node memory per route changes only for run lines that hold a child with
a leaf. The pool lends leaf-backed lines to other nodes only above ``LEAF_RESERVE`` free ones, so a
table without such clusters still uses them, and a table with many of them meets ``CAPACITY`` only
when the leaf-backed lines themselves run out. One route
change still rewrites at most two nodes, because a covering leaf stays inside its own cluster.

Cluster builder
~~~~~~~~~~~~~~~

``kl_cluster_builder`` expands a loaded cluster in one pass over its 256 addresses, one address per
cycle, and writes each run into two layouts at once: the packed line of a quarter, half or line node
and the run lines of a fence node. The result is presented when the expansion has drained and stays
until the emission request takes it.

.. list-table:: Result
   :header-rows: 1

   * - Output
     - Value
   * - ``o_result_format``
     - Quarter, half or line when the packed entries and the header number at most 4, 8 or 16,
       otherwise fence.
   * - ``o_result_entries``
     - The packed entries with the header for a quarter, half or line node, the number of runs for a
       fence node.
   * - ``o_result_run_lines``
     - Run lines of a fence node, one per 16 runs rounded up, and 0 otherwise.
   * - ``o_result_leaf_lines``
     - Bit j is set when run line j of a fence node holds a child with leaf. It is 0 for the other
       formats.
   * - ``o_result_leaf``
     - At least one bit of ``o_result_leaf_lines`` is set.
   * - ``o_result_capacity``
     - Never set, because 256 runs always fill at most 16 run lines. The port is kept and asserted
       low.
   * - ``o_result_error``
     - An uncorrectable error in the builder's prefix or child memory. The node must be discarded.

The engine allocates the run lines flagged in ``o_result_leaf_lines`` as leaf-backed lines and the
others as lines, and passes all of them with the emission request. A fence node is
emitted as its run lines in order, each flagged one followed at once by its leaf line, and then the
fence line, which carries ``o_line_last``. A leaf line has ``o_line_leaf`` set, the number of its run
line, the 336 leaf bits in the low bits of ``o_line_data`` with zeros above them, and all four word
enables set. The leaf of every entry that is not a child with leaf is written as zero. A smaller
node is emitted as one line with the enables of its quarters.

An ancestor copy keeps the kind of every entry and replaces the pointer of the child or child-with-
leaf entry at the changed address. The copy path has a line queue of its own and sends the copied
lines on ``o_copied_valid``, apart from the emitted lines, so a copy is accepted during an
expansion or an emission and neither waits for it. The builder never emits a leaf line for a copy,
so the engine copies the leaf line of every leaf-backed source run line into the leaf-backed line
it allocated for the copy, and the flip waits for that write like any other.
