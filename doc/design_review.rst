Design review
=============

The plan was reviewed against the requirements by working concrete cases through it. Each row gives
the failing case, its severity, the fix taken into the design, and the test or run that covers it.
"Planned" means that the covering test is not written yet. "Written" names a top-level test of the
update path in ``dv/tests/top.list``; where it is listed as a known issue, the README says why.

Rows 31 to 45 come from the review of the run-line pool and 512-run root change. It worked cases
through the changed text of the microarchitecture and interface specifications and the printed
results of ``make capacity CAPACITY_SIZES=proposed``, without reading the RTL. The fixes of the High
rows (31, 32, 33 and 35) are now in the specification. The fixes of rows 33, 34, 42 and 43 have
since been built or written as those rows say. The others are not built, because the pool
allocator is not in the RTL and the root edit does not carry a change's unlinked count.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Four epochs wrap inside one grace period: a recirculating lookup tagged epoch 0 still reads a
       line that was unlinked under epoch 1 and reallocated after four quick flips.
     - High
     - The epoch advances only into an epoch whose count is zero, and flips never wait, so live
       epochs stay one contiguous window.
     - ``front_smoke`` (advance rule and live window), ``make formal`` (no reuse while a lookup in
       flight at the free can still read the unit), the protocol models (``make model``),
       ``ipv6_recirculation`` (backdoor flips in back-to-back write slots with recirculating
       lookups in flight), ``cmd_flip_every_slot`` (flips through the update path, IPv4 lookups).
       Planned: flips through the update path with recirculating lookups.
   * - 2
     - An overlay run could not express a delete under a shorter prefix (0/4 over 10/8 over
       10.16/12), nor remove an emptied stage-1 child.
     - High
     - Overriding runs carry a scope length, a replacement leaf with its own length and a child mode
       (pass, replace, clear). Root entries are 80 bits.
     - ``root_stage`` (scope below, at and above the stored length, all child modes),
       ``direct_root``. Written: ``cmd_direct_nested``, ``cmd_last_route``.
   * - 3
     - Host records diverge from the published trie after a failed write-back or a reset: a dropped
       dirty record is reread stale, or old top records are read after reset.
     - High
     - Dirty records are never dropped, failed write-backs are retried and then stop changes with a
       fatal status, and nothing is read after reset before it is written (present bits for top
       records).
     - Written: ``cmd_host_error``. Planned: reset in mid-churn.
   * - 4
     - A read-modify-write re-encodes an uncorrectable word, so flows that punted are forwarded to a
       garbage next hop.
     - High
     - Readers other than lookups get a per-word uncorrectable flag, and a rewrite carries such a
       word poisoned or rebuilds it from the records. The scrubber writes back only the words that
       its read corrected.
     - ``ram_default`` (poison always decodes as uncorrectable), ``root_stage``, ``result_stage``
       and ``walk_stage`` (per-word flags on slot reads), ``ecc_punt``, ``scrubber`` (no write-back
       of a word that read uncorrectable), ``scrub_correct`` (an uncorrectable word beside a
       corrected one in the same line stays uncorrectable). Planned: ECMP member replace over a bad
       word, drain over a bad direct entry.
   * - 5
     - A next-hop rewrite released before lookups that matched the old route had passed it.
     - High
     - The in-flight count drops after the next-hop read, and a next-hop or ECMP write waits for the
       epoch current at the last earlier flip to drain.
     - ``result_stage`` (release after the next-hop read), ``make model`` and
       ``make model-variants`` (the barrier without the drain wait fails). Written:
       ``cmd_nh_barrier``.
   * - 6
     - Changes inside a transaction deadlock on their own /16 lock until commit.
     - High
     - A staged change releases its lock and context and completes once staged. The commit completes
       after its flip.
     - ``make model`` (transaction configuration). Written: ``cmd_txn``,
       ``cmd_commit_held``.
   * - 7
     - A run with both a child and a match took two entries, so 128 sites of a /24 and a /32 each
       overflowed one node.
     - High
     - The exact full-length leaf over a child moves into a header of the child node. The limit of
       256 entries is the specification's.
     - ``walk_stage`` (header at entry 0 and in the fence line), ``ipv4_formats``, the
       ``change_engine`` unit tests (headers rebuilt as /24s over /32 clusters come and go). Written:
       ``cmd_dense``.
   * - 8
     - Fixed 44-cycle latency conflicts with in-order responses behind a recirculated lookup.
     - Medium
     - A single-pass lookup responds 44 cycles after admission unless an earlier response is still
       waiting, and then in the cycle after it (interface specification, Latency).
     - ``front_smoke``, ``ipv4_full_rate``, ``ipv4_backpressure``, ``ipv6_recirculation``,
       ``ipv6_backpressure`` and ``ipv6_admission`` measure every response, with mixed IPv4 and
       recirculating IPv6 traffic in the last three (recirculated responses at exactly 92 cycles
       with the port ready).
   * - 9
     - The first memory sizes did not hold the stated route counts.
     - High
     - Sizes are parameters, and the defaults grew, with half-line nodes added.
     - ``make capacity`` counts the lines of 512K IPv4 and 128K IPv6 routes over 1,024 VRFs at the
       full-size defaults. On the three paper-shaped 64K tables of ``make bits`` its walk-stage count
       gives 66.6, 67.1 and 66.3 bits per route, against a worst of 67.1 from ``make bits``. With the
       run-line pools, reserves and 512-run compact roots of the specification the defaults hold the
       capacity shape, and IPv4 prefixes placed at random over the unicast space leave 72 compact
       roots past 512 runs (README, known issues).
   * - 10
     - 128 bits per route was missed with the first node formats.
     - High
     - Half-line nodes, the implicit leading no-match run, and a stated way of counting.
     - Planned: the 64K-route bits-per-route measurement.
   * - 11
     - Deep IPv6 changes read and wrote whole records along their path.
     - High
     - Ancestors are fetched one child entry at a time, ancestor nodes are copied from node memory
       with one pointer replaced, and only dirty beats are written back.
     - Written: ``cmd_burst`` (IPv4 changes), ``ipv6_cmd_burst`` (IPv6 changes).
   * - 12
     - The ECMP member select and the root combine did not fit one cycle.
     - Medium
     - SECDED per ECMP member and per eight boundaries with a one-hot member select, and the root
       combine's length compares in parallel with the boundary compares.
     - ``make synth`` timing at the slow corner.
   * - 13
     - With four epochs a line freed many flips ago carries the number of the current epoch, so a
       tag comparison keeps it busy while traffic continues, and updates stop.
     - High
     - Free lists record their tails when an epoch closes and move a safe pointer when it drains.
       Entries ahead of the safe pointer are allocated without tags.
     - ``node_alloc`` (a unit freed many flips ago is reallocated while the current epoch carries
       its old number), ``make formal``, the protocol models (``make model``). Planned: a top-level
       update stream under full-rate lookups.
   * - 14
     - A direct root handed to another VRF while its overlay still holds the old VRF's routes during
       the drain.
     - High
     - A direct root stays owned until its last overriding run has drained and the grace period has
       passed. Reassignment before then fails with ``BUSY``.
     - ``make model-variants`` (releasing the root early fails). Planned: delete the last route of a
       direct-root VRF and reassign its root at once.
   * - 15
     - A live node replaced inside a transaction is neither recorded nor freed until commit, so it
       leaks or is rewritten while reachable.
     - High
     - A chain of replaced live nodes per open transaction, freed after the commit flip.
     - ``make model-variants`` (no chain breaks conservation). Planned: a transaction replacing live
       nodes, with lookups checking the old version until commit.
   * - 16
     - Host-route generations of 18 bits wrap after about a second of flips, hiding long-lived host
       routes.
     - High
     - After an add's or removal's flip and grace period the entry is rewritten as permanently
       visible or cleared, within 32,768 cycles of the flip (at most 2,048 flips), so flips never
       wait.
     - Unit tests ``host_table_wrap_1`` and ``host_table_wrap_2`` (4-bit generations, 20 wraps under
       lookups, every route settled at the end). A build without the settle rewrite fails them.
   * - 17
     - A begin captures an earlier change still waiting for host memory, which then stays hidden
       until commit.
     - High
     - Begin waits until every earlier change of the VRF is published, and later changes wait for the
       begin.
     - ``make model-variants`` (a begin that does not wait fails). Planned: add, begin, add on one
       VRF with the first add delayed in host memory.
   * - 18
     - Dense ordinary clusters need 257 entries and are refused: 255 distinct /24s beside one address
       with a child and a /17 match, or 256 /32 runs under a /24 header.
     - Medium
     - The header of a fence node is kept in the fence line, and a fence node takes exactly one entry
       per run. A run with a child and a shorter match is a child-with-leaf entry whose leaf lies in
       the stage's leaf memory (rows 19 to 21), so every cluster fits and entry count never gives
       ``CAPACITY``.
     - ``cluster_builder`` (both clusters, a child and a covering match on every address, 255 and
       256 runs), ``walk_stage`` (dense clusters: both cases, every address a child with a covering
       match, 16 and 256 entries on both sides), ``dense_clusters`` (both cases at the top level).
   * - 19
     - Leaf lines (review of the leaf-line format): an ancestor copy rewrites a leaf-backed run line
       at a new address without its leaf line, so a child with leaf reads a stale leaf or the
       initialization value and forwards on it.
     - High
     - Every write of a run line that holds a child with leaf, by the builder or an ancestor copy,
       takes a leaf-backed line and writes its whole leaf line through the node port, so the flip
       waits for it. The walk stage asserts that a selected child with leaf lies in a leaf-backed
       line.
     - ``walk_stage`` (assertion), ``cluster_builder`` (leaf lines emitted after their run lines,
       copies keep child-with-leaf entries), ``change_engine`` (``leaf_copy``: the copy of a fence
       node whose only run line is leaf-backed, and the random tests, which walk every address of
       the changed /16). Planned: top-level ancestor copy onto a line whose leaf slot held another
       valid leaf.
   * - 20
     - Leaf lines: a fence node with one child with leaf took all 16 of its run lines from the
       leaf-backed class, which then runs out while ordinary lines are free, and the class is closed
       to ordinary nodes.
     - Medium
     - Only the run lines that hold a child with leaf come from the leaf-backed class. The class
       size is a stated limit and its exhaustion is a ``CAPACITY`` failure. The idle eighth is a
       stated cost.
     - ``cluster_builder`` (per-line leaf mask). Planned: fill the leaf-backed class and add once
       more.
   * - 21
     - Leaf lines: counting the header always makes a cluster of 16 runs a fence node.
     - Low
     - The header is counted only when the parent has a prefix of its full length over the child.
     - ``cluster_builder`` (16 runs without a header give a line node).

   * - 22
     - Closing an epoch on a reservation's wait (review of the epoch and reservation change): if the
       exclusive offer to a waiting change also held the allocations and returns of changes already
       granted, a change that holds the units the waiting one needs could never finish, and both
       would hang.
     - High
     - Only other contexts' new reservations are held back. Allocations, returns and frees of
       granted reservations, and the publisher's root reservation, go on.
     - Not covered by a test. The ``change_engine`` assertions check only that the waiting context
       is the one answered while it waits. Planned: a top-level case in which a waiting change's
       units are held by another change's reservation.
   * - 23
     - The same change: the early advance request, if tried only once, is lost when the next epoch
       still holds a recirculating lookup, and with no later flip the deferred units never drain.
     - High
     - The wait answer drives the tracker's flip input, so the request is held until the advance
       is made.
     - The message model's rule in which a waiting reservation sets the held advance request
       (``make model``). Planned: a directed tracker case with a held advance at the top level.
   * - 24
     - The same change: a waiting change is answered ``CAPACITY`` or granted depending on whether
       another change has already moved its replaced units to deferred, so the outcome of two
       changes that meet on a nearly full class depends on timing.
     - Low
     - Every answer checks ``CAPACITY`` again, and the specification states that the outcome depends
       on timing.
     - Not covered by a test.
   * - 25
     - The same change: the exclusive offer holds back every other context, also those whose
       classes have room, for as long as the waiting change waits (up to two grace periods, or the
       run of the change that holds its units), which can bring changes close to one at a time near
       a full class.
     - Medium
     - Not fixed. Holding back only reservations that touch a class in which the waiting change is
       short would remove it. It is listed as a known issue.
     - ``cmd_burst`` (the IPv4 figure with the change), no test of a nearly full class.
   * - 26
     - The publisher reserves its root units after it has opened and loaded the run-list record and
       applied the edit, so while it waits for units to clear their grace period it holds the
       record's cache slot, the builder and its job slot, and stage-1 pointer updates of every
       context wait behind it.
     - Medium
     - Not fixed. Reserving the publisher's worst case before it opens the record would remove it.
       It is listed as a known issue.
     - Not covered by a test.
   * - 27
     - Rebuild of a direct entry that the drain reads uncorrectable (review of that change): a change
       published before an earlier drain, whose context has not yet written its records when a
       later drain rebuilds an entry of its /16, is no longer in the overlay, so the rebuild takes
       the older records' leaf or stage-1 pointer and writes the entry clean. Lookups then follow a
       stale route or a stage-1 node that is about to be freed and reused.
     - High
     - The dispatcher gives the publisher the contexts that hold a change. Those held when a drain
       job writes its emptied list are marked until they are done, and while any is marked an entry
       read uncorrectable is not listed for the rebuild and stays poisoned, so its lookups punt.
     - Not covered by a test. The root publisher's unit testbench holds no context, and
       ``ecc_drain`` has no change in flight across two drains.
   * - 28
     - The same change: the rebuild's argument said that records are written only after a change is
       published, but a new /8 sub-record is linked into the top record at once.
     - Low
     - No design change: the early link holds only empty words among those the rebuild reads, which
       give the same entry as an absent sub-record.
     - Not covered by a test.
   * - 29
     - The same change: a record response other than ``RECORD_OK`` ends the rebuild of the entry,
       but the text did not say that the open record is closed, and an open record would keep one
       of the agent's 32 cache slots.
     - Low
     - No design change: in ``kl_root_rebuild`` a failed read goes on to the close, and a failed
       open leaves no record open.
     - Not covered by a test.
   * - 30
     - The same change: the drain's cost leaves out the rebuild. Four listed entries take 8 opens
       and up to 72 single-beat reads, one at a time, about 28,800 cycles at 400 cycles a miss,
       during which no publisher job of any VRF runs.
     - Low
     - Not fixed. It is listed with the drain's other cost as a known issue.
     - Not covered by a test.
   * - 31
     - Run-line pool (review of the pool and 512-run root change): the allocator's grant and free
       ports carry a record number in the line field of ``node_ptr_t``, which has 17 bits
       (``LINE_W``), but ``RECORD_COUNT`` is 655,360 and record numbers need 20 bits. The capacity
       shape takes 245,338 records with the fixed ones, so record number 131,072 is granted as 0 (a top
       record), and the change that takes it overwrites that VRF's top record and later rebuilds
       from it.
     - High
     - In the specification: the allocator's grant and free ports carry an ``alloc_unit_t``, a
       ``node_ptr_t`` for node memories and a 20-bit record number (``RECORD_W``) for memory 18.
       The context's created and unlinked lists and the transaction chains hold that type, and the
       record list's entries, deferred ones included, are 20 bits wide. Not built in the RTL.
     - Planned: an allocator unit test with ``RECORD_COUNT`` above 2^17 that takes record numbers
       past 131,071 and frees them, and a top-level load past 131,072 records.
   * - 32
     - Two waiting reservations own memories that each other need and never clear. A (IPv6, demand
       in pools 0 and 2) is short in pool 2 only, waits and owns pool 2. C (IPv4, demand in pool 0
       only) is granted and takes pool 0's headroom. B (IPv6, demand in pools 0 and 2) is answered
       wait because pool 2 is owned, is short in pool 0, and so owns pool 0. A's retry meets pool
       0 owned by B, and B's retry meets pool 2 owned by A. Both are answered wait whatever the
       counts, an owner clears only on a grant or a failure, and every later change with demand in
       pool 0 or 2 waits behind them, so the update path stops.
     - High
     - In the specification: a reservation answered wait because another requester owns one of
       its memories takes no ownership. Only a reservation that meets no owner becomes one, so an
       owner never waits on a later owner. Not built in the RTL.
     - Planned: ``alloc_owner`` extended with the three reservations above, both A and B granted
       once their units are free.
   * - 33
     - The overlay drain still reads one run-list record: its open step names the first record
       only, and it reads beats r and r + 1 for every run r. With 301 runs (reached by row 34 or a
       deeper chain) the end of run 255 is read from beat 256 and runs 256 to 300 from beats past
       the 4 KB record. If the beat number wraps, run 255 is applied from its boundary
       to 0xffff and runs 0 to 44 are applied again over wrong ranges, then the overlay is
       published empty and the /16s above run 255's boundary forward on the wrong entries. If it
       fails, the drain ends with ``FATAL``.
     - High
     - Fixed in the specification and the RTL. The drain reads each run's beat once, runs 256 to
       511 from the second record, which it opens after closing the first when the overlay has more
       than 256 runs. A run is applied once the next run has been read, so run 255 ends at the
       boundary in beat 0 of the second record.
     - Planned: a drain of an overlay of more than 256 runs, every /16 looked up before and after
       the drain flip.
   * - 34
     - A commit queues no drain, because only an edit published by its own flip does. A direct-root
       VRF with 100 runs begins a transaction and stages /16 edits, each adding two runs and putting
       8 to 10 replaced root lines on the chain, until one is refused for chain room (about 17
       edits), then commits with about 134 runs. A begin at once starts the next transaction with
       more than 128, and repeated transactions raise the overlay by at least eight runs each (five
       edits of 33 lines fit before the 97-unit check fails), so it reaches 512 at
       ``CHAIN_DEPTH`` 256, against the text that says it begins with at most 128 and meets the run
       limit only with a deeper chain. Every later edit that adds a run then fails with
       ``CAPACITY``, staged or not, and because a refused edit is not published no drain is queued.
     - Medium
     - Fixed as proposed. A commit queues a drain for every direct-root family of its VRF whose
       overlay ends above ``DRAIN_THRESHOLD`` (family 0 first), and drain jobs run before any other
       job is taken. Since the drain's walk runs beside other jobs, a begin can be taken while it
       walks, but its capture comes first and its publication, which passes out every run that no
       edit touched, comes right after the commit, so the overlay does not grow from one
       transaction to the next.
     - Planned: two transactions back to back on a direct-root VRF, the second beginning with at
       most 128 runs, in ``direct_txn_overlay_limit``.
   * - 35
     - The chain check keeps room for 97 units, 64 of them for the units that the engine hands over,
       but an IPv6 change unlinks up to 238 (``UNLINKED_DEPTH``). A staged IPv6 /64 add that copies
       fence nodes of 16 run lines at levels 1 to 6 hands over 102 units when the chain has 100
       free: the chain fills, the context stalls on ``i_chain`` with its busy bit high, and the
       commit, which runs only when every context is idle, never runs. The update path hangs.
     - High
     - In the specification: every root edit carries the context's unlinked count. The publisher
       counts per chain the units promised by accepted staged edits and not yet handed over, and a
       staged edit needs room for its own count and the root lines it replaces beside them, so every
       hand-over finds room. ``CHAIN_DEPTH`` is 271 (238 + 33), so an empty chain takes any change.
       Not built in the RTL: the root edit does not carry the count yet, the publisher still
       keeps room for 64 handed-over units beside the 33 root lines, and ``CHAIN_DEPTH`` is 256.
     - Planned: a staged IPv6 change with fence nodes at six levels into a chain with less room
       than its unlinked units, refused with ``CAPACITY`` and the commit completing.
   * - 36
     - The wait-or-``CAPACITY`` check counts a deferred piece as a single. In a pool with no whole
       free line of either category, line 0 holds half node N in quarters 0 and 1 with quarters 2
       and 3 free. N is
       unlinked and freed deferred, and before its grace period ends a reservation of one line is
       checked: no whole line is free or deferred and N counts as one single, so it fails with
       ``CAPACITY``. After the grace period line 0 is whole and the same reservation is granted.
       The interface gives ``CAPACITY`` only when the free and deferred units cannot cover the
       reservation, and the text's claim that the count can only overstate the supply is wrong.
     - Medium
     - Proposed: for the ``CAPACITY`` decision only, compare the demand in quarters (4 per line or
       leaf-backed line, 2 per half, 1 per quarter) with all free and deferred quarters of the
       pool. That can only overstate, and a wait is checked again until nothing is deferred.
     - Planned: ``alloc_fragmented`` with a deferred half that completes a line, answered wait and
       then granted.
   * - 37
     - The edge at which each counter changes is not fixed for the five-cycle pool pipeline. If a
       unit request lowers the held demand at E0 while the free counts change at E5, a pool with
       16 whole lines and a grant of 16 held by A grants B one more line between A's E0 and E5,
       and one of them then waits for a line that never comes. If a released deferred entry leaves
       the deferred count at E0, a retry in that window sees nothing deferred and too little free
       and fails with ``CAPACITY``. In the same window the operation's quarters are counted neither
       free, deferred nor allocated, so conservation fails at those edges as the text defines it.
     - Medium
     - Proposed: held demand, the free counts and the deferred count change together at E5 of the
       operation that changes them, and the operation's quarters keep their old state until then.
     - Planned: ``alloc_pool_churn`` offering a reservation in every cycle of a pool operation,
       with conservation asserted at every edge.
   * - 38
     - The deferred FIFO cannot empty as stated. Releases run through the pool pipeline at one per
       five cycles and behind every allocation, so the 256 entries above the early-close threshold
       take at least 1,280 cycles after their epoch drains, not two grace periods. Four commits in
       a row free four chains of up to 256 units each into one pool's FIFO in about a thousand
       cycles. ``DEFERRED_DEPTH`` is not given, and when the FIFO is full the shared free port is
       held, so the publisher's commit step, the waiters and every context that frees wait for a
       grace period and the releases, which the requirements forbid.
     - Medium
     - Open. Proposed: state ``DEFERRED_DEPTH`` and size it for ``CHAINS`` x ``CHAIN_DEPTH`` plus
       eight contexts' unlinked units in one pool plus the threshold, give releases every second
       pipeline slot while entries past their drain wait, and state the release time.
     - Planned: four commits of full chains into one pool with the free port never held.
   * - 39
     - One grant port serves pool grants five cycles after the request and list grants two cycles
       after it, with one request at a time per memory and requests from the context that holds
       the walk memories, the context that holds the record mutex and the publisher. A stage-1 line
       request at edge t and a stage-1 fence line or record number request at t + 3 are both
       granted at t + 5, so one grant is lost and its unit stays allocated.
     - Medium
     - Proposed: every grant leaves a fixed five cycles after its request, list grants through a
       delay line, so grants keep request order and at most one leaves per cycle.
     - Planned: an allocator unit test with a list request three cycles after a pool request.
   * - 40
     - An ancestor copy still tells a leaf-backed run line by its address (below
       ``STAGE_LEAF_LINES``), but the pool now lends those lines to any node. A line node in a
       lent line is copied into a new leaf-backed line past ``LEAF_RESERVE``, with a leaf line
       written for nothing. A quarter or half node in a lent line gets a whole leaf-backed line,
       and when it is later freed as a quarter or half the rest of that line stays allocated for
       good.
     - Medium
     - Proposed: the copy takes a leaf-backed line only for a run line that holds a child-with-leaf
       entry, as the builder flags it on emission, and ordinary kinds for every other node,
       whatever the old line's address. The leaf line is copied only then.
     - Planned: copies of a line node and of a quarter node placed in lent leaf-backed lines, with
       the pool counts unchanged afterwards.
   * - 41
     - The claim that no node size runs out while its stage has free space does not hold, and the
       one-eighth fragmentation margin is not a bound. Stage 4 (32,768 lines) is filled with 130,048
       /40 clusters of one /48 each (quarter nodes, four to a line in load order) until only the
       256 reserved leaf-backed lines are whole, and three of every four are then deleted. It holds
       32,512 quarters (9,144 lines with margin in the capacity model) and no whole line that can
       be lent, so any add that needs a line node fails with ``CAPACITY``. In the
       same way, ordinary nodes placed in lent leaf-backed lines while F was empty stay there after
       F lines are freed, and leaf-backed demand then fails with ``CAPACITY`` while F lines are free.
     - Medium
     - Open. Proposed: state in the interface limits that node memory capacity depends on the
       order of changes, or add a background copy that moves the last live piece out of a sparse
       line and ordinary nodes out of lent lines.
     - Planned: ``pool_fill_lines``, and a variant with lent leaf-backed lines.
   * - 42
     - The second run-list record is opened as a new record only when the run count is 0. After a
       reset a compact root that grows from 256 to 257 runs opens record ``RUN_LIST_RECORD_BASE``
       + 2,048 + {vrf, family} from host memory, which the block has not written since the reset,
       against the interface. A host error on that read fails the edit with ``HOST_MEMORY``.
     - Low
     - Fixed as proposed.
     - Planned: after a reset, a compact root grown past 256 runs with no host read of the second
       record.
   * - 43
     - A staged edit refused for chain room fails with ``CAPACITY``, and at ``CHAIN_DEPTH`` 256 it is
       the refusal that a transaction meets, but the interface's ``CAPACITY`` status does not list
       it and the free-list text says ``CAPACITY`` is returned only by the reservation check and the
       512-run limit.
     - Low
     - Fixed as proposed in the interface and in Free lists.
     - Planned: ``direct_txn_overlay_limit`` checks the status.
   * - 44
     - The pool bitmap table gives stage 1 at 98,304 lines (6,144 mask words, 96 summary words),
       but the full-size default is 114,688 lines (7,168 and 112).
     - Low
     - Proposed: correct the figures.
     - Not covered by a test (a document figure).
   * - 45
     - The interface defines ``FREE_SELECT`` by reference to the microarchitecture specification,
       so the register values cannot be verified from the interface, and neither document gives
       the counts read for values 36 to 255.
     - Low
     - Proposed: give the value table in the interface, with zero read for values 36 to 255.
     - Planned: a CSR test of every ``FREE_SELECT`` value.

