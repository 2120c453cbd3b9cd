Protocol models
===============

The publication and reclamation protocol is checked in two Murphi models, written before the RTL of
the root publisher, the write-slot scheduler, the epoch tracker and the node allocator, and the
ordering of route changes per node in a third. The message model treats the command front end, the
change contexts, the root publisher, the write-slot scheduler, the epoch tracker, the allocator and
the lookups as units that exchange messages, with no notion of time. The pipeline model runs the
lookup pipeline and the write-slot scheduler edge by edge with the slot counter, the write slots,
back-to-back flips and a recirculating lookup. The node-lock model runs the dispatcher's locks,
waiting set and fences against two change contexts, with their reservations and the changes that
fail. All three are checked with rumur, the explicit-state Murphi checker of the Debian package of
that name.

Every run of the design passes. Each rule that the models check was then removed in turn, and every
removal gives a counterexample, except that the last ``make model-variants`` found no error in
``messages_tag_compare`` after 1,031,034 states, where a liveness violation is expected. That
variant has not been examined again. ``messages_tag_compare_stopping``, which must find no error,
did so after 1,728,883 states in 221 seconds, where the run before stopped it at the 300-second
limit.
These counterexamples, and the rules they led to, are listed under
`Findings`_, and each one is written as a directed test under `Cases for the testbench`_.

Running the models
------------------

``make model`` generates each run from its source with the run's constants, translates it with
rumur, compiles the verifier with ``cc -O2 -mcx16`` and executes the verifiers one after another,
each on two threads. The target fails when a run reports an error, a deadlock or a liveness
violation, or does not finish within 300 seconds. ``make model-variants`` builds each variant, which
is a run with one rule of the design removed, and fails unless every variant reports the check given
for it below. Both targets work in ``build/model`` and run outside CI. The times in the table are
those of the last runs, on a machine shared with other builds. The node-lock runs and variants were
run last with the reservation rule, one after another from the verifiers that ``make`` builds, each
with the target's time limit; the message and pipeline runs were not run again then and keep the
figures of the ``make model`` before it, which took 416 seconds together, compilation not counted.
``messages_transactions`` has taken up to 300 seconds, the limit, on a busier machine.

.. list-table:: Runs of the design, two threads each
   :header-rows: 1

   * - Run
     - Host commands
     - Size
     - Lookup traffic
     - States
     - Time
   * - ``messages_reclaim``
     - IPv6 route changes, next-hop writes, without limit
     - 1 VRF, 4 lines
     - may stop, or never stops
     - 725,242
     - 67 s
   * - ``messages_families``
     - IPv4 and IPv6 route changes, without limit
     - 1 VRF, 3 lines, 1 command outstanding
     - never stops
     - 352,901
     - 34 s
   * - ``messages_transactions``
     - IPv6 route changes, next-hop writes, begin and commit, up to 8 commands
     - 1 VRF, 3 lines
     - never stops
     - 1,880,251
     - 128 s
   * - ``messages_direct``
     - IPv4 route changes and root configuration, without limit
     - 2 VRFs, 1 direct root
     - never stops
     - 435,338
     - 51 s
   * - ``pipeline``
     - route changes at every level, descriptor-only changes
     - 2 lines per memory, 1 recirculating lookup
     - full rate
     - 256,071
     - 21 s
   * - ``nodes_paths``
     - route changes of four prefixes in S, C0's header, C0 and C1, without limit
     - 3 nodes, 2 contexts, 2 waiting entries
     - none
     - 460,327
     - 20 s
   * - ``nodes_fence``
     - route changes in C0 and C1, begin and commit, without limit
     - 3 nodes, 2 contexts, 2 waiting entries
     - none
     - 93,001
     - 4 s
   * - ``nodes_waiting_full``
     - as ``nodes_paths``
     - 3 nodes, 2 contexts, 1 waiting entry
     - none
     - 422,491
     - 17 s
   * - ``nodes_reservations``
     - route changes in S, C0's header and C0, without limit, reservations that wait
     - 3 nodes, 2 contexts, 2 commands outstanding, pools of 3, 3 and 4 units with a reserve of 1
     - none
     - 730,098
     - 50 s
   * - ``nodes_stage_full``
     - as ``nodes_reservations`` with 3 commands outstanding
     - stage pools of 2 units without a reserve (one unit over the largest table)
     - none
     - 264,274
     - 17 s
   * - ``nodes_failures``
     - route changes in S and C0, repeated adds and deletes, edits refused by the publisher, without limit
     - as ``nodes_reservations``
     - none
     - 741,476
     - 46 s

Message model
-------------

Contents
~~~~~~~~

