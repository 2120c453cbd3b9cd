Koratla-LPM verification
========================

The top-level testbench drives ``kl_lpm`` at its ports and checks every response against a
transaction-level reference model written from the interface specification. Expected values come
from that model alone. The design is never consulted for them. Tests are constrained-random on
fixed seeds, with directed parts where a case must be reached, and every run starts from random
initial state with assertions enabled.

Until the command dispatcher and the update path exist, tables are installed through a backdoor.
A table compiler in the testbench, written from the microarchitecture specification, builds the
memory images of a route set and writes them into the RAM models' arrays. New versions go into
unused lines and the pending descriptor bank while lookups run, and a bank flip publishes them, so
the versioned scoreboard is exercised already.

Testbench
---------

``kl_tb_top`` instantiates ``kl_lpm`` with 256 root fence lines, 1,024 root run lines, and 256 fence
lines and 1,024 run lines in every walk stage. The direct roots keep their 65,536 entries, so the
initialization pass takes 65,536 cycles. The testbench consists of plain classes in the package
``kl_tb_pkg`` and of interfaces that carry the port signals and the protocol assertions.

.. list-table::
   :header-rows: 1

   * - Component
     - Class or interface
     - Role
   * - Environment
     - ``kl_tb_env``
     - Cycle loop, reset, CSR access, backdoor publication, next-hop and ECMP writes
   * - Lookup agent
     - ``kl_tb_lookup_agent``
     - Request driver with random valid gaps, request and response monitors, back-pressure on
       ``i_rsp_ready``, latency and admission checks
   * - Lookup generator
     - ``kl_tb_lookup_generator``
     - Keys inside installed prefixes, at prefix edges and at random, both families
   * - AXI4-Lite agent
     - ``kl_tb_axil_agent``
     - CSR reads and writes with random delays on every channel, interrupt monitor
   * - Host memory
     - ``kl_tb_host_memory``, ``kl_tb_axi_if``
     - AXI4 slave with sparse memory, read and write latency drawn from 50 to 400 cycles, SLVERR and
       DECERR on chosen bursts, master protocol assertions
   * - Reference model
     - ``kl_tb_model``, ``kl_tb_route_table``, ``kl_tb_result_tables``
     - Versioned scoreboard of route sets, next-hop actions and ECMP groups
   * - Table compiler
     - ``kl_tb_compiler``
     - Descriptors, compact roots, direct entries, overlays and walk nodes from a route set
   * - Image
     - ``kl_tb_image``, ``kl_tb_backdoor_if``
     - The testbench's copy of every line it wrote, SECDED encoding, backdoor writes, bit flips
   * - Walker
     - ``kl_tb_walker``
     - Reads the testbench's images as the microarchitecture describes

Every component samples the ports at the falling clock edge and drives just after the rising edge,
and test threads resume 2 ns after the rising edge, so backdoor writes and bank flips always land
between two edges and no check races the design. Every random choice comes from one generator
seeded by ``+SEED``. The design's random initial state comes from ``+verilator+seed``.

Reference model
---------------

The model keeps for every VRF a list of versions. A version holds the VRF's configuration (enabled,
miss action) and its IPv4 and IPv6 route sets. It opens at the first edge at which its change could
have been published and is certain from the edge after which no lookup can miss it. For a backdoor
publication both are the first edge after the bank flip. For a route change through a command they
will be the push of the command and the posting of its completion.

A response transferred at edge r for a lookup admitted at edge a is accepted when it equals the
expected response of a version that opened by edge r and whose successor was not yet certain at
edge a. The version must also be no older than the oldest version that an earlier response of the
same VRF can be explained by, so a VRF's lookups never see a newer version and then an older one.
The expected response is the longest match over the version's route set, formed as the response
table of the interface specification gives it, with the ECMP member chosen by its folded hash.