The rows from 46 come from a review of the per-node ordering of route changes, which read its
specification and the node-lock model but not the RTL, which still locks per /16. The fixes of rows
47 and 48 are in the specification and in the node-lock model, whose ``nodes_failures`` run passes
and whose variants with each old rule fail (``make model`` and ``make model-variants``). Row 46's
fix has been replaced by rows 51 to 55. Rows 49 and 50 are open. The per-node design is not built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 46
     - A change waits for its reservation while it holds its first lock, and the allocator makes it
       wait also for units that another change has reserved. With 20 free stage-1 run lines and
       nothing deferred, an add of 10.1.2.1/32 is issued with C_2, is granted 16 of them, and walks.
       An add of 10.1.0.0/20 is then issued with S (free, not yet asked for), and its 16 lines are
       covered by free units but not by the 4 unreserved ones, so it waits holding S. The first add
       asks for S and waits for it, and its reserved lines come back only at its completion. Neither
       change can end, and the exclusive offer also holds back every later reservation. The
       statement that a reserving context waits for nothing a lock holder waits for is wrong, and
       the free-list text still says that a waiting change holds nothing.
     - High
     - Replaced by rows 51 to 55. The rule taken here (fail a change with ``CAPACITY`` whenever
       only units held by changes in flight would cover its reservation) made nine update tests end
       on false ``CAPACITY`` completions and is no longer in the specification. A change now
       reserves before its first lock, and capacity is decided on growth at issue.
     - ``make model-variants`` (``nodes_lock_then_reserve`` deadlocks when the first lock is taken
       before the reservation). Planned: ``reserve_header_pair_full``.
   * - 47
     - A change that ends without an edit completes before an earlier change of its node. Add
       10.1.2.1/32 (A) and add it again (B). A's edit is accepted, A writes its records, releases C_2
       and S, and waits for its flip. B is issued with C_2, reads the position word that A wrote,
       ends with ``EXISTS`` and is reported done at once, because only changes with an edit are
       ordered by the publisher's answers. B's completion comes before A's ``OK``, and a lookup
       admitted after it still misses 10.1.2.1. The same holds for ``NOT_FOUND``, a reservation's
       ``CAPACITY``, a host-memory error in the walk, and ``FATAL`` from the dispatcher, which is
       posted once C_2 is free and not, as its table says, after the earlier changes of its first
       lock. The node-lock model has no change that fails.
     - High
     - In the specification: a change that ends without an edit takes its place in the done order
       when it ends, and is reported only after every edit accepted before then has been answered.
       A route change refused for ``i_fatal`` stays at the head or in its waiting entry until no
       context and no waiting entry holds an older command. The node-lock model has changes that
       end with ``EXISTS``, ``NOT_FOUND`` or ``CAPACITY``. Not built in the RTL.
     - ``make model`` (``nodes_failures``), ``make model-variants`` (``nodes_failed_early``
       completes an ``EXISTS`` before the earlier add of its node). Planned: both orders of add and
       repeated add, and add and delete of an absent prefix, in one cluster, with the flip held back
       by a flip of another VRF.
   * - 48
     - A failed change frees a /8 sub-record that is still linked. An add of 10.1.2.1/32 in a VRF
       without a 10/8 sub-record takes record number r, links it into the top record at once, and
       lists r among its created units. The publisher refuses its edit with ``CAPACITY`` (a compact
       root of 256 runs), and the change frees its new units at once, r included, while the top
       record still names r. Another change takes r for a new cluster record and opens it empty. A
       root-level add of 10.5.0.0/16 in the first VRF then writes its position word into that
       cluster's record, and a later rebuild of the cluster publishes a route that was never added.
     - High
     - A new /8 sub-record is pending until its change is published or staged, and every other
       change of that /8 above length 8 waits for it after its top-record read. A change that fails
       unlinks its pending sub-record under the mutex and only then frees the record number. This
       is built in the per-/16 RTL and is part of the per-node specification. The node-lock model
       keeps a failed change's sub-record linked and allocated instead, which shows only that a
       linked sub-record is never freed.
     - Written: ``cmd_failed_add_subrecord`` (refused adds under new /8s, one at a time and four
       at once, leave the top record unlinked and the records in use unchanged). Planned: a
       root-level add under the same /8 and an add in another VRF that takes a new record.
   * - 49
     - A record created below an ancestor that the change does not hold yet gets a stale parent
       word. S holds only 10.1.0.0/20 in record r. A delete of the /20 (first lock S) and an add of
       10.1.2.1/32 (first lock C_2) are issued together. The add walks while S exists and creates
       C_2's record with parent word r. The delete removes S and frees r at its publication. The add
       is then granted S, finds it missing, creates it in a new record and links C_2 there, and C_2's
       parent word still names r, which can be reused. Two adds that create a missing S meet the
       same case, and nothing says what parent word a record gets while its parent is missing.
     - Low
     - Write the parent word with the record writes that follow the acceptance, when the parent's
       number is final.
     - Planned: a record audit of parent words after a delete that removes S meets an add below
       it, and after ``node_two_creators``.
   * - 50
     - Sequence numbers can span more than half of 128. The claim that they are safe because at
       most 25 commands hold one bounds the number of holders, not their age. A deep IPv6 change at
       sequence 0 runs through slow record reads while the other seven contexts complete 70 changes
       of other VRFs. When it then asks for an ancestor lock, a waiting entry with sequence 70 is
       compared as older and is examined first, and the inversion lasts for the next 64 commands.
       Order within one node is kept by the ``behind`` bits, so only the fairness of examination
       is lost.
     - Low
     - Replace the sequence compare by an age matrix over the head, the 16 waiting entries and the
       eight contexts, set when a command enters the head, or state the span that the compare
       needs and hold the head when it would be exceeded.
     - Planned: a long IPv6 change under slow host memory with more than 64 later commands.