The host pushes commands into the command FIFO. The dispatcher takes them in order and hands an IPv6
route change to a change context, and a root-level change, begin, commit or root configuration to
the root publisher of its VRF. A next-hop write is applied by the dispatcher itself. A context
reserves a node line, takes its /16 lock, reads its record (a step that may be delayed without
bound, standing for host-memory latency), queues the node write at the scheduler and sends the
pointer update to the publisher. The publisher applies the update to its own copy of the pending
version. Outside a transaction it writes both families of the pending descriptor bank, requests the
flip and answers the context after the flip report. Inside a transaction it stages the change and
answers at once. The scheduler performs queued node writes in any order and releases a flip when
every line that the flip makes reachable has been written. At the flip the lines it unlinks go to
the tail of the free list, and the epoch tracker advances when the next epoch is free. A context
whose reservation finds only deferred lines also asks the tracker to advance, with no flip. A lookup is
admitted with the current epoch, reads the active descriptor and, for a direct root, the direct
entry in the same step, then reads its node line and its next hop, and leaves its epoch count.

A message that its receiver does not expect in its present state is an error: a pointer update from
a context that is not waiting for one, a second pointer update under one /16, a second flip request
for one VRF, a flip report to a publisher that is not flipping, a change answer to a context that is
not waiting, a node write to a line with a write already queued, and a completion without an
outstanding command.

Each VRF has two tables. The IPv4 table holds one root-level prefix, kept as the leaf of the compact
root or, on a direct-root VRF, in the direct entry under an overriding run of the overlay. The IPv6
table holds one prefix in one stage-1 node line under one /16. A route is absent or points at next
hop A or B, so an add, a modify and a delete are the three changes of a table. The compact root and
the overlay are part of the descriptor in the model, and node lines form one class with one free
list.

.. list-table:: Sizes of the message model
   :header-rows: 1

   * - Item
     - Size
   * - VRFs
     - 1, or 2 in ``messages_direct``
   * - Node lines
     - 1 to 4
   * - Lookups in flight
     - 2
   * - Change contexts
     - 2
   * - Epochs
     - 4
   * - Command FIFO
     - 1 entry, at most 2 commands outstanding
   * - Direct roots
     - 1

Two kinds of lookup traffic are modelled. Traffic that may stop admits and retires lookups
independently, so every epoch count can fall to zero. Traffic that never stops admits a new lookup in
the same step as each retirement, so two lookups are always in flight and the current epoch's count
stays above zero. A model with only the first kind cannot show a reclamation rule that waits for the
current epoch to drain, because the count eventually falls to zero.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - How it is checked
   * - No line is rewritten while reachable
     - A node write asserts that no active descriptor and no lookup that has read its descriptor but
       not yet its node points at the line. Every line is either in the free list or held by a
       context, a publisher copy, an active descriptor, a flip's unlink list or a transaction chain,
       and never both.
   * - A lookup sees exactly one version
     - Every descriptor carries the value of its version. The lookup's node line and, for a direct
       root, the direct entry must give that value.
   * - Never a newer version and then an older one
     - When a lookup reads the bank that was written last for its family, the other bank of that
       family is marked stale until it is rewritten. Reading a stale bank is an error.
   * - Order under one /16
     - Changes of one /16 complete in command order, failures included.
   * - Barrier
     - A next-hop write finds no earlier command outstanding, and no lookup in flight whose route has
       changed since its descriptor read and uses the rewritten next hop.
   * - Transactions
     - A change outside a transaction completes only after its flip, and a change inside one is
       never published before its commit.
   * - Direct roots
     - A drain never writes a direct root owned by another VRF, and lookups of the new owner see
       only its own routes.
   * - Epochs
     - Counts match the lookups in flight, only live epochs have lookups, and the tracker never
       advances into an epoch with lookups.
   * - Deadlock and progress
     - From every reachable state a state with no command outstanding is reachable (rumur's
       ``liveness``), under both kinds of traffic. A state with no enabled rule is an error too.

Cover properties confirm that the runs reach the cases that matter: a change waiting for a deferred
line, a capacity failure, a lookup reading a line that waits in the free list, four live epochs, a
staged change that replaced a live node, a direct root held for its drain, a reassignment meeting a
held direct root, and a next-hop write waiting for a drain.

Pipeline model
--------------

The pipeline model is one rule per clock edge. At each edge the memories sample the lookups at their
offsets, the scheduler writes each memory in its write slot, the flip is performed in the
descriptor memory's write slot, a new change may reserve its lines, the lookup at the next-hop
offset leaves its count or recirculates, a lookup is admitted, and the epoch tracker retires drained
epochs and advances after a flip. The choices at each edge are the kind of the admitted lookup and
the change that the updater starts.

Timing
~~~~~~

A frame is 4 edges in the model instead of 16, with the admission bubble in slot 3, and the pipeline
keeps five memories.

.. list-table::
   :header-rows: 1

   * - Memory
     - Offset in the design
     - Offset in the model
     - Write slot in the model
   * - Descriptor (flip)
     - 1
     - 1
     - 0
   * - Root (fence, direct entry and run)
     - 3 and 5
     - 3
     - 2
   * - Walk stage 1 (fence and run)
     - 7 and 9
     - 5
     - 0
   * - Walk stage 2 (fence and run)
     - 11 and 13
     - 7
     - 2
   * - Next hop
     - 41
     - 9
     - 0

The write slot of the memory at offset d is the slot (F - 1 + d) mod F, F being the frame length.
The abstraction keeps the interleaving of slot writes and lookup reads for these reasons.

