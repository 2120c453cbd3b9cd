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

The admission register is loaded at edge n. The response register is loaded at edge n + 43, and the
response transfers at edge n + 44. The completion buffer holds a response whose turn has not come.

The 128-bit key holds an IPv4 address in bits 127:96 with bits 95:0 cleared by the front end. The
root consumes bits 127:112. Pass-1 walk stage k consumes bits 111 - 8(k - 1) down to 104 - 8(k - 1)
and its prefix lengths start at base 16 + 8(k - 1), so the stage's key byte is always the eight bits
below the base (bits 127 - base down to 120 - base). A recirculated IPv6 pass (not built yet) walks
stages 1 to 6 over bits 47:0 with bases 80 to 120.

Token
~~~~~

A ``walk_token_t`` leaves each stage in the cycle before the next stage's first sampling edge. It
holds the lookup (``lookup_t``: completion-buffer index, epoch, VRF, family, pass, key, hash), the
VRF's miss action, the best match so far (valid, result, length), the pointer of the next node (with
``walk_active``) and the ECC-error flag. A stage whose token has ``walk_active`` low, or has the ECC
error set, reads nothing and passes the token on unchanged.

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
quarters of 320 bits. A root fence line holds 16 ``root_fence_entry_t`` (valid, 16-bit boundary,
14-bit run line). The first entry of every root node has boundary 0.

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

A root fence read uses all four quarters of the fence line, and a root run read uses the node's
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
count is released at edge n + 43, after its next-hop read.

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
     - 4 x 128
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

Write-slot ports
----------------

Every memory of the lookup side has a write-slot port, driven by the write-slot scheduler. An access
on it must be presented in the memory's write-slot cycle and is sampled at the edge that ends that
cycle. A read's data, corrected, with a per-word uncorrectable flag, is returned in the cycle after
the next edge, together with a valid strobe.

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

Write-slot scheduler
--------------------

The scheduler keeps a queue of four requests for every memory and issues the head of each queue in
that memory's write slot. Request ports are ranked: node writes, ancestor-copy reads, the drain,
ECMP and next-hop traffic, and the scrubber, which enters only an empty queue. Memories whose slots
differ share a payload RAM (a lane), so one read of the lane's RAM per slot is enough. A request
issues at the earliest four cycles after it is accepted, and a read returns three cycles after its
slot cycle. All reads of one slot cycle return together, so a port gets at most one read per slot
cycle and the lane that goes first rotates every frame. A scrubber write-back is dropped unless the
scrubber's last read of that memory was the same line and nothing else wrote the line since.

Every write carries the group of the next flip. A flip leaves in the descriptor slot once every write
of its group has issued, so a flip never overtakes a write accepted before it, writes accepted at the
same edge count as earlier, and flips can follow each other every 16 cycles. The flip pulse drives
both the root stage's bank select and the epoch tracker.

Initialization
--------------

After reset the front end runs an index from 0 to the deepest RAM's line count minus one, one step
per cycle, on ``o_init_active`` and ``o_init_index``. Every unit writes the empty value of each of its
RAMs at that index while it is below the RAM's depth. The empty values are zero, except that a
descriptor is written with miss action drop and a next hop with action drop.

Update path
-----------

Commands leave the command FIFO through ``kl_cmd_dispatch``, which decodes and checks them, keeps
their order, and hands each to the unit that carries it out. Route changes go to one of eight change
contexts in ``kl_change_engine``. VRF configuration and transaction begin and commit go to
``kl_root_publisher``. Next-hop and ECMP writes go to ``kl_result_writer``. Every unit reports back
to the dispatcher, which posts the completion. Types shared by these units are in ``kl_update_pkg``.

Dispatch and ordering
~~~~~~~~~~~~~~~~~~~~~

The dispatcher takes commands in FIFO order and never reorders them. A route change is issued to an
idle context together with its lock key, which is the VRF, the family and the first 16 address bits
for a length above 16, and the VRF, the family and a root flag for a length of 16 or less. A change
whose key is held by a busy context waits at the head of the FIFO, and so does every later command,
because the lock is granted in command order. Changes with different keys run in parallel in up to
eight contexts. A route change to a VRF and family that is not enabled fails with ``BAD_COMMAND``
at the dispatcher. VRF configuration, begin, commit, and next-hop and ECMP writes wait until every
earlier command has completed, run alone, and complete before any later command is issued. A
next-hop or ECMP write also waits for the drained flag, which is cleared by every flip and set when
the epoch that was current at the last flip retires.