Rows 51 to 55 come from a review of the reservation rule after the node-lock merge was taken back,
which worked cases through the changed plan without reading the RTL. Rows 56 to 58 come from the
node-lock model and from working the reserve's numbers, and are open. The fixes of rows 51 to 55
are in the specification and in the node-lock model (``make model``, ``make model-variants``) and are
not built in the RTL. In the cases, S is the stage-1 cluster of 10.1/16 and C_x the stage-2 cluster
of 10.1.x/24.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 51
     - Changes failed for lines the table had, and a reservation counted each level twice. Eight
       IPv6 changes each reserve, per level, 16 plain lines beside 16 leaf-backed ones. At the
       requirements' full load stage 5 has about 540 free lines and eight such reservations take
       about 560, so the ninth change fails with ``CAPACITY`` while the table has room, and with
       row 46's rule any change that only units in flight would cover fails too.
     - High
     - Reserve before the first lock, 16 leaf-backed lines and a fence line per level (a leaf-backed
       line serves as a plain one), give each level's share back once its plan is known, and answer
       a reservation only ``GRANT`` or ``WAIT``.
     - ``make model`` (``nodes_reservations``: no ``CAPACITY`` for a change whose growth fits).
       Planned: ``reserve_eight_fit``.
   * - 52
     - A place in the node's order acted as a lock held while waiting for lines. B modifies
       10.1.2.0/24 (header of C_2) and waits for stage-2 lines. E adds 10.1.4.0/23 (node S), is
       granted stage-1 lines and waits behind B's place, and B then needs the stage-1 lines that E
       holds. Neither moves, and B holds back every stage-1 reservation.
     - High
     - A change issues, and reserves, only when it is first in the order of every node whose record
       or header it changes. A later change of the node stays in the waiting set holding nothing.
     - ``make model-variants`` (``nodes_reserve_behind_place`` deadlocks, ``nodes_lock_then_reserve``
       deadlocks with the old order). Planned: ``reserve_header_pair_full``.
   * - 53
     - A nearly full stage refused deletes, so it could never be emptied. Stage 2 filled by quarter
       nodes down to 16 whole free lines: a delete of 10.1.9.1/32 still asks for a 17-line
       reservation and fails, as does every later change with a level in stage 2.
     - High
     - ``CAPACITY`` is decided on growth at issue, for adds and modifies whose worst growth would
       enter the reserve of eight worst reservations. A delete is never refused for units, and
       reservations draw on the reserve and only wait.
     - ``make model`` (``nodes_stage_full``), ``make model-variants`` (``nodes_no_reserve``
       deadlocks without the reserve). Planned: ``capacity_fill_delete_refill``.
   * - 54
     - Leaf-backed lines gated every change. VRF 5 holds 10.k.0.0/20 with 10.k.x.1/32 under it for
       many k, using up the leaf-backed lines while stage 1 is 40% full. An add of 172.16.3.0/24 in
       another VRF and a delete of one of the /32s then fail, or wait for ever.
     - High
     - The leaf-backed lines of each stage keep their own reserve of eight worst reservations, and
       an add whose leaf-backed growth would enter it fails at issue. The class is sized as the
       attached-leaf demand plus that reserve.
     - Not modelled (the model has one kind of unit). Planned: ``leaf_lines_filled``.
   * - 55
     - The root level was outside the reservation. G adds 10.1.2.1/32, holds C_2 and S and hands its
       pointer to the publisher, which then waits a grace period for root lines, or refuses, with
       G's locks held.
     - High
     - A change below /16 reserves one compact-root or overlay rebuild before its first lock and
       hands it to the publisher with its edit, root-level changes reserve the same at issue, and
       the publisher returns what a folded rebuild does not use.
     - ``make model`` (``nodes_reservations``), ``make model-variants`` (``nodes_root_unreserved``:
       the publisher waits for root units while a lock is held). Planned:
       ``root_reserve_deferred``.
   * - 56
     - The capacity check counts a change in flight twice. With the supply taken as free plus
       deferred units, units that a change has allocated and not yet published are missing from the
       supply while its growth is still charged. An add of 10.1.0.0/20 under an empty 10.1/16 is
       charged one stage-1 line and allocates S's new line. An add of 10.1.2.1/32 issued before the
       first is published sees that line twice, and fails with ``CAPACITY`` when the stage has
       exactly the two growths free above its reserve. A change that copies a fence node of 16 run
       lines hides 17 lines this way.
     - High
     - Open. Proposed: add to the supply the units that changes in flight have allocated and not
       yet published, for example with a count returned beside the growth, so that the check is
       made against the published table plus the charged growth.
     - ``make model-variants`` (``nodes_supply_unspent``). The model's design runs use the proposed
       supply. Planned: ``reserve_eight_fit`` with the eight changes overlapping.
   * - 57
     - A waiting reservation can be overtaken without bound. The owner rule orders only the owner:
       when the owner is granted, its memory has no owner, and a later reservation that asks before
       a waiting one retries is checked and granted in the memory where the waiting one is short.
       It can happen again each time.
     - Medium
     - Open. Proposed: when an owner is cleared, every waiting reservation is answered again before
       a new one is checked, so the waiting one becomes owner where it is still short.
     - ``make model-variants`` (``nodes_retries_unordered``). The model's design runs use the
       proposed order. Planned: ``alloc_owner`` with a third requester.
   * - 58
     - At the testbench's sizes the leaf-backed reserve does not fit. Stages 1 to 6 keep a
       leaf-backed reserve of 256 lines (eight contexts, two levels, 16 lines) but have 128
       leaf-backed lines, so every add with a level in those stages fails with ``CAPACITY``. The
       total reserve of 256 lines is also a quarter of a 1,024-line stage.
     - High
     - Open. Proposed: size the testbench's leaf-backed lines above the reserve and its table's
       attached-leaf demand, or give ``kl_lpm`` a reserve for fewer contexts at small sizes.
       Deadlock freedom needs only one worst reservation per memory (``nodes_stage_full``).
     - Planned: every test of the update path at the testbench's sizes.