* For any F and d that slot is the edge at which the memory would sample the bubble, so a write never
  meets a read of the same memory, and it falls between the reads of the lookups admitted just before
  and just after a bubble. The model asserts this at every read.
* The flip is a write of the descriptor memory, so the lookups that read the old bank are exactly
  those admitted before a bubble and those that read the new bank are those admitted after it, at
  any F.
* For every memory, the first read by a lookup of the new version comes one edge after that memory's
  first write slot following the flip, at any F.
* A recirculated lookup re-enters in an admission slot and reads its walk stages at the same offsets,
  so the three properties above hold for its second pass.
* What stresses the epochs is the number of flips within one lookup's life, since flips come at most
  once per frame. A single-pass lookup lives 2.25 frames in the model against 2.6 in the design, and a
  recirculated one about 4.5 frames against 5.3. That is enough to fill the four-epoch window while a
  recirculated lookup is in flight, which a cover property confirms.

What the abstraction loses is the spread of the memories' write slots over sixteen phases, here
two. A change writes each memory at most once and its flip waits for all of its writes, so the
order of the write slots moves the edge at which a flip is released, not whether it is safe.

A version is one chain of lines, one in each of the root and the two walk memories, reached through
the descriptor. A change at one level writes new lines from that level up to the root, a
descriptor-only change (a default route) writes none, and the lines it replaces go to the tail of
their memory's free list at the flip. A recirculated lookup reads the walk lines of its version
again in its second pass. Each memory has a free list with a safe pointer, so the model checks the
reclamation rule of the design.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - How it is checked
   * - A lookup reads exactly one version
     - A lookup keeps the lines of the version it selected at its descriptor read, and every later
       read asserts that the line has not been reallocated since.
   * - No line written while a lookup of a version containing it can still read it
     - A write asserts that neither the active version nor any lookup with a read of that memory
       still ahead holds the line.
   * - The flip follows every write it makes reachable
     - The flip is released only when no write of its change is queued. A write at the same edge as
       the flip counts as done.
   * - No memory read in its write slot
     - Asserted at every read.
   * - Epochs
     - Four epochs, counts equal to the lookups in flight, lookups only in live epochs, and an
       advance only into an epoch with no lookups. The flip has no epoch term in its condition, so
       flips never wait.
   * - Progress
     - From every state a state is reachable in which the updater is idle and every deferred line
       of every memory has become allocatable.

Node-lock model
---------------

Contents
~~~~~~~~

The node-lock model checks the ordering of route changes per node, written before the RTL of the
dispatcher's waiting set and lock table. It has one VRF and one /16 with its stage-1 cluster S and
two stage-2 children C0 and C1, and four prefixes: a short prefix of S (first lock S), the
full-length prefix of S at C0's address, which is C0's header leaf (first lock C0), a prefix inside
C0 (first lock C0) and one inside C1 (first lock C1). The host pushes adds and deletes of these
prefixes, and in ``nodes_fence`` begins and commits, into the head register. The dispatcher issues a
change whose first lock is free to an idle context, or places it in the waiting set, and examines the
waiting entries as the microarchitecture describes (ordered entries, ``behind`` and ``blocked``
bits, every release clearing every ``blocked`` bit). A begin or commit always waits aside and is sent
to the publisher once every earlier command has completed.

A context walks without locks, builds its deepest node from the records (C0's header from the record
of S), asks for the lock of S when it holds a child's lock, and copies the newest version of S, read
again after the lock, with its child's part replaced. An add that finds no /8 sub-record links one
into the top record on its walk. The publisher accepts the edit into its pending copy. The context
then writes its records, counts its node writes as done, and releases its locks. Outside a
transaction the publisher flips, and the engine reports contexts done in the order of acceptance.
Each step is one rule, so every interleaving of the contexts, the dispatcher and the publisher is
explored. A version of the /16 is the presence of the four prefixes, and a copy of S carries the
parts of C0 and C1 that it embeds.

The reservation runs (``nodes_reservations``, ``nodes_stage_full`` and ``nodes_failures``) add the
allocator. A change takes a place in the order of every node whose record or header it changes
(S for the short prefix, C0 and S for the header prefix, its cluster otherwise), and issues only
when it is first in each. At issue an add is checked for capacity on its worst growth (one unit per
level on its path and one root unit), and a change that passes reserves a budget of one unit per
level and one root share. The allocator answers grant or wait by the checks of the microarchitecture
counted in units, with owners, and every waiting reservation is answered again before a new one
once an owner is cleared. A granted change takes its first lock, which another change may hold as
an ancestor lock meanwhile. A unit is taken for each node that exists after the change, a level's
unused budget goes back once its plan is known, the nodes that the change unlinks are deferred at
the flip that publishes it, and the publisher builds the new root from the first share of a flip
and returns the others. Grace periods end at any time, per memory. ``nodes_failures`` adds changes
that end with ``EXISTS`` or ``NOT_FOUND`` and adds that the publisher refuses (the root run limit),
whose units are freed at once.