Next-hop actions and ECMP groups are not versioned. Each write is logged with its edge, and a lookup
may use the value in force at its admission or after any write before its response. The group line
is read before the next hop, so a later next-hop value may be combined with an earlier group.

An injected uncorrectable error changes the expected response only for the lookups that use the
word. The walker lists the words that the lookup reads and uses: the descriptor, the direct entry of
a direct-root VRF, the quarters of the root and walk nodes on its path (all four for a fence line
or its run line), all eight boundary words and the chosen member word of an ECMP group, and the
next-hop word. When one of them holds a double-bit error the expected response is a punt with the
ECC-error flag.

Table loading
-------------

The table compiler sorts a route set into the default route, root prefixes (lengths 1 to 16) and
8-bit clusters. A cluster is expanded over its 256 addresses and merged into runs. The leading run
without a match is left out, a run with a child and a match of a shorter prefix of its cluster
takes an attached entry below its child entry, and the cluster's own full-length prefix becomes the
header of the child node. The smallest format that fits is chosen unless a mode below says
otherwise. Root runs become override entries of scope 16 in a compact root, or an overlay over the
direct entries for a direct-root VRF. A direct root serves the IPv4 family of its VRF.

A node whose content is unchanged keeps its lines in the next version. Lines that the new version
no longer reaches are reused only 64 cycles after its flip, which is more than the deepest read
offset of any lookup admitted before it. Two flips of one VRF are at least 4 cycles apart.

.. list-table::
   :header-rows: 1

   * - Mode
     - Effect
   * - Random formats
     - Every node takes a random format among those that fit, and a fence node one time in five.
       A compact root entry without a child gets child mode pass or clear at random.
   * - Random split
     - A fence node's entries are spread over its run lines with random fill.
   * - Forced format
     - One format is used wherever it fits.
   * - Direct load
     - The direct entries are written with the VRF's root leaves and stage-1 pointers, and the
       overlay is empty.
   * - Overlay
     - The difference between the stored direct entries and the route set becomes pass and override
       runs. An override run's scope length is drawn from the range that gives every key of the run
       its correct leaf, and its child mode is pass, replace or clear.
   * - Spread
     - Quarter and half nodes of a stage are not packed into partly used lines.

A direct-root VRF is drained by a direct load of its current route set, at least 64 cycles after its
last flip, and a flip to the same route set with an empty overlay. Each entry write of the drain
leaves every lookup's result unchanged.

After every publication the walker reads the images for 300 keys of the new version, inside
installed prefixes, at their edges and at random, and its answers must equal the model's. This
self-check stops a test on a compiler fault before it can be taken for a design fault.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Response
     - Every response is checked by the reference model.
   * - Latency
     - A lookup admitted at edge n is presented at edge n + 44 when the previous response
       transferred by edge n + 43, and otherwise at the edge after the previous transfer. It holds
       its payload until it transfers.
   * - Admission
     - ``o_req_ready`` is high in every cycle except one in 16, at a fixed phase, and the cycles in
       which 96 lookups are in flight. It therefore never depends on ``i_req_valid``. Every 16
       consecutive cycles of continuous requests with room in the completion buffer admit exactly
       15 lookups.
   * - In flight
     - Never more than 96 lookups. No response appears with no lookup in flight.
   * - Reset
     - No port accepts a transfer while ``i_rst_n`` is low. No lookup dropped by a reset is
       answered. ``o_req_ready`` rises no earlier than 65,536 edges after reset and is high once
       ``STATUS`` bit 0 reads 1.
   * - AXI4-Lite
     - The slave's B and R channels hold until taken and never answer a request that was not made.
   * - AXI4 master
     - Valid and payload stable until ready, INCR bursts of 16-byte beats within 4 KB, constant
       cache, protection, QoS and lock attributes, at most eight reads and eight writes outstanding,
       and ``wlast`` on the last beat only.