Rows 59 to 64 come from one review of the specification's new reservation text, which read only the
allocator, free-list, ancestor-lock and change-context sections and no RTL, and worked its cases on
paper. None is fixed yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - A first ask that meets an owned memory is answered wait without a check, and its retries carry
       no check, so an add issued while any of its memories is owned is admitted without its growth
       being checked or charged. Near the reserve, supply less charged growth falls through
       ``RESERVE_m`` until every reservation through the stage waits for ever.
     - High
     - Check and charge growth on every ask with ``i_reserve_check`` high before the owner rule, which
       then governs only the grant.
     - Open. Planned: ``reserve_eight_fit`` with an owned stage.
   * - 60
     - The root pool has no leaf-backed lines, so W_L is zero and the pool grant condition
       (held less buffered plus new at most W_L) never passes. The first route change after
       initialization waits for ever, and so does the publisher's root reservation.
     - High
     - For a pool without category L the condition is held less buffered plus new at most W_F.
     - Open. Any route change at the top level once built.
   * - 61
     - The publisher is a ninth requester of the root pool and root fence lines, whose reserves
       cover eight. Eight granted contexts hold 256 root lines and wait holding locks for the
       publisher, whose own 32-line reservation waits and owns the pool, with no flip to defer units.
     - High
     - Size the root reserves for nine requesters, or build the publisher's root units only from the
       shares of the edits it folds.
     - Open. Planned: ``root_reserve_deferred`` with eight changes in flight.
   * - 62
     - A full deferred FIFO holds the one free port, so immediate frees made under locks (a rebuild's
       unused units, a failed change's new lines, the publisher's old root lines) wait a grace
       period while their makers hold locks or acceptances.
     - Medium
     - Hold only deferred frees when the FIFO is full, and let immediate frees go to the pipeline.
     - Open.
   * - 63
     - At the testbench's sizes stages 7 and 8 have 128 leaf-backed lines against a leaf-backed
       reserve of 128, so every add with leaf-backed growth there is refused, and the record reserve
       row gives the full-size record count as 524,288 against ``RECORD_COUNT`` of 655,360.
     - Low
     - Extend row 58 to stages 7 and 8, and give 655,360.
     - Open.
   * - 64
     - The root-share budget row reads as covering only changes of length 16 or less, while the
       growth table and the root reserve assume every change carries a share.
     - Low
     - Name the row for every change, and state that changes above /16 carry it for their stage-1
       edit.
     - Open.