The capacity check of the design runs counts as supply the free and deferred units and the units
that changes in flight have taken and not yet published, which is the supply proposed in row 56 of
the design review. ``nodes_supply_unspent`` is the check with free and deferred units alone.

.. list-table:: Sizes of the node-lock model
   :header-rows: 1

   * - Item
     - Size
   * - Nodes
     - 3 (S, C0, C1)
   * - Change contexts
     - 2
   * - Waiting entries
     - 2, or 1 in ``nodes_waiting_full``
   * - Memories
     - Stage 1 (S), stage 2 (C0, C1) and root, of 3, 3 and 4 units with a reserve of 1 each
       (``nodes_stage_full``: 2, 2 and 4, stage reserves 0), in the reservation runs only
   * - Commands
     - at most 3 outstanding, sequence numbers restarting after every 4 commands once none is
       outstanding

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - How it is checked
   * - Lock ownership
     - No node lock has two holders, and an idle context holds none.
   * - No lost update
     - When the publisher accepts an edit, every prefix other than the change's own must have the
       value of the last accepted change of that prefix, so no header or copy puts back an old
       version. Outside a transaction and with no edit between acceptance and flip, the live version
       equals the accepted values.
   * - Order
     - A change completes only when no earlier change of the same node (by the design's node, not the
       first lock a variant forms) is outstanding in a context or the waiting set.
   * - Transactions
     - A flip other than a commit's never publishes a staged change.
   * - Units
     - Per memory, reserved units are free, free plus deferred plus taken plus published units
       equal the pool, the published table plus the charged growth leave the reserve whole, and a
       /8 sub-record linked into the top record is allocated.
   * - Reservations
     - No lock is held while a reservation waits or while the publisher lacks root units for an
       accepted edit. An add is refused with ``CAPACITY`` only when its growth does not fit beside
       the published table and the growth charged to changes in flight, and a delete never is. A
       waiting reservation is overtaken, in a memory where it was short, by fewer changes than
       there are other contexts.
   * - Deadlock and progress
     - No reachable state without an enabled rule (the host can always push or restart), and from
       every reachable state a state with no command outstanding is reachable.

Cover properties confirm that the runs reach sibling clusters locked at once, a header change
meeting a change inside its child, two adds both asking for S while it is missing, a change waiting
on C0 while another change removes C0, a begin pushed while an earlier change runs, and a full
waiting set with the head waiting. In the reservation runs they also confirm a reservation waiting
for a grace period holding only its places, another change holding its first lock as an ancestor
lock meanwhile, a header change waiting for its reservation with a change of S or C0 behind it, an
owner holding back a later reservation, a root share waiting for a deferred root unit, an add
refused with ``CAPACITY`` and a delete granted while adds of its memory are refused, and in
``nodes_failures`` a failed change waiting for an earlier change of its node to be published, and an
add whose edit the publisher may refuse after it linked the /8 sub-record. Its pool of two units
cannot hold two creators' reservations at once, so the cover of two changes creating S is left to
the other runs.

Findings
--------

The table gives the counterexample that each variant produces and the rule of
the design that prevents it. The variants of the message model run on ``messages_reclaim`` unless
stated.