A run ends with one line, ``PASS <test> seed=<n>`` or ``FAIL <test> seed=<n>: <reason>``, and exits
with status 0 only on a pass. A failing response names the request, its admission and response
edges, the response received and the response of every version it could have seen. Every test has
a cycle watchdog. Before that line a run prints its figures: lookups and responses, the lowest and
highest latency, the number of responses at exactly 44 cycles, the admission windows checked, the
most lookups in flight, the scoreboard counts and the cover points reached. An assertion in the
design stops the run with Verilator's own message and a non-zero exit status.

Build and run
-------------

The testbench is built once, from the repository root, and each test is a run of the same binary.

.. code-block:: sh

   verilator --binary --timing --assert --x-assign unique --x-initial unique -j 4 \
     --top-module kl_tb_top -f dv/tb/tb.f --Mdir build/tb/obj -o ../Vkl_tb_top
   build/tb/Vkl_tb_top +TEST=<name> +SEED=<n> +verilator+rand+reset+2 +verilator+seed+<n>

The file list ``dv/tb/tb.f`` reads the design through ``rtl/kl_lpm.f`` and also holds the
time scale, the include path and the lint configuration ``dv/tb/kl_tb.vlt``. The list of runs is
``dv/tests/top.list``, one line per run with the test, its seed and, for a test that fails for a
listed known issue, the word ``known``.

Tests
-----