Rows 65 to 71 come from the review of how a delete reserves in the fixed-class allocator. It worked
cases through the first text of the microarchitecture's subsection on deletes, with the interface
specification's completions and ordering, without reading the RTL. That text had no delete
reserve and let a parked change keep its budget. Row 66 and the reserve of row 67 were built
before the merge, and the subsection was rewritten to match.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 65
     - A delete that merges runs needs the smaller class, because the builder always picks the
       smallest format. With stage 1's quarters and halves used up, a delete turning a quarter into
       a half and one turning a half into a quarter each wait for the unit the other frees, and a
       lone delete of the second kind waits for a quarter although a half would do.
     - High
     - Open. A delete whose content fits its old node's class could build in that class, which
       needs a minimum format at the cluster builder. The delete reserve of row 67 keeps adds from
       using up either class, so the case now needs deletes alone to use up the reserve.
     - Open. No test builds the two-delete case.
   * - 66
     - A parked delete keeps the rest of its budget. Two deletes each hold the only free unit of a
       class that the other's parked level needs, and the first one answered ``WAIT`` becomes the
       engine's only waiter, so no reservation of any context is served again.
     - High
     - A parked level's context gives back the budget it has left before it asks for the level's
       need, so a parked change holds no budget.
     - ``change_engine_delete_park_1`` (the allocator model refuses deletes at random). The
       two-delete case itself has no test.
   * - 67
     - A delete completes only once another change frees a unit, which need not happen: adds can
       fill the class, eight parked deletes can hold every context, a staged delete can wait for
       units that only its own commit frees, and a delete refused at the root retries while the
       root classes stay full.
     - High
     - Adds and modifies leave a delete reserve in every walk class at issue (one unit of the
       quarter, half and fence classes and 16 of the line and leaf-backed classes per stage). The
       root classes have no reserve, and deletes alone can still use up a walk class's reserve.
       Those cases are in the README's known issues.
     - Written: ``delete_after_fill``, ``reserve_wait_alone``, ``change_engine_full_3``, and for the
       root's answer ``root_publisher_retry_1`` and ``_2``. The staged, root-full and all-contexts
       cases are open.
   * - 68
     - A delete reserves after its walk and parks holding its lock. With node-name locks a granted
       add could wait for that lock while holding the unit the delete waits for.
     - High
     - Not a fault with locks per /16, because no granted change then waits for the delete's lock,
       and the subsection says the design relies on it. Node-name locks need a refused delete to
       release its locks and walk again, or a node-lock model variant with deletes that reserve
       after their walk.
     - Open, with node-name locks.
   * - 69
     - A delete answered ``CAPACITY`` takes no waiter or owner status, so adds and other deletes can
       take every unit freed before its next ask, without bound.
     - Medium
     - Open. The reserve limits the adds that can take such a unit to those already granted.
     - Open.
   * - 70
     - With the two answers of the plan (accepted, then published), ``RETRY`` after the
       acceptance lets a delete's lock go before its root edit is published, so a later change of
       the prefix can publish first.
     - Medium
     - The RTL answers an edit once, after its publication or failure, and the context writes no
       record and keeps its lock until then. The subsection now says that ``RETRY`` comes before
       any record write.
     - ``change_engine_delete_park_1``, whose publisher model answers some deletes' edits with
       ``RETRY``, and ``root_publisher_retry_1`` and ``_2``, which refuse exact root reservations
       and check ``RETRY`` and ``CAPACITY`` per member of a folded job.
   * - 71
     - The text said a delete never fails, although a root past 512 runs or a staged change short of
       chain room fails it with ``CAPACITY``. An add folded with a refused delete fails with
       ``CAPACITY`` at publication, not at issue.
     - Low
     - The subsection says a delete is never failed for lack of units. The folded add is in the
       README's known issues.
     - None.