.. list-table::
   :header-rows: 1

   * - Variant
     - Check that fails
     - Counterexample
     - Rule
   * - ``messages_tag_compare``
     - ``every command completes``
     - With free-list entries compared against epoch tags, a line freed four epochs earlier comes
       to the head with the number of the current epoch. Under traffic that never stops the count of
       that epoch never falls to zero and the next add waits for ever.
     - Safe pointer per free list, moved to the tail recorded at an epoch's close once it drains.
   * - ``messages_tag_compare_stopping``
     - none (passes)
     - The same rule raises no error when lookups may stop.
     - The progress check needs traffic that never stops.
   * - ``messages_barrier_early``
     - ``next hop rewritten before a lookup of its old route read it``
     - Add P via A, then delete P and write next hop A. A lookup that read the version with P is
       still in flight after the delete's flip when the write lands.
     - A next-hop write waits for the epoch current at the last earlier flip to drain.
   * - ``messages_release_early``
     - ``flip published a node line before it was written``
     - The first add of a prefix flips while its node write is still queued.
     - The scheduler releases a flip only after its lines are written.
   * - ``messages_lock_unordered``
     - ``changes under one /16 completed out of command order``
     - An add is still reserving its node line when a later delete under the same /16, which needs no
       line, takes the lock and completes first.
     - The /16 lock is granted in command order, to changes that still reserve lines and to changes
       that failed.
   * - ``messages_one_family``
     - ``a lookup read an older version after a newer one``
     - On ``messages_families``, an IPv6 add flips with only the IPv6 descriptor written. An IPv4 add
       then writes only the IPv4 descriptor into the other bank and flips, and IPv6 lookups see the
       IPv6 table without the add.
     - Every publication writes the pending descriptors of both families.
   * - ``messages_begin_early``
     - ``a change outside a transaction completed before it was published``
     - On ``messages_transactions``, add A waits for its record, begin takes effect, and A is then
       staged and completed although it was pushed before the begin.
     - A begin waits until every earlier change of its VRF is published. Later changes of the VRF
       wait until it has taken effect, and until a commit has flipped.
   * - ``messages_chain_none``
     - ``allocated plus free plus deferred equals capacity``
     - On ``messages_transactions``, a staged delete frees the live node of the prefix while the live
       root still points at it, so the node can be reused before the commit.
     - Replaced nodes stay on a per-transaction chain and are freed under the epoch current at the
       commit flip.
   * - ``messages_direct_early``
     - ``drain wrote a direct root owned by another vrf``
     - On ``messages_direct``, VRF 0 deletes its route and gives up the direct root, VRF 1 takes it,
       and VRF 0's pending drain then writes the entry under VRF 1.
     - A direct root stays owned until its drains are done and the grace period has passed, and a
       reassignment before then fails with ``BUSY``.
   * - ``nodes_header_target_first``
     - ``deadlock``
     - A change to the /24 of C0's address locks S and then asks for C0, while an add inside C0 holds
       C0 and asks for S.
     - A change to a cluster's full-length prefix over a child locks the child's name first, and
       locks are taken deepest-first along one path.
   * - ``nodes_header_unlocked``
     - ``changes of one node completed out of command order``
     - The /24 change locks only S. An add inside C0 pushed after it takes C0, and the two no longer
       share a lock. Given the other order of steps the add's copy of S puts back C0's old header
       (the lost modify of the review), but the order check fails first.
     - The same rule: the header change holds C0's lock.
   * - ``nodes_no_reread``
     - ``a change put back an old version of another change``
     - Adds inside C0 and C1 walk while S is empty. The first publishes S, and the second builds S
       from what its walk read and drops the first add (two creators of S).
     - After each lock a change reads the node's existence and newest pointer again and plans from
       that.
   * - ``nodes_release_early``
     - ``a change put back an old version of another change``
     - An add inside C0 releases C0 once its edit is accepted, before its record write. A /24
       change over C0 rebuilds C0's header from the stale record and drops the add.
     - Locks are released only after the change's records and node writes are done.
   * - ``nodes_head_passes``
     - ``changes of one node completed out of command order``
     - A change to C0 waits aside. C0's lock is freed, and a later change to C0 at the head takes it
       before the waiting entry is examined.
     - A head change goes aside when a waiting entry has its first lock.
   * - ``nodes_no_wake``
     - ``deadlock``
     - A waiting entry is marked blocked and nothing clears the mark, so it is never examined again.
     - Every release clears every ``blocked`` bit.
   * - ``nodes_grant_held``
     - ``a node lock has at most one holder``
     - An ancestor request for S is granted while a change with first lock S holds it.
     - An ancestor lock is granted only when no context holds it.
   * - ``nodes_done_unordered``
     - ``changes of one node completed out of command order``
     - Two changes to C0 are published by one flip, and the engine reports the later one done first.
     - The engine reports contexts done in the order the publisher accepted their edits.
   * - ``nodes_no_fence``
     - ``a change inside a transaction was published before its commit``
     - On ``nodes_fence``, an add inside C1 runs, begin is carried out at once, and an add inside C0
       is issued staged and accepted first. The earlier add's flip then publishes the staged add.
     - Begin and commit are fences of their VRF.
   * - ``nodes_lock_then_reserve``
     - ``deadlock``
     - On ``nodes_stage_full``, with the first lock taken at issue and the reservation after it, an
       add inside C0 holds C0 and the stage-1 budget, a delete in S holds S and waits for stage-1
       units, and the add waits for S.
     - A change reserves before its first lock, and a waiting reservation holds no lock.
   * - ``nodes_reserve_behind_place``
     - ``deadlock``
     - On ``nodes_stage_full``, a change reserves as soon as a context takes it, before it is first
       in its nodes' order. The header change waits for stage-2 units, a change of S is granted the
       last stage-1 unit and waits for its place behind the header change, which then needs that
       unit (review row 52).
     - A change issues, and reserves, only when it is first in the order of every node it changes.
   * - ``nodes_no_owner``
     - ``a waiting reservation was overtaken by more changes than there are other contexts``
     - Without owners, a change short in stage 1 waits while later changes are granted there each
       time units come back.
     - The owner rule.
   * - ``nodes_retries_unordered``
     - ``a waiting reservation was overtaken by more changes than there are other contexts``
     - The owner is granted and cleared, and a new reservation is checked before the waiting one is
       answered again, so it is overtaken again (review row 57).
     - Every waiting reservation is answered again before a new one once an owner is cleared.
   * - ``nodes_no_reserve``
     - ``deadlock``
     - With a stage-1 pool of one unit and no reserve, the first add fills it and every later change,
       deletes included, waits for ever for a budget.
     - Capacity on growth against a reserve of at least one worst reservation.
   * - ``nodes_root_unreserved``
     - ``no lock is held while the publisher waits for root units``
     - Without root shares, the publisher must reserve a root unit when it accepts an edit, finds
       the root units deferred, and waits while the change holds its locks (review row 55).
     - The root share is reserved at issue and handed to the publisher with the edit.
   * - ``nodes_supply_unspent``
     - ``a change whose growth fits failed with CAPACITY``
     - With the supply of free and deferred units only, an add of the short prefix has taken S's new
       unit, and an add in C0 issued meanwhile is refused although its growth fits (review row 56).
     - The supply counts the units that changes in flight have taken and not yet published.
   * - ``nodes_failed_early``
     - ``changes of one node completed out of command order``
     - On ``nodes_failures``, an add inside C0 writes its records, releases its locks and waits for
       its flip. A second add of the same prefix takes C0, reads the position word, ends with
       ``EXISTS`` and completes first.
     - A change that ends without an edit takes its place in the done order when it ends.
   * - ``nodes_sub_record_freed``
     - ``a linked /8 sub-record is allocated``
     - On ``nodes_failures``, the first add links the /8 sub-record and lists it among its created
       units. The publisher refuses its edit, and the change frees the record number while the top
       record still names it.
     - A /8 sub-record is taken off the created list when it is linked.
   * - ``pipeline_wrap``
     - ``lookup read a line of another version``
     - A recirculating lookup selects a version just before a change that rewrites all three lines.
       Three descriptor-only flips follow in consecutive frames, the epoch number returns to the
       lookup's, and the next change reuses the stage-2 line before the lookup's second pass reads
       it.
     - The epoch advances only into an epoch whose count is zero.
   * - ``pipeline_recirculation``
     - ``line rewritten while a lookup or the live root can read it``
     - A recirculating lookup leaves its count at the end of its first pass. Its epoch drains and a
       change rewrites the stage-1 line that its second pass still reads.
     - A recirculated lookup keeps its epoch tag and stays counted until its next-hop read.
   * - ``pipeline_release``
     - ``line rewritten while a lookup or the live root can read it``
     - A root change flips in the descriptor slot before its root line's write slot, so the line is
       written while the live root points at it.
     - The scheduler releases a flip only after its lines are written.