Every test below passes on seeds 1 to 15, except ``ipv6_recirculation``, ``ipv6_backpressure`` and
``ipv6_admission``, which have been run on seeds 1 to 6 only.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ipv4_smoke``
     - A few nested IPv4 routes of one VRF with hand-worked answers, directed lookups at their
       edges and misses, then random lookups with gaps.
   * - ``ipv4_full_rate``
     - Two compact and two direct-root VRFs with 3,800 routes of the reference paper's length mix
       (56% /24, 13% /16, 8% /23, the rest spread), ECMP results, and an unconfigured VRF. 30,000
       lookups at full rate with the response port always ready: every response at exactly 44
       cycles and the admission pattern in every window.
   * - ``ipv4_backpressure``
     - Random request gaps and random ``i_rsp_ready``, then long holds that fill the completion
       buffer to 96. Latency after held responses and ``o_req_ready`` low while the buffer is full.
   * - ``ipv4_formats``
     - Clusters in every format at stages 1 and 2 (random formats and splits), boundaries at 0 and
       255, attached leaves, headers in quarter, half, line and fence nodes, keys below the first
       boundary, a 256-entry fence node over 16 run lines, root nodes in every format, and lookups
       at all 256 key bytes of the special clusters. Further versions change the random clusters.
   * - ``dense_clusters``
     - Clusters that fill a node, loaded through the backdoor: 255 distinct /24 runs beside one
       address with a child and a /17 match, 256 alternating /32 runs under a /24 (the header in the
       fence line), a /16 in which every address has a child and a covering match, 16 and 17 runs,
       and 16 and 17 entries with an attached leaf. Every address of each cluster at full rate,
       then random lookups.
   * - ``ipv6_single_pass``
     - IPv6 routes of 17 to 80 bits under a few /16s beside IPv4 routes, in a compact VRF and next
       to a direct IPv4 root, walking stages 1 to 8 in one pass. Versions under traffic.
   * - ``ipv6_recirculation``
     - IPv6 tables with matches past /80 (second-pass nodes at stages 1 to 6) beside IPv4 routes, a
       compact VRF and a direct IPv4 root. Hand-worked cases: a /80 over a /96 (the /80 as the
       header of a second-pass node), a /80 with nothing below it, a /81 beside a /80, a /81 alone,
       a /127 and a /128 beside each other under a /120, and /128 routes at key bytes 0 and 255.
       20,000 lookups of both families at full rate, then 40 versions under traffic, most in
       back-to-back write slots. Every response at its due edge (44 or 92 cycles, or the cycle after
       the previous response), every ``o_req_ready`` value including the re-entry slots, and 15
       admissions and re-entries in every 16-cycle window.
   * - ``ipv6_backpressure``
     - The same tables with random ``i_rsp_ready`` and long holds that fill the completion buffer,
       re-entries while it is full, and versions under traffic.
   * - ``ipv6_admission``
     - Continuous requests in which one in k is a recirculating IPv6 lookup (k = 4, 3, 2, 1, and
       none): admissions plus re-entries in 150 frames equal 15 per frame, and the admissions per 16
       cycles match 15 / (1 + 1/k) within 4 over the window.
   * - ``direct_root``
     - Direct-root VRFs with overlays: nested short prefixes (0/4, 10/8, 10.16/12) deleted inner
       first and outer next, before and after a drain, a child appearing, the last route under a
       /16 deleted, then 100 random versions with drains. Override runs of every child mode, scope
       lengths below 16 and invalid replacement leaves. A second VRF alternates direct loads and
       overlays.
   * - ``default_and_miss``
     - Default route alone and with routes, in both families, miss actions drop and punt, an
       enabled empty VRF, a disabled VRF with routes, a direct-root VRF with a default route,
       unconfigured VRFs, IPv6 lookups into IPv4-only tables, and default routes deleted and added
       again under traffic.
   * - ``ecmp_weights``
     - Groups of 1, 2 and 64 members, members of zero weight, boundaries at 0 and 255, boundaries
       past the last member that must be ignored, group 4095, ECMP results on root and walk leaves
       and on the default route, every folded hash value for every group, then group rewrites under
       full-rate traffic.
   * - ``ecc_punt``
     - With the scrubber disabled, a double-bit error in a used word of each memory kind
       (descriptor, root fence, root run, direct entry, walk fence, walk run at stages 1 and 2,
       ECMP member, ECMP boundary, next hop): every lookup through it punts with the ECC flag, the
       others answer normally, and ``ECC_UNCORRECTABLE``, ``ECC_LAST``, ``IRQ_STATUS`` bit 1 and
       ``o_irq`` follow. A double-bit error in an unused quarter beside a node, or in a descriptor
       of the pending bank, gives correct answers. A single-bit error in each kind gives correct answers and counts in
       ``ECC_CORRECTED``.
   * - ``version_flip``
     - Two compact VRFs and a direct-root VRF changed by 460 backdoor versions under full-rate
       traffic, at random spacing and then with a flip in every write slot, lookups aimed at the
       changed prefixes. Every response within its version window and in version order.
   * - ``reset_mid_traffic``
     - Three resets (one of a single cycle) during lookups and CSR traffic. A CSR read of
       ``STATUS`` and a lookup presented in the first cycle after reset: the read answers 0, the
       lookup waits for the new initialization pass and misses. Registers back at their reset
       values, tables reloaded, traffic again.
   * - ``csr_map``
     - Reset values of every register during and after the initialization pass, SLVERR and zero
       data on unmapped addresses, SLVERR and no effect on writes with partial strobes, read-back
       of every read-write register, read-only registers unchanged by writes, counters cleared by
       writes, ``IRQ_STATUS`` write-one-to-clear, the empty completion FIFO, and ``o_irq`` against
       ``IRQ_ENABLE``.
   * - ``cmd_fifo_init``
     - 64 commands pushed during the initialization pass: ``CMD_FREE`` and the ``STATUS`` level
       after each push, the 65th push answered SLVERR and counted in ``CMD_OVERFLOW``, the staging
       words kept, ``IRQ_STATUS`` bit 3 and ``o_irq``, and the FIFO held full until the pass ends.

Host-route table
----------------