A change of a VRF with an open transaction is issued with its staged flag set. The dispatcher keeps
the enable bit of every VRF and family and the open-transaction bit of every VRF, updated from the
completions of configuration, begin and commit.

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
A /8 sub-record holds lengths 9 to 16 and points at the stage-1 cluster records of its /16s. A
stage-k cluster record holds the lengths of walk stage k and points at the stage-(k + 1) records.
Record numbers 2,048 to 4,095 are the run-list records of the root publisher, one per ``{vrf,
family}``, holding the current compact root or overlay as run r (``root_entry_t``) in bits 79:0 of
beat r. Record numbers from 4,096 up are allocated from the record class. A new record is opened
empty in the cache and is not read from host memory.

Change contexts
~~~~~~~~~~~~~~~

A context first reserves the worst case of lines its change can need, then walks the records from
the top record down, reading one child record word per level, to the record of the target cluster.
On the way it opens a missing /8 sub-record or cluster record for an add, taking a new record number.
Creating a sub-record reads and writes the top record's child record word under one mutex shared by
all contexts. The target record's position word decides between ``EXISTS``, ``NOT_FOUND`` and the
change.

For a length above 16 the context loads the target cluster into the cluster builder from its
position words (with the changed word substituted) and child node words, and the header from the
parent record's full-length position word at the cluster's address (none at stage 1). It emits the
new node into allocated lines through the node port of the write-slot scheduler. When the changed
prefix has the cluster's full length and its address has a child, the child is rebuilt instead,
because the leaf is its header. Every ancestor between the rebuilt node and stage 1 is copied from
node memory with one child pointer replaced, and the new stage-1 pointer is sent to the publisher as
an edit with scope 0 and child mode replace, or clear when the cluster became empty. A parent whose
child appears or disappears is rebuilt from its record rather than copied.

For a length of 16 or less the context edits the position word in the top record or the /8
sub-record and sends the publisher an edit over the prefix's range with scope equal to the length,
and the prefix's own leaf for an add or modify or the leaf of the longest shorter present prefix for
a delete, found by reading the position words of the shorter lengths. A length of 0 is a default
route edit.

Records are written only after the publisher reports the edit published or staged. The context then
frees the lines it unlinked, deferred, or hands them to the transaction's chain when staged, and
reports done. A failed change frees its new lines at once and writes no record.

Root publisher
~~~~~~~~~~~~~~

The publisher keeps its own copy of every descriptor together with the run count of its compact root
or overlay, and its own copy of the bank-select bits. It serves one edit or control request at a
time. An edit loads the run list from the run-list record into ``kl_root_builder``, applies the
edit, emits the new root node into allocated root lines through the node port, writes the list back
to the run-list record, writes both families' descriptors of the VRF into the pending bank, and asks
the scheduler for the flip. It reports done after the flip leaves the scheduler and frees the
replaced root lines deferred. A staged edit writes the pending descriptors and stops before the flip.
Commit flips and frees the chain. The chain of an open transaction is a FIFO of 256 units, and at
most four transactions are open at once (a fifth begin fails with ``BUSY``). A staged change whose
unlinked units do not fit the chain fails with ``CAPACITY``.

Allocation classes
~~~~~~~~~~~~~~~~~~

Each walk stage has five classes (quarters, halves, lines, leaf-backed lines and fence lines), the
root node memory four (quarters, halves, lines and fence lines), and record numbers one. Run lines 0
to ``STAGE_LEAF_LINES`` - 1 are leaf-backed, the next eighth of the rest hold quarters, the next
quarter of the rest halves, and the remainder whole lines. The root run lines are split the same way
without leaf-backed lines. ``FREE_SELECT`` numbers the classes as 5(k - 1) + c for stage k (c = 0
quarter, 1 half, 2 line, 3 leaf-backed line, 4 fence), 40 to 43 for the root node memory, and 44 for
record numbers.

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
within the recirculated latency (about 85 cycles) because the pipeline never stalls.

Free lists
~~~~~~~~~~