Decisions
---------

Writing the models required the following decisions, which the RTL must follow.

* The first lock of a change is granted in command order for its node, at issue. A change that is
  still reserving lines keeps its place, and a change that fails for capacity posts its completion
  only when its turn at the lock comes.
* A change whose first lock is held, or asked for by a context, or named by a waiting entry, waits
  aside. An ancestor lock may go to a later change before an earlier waiting one, because they are
  changes of different nodes and the lock order then cannot form a cycle. The lock table grants the
  oldest requester it examines.
* The publisher answers an edit first when it accepts it into its pending copy, and the change
  writes its records and waits for its node writes before it releases its locks, so the next holder
  reads the newest version. The engine reports contexts done in the order of acceptance, because one
  flip can publish two changes of one node.
* A change takes its places at issue and issues only when it is first in the order of every node
  whose record or header it changes. It reserves at issue, holds no lock while its reservation
  waits, and takes its first lock after the grant. An add or modify is refused with ``CAPACITY``
  only at issue, on its growth, and a delete never is. When an owner is cleared, every waiting
  reservation is answered again before a new one is checked. The supply of the capacity check
  counts the units that changes in flight have taken and not yet published.
* A change that ends without an edit (an add of a present prefix, a delete of a missing one, a
  refused reservation) is reported after every edit accepted before it ended has been answered. A /8
  sub-record that a change links is not on its created list, so a failed change never frees it
  while it is linked. The model then leaves it linked and allocated. The RTL unlinks it under the
  mutex and only then frees its record number, a step the model does not contain.
* The allocator does not hand out a line whose previous write is still queued. This can happen only
  to a line that a transaction built and replaced before its commit.
* Every publication writes both families of the pending bank from the publisher's copy, and a
  publisher requests its next flip only after the report of the previous one.
* The epoch tracker advances after a flip as soon as the next epoch has no lookups (in the pipeline
  model from the edge after the flip), and it retires the oldest epoch as soon as its count is zero. Free-list tails are recorded when an
  epoch closes, including lines freed by a flip at the same edge, and a safe pointer moves when the
  epoch retires. Entries ahead of the safe pointer are allocated without any tag comparison.
* A lookup admitted at the edge of a flip is tagged with the epoch current at that edge and reads
  the new bank. A retirement may use the counts after the next-hop reads of the same edge.
* The drained state of the epoch recorded for the next-hop barrier, and of the one recorded when a
  direct root is given up, is kept as a flag set when that epoch retires. Comparing the recorded
  number later would meet the same reuse of numbers as the free lists.
* A begin takes effect once no context holds a change of its VRF and no pointer update of the VRF
  waits at the publisher. A later command of the VRF waits aside until the begin has taken effect or
  the commit has flipped, and commands of other VRFs keep issuing.
* A commit waits until every earlier change of its VRF is staged. Every node that a staged change
  replaces goes on the chain, including one that was built inside the same transaction and never
  published. That keeps the chain simple at the cost of capacity until the commit.
* A next-hop write inside a transaction is applied at once, after every earlier command completed
  and after the epoch current at the last flip has drained.