``kl_host_table`` has its own testbench in ``dv/unit/host_table``, built twice by ``make test-bins``:
with 18-bit generations and with ``GENERATION_BITS`` = 4. It uses 64 lines per way (512 slots) and a
real epoch tracker fed by the testbench's lookups. The model keeps, for every key, the spans of
generations in which each of its results is visible, with generations as unbounded integers, and
computes the four hashes from the text of the microarchitecture. Lookups are admitted in 15 of 16
cycles, carry the generation that their VRF had at admission, enter at walk stage 8's input and are
checked exactly at its output: the host hit for the lookup's own generation, the trie's token
unchanged otherwise, and a punt when any word of the key's four lines was injected uncorrectable.
Every request's status is compared with the model. A ``CAPACITY`` is accepted only for an insert or
modify that the model allows, and only while none of the key's four lines has room, read through the
backdoor. After every successful insert or modify the key must sit in one of its four lines. At the
end of every test all VRFs flip, the unit must become idle, and every route in the ways must be
permanent and not removed.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``random``
     - 400 inserts, modifies and deletes of IPv4 and IPv6 host routes in three VRFs, flips after a
       third of them, lookups that hit and miss in both families, second-pass and errored tokens
       that the table must leave alone.
   * - ``full``
     - Eight /128 routes and then /32 routes in one VRF until twelve inserts are refused. Relocation
       chains up to the bound of eight occur, and the first refusal must come above 80% of the
       slots (seeds 1 and 2: 92% and 91%).
   * - ``readd``
     - Sixty routes, each added, deleted and added again, then modified twice, with flips between,
       all inside the grace period of the delete, under lookups aimed at them.
   * - ``wrap``
     - 4-bit generations: routes of both families in one VRF kept, changed and removed over 330
       flips (20 generation wraps), with every lookup checked at its generation.
   * - ``ecc``
     - Double-bit errors in four words and single-bit errors in four others of lines holding
       routes: lookups through the damaged lines punt, the corrected ones answer normally.

Planned tests
-------------

Route changes through commands are not tested yet, because the command dispatcher, the shadow
record agent and the update path are not built. The tests below will use the same scoreboard, with
versions opened at the command push and made certain at the posting of the completion, and the host
memory model on the AXI4 master port.

.. list-table::
   :header-rows: 1

   * - Test
     - What it will check
   * - ``route_changes``
     - Add, modify and delete at every length under full-rate traffic, completions and statuses
       (``EXISTS``, ``NOT_FOUND``, ``BAD_COMMAND``), and lookups after a completion seeing the change.
   * - ``route_ordering``
     - Changes to one prefix and under one /16 in command order, changes under different /16s in
       parallel, root-level changes in order per VRF.
   * - ``transactions``
     - Begin and commit with several changes in one /16, next-hop and ECMP writes between them, a
       commit while the response port is held, ``TXN_ORDER``, and a watchdog against deadlock.
   * - ``barriers``
     - A route modified and its old next hop and ECMP group rewritten at once: no lookup that
       matched the old route reads the new entry.
   * - ``change_corners``
     - A default route deleted under traffic, a cluster crossing 16 runs in both directions, an
       ECMP member swapped mid-flow, add and delete of one prefix inside one grace period, and the
       capacity error at the cluster limit.
   * - ``update_errors``
     - An uncorrectable error in a line being replaced, SLVERR and DECERR on record reads and
       writes, the fatal host-memory status, and a reset in mid-churn followed by more changes.
   * - ``change_burst``
     - 2,000 changes with the host memory at 50 to 400 cycles of latency, reporting cycles per
       change and any lookup slot lost beyond the write slot.
   * - ``epoch_tag_reuse``
     - One change at a time under full-rate lookups, each taking one root run line and freeing one,
       with the never-used units of that class exhausted and 64 entries on its free list, for more
       than 64 flips: every change completes (a line freed long ago must not look busy because its
       epoch number came round again).
   * - ``direct_root_handover``
     - Delete the last route of a direct-root VRF, make that VRF compact and give its direct root to
       an empty VRF at once: ``BUSY`` until the drain and grace period end, and the new VRF's lookups
       never see the old VRF's routes.
   * - ``txn_replaced_nodes``
     - A transaction that replaces live stage-1 nodes, with lookups before the commit checked against
       the old version and the allocator counts checked after the commit.
   * - ``txn_begin_order``
     - Add 10.1.1.0/24, begin, add 10.2.1.0/24 on one VRF with the first add delayed in host
       memory: the first add is visible once completed, the second only after the commit.
   * - ``host_route_generations``
     - Build B at the top level: host routes installed through the request port once the dispatcher
       routes them, longest match over the trie and the table, an IPv6 /128 hit without
       recirculation, and a route that stays visible over more than 2^18 flips of its VRF.
   * - ``dense_cluster``
     - 255 distinct /24 routes under one /16 beside one address with a /17 match and a child, and
       256 alternating /32 routes under a /24, built by the update side: both fit, the first with a
       child with leaf.

