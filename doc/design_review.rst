Design review
=============

The plan was reviewed against the requirements by working concrete cases through it. Each row gives
the failing case, its severity, the fix taken into the design, and the test or run that covers it.
"Planned" means that the covering test is not written yet. "Written" names a top-level test of the
update path in ``dv/tests/top.list``; where it is listed as a known issue, the README says why.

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
       gives 66.6, 67.1 and 66.3 bits per route, against a worst of 67.1 from ``make bits``. It finds six allocation classes and 15 compact roots short
       (README, known issues).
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

The rows from 46 come from a review of the per-node ordering of route changes, which read its
specification and the node-lock model but not the RTL, which still locks per /16.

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
     - Count only unreserved free units and deferred units for a change, and answer ``CAPACITY``
       when they cannot cover it, so that a change that holds a lock waits only for a grace period.
       The outcome stays timing-dependent, as row 24 states.
     - Planned: a top-level case with a nearly full stage-1 class, a stage-2 change issued first and
       a stage-1 change of its parent behind it.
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
     - A change that ends without an edit takes its place in the done order when it ends, and is
       reported only after every edit accepted before then has been answered. A route change
       refused for ``i_fatal`` is posted after every earlier command has completed. Add a failing
       change to the node-lock model.
     - Planned: both orders of add and repeated add, and add and delete of an absent prefix, in one
       cluster, with the flip held back by a flip of another VRF.
   * - 48
     - A failed change frees a /8 sub-record that is still linked. An add of 10.1.2.1/32 in a VRF
       without a 10/8 sub-record takes record number r, links it into the top record at once, and
       lists r among its created units. The publisher refuses its edit with ``CAPACITY`` (a compact
       root of 256 runs), and the change frees its new units at once, r included, while the top
       record still names r. Another change takes r for a new cluster record and opens it empty. A
       root-level add of 10.5.0.0/16 in the first VRF then writes its position word into that
       cluster's record, and a later rebuild of the cluster publishes a route that was never added.
     - High
     - A /8 sub-record is taken off the created list when it is linked, so a failed change leaves
       it linked and allocated. Its words stay empty, which row 28 shows gives the same root entry.
     - Planned: a refused first add under a new /8, then a root-level add under the same /8 and an
       add in another VRF that takes a new record.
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