* A direct root given up by a VRF is held until that VRF's drains are done and the epoch current at
  the releasing flip has drained.

What the models leave out
-------------------------

The message model has one prefix per table, one /16 per VRF and one class of node lines, and it
puts the compact root and the overlay in the descriptor. Changes under different /16s of one VRF are
not modelled, and the publisher publishes one change per flip instead of several. Records, host
memory errors, SECDED, the scrubber, reset and initialization, the cluster builder and the node
formats are left out, and the host issues only commands that are valid for its own view of the
tables, so statuses other than ``CAPACITY`` and ``BUSY`` do not occur. ECMP writes are the same as
next-hop writes. A root-level lookup reads its descriptor and its direct entry in one step. In the
design the direct entry is read two edges after the descriptor, and a drain writes only after its
flip's grace period, so a lookup of the old version has read the entry before the drain writes it.
The model takes the grace period of a given-up direct root from the releasing flip, while the design
takes it from the last drain write, which comes later. The transaction run stops after eight
commands, and only ``messages_reclaim`` includes traffic that may stop. Two VRFs with node lines,
and a transaction run without a command limit, did not finish within five minutes.

The pipeline model has one line per memory in a version, so a second pass rereads the lines of the
first, and it has two lines per memory, one change at a time, at most one IPv6 lookup in flight and
admission at full rate. Idle admission slots only remove lookups, and the message model covers
epochs that drain for lack of traffic. The root fence and run, the other walk stages, the ECMP
memory, the direct roots and their drain, the completion buffer and the scrubber are left out. Three
lines per memory or two recirculating lookups make the run about twelve times larger, close to the
five-minute limit, and idle admission slots take it past the limit.

The node-lock model has one /16 of one VRF with two levels, three nodes, two contexts and four
prefixes, each present or absent. It leaves out the record numbers of clusters, so a cluster created
twice shows only as a lost prefix, not as a leaked record, and a removed cluster's record is not
reused. The only record number it keeps is the /8 sub-record's, as linked and allocated. Rebuilding
a node from its record and copying it give the same version in the model. The allocator has three
memories counted in units (stage 1, stage 2 and root), without piece kinds, leaf-backed lines,
offered buffers, fragmentation or records, and with one node per unit, so every node is one unit
whatever its format. It is modelled only in the reservation runs, which leave out C1's prefix,
transactions and, in ``nodes_failures``, the header prefix, and allow two commands outstanding
except ``nodes_stage_full``. With all four prefixes and three commands outstanding a reservation run
did not finish within five minutes. The reserve is one worst reservation rather than the eight of
the design, and a waiting reservation is answered again in any order, so the bound on overtaking is
checked for two contexts only. A reservation answered wait by an owner takes no ownership in every
run; a variant in which it does was not finished within five minutes and is not in the list. A
refused edit stands for every failure after the walk, and ``HOST_MEMORY`` in the walk and the
dispatcher's ``FATAL`` refusal are left out. Host-memory latency, shared units, root-level changes,
barriers, VRF configuration, other VRFs, lookups and epochs are left out, and node writes are done
with the record writes in one step. The lock table and waiting set are modelled by their rules, not
by their compare logic or sequence numbers, and the grant of an ancestor lock against a waiting
entry is left free.

Cases for the testbench
-----------------------

Each case below comes from one counterexample. Unless stated, lookups run at full rate throughout,
the reference model checks every response, and a watchdog fails the test when a command has no
completion within 20,000 cycles. Cases 1, 9 and 10 need small stage memories (a few lines per class)
so that freed lines come back to the head of their free list quickly.

1. **Free-list head with the current epoch's number.** On one IPv6 prefix under one /16, push add
   (next hop A), modify (B), delete, add (A), modify (B), delete, add (A), delete and add (B), each
   after the previous completion, with lookups of the prefix that recirculate kept in flight all the
   time. Every command must complete while the traffic goes on, and the free and deferred counts of
   the node classes must return to their values before the sequence.
2. **Next-hop write after a delete.** Add P via next hop A under lookups of P. Then push delete P and
   a next-hop write of A back to back. Every response that matched P must carry A's old action.
3. **Flip before the node write.** Add prefixes under new /16s, each creating a stage-1 node, in a
   burst, with lookups of each prefix issued in the first cycles after its completion. Every
   response must match a version of the table.
4. **Lock order under one node.** Exhaust the free units of the node class so that only deferred
   units remain. Push add P and then delete P in the same cluster. The add waits for a grace period
   and the delete needs no line, yet the completions must come in command order and the final table
   must not hold P. Repeat with the add failing with ``CAPACITY`` behind an earlier change of the
   /16 whose record read is held by the host-memory model. The failure's completion must come after
   the earlier change's.
5. **Two families in one flip.** In one VRF add an IPv6 prefix P6 and then a root-level IPv4 prefix
   P4. IPv6 lookups of P6 admitted after the second completion must still match P6, and IPv4
   lookups of P4 must match after it.