Rows 72 to 79 come from the review of the pool allocator's reservation rule as built (the
microarchitecture's subsection Reservations in the pool allocator). It worked cases through the
first text of that subsection with the interface specification's completions and ordering, without
reading the RTL. That text had every delete ask the worst budget of its levels and summed a pool's
plain budgets. The subsection was rewritten before the RTL was merged: deletes ask their old
classes and park a level that needs more, budgets are held per class, and the publisher checks
every job that holds an add or a modify.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 72
     - Deletes can use up a reserve by themselves. Adds that create stage-1 fence nodes stop with
       the fence list at its reserve of 2, then two deletes that split a run in full line nodes turn
       them into fence nodes and leave it at 0. With the worst budget every later delete with a
       stage-1 level waited for a fence line that nothing frees.
     - High
     - Deletes ask their old classes, so only a delete whose level is or becomes a fence node waits
       for a fence line, until another delete turns a fence node back into a line. A delete whose
       exact ask is refused is set aside (rows 80 to 89), so later deletes run and give units back,
       and it fails with ``CAPACITY`` only when nothing can.
     - ``delete_split_when_full`` (a growth that the reserve holds) and
       ``delete_grow_then_give_when_full`` (growing deletes beyond the reserve).
   * - 73
     - Staged deletes keep both versions of every node they change until the commit, so a
       transaction of deletes at a full memory takes more than any fixed reserve, and its commit
       waits for the delete that waits for units. A staged change short of chain room fails with
       ``CAPACITY``.
     - High
     - A staged delete whose new nodes find no units is set aside, and completes with
       ``CAPACITY`` and no effect once nothing can give units back (rows 80 to 89), as the
       interface states. The commit then publishes the deletes staged before it.
     - ``txn_delete_when_full``, ``txn_delete_many_when_full`` and ``txn_delete_leaf_when_full``.
   * - 74
     - An unchecked request can be answered ``CAPACITY`` while units held by changes in flight would
       cover it later, and a delete so answered is not the engine's waiter.
     - Medium
     - A delete answered ``CAPACITY`` for its exact ask is set aside and issued again after a wake
       (rows 80 to 89), so it holds no context while units held by changes in flight come back.
     - ``change_engine_delete_park_1``, ``cmd_dispatch_1`` and ``_2``.
   * - 75
     - An add folded with a delete into one root job skipped the root check, so mixed jobs could
       take the root reserve that deletes need.
     - High
     - The publisher checks every edit job that holds an add or a modify. A refused job answers its
       deletes ``RETRY``, and they send their edits again.
     - ``root_publisher_retry_1`` and ``_2``; ``root_delete_when_full``.
   * - 76
     - A delete that splits a run of a compact root at 511 or 512 runs fails with ``CAPACITY``, and
       an overlay's deletes add override runs up to the limit during a long drain or a
       transaction.
     - High
     - Open. Limiting adds on the unmerged run count, and letting an overlay delete wait for its
       drain, are candidates.
     - Open.
   * - 77
     - With one summed plain budget per pool, pieces buffered in the quarter and half buffers can
       equal the held budget, so a granted copy that needs a line never gets one.
     - Medium
     - Budgets are held per class and each class's buffer is filled against its own held budget.
     - ``pool_1``, ``pool_2``, ``node_alloc_1``, ``node_alloc_2``.
   * - 78
     - A delete that waits for units while holding its lock deadlocks against granted changes once
       ancestor locks exist.
     - Medium
     - Not a fault with locks per /16, as row 68. Node-name locks need a waiting delete to release
       its locks.
     - Open, with node-name locks.
   * - 79
     - The interface's ``CAPACITY`` rows gave the target rule of charged growth, not the rule built.
     - Low
     - The rows give the built rule: the worst budget against a reserve at issue, and for the root
       at publication.
     - None.