Cover points
------------

The testbench counts named cover points and lists them at the end of every run. A test fails when
a cover point it requires was not reached.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Meaning
     - Required by
   * - ``walk.stage<k>.FORMAT_<f>``
     - A node of format f placed at walk stage k
     - ``ipv4_formats`` (stages 1 and 2, every format), ``ipv6_single_pass`` (stages 3, 6, 8)
   * - ``walk.pass2.stage<k>.FORMAT_<f>``
     - A second-pass node of format f placed at walk stage k
     - ``ipv6_recirculation`` (stages 1 and 6, quarter and fence)
   * - ``lookup.recirculated``, ``lookup.reentry_while_full``
     - A lookup that recirculated, and a re-entry while the completion buffer was full
     - ``ipv6_recirculation``, ``ipv6_admission`` (the first), ``ipv6_backpressure`` (both)
   * - ``walk.header``, ``walk.fence_header``
     - A header leaf in a node, and in a fence line
     - ``ipv4_formats``
   * - ``walk.attached``
     - An attached leaf below a child entry
     - ``ipv4_formats``
   * - ``walk.child_leaf``
     - A fence node whose children with a covering match are children with leaf
     - ``dense_clusters``
   * - ``walk.leading_gap``, ``walk.boundary_0``, ``walk.boundary_255``
     - A node whose first run starts above 0, at 0, and a run starting at 255
     - ``ipv4_formats``
   * - ``walk.fence_lines_1``, ``walk.fence_lines_2``, ``walk.fence_lines_16``
     - A fence node over one, several and 16 run lines
     - ``ipv4_formats`` (one and several), ``dense_clusters`` (16)
   * - ``root.FORMAT_<f>``
     - A compact root or overlay of format f
     - ``ipv4_formats``
   * - ``direct.load``, ``direct.no_overlay``, ``direct.pass_overlay``
     - Direct entries written, a direct-root VRF without an overlay, an overlay of one pass run
     - ``direct_root``
   * - ``overlay.pass``, ``overlay.override``, ``overlay.scope_below_16``, ``overlay.leaf_invalid``
     - Overlay runs that pass, override, override with a scope below 16, or replace the leaf with
       none
     - ``direct_root``
   * - ``overlay.child_CHILD_<m>``
     - An override run with child mode pass, replace or clear
     - ``direct_root``
   * - ``response.<action>``, ``response.miss_<action>``, ``response.default_route``,
       ``response.ecc_punt``
     - Responses by kind
     - ``default_and_miss`` (default route, both miss actions, forward)
   * - ``scoreboard.open_window``
     - A response whose window held more than one version
     - ``version_flip``
   * - ``ecc.uncorrectable.<memory>``, ``ecc.corrected.<memory>``, ``ecc.unused_quarter``
     - An injected error of each kind reached by lookups
     - ``ecc_punt`` (checked by its own steps)
   * - ``cmd.held_through_init``
     - The command FIFO stayed full to the end of the initialization pass
     - ``cmd_fifo_init``