6. **Begin behind an earlier change.** With the host-memory model at 400 cycles for one record, push
   add A, begin and add B for one VRF, with A and B under different /16s. A's completion must come
   before the begin's, a lookup admitted after it must see A, and B must stay invisible until the
   commit that follows. Repeat with a change pushed right after the commit, which must not complete
   before the commit's flip.
7. **Live node replaced in a transaction.** With P installed, begin, modify P, and keep the
   transaction open for many grace periods while other VRFs churn enough to reuse free lines. Lookups
   of P must see the old result until the commit's completion and the new one after it, and the
   allocated, free and deferred counts must add up to the capacity throughout.
8. **Direct root passed on during its drain.** VRF 1 on direct root 0 adds 10.0.0.0/8 via A and
   deletes it, and is then configured compact. VRF 2 is configured with direct root 0 at once and
   again until the configuration succeeds. Every attempt before the drain and its grace period end
   must fail with ``BUSY``, and after success VRF 2's lookups of 10.1.2.3 must miss.
9. **Epoch wrap under a recirculating lookup.** Admit an IPv6 lookup that recirculates, and publish
   a change that rewrites its root, stage-1 and stage-2 nodes just after its descriptor read. Publish
   three flips in the next three descriptor write slots (changes of other VRFs, or backdoor
   publications) and then a change that needs a stage-2 line of the same class. The IPv6 lookup's response must come from the version it
   selected.
10. **Recirculation keeps the count.** As in case 9, but with only the first change before the
    recirculation and a change needing a stage-1 line of the same class published while the lookup
    is in its second pass. The response must come from the version it selected.
11. **Flip in the slot before a root write.** Push a root-level change whose new root line is
    written in a slot after the descriptor slot of its frame, with lookups admitted in the cycles
    right after the descriptor slot. Every response must match a version of the table.

The cases below come from the node-lock model and name the top-level test that carries each. In
each, 10.1/16 of one VRF is used, S is its stage-1 cluster and C_x the stage-2 cluster of 10.1.x/24.
The command watchdog is set as the microarchitecture's change contexts section says.

12. **Sibling clusters (``node_siblings``).** Push adds of 10.1.2.1/32 and 10.1.3.1/32 back to back
    with S present, then a burst of changes alternating between C_2 and C_3. Both first changes must
    be issued before either completes, and the final table and every response must match the
    reference model.
13. **Header leaf and its child (``node_header_pair``).** With 10.1.2.0/24 and 10.1.2.1/32 present,
    push a modify of the /24 and an add of 10.1.2.2/32, then the same pair in the other order. Both
    must complete, in command order, and lookups of 10.1.2.0 to 10.1.2.255 after the completions
    must see the new /24 leaf and the new /32.
14. **Two creators (``node_two_creators``).** With nothing under 10.1/16, push adds of 10.1.2.1/32
    and 10.1.5.0/24 back to back. Both must be found afterwards, and the unit audit must count one
    stage-1 record and no leaked record number.
15. **Removed while waiting (``node_removed_wait``).** With only 10.1.2.1/32 under C_2, push its
    delete, which removes C_2, and then an add of 10.1.2.7/32 and a modify of 10.1.2.0/24. The add
    must create C_2 again and the final table must match the reference model.
16. **Change before a begin (``node_txn_fence``).** With the host-memory model slow for one record,
    push an add of 10.1.2.1/32, then begin, an add of 10.1.3.1/32, and commit, all in one VRF, with a
    change of another VRF behind them. The first add must complete before the begin, the staged add
    must stay invisible until the commit's completion, and the other VRF's change must complete
    without waiting for the commit.
17. **Full waiting set (``node_waiting_full``).** Keep one deep IPv6 change running in a cluster and
    push 17 more changes to that cluster, then changes to other clusters. The 17th must stop the
    command FIFO until a waiting entry issues, and every change must complete, the ones of the busy
    cluster in command order.
18. **One flip for two changes of one node (``node_done_order``).** Push two adds inside C_2 back
    to back while the publisher groups edits. Their completions must come in command order.

The three cases below come from ``nodes_failures`` and its variants. Their top-level tests are not
written yet.

19. **Reservation behind a held lock.** With 20 free stage-1 run lines and nothing deferred, push an
    add of 10.1.2.1/32 and then an add of 10.1.0.0/20. Both must complete within the watchdog, the
    second with ``OK`` or ``CAPACITY``, and the final table must match the reference model.
20. **Change without an edit.** With the flip of the VRF held back by flips of another VRF, push an
    add of 10.1.2.1/32 and the same add again, then an add and a delete of an absent prefix in C_2.
    The completions must come in command order, and a lookup of 10.1.2.1 admitted after the second
    add's ``EXISTS`` must match the /32.
21. **Refused add under a new /8.** In a VRF with a compact root of 512 runs and no 10/8
    sub-record, push an add of 10.1.2.1/32, which fails with ``CAPACITY``. Then push an add of
    10.5.0.0/16 in the same VRF and an add that creates a new cluster record in another VRF. The
    unit audit must find the /8 sub-record allocated and linked, and every lookup must match the
    reference model.