Rows 80 to 89 come from the review of deletes set aside (the microarchitecture's subsection Deletes
set aside and the interface's ordering row on a delete that needs units). It worked the inputs of
deletes that grow nodes, of deletes that give units back behind them, and of a transaction's deletes
at a full memory through the first text of that subsection, without reading the RTL. That text had
no retry of every entry before a give-up, no bound on the time an entry waits, no overlay drain in
the quiet condition, and posted a fatal status at once.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 80
     - The text read as if a delete under a fence node were set aside when its first ask of 16
       leaf-backed lines was refused, so the deletes that give lines back were set aside too.
     - High
     - A ``CAPACITY`` answer to the first ask leaves the delete without budget, and each level
       asks its exact need. Only a refused exact ask sets the delete aside. The text says so.
     - ``delete_grow_then_give_when_full``.
   * - 81
     - With 16 changes held and a host route of build B in the host register waiting for a context,
       the quiet condition never held, so nothing was given up.
     - High
     - A route waiting in the host register for a context counts as quiet, and the issue register
       is defined as the change handed to the engine and not yet taken.
     - ``cmd_dispatch_1`` and ``_2`` (the limit of 16). No top-level test fills the aside set.
   * - 82
     - A delete set aside frees what it built, which is not a wake, so another entry that needs
       exactly those units was given up while they were free.
     - High
     - After each wake, every entry is made due once more before the first give-up.
     - ``cmd_dispatch_1`` and ``_2`` (the retry of every entry before a give-up). No top-level
       test sets aside two deletes that need each other's units.
   * - 83
     - With ancestor locks, a delete set aside would keep the ancestor locks that a running change
       asks for, and a level that waits on ``WAIT`` would hold them while a granted change waits.
     - High
     - Not a fault with locks per /16, where a change holds one lock from issue. Node-name locks
       need an entry to keep only its first lock and a waiting level to hold no ancestor lock.
     - Open, with node-name locks (row 78).
   * - 84
     - A fatal status completed aside entries at once, before an earlier change of their node, and
       the aside set was not among the posters that the completion queue's room counts.
     - High
     - The entries complete once no context holds a change, and the set posts only in a cycle in
       which neither the waiting set nor the head posts.
     - ``cmd_dispatch_1`` and ``_2``. No top-level test raises the fatal status with a delete set
       aside.
   * - 85
     - While changes of other VRFs keep a context busy the set is never quiet, so a staged delete's
       commit waits for as long as they keep coming, and every completion retries the entries.
     - High
     - An entry is given up once three ticks of 2^20 cycles have passed since it was first set
       aside, counted in its retries too. The retries on every completion remain.
     - ``cmd_dispatch_1`` and ``_2`` (an entry given up by age while changes of another VRF wake it).
       No top-level test runs for the age limit.
   * - 86
     - An overlay drain walk leaves the publisher idle, so a root-level delete set aside for root
       lines was given up while the drain would free them.
     - Medium
     - The quiet condition also needs no overlay drain pending or open.
     - ``cmd_dispatch_1`` and ``_2`` (the quiet spell held back by a drain).
   * - 87
     - Aside entries hold no sequence number, while the waiting set's modulo-128 compare assumes
       that at most 25 commands hold one.
     - Medium
     - Entries are never compared by sequence. Their lock row alone keeps later changes of their
       node behind them. The text says so.
     - None.
   * - 88
     - The interface row named internal conditions and shared the word aside and the limit of 16
       with the waiting set's row.
     - Medium
     - The row speaks of deletes set aside, gives one limit on changes in progress or set aside,
       and states the give-up with the port-level conditions of route changes, publications,
       drains and grace periods.
     - None.
   * - 89
     - The sections on issue, fences, the lock table, the done order of the change contexts and the
       reservation checks still described the design without the aside set.
     - Low
     - Each now names it once.
     - None.