Each class of each memory (quarters, halves, run lines and fence lines of every stage, the same classes
of the root node memory, and record numbers) has a FIFO free list filled behind a watermark of units
never used. A line unlinked by a flip is appended to its list's tail. Entries are not compared with
epoch tags when they are allocated, because a tag is reused every four epochs and a line freed long
ago could carry the number of the current epoch and look busy while traffic keeps that epoch's count
above zero. Instead, when an epoch closes, the tail of every list is recorded, and when that epoch
and every older one have drained, the list's safe pointer moves to the recorded tail. Entries ahead
of the safe pointer can be allocated. Allocated plus free plus deferred units equal the capacity of
every class at all times.

A change reserves its worst-case lines before it takes its lock. When free and deferred units together
cannot cover the reservation, it fails with ``CAPACITY``. When they can but the free units that no
other change has reserved cannot, it waits while holding nothing. A deferred free is presented no
earlier than the edge that writes the flip which unlinked the unit. A unit that was never reachable
(from a failed change) is free at once when its class has no deferred units, and otherwise joins the
open epoch's deferred units, so each class stays one FIFO. ``FREE_COUNT`` includes reserved and
never-used units. Conservation, single allocation and reuse only after the grace period are proved
for the allocator at a small size (``make formal``).

Decisions from the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The models of the publication protocol (``doc/protocol_model.rst``) needed these rules. The /16 lock
is granted in command order, including to changes still reserving lines and to changes that end in a
capacity error, because otherwise a later delete can overtake an earlier add. The allocator never
hands out a line whose previous write is still queued. The drained state used by the next-hop
barrier and by a released direct root is a flag set when that epoch retires, never a later comparison
of epoch numbers. Nodes built and then replaced inside one transaction also go on the transaction's
chain.

Transactions
~~~~~~~~~~~~

A begin takes effect only after every earlier change of its VRF is published, and later changes of
the VRF wait until it has taken effect. Inside a transaction a change is built normally and staged in
the pending descriptor, compact root or overlay, and it releases its lock and context and posts its
completion once staged. A live node that a staged change replaces is still reachable from the live
root until the commit flip, so it is kept on a per-transaction chain (in host memory) and counted as
allocated. After the commit flip the chain is moved to the free lists under the epoch current at that
flip. Changes after a commit wait until its flip.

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
that would leave more than 256 runs is refused without a change. A compact root is the same list
with every run at scope 16. A direct root stays owned by
its VRF, with its last overlay, until every overriding run has drained and the grace period after the
last drain write has passed. A VRF configuration that would give the root to another VRF, or change
the VRF's root kind, before then fails with ``BUSY``.

Host routes (build B)
~~~~~~~~~~~~~~~~~~~~~

A host-route entry carries the generation that added it and, once removed, the one that removed it.
Generations are 18 bits and wrap, so an entry is not left in that form. After an add's flip and grace
period the entry is rewritten as permanently visible, and after a removal's it is cleared. Both
rewrites finish within 2^16 flips of the VRF, well before half the generation range has passed, and a
VRF's flips wait for the oldest unfinished rewrite when that bound would be reached.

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
down to 21(i mod 4)). Only run lines 0 to ``STAGE_LEAF_LINES`` - 1 have a leaf line, and they form
their own allocation class (leaf-backed run lines). A fence node that has at least one child with a
leaf takes all its run lines from that class, and the builder writes a leaf line for each of its run
lines that holds such an entry. Every other node uses the ordinary classes and never touches the leaf
memory.

A lookup reads the leaf line in the same cycle as the run line and uses it only when the selected
entry is a child with leaf, in which case the word that holds that entry's leaf is checked and an
uncorrectable error in it ends the walk with the ECC-error flag. An error in any other word of the
leaf line is neither used nor counted as a lookup error. The leaf memory has its own write-slot port
with the same write-slot cycle as the run memory of its stage.

The leaf memory was chosen over a leaf line beside every run line because it adds storage only where
dense clusters need it. The alternative costs 336 data bits beside every 512-bit run line, which
raises the node memory per route of the paper-shaped tables by about two thirds, while with leaf
memories of one eighth of the run lines the macro area of the walk stages grows by about 8% and the
measured node memory per route changes only for fence nodes that hold a child with a leaf. One route
change still rewrites at most two nodes, because a covering leaf stays inside its own cluster.
