Koratla-LPM verification
========================

The top-level testbench drives ``kl_lpm`` at its ports and checks every response against a
transaction-level reference model written from the interface specification. Expected values come
from that model alone. The design is never consulted for them. Tests are constrained-random on
fixed seeds, with directed parts where a case must be reached, and every run starts from random
initial state with assertions enabled.

Tables reach the block in two ways. The lookup tests install them through a backdoor: a table
compiler in the testbench, written from the microarchitecture specification, builds the memory
images of a route set and writes them into the RAM models' arrays. New versions go into unused
lines and the pending descriptor bank while lookups run, and a bank flip publishes them. The update
tests change the tables only through commands at the AXI4-Lite port, as host software does, and
the block builds every line itself. Both kinds of test use the same versioned scoreboard.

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
     - CSR reads and writes with random delays on every channel, interrupt monitor, the edges at
       which each access was accepted and answered
   * - Command agent
     - ``kl_tb_command_agent``, ``kl_tb_command``
     - Staging words, ``CMD_PUSH`` within the ``CMD_FREE`` credit, completions collected on the
       interrupt or by polling, matched by tag, completion order, command watchdog
   * - Command model
     - ``kl_tb_command_model``
     - Expected status of every command, and the changes that lookups may or may not see yet
   * - Loopback
     - ``kl_tb_command_loopback``
     - With ``+CMD_LOOPBACK``, carries commands out through the backdoor instead of the block, to
       check the testbench's own command flow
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

Next-hop actions and ECMP groups are not versioned. Each write is logged in the order in which it
takes effect, with the edge from which it may have taken effect and the edge by which it certainly
has (the same edge for a backdoor write). A lookup may use the values after any number of writes
from those certain at its admission to those open at its response. The group line is read before
the next hop, so a later next-hop value may be combined with an earlier group.

An injected uncorrectable error changes the expected response only for the lookups that use the word
when they read it. Every admitted lookup gets its own walk, which the lookup agent advances at the
falling clock edge before each sampling edge of the pipeline table in the microarchitecture, so the
walk reads each memory's contents exactly as the sampling edge takes them. The walk uses the
descriptor (edge n + 1, with the bank select of that cycle), the direct entry of a direct-root VRF
and the root fence line (n + 3), the root run line (n + 5), the fence and run lines of walk stage k
(n + 3 + 4k and n + 5 + 4k, the leaf word of a child with leaf at the run edge), all eight boundary
words and the chosen member word of an ECMP group (n + 39) and the next-hop word (n + 41). A
recirculated lookup reads stages 1 to 6 and its ECMP and next-hop words 48 edges later. In build B
every first pass also reads the eight slot words of its four candidate host-route lines at n + 36,
from the hash masks of the microarchitecture, unless it has already met an uncorrectable word, and
an uncorrectable one among them is applied to the token leaving walk stage 8. Of a node the walk
uses the quarters of its format (all four for a fence line or its run line). A used word that is
uncorrectable at its edge ends the walk as the token's ECC flag does, so the lookup must answer
exactly the punt with the ECC-error flag, and does not recirculate. A lookup whose walk used no
uncorrectable word must not carry the flag. A single-bit error only counts as a corrected read. In
tables the testbench built, the word states come from the injections it logged, and a backdoor write
of a word clears its error. In live mode (below) they come from decoding the RAM models' arrays at
the edge, so a scrubber write-back or an update that rewrote the word before that edge is seen.
Recirculation of a lookup in the testbench's own tables is also decided by the walk, at the end of
its first pass.

The walk also keeps the lookup's ECC events as the interface specification's ECC counters define
them: one per memory read whose used words hold a corrected or an uncorrectable word, none after the
edge of the first uncorrectable one, and the leaf word or the ECMP member only when the run line's
node words or the boundary words read at the same edge are not uncorrectable. The host-route ways'
events are kept apart and added when the token leaves walk stage 8 without the flag, so an error in
walk stage 8 drops them although the ways were read first. Every uncorrectable event is reported two
edges after its sampling edge, and those of the ways at n + 39. The model sums the events of every
answered lookup since the counters were last cleared, and keeps, from the reset on, the
uncorrectable events reported at the latest edge. Of those ``ECC_LOOKUP_LAST`` must name the one
with the lowest memory number, and ``ECC_LAST`` may name any of them while lookups are the only
readers.

Commands
~~~~~~~~

The command agent stages a command by writing only the ``CMD_WORD`` registers whose value differs
from the last one written (and, one time in ten, an unchanged one as well), with random gaps of up
to three cycles between accesses. Words and fields that the opcode does not use are written as
zero. It pushes only while its credit, the last value read from ``CMD_FREE`` less the pushes made
since, is above zero, and it reads ``CMD_FREE`` again when the credit runs out. Every push must be
answered with OKAY. Tags are drawn so that no two outstanding commands share one.

Completions are collected either on ``o_irq`` with ``IRQ_ENABLE`` bit 0 set, or by reading
``CPL_COUNT`` at random intervals of 1 to 40 cycles. The test chooses the mode, or the seed does.
For each completion that ``CPL_COUNT`` showed, the agent reads ``CPL_WORD0`` and ``CPL_WORD1`` and
writes ``CPL_POP``, which must answer OKAY. The completion must carry the tag of an outstanding
command and that command's opcode, and its reserved bits must be zero.

The interface specification fixes part of the completion order, and the agent checks it. A
next-hop or ECMP write completes after every earlier command and before every later one. Commands of
one lock key complete in command order. A lock key is the VRF and the cluster that a route change
of length above 16 rebuilds (its family, level and the address bits above that level's stride, so
/17 to /24 share the /16's key and /25 to /32 the /24's), and the VRF alone for a route change of
length 16 or less, a VRF configuration, a begin or a commit. Changes to different clusters under
one /16 may therefore complete and become visible in either order. Commands that the model expects to fail with
``BAD_COMMAND`` are exempt from the lock-key rule.

A command watchdog runs in every test, counted in cycles. When commands are outstanding and neither
a completion has arrived nor the oldest command has been queued within the last 30,000 cycles, the
test fails and names the oldest command, the edge at which it was queued and the ``CMD_FREE``
credit. The environment's overall cycle limit stays as a second bound.

The command model
~~~~~~~~~~~~~~~~~

The command model keeps, for every VRF changed through commands, three things: the table that every
later lookup certainly sees, the uncertain changes on top of it, and the table in command order.
The table in command order decides each command's expected status when the command is queued, in
queue order, from the interface specification.

.. list-table::
   :header-rows: 1

   * - Command
     - Expected status
   * - Route add, modify, delete
     - ``BAD_COMMAND`` for a length beyond the family's, an address bit set beyond the length, an
       ECMP group of 4,096 or above, or a VRF and family that are not enabled. Otherwise
       ``EXISTS`` for an add of a present prefix and ``NOT_FOUND`` for a modify or delete of a
       missing one. Otherwise ``CAPACITY`` when the change would raise the compact IPv4 root of the
       VRF above its run limit of 512 runs, and ``OK``.
   * - ``VRF_CONFIGURE``
     - ``BAD_COMMAND`` for a reserved operand bit, a miss action other than drop or punt, or a
       direct-root number other than 0 with the direct bit clear. ``BUSY`` for a change of root kind
       while the VRF holds routes, or a direct root held by another VRF. The model keeps one root
       kind per VRF and does not predict ``BUSY`` for a direct root held by the other family of the
       same VRF. No test gives a direct root to both families of a VRF. ``OK`` otherwise, or
       ``BUSY`` as well for a configuration that gives up a direct root, because the root is
       released only once its drain has emptied the entries, which the testbench cannot see. The
       model then undoes the configuration, so a test waits for it to complete before it pushes
       commands that depend on it.
   * - ``TXN_BEGIN``, ``TXN_COMMIT``
     - ``TXN_ORDER`` for a begin while a transaction of the VRF is open or a commit while none is,
       ``OK`` otherwise. The model does not predict ``BUSY`` for a begin while four transactions
       are open, so a test keeps at most four open.
   * - ``NEXT_HOP_WRITE``, ``ECMP_MEMBER_REPLACE``, ``ECMP_WEIGHT_WRITE``
     - ``BAD_COMMAND`` for a reserved operand bit, action 3, or applied boundaries that decrease
       below the last member. ``OK`` otherwise.
   * - Malformed words built by a test, unknown opcodes
     - ``BAD_COMMAND``.

The run count of a compact root is the number of maximal ranges of /16s that share one leaf (result
and length, from the prefixes of lengths 1 to 16) and hold no longer routes, plus one for every /16
that holds longer routes. The first range starts at 0 whether or not it has a leaf. The model
predicts ``CAPACITY`` only from this count, so a test near the limit waits for every earlier change
of the VRF before the next one. The run count of an overlay depends on how far its drain has gone,
so a route change of a direct-root VRF that the model expects to succeed may also complete with
``CAPACITY``. Where a test injects host-memory errors, every route change may also complete with
``HOST_MEMORY``. Where a test fills a node-memory class, an add or modify above /16 may also
complete with ``CAPACITY``, and where a test stages deletes in a full memory, so may a staged
delete. The test checks the status itself. The model follows such an unforeseen failure only when
no later change of the same prefix was queued before it completed.

A command that the model expects to succeed becomes an uncertain change when it is queued, which is
before its push is written, so the change opens no later than the push. It becomes certain at the
edge at which its completion was transferred from ``CPL_WORD0``. A route change is one change, a
VRF configuration another. A route change inside a transaction joins the transaction, which
becomes one change only when its commit is queued and is certain at the commit's completion, so
staged changes stay invisible until the commit. A change that completes with another status than
``OK`` had no effect. If a lookup needed it to explain its response, the test fails.

Whether an IPv6 lookup of a VRF changed through commands recirculates also comes from the model. It
recirculates when the certain table holds a prefix longer than 80 bits under the first 80 bits of
its address, unless an uncertain change of such a prefix, or of the family's configuration, could
decide it either way. In build B the model does not follow whether the trie or the host-route table
holds a /128, so a /128 under those 80 bits leaves the lookup open in the same way. So does a /128
equal to the address when the certain table holds another prefix longer than 80 bits there, because
a hit in the host-route table ends the walk. Such a lookup is decided by ``o_req_ready`` at the edge
48 cycles after its admission, which nothing else lowers there unless the completion buffer is full.
With the buffer full it is decided by the edge of its response, which must be one of the two due
edges.

Error injection into tables that the block built copies the stage memories, root node memory and
descriptors into the testbench's images through the backdoor, with no change in flight. The walker
then names the words that a lookup reads, and only the location of the injected error is taken from
the copy. Lookups that read the word must punt with the ECC-error flag, and the others are checked
by the command model as usual.

A lookup admitted at edge a and answered at edge r is checked against the certain table with any
choice of the uncertain changes that had opened by edge r, under these rules.

* Every change that was certain by edge a is in.
* Changes of one lock key are in or out in command order, and a transaction is ordered against
  every change of its VRF.
* Every change that an earlier lookup of the VRF needed is in.
* Next-hop and ECMP writes are taken in command order, a prefix of them for the group read and a
  longer or equal prefix for the next-hop read, from those certain by edge a to those queued by edge
  r. A write that the lookup sees brings in every route change of the VRF queued before it, and a
  route change that the lookup sees brings in every write queued before it.

Only the changes whose prefix covers the address are chosen freely, and the others come in as the
ordering rules require. The response must equal the longest match of one such choice, formed as
the response table of the interface specification gives it. The changes that every matching choice
needed join the VRF's floor, so no later lookup sees less.

The choices are tried one at a time up to 20,000 candidate versions. A larger window with no
transaction and no result write in flight is searched key by key instead. The covering changes of
one lock key decide the longest match over that key's own lengths (0 to 16 for the root, eight for
a cluster), so each key's prefixes are looked up once and the versions are counted as the product
of the keys' choices. It is meant to give the same matches and the same floor as the search one
version at a time, which ``+FACTOR_CHECK`` compares. A larger window that holds a transaction or a result write stops the test, so a test keeps
those in flight to a few dozen. A failing window is printed with the number of its versions and of
those that give the response, and with the response of the version that holds each covering change
and every earlier one, in command order.

Unit audit
~~~~~~~~~~

Command tests can audit the node allocator at a point where no command is outstanding, no change
context is busy and the publisher is idle for eight cycles in a row. The audit reads ``FREE_COUNT``
and ``DEFERRED_COUNT`` of classes 0 to 44. It then reads the node memories through the backdoor,
check bits dropped, and counts every unit reachable from the descriptors of both banks: root nodes,
the children of root runs with child mode replace, the direct entries of every direct root that a
descriptor names, and walk nodes down to level 2 (IPv4) or 14 (IPv6), each unit once. Units on the
open transaction chains are added from the chain RAM, each a class and a node pointer. A unit that a
staged change replaced is reachable from the active bank and on a chain, and is counted once.

A pool (the run lines of a walk stage, or the root run lines) is counted in quarters: a quarter node
holds one, a half node two, and a line node or a run line under a fence node four. Its quarters in
use are four per run line less the free and deferred quarters that its quarter class reads, and they
must equal the quarters held. Where the pool has nothing deferred, its half class must read the free
aligned halves of the partial lines that the held nodes leave, its line class the whole lines at or
above ``STAGE_LEAF_LINES`` and its leaf-backed class the whole lines below, and the deferred counts
of these three classes must always read zero. Walk and root fence lines are compared in units,
capacity less free less deferred against the units held. Two nodes that cover the same quarter of a
line, or a pointer past its memory, fail the test. A difference is read again after 2,000 cycles,
and one that remains fails the test. Record numbers live in host memory and are not audited, and
their count in use (``RECORD_COUNT`` less the 6,144 fixed records, less free and deferred) is only
printed.
``cmd_burst``, ``cmd_txn``, ``ipv6_cmd_neighbours`` and ``ipv6_cmd_burst`` audit at their end,
``cmd_txn`` also with a transaction open, and ``ipv6_cmd_burst`` every 250 changes
(``+AUDIT_EVERY``), with the idle time left out of its cycles per change. Beside each audit,
``ipv6_cmd_burst`` prints the units per walk-stage class that the command model's tables need,
from the cluster formats of the microarchitecture.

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
most lookups in flight, the scoreboard counts and the cover points reached. An update test also prints the command agent's
figures (pushes, completions by status, interrupts and polls) and the command model's. An assertion
in the design stops the run with Verilator's own message and a non-zero exit status.

Build and run
-------------

The testbench is built once, from the repository root, and each test is a run of the same binary.

.. code-block:: sh

   verilator --binary --timing --assert --x-assign unique --x-initial unique -j 4 \
     --top-module kl_tb_top -f dv/tb/tb.f --Mdir build/tb/obj -o ../Vkl_tb_top
   build/top/Vkl_tb_top +TEST=<name> +SEED=<n> +verilator+rand+reset+2 +verilator+seed+<n>

The file list ``dv/tb/tb.f`` reads the design through ``rtl/kl_lpm.f`` and also holds the
time scale, the include path and the lint configuration ``dv/tb/kl_tb.vlt``. The list of runs is
``dv/tests/top.list``, one line per run with the test, its seed and, for a test that fails for a
listed known issue, the word ``known``. The build B runs are listed in ``dv/tests/top_b.list`` in
the same format.

The plusarg ``+CMD_LOOPBACK`` checks the testbench's own command flow without the update path. The
command agent then hands each command, instead of pushing it, to ``kl_tb_command_loopback``, which
carries the commands out in command order through the backdoor table compiler: each is published
by a bank flip 1 to 200 cycles after its push, and completed 0 to 40 cycles after that with the
status the command model expects. A next-hop or ECMP write is written only once 48 cycles have
passed since the last flip. Every response is still checked by the scoreboard, so an update test
that fails in this mode points at the testbench. The mode says nothing about the block's update
path. It cannot run ``cmd_host_error``, which needs host-memory traffic, nor the clusters of
``cmd_dense`` that need leaf lines, which the table compiler does not build yet.

Plusargs for probing a failing run:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+SEARCH_LIMIT=<n>``
     - Versions tried one at a time before a window is searched key by key (20,000)
   * - ``+FACTOR_CHECK``
     - Also searches key by key every window that was searched one version at a time, and stops
       the test where the two differ in the match or the floor
   * - ``+STATUS_EVERY=<n>``
     - Every n cycles, prints the command agent's counts and oldest outstanding command, the
       command CSRs and the in-use, free and deferred units of every class that is not all free
   * - ``+WATCHDOG=<n>``, ``+CMD_PROGRESS_LIMIT=<n>``
     - The cycle watchdog of a command test and the command watchdog (cycles without a
       completion), for runs outside the test list
   * - ``+CMD_TRACE``
     - Prints every completion with its edge and status

Tests
-----

Every test below passes on seeds 1 to 15, except ``ipv6_recirculation``, ``ipv6_backpressure`` and
``ipv6_admission``, which have been run on seeds 1 to 6 only, and ``scrub_correct``, which has been
run on seed 1 only because one pass takes over four million cycles. The checks of the lookup ECC
registers in ``csr_map``, ``ecc_punt`` and ``scrub_correct`` have not been run on RTL that has those
registers (README, known issues).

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
       of the pending bank, gives correct answers and counts in no counter. A single-bit error in
       each kind gives correct answers and counts in ``ECC_CORRECTED``. After each case both kinds
       of counter and ``ECC_LOOKUP_LAST`` must equal the walks' events.
   * - ``scrub_correct``
     - With the scrubber stopped from the initialization pass on, single-bit errors in a used word
       of each memory kind and in unused lines of five memories, and a double-bit error beside a
       single-bit one in a used run line. One scrubber pass, timed in cycles with the scrubber
       enabled and printed, with full-rate lookups over its first and last 200,000 cycles and a
       trickle of one percent in between to keep the run short: every single-bit error rewritten in the array,
       ``ECC_CORRECTED`` at least the number of corrected lines and zero on later reads, the
       double-bit word unchanged, counted in ``ECC_UNCORRECTABLE`` and ``IRQ_STATUS`` bit 1, and
       still punting. After the pass, lookups over every damaged line must leave the lookup
       counters and ``ECC_LOOKUP_LAST`` equal to the walks' events. Every response checked by the
       scoreboard.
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

Update tests
------------

The update tests change the tables only through commands and check every response against the
command model while lookups run at full rate. Each sets ``RECORD_BASE`` to a random 4 KB-aligned
address above 4 GB, writes the next-hop actions and ECMP groups it starts from through the backdoor,
and ends by checking ``CMD_ACCEPTED`` and ``CMD_FAILED`` against the agent's counts, ``CPL_COUNT``
zero, ``IRQ_STATUS`` bit 0 clear, ``CMD_FREE`` 64, the ``STATUS`` error bits and FIFO levels zero,
and ``HOST_ERRORS`` zero unless errors were injected.

Error and reset tests
---------------------

These tests inject errors into tables that the block built itself, so the testbench cannot know
the lines from its own images. Its walker then runs in live mode: for every line that a walk
touches it reads the codewords from the RAM model's array at the read's sampling edge, decodes them
with the testbench's own SECDED decoder, and walks the corrected data by the microarchitecture's
formats. A lookup that used an uncorrectable word at its edge must answer exactly the ECC punt, and
any other lookup must answer without the flag. Every other response goes to the command model as
usual, so a word read as good garbage shows up as a wrong answer. Where a test needs an update to
rebuild a word rather than poison it, it checks that the walks of the affected addresses meet no
uncorrectable word once the change has completed, because the scoreboard alone would accept a
poisoned word's punts.

The walks' events are compared with the counters as follows. The lookup counters are exact
wherever they are read, because a lookup's events follow from its key and the words at its edges.
The counters of all readers equal them only where lookups are the only readers: the scrubber off,
no command in flight and the host-route table idle. Otherwise the update side's and the scrubber's
reads, which count every word they return, are added, and only a lower bound is checked.

.. list-table::
   :header-rows: 1

   * - Check
     - Exact when
     - Otherwise
   * - ``ECC_LOOKUP_CORRECTED``, ``ECC_LOOKUP_UNCORRECTABLE`` and ``ECC_LOOKUP_LAST`` against the
       walks' events
     - Always (``ecc_punt``, ``ecc_random``, ``ecc_random_deep``, ``ecc_host_churn``, the last
       phase of ``scrub_correct``, ``csr_map``)
     -
   * - ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` against the walks' events
     - Lookups the only readers (``ecc_punt``, the counting steps of ``ecc_random``,
       ``ecc_random_deep``): equal
     - At least the walks' events (``ecc_random`` under churn, ``ecc_host_churn``)
   * - ``ECC_LAST``
     - One injected line, lookups alone (``ecc_random``, ``ecc_punt``): the memory and line of the
       injection. Lookups the only readers (``ecc_random_deep``): one of the walks' events at the
       latest edge
     - A line that held an injected uncorrectable word, or that still decodes uncorrectable

The host memory model can check the rule that no record is read before it is written since the
reset. With the check on, a reset scrambles every stored beat, and a read of a beat that was not
written since the last reset (or since the start) fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ecc_random``
     - Three compact VRFs built by 550 changes. With the scrubber off and no other traffic, a
       single-bit and then a double-bit error in a word that a lookup reads, in each memory kind
       that the tables reach (descriptor, root fence and run lines, walk fence, run and leaf lines,
       ECMP members and boundaries, next hops), three lookups through it, and the exact counts: each
       read of the line adds one to ``ECC_CORRECTED`` or ``ECC_UNCORRECTABLE``, ``ECC_LAST`` names
       the memory and line, and the three lookups punt. Then 500 changes under full-rate lookups
       with the scrubber on and a random error every five changes, single or double, in a word that
       a lookup reads or in any line of any lookup memory (direct roots included). A word that does
       not decode clean when it is drawn is passed over, so no word holds more than two flips. Every
       response and counter is checked as above: the lookup counters and ``ECC_LOOKUP_LAST`` equal
       the walks' events in both parts, and the counters of all readers equal them in the counting
       steps and are at least them under churn.
   * - ``ecc_random_deep``
     - Tables from the testbench's compiler (a compact VRF with IPv4, IPv6 and recirculating IPv6
       routes in random formats, and a direct-root VRF), new versions of the deep table at random
       under full-rate lookups, half of them IPv6, and 1,500 random injections, single or double,
       in a word that a lookup reads in either pass or in any line of every lookup memory (all
       eight walk stages, leaf lines, the four direct roots, and in build B the four host-route
       ways). A random double-bit word is written clean again one time in four and whenever more
       than four are left. The scrubber stays off, because a backdoor write of a new version
       between a scrubber read and its write-back would be undone. Lookups are the only readers,
       so every response is checked by the timed walk, both kinds of counter must equal the walks'
       events, and ``ECC_LAST`` must name one of the walks' events at the latest edge. Then the
       random double-bit words are repaired down to one, a double-bit error is placed in a clean
       word that the walk of one generated lookup uses, and that lookup is sent three times among
       3,000 random lookups alone, with the same checks. The three lookups must punt, so
       ``ecc.random.punt`` does not rest on the random keys. A punt must also be seen from every
       lookup memory the tables reach, from a second-pass run line, and in build B from a
       host-route way.
   * - ``ecc_host_churn``
     - Build B only. 48 host routes (IPv4 /32s in two VRFs and IPv6 /128s in one) changed 600
       times, with /24s of the trie over some of them, under full-rate lookups of both families in
       live mode, with the scrubber on. Every third change a single-bit error goes into any slot
       word, or a double-bit error into a line that no key of the test hashes to, and one in ten
       changes repairs a double-bit word. Every 40 changes, with no command in flight, a double-bit
       error goes into a line that keys hash to, half of the time into the word of a route. That
       route is then absent for the command model, so a delete or modify of it must fail with
       ``NOT_FOUND`` and an add must succeed, and its lookups punt. Such words are never repaired,
       at most three are left at a time, and their stored codewords must stay as injected (never
       moved or rewritten). The lookup counters and ``ECC_LOOKUP_LAST`` must equal the walks'
       events, the counters of all readers be at least them, ``ECC_LAST`` name a host-way line that
       held a double-bit word, and ``IRQ_STATUS`` bit 1 be set.
   * - ``ecc_replace_line``
     - A double-bit error in the stage-1 node of a /16 with six /24 routes: lookups through it punt.
       A seventh /24 in the cluster replaces the node. After its completion the walk is clean and no
       lookup of the /16 punts. Changes in other VRFs continue until the old line is written again
       (at most 3,000), and the word must then decode clean.
   * - ``ecc_ancestor_copy``
     - A double-bit error in the stage-1 node above a stage-2 node, then a change inside the stage-2
       cluster, which copies the stage-1 node. The specification has the copy fall back to a
       rebuild from the record, so no walk of the /16 may meet an uncorrectable word afterwards.
   * - ``ecc_ecmp_replace``
     - Eight-member groups with equal weights. A member replacement over a line with another member
       uncorrectable: that member still decodes uncorrectable (written poisoned), the replaced one
       is clean with its new next hop, the rest unchanged. Replacing the bad member makes it clean.
       A member replacement over an uncorrectable boundary word, and a weight write over an
       uncorrectable member, keep those words uncorrectable. Lookups of every member after each
       step.
   * - ``ecc_descriptor_rewrite``
     - A double-bit error in the active IPv4 descriptor of a VRF: its lookups punt. A root-level
       change publishes descriptors written from the publisher's copy, so the new active word is
       clean and nothing punts. The next change rewrites the old, bad word before flipping to it.
       A double-bit error in the pending bank is overwritten by the next change.
   * - ``ecc_command_fifo``
     - Six commands pushed during the initialization pass, a double-bit error in entry 2 and a
       single-bit error in entry 3 before the pass ends. Entry 2 completes with ``ECC``, the others
       with ``OK``, ``CMD_FAILED`` is 1, ``ECC_LAST`` names memory 27 line 2, ``ECC_CORRECTED`` is
       not zero, and lookups see every route but the failed one.
   * - ``ecc_drain``
     - A direct-root VRF with a /24 under each of 100 /16s, one override run each, below the drain
       threshold. A double-bit error in the direct entry of one of them: its lookups punt. More
       /16s are added until the overlay passes 128 runs and the drain writes that entry, then the
       drain's flip is awaited. Lookups of the entry are pushed throughout. After the drain the
       entry must decode clean and its lookups must forward by the model, as the requirements ask
       (the drain's rebuild from the records).
   * - ``ecc_change_list``
     - With the scrubber off, a modify of a /24 whose context is writing its records gets a
       double-bit error in entry 0 of its unlinked list. ``ECC_UNCORRECTABLE`` is 1, ``ECC_LAST``
       names memory 52 and line {context, 1, 0}, ``UNIT_LEAKS`` is 1, and the unit audit finds one
       unit of the entry's class in use but held by no table. A single-bit error in the next
       change's entry adds one to ``ECC_CORRECTED`` and leaks nothing.
   * - ``ecc_fence_replace``
     - With the scrubber off, a /16 with 60 /24s (a stage-1 fence node) gets a double-bit error in
       word 0 of its fence line, and a modify rebuilds the node. ``ECC_UNCORRECTABLE`` is 1,
       ``ECC_LAST`` names the fence line, ``UNIT_LEAKS`` equals the entries that touch word 0, and
       the unit audit finds exactly their run lines in use but held by no table. No walk of the /16
       meets an uncorrectable word afterwards.
   * - ``scrub_slots``
     - The same 150 route changes (one every 1,440 cycles), lookups and host-memory latencies, run
       from a reset with the scrubber off and again with it on. Both runs reseed the random
       generator at the same edge after the reset (69,632 edges, past the initialization pass and
       its ``STATUS`` polls), so that the slot counter and the stimulus line up, and then put a
       single-bit error in every line of walk fences 1 and 2, leaf lines 1 and 4, stage-3 run lines
       and root fences, whose write-backs share lanes with the lines that IPv4 changes write, and in
       the first 16K entries of direct root 0, whose write-backs in slot 2 can be taken at the edge
       that takes a flip. Because the
       specification says that update traffic loses no write slot to the scrubber, every request
       of the node, ancestor, drain and result ports must be taken or refused in the same cycle
       in both runs, every slot they use and every flip must come in the same cycle, and every
       change must complete at the same edge. The scrubber must have written lines back.
   * - ``scrub_pass_churn``
     - One scrubber pass with a route change every 1,440 cycles (250,000 per second at 360 MHz),
       timed as in ``scrub_correct`` and compared with the specification's figure for two slots of
       the slowest write-slot cycle per change, scaled to the testbench's sizes.
   * - ``reset_churn``
     - Three resets (one of a single cycle) with route changes in flight: commands in the FIFO and
       in the contexts, host-memory reads and writes outstanding, a transaction open with staged
       changes, completions left in the FIFO (the test stops popping them and waits until
       ``CPL_COUNT`` is not zero) and the response port held with the completion buffer full. In the first cycle after each reset a lookup, a CSR read and a CSR write are presented
       and the host memory is ready on both address channels. After the reset ``STATUS`` reads 0,
       the write is kept, the FIFOs are empty, ``FLIPS`` is 0, every ``FREE_SELECT`` value from 0
       to 47 reads its free count after the first initialization with nothing deferred, and that
       first reading must be the table's count of an empty allocator (four quarters per run line,
       no half, the run lines at and above ``STAGE_LEAF_LINES`` and those below, every fence line,
       the records past the 6,144 fixed ones, zero past 44), a commit of the old
       transaction fails with ``TXN_ORDER``, the old VRFs miss, and new VRFs take 120 changes. The
       host-memory check of reads before writes is on for the whole run.
   * - ``reset_master_valids``
     - Two resets (one of a single cycle) while a record write burst and a record read wait with
       their readies held low, responses wait on the lookup and AXI4-Lite ports, and completions
       wait with the interrupt enabled. Between the edges of every cycle with ``i_rst_n`` low, the
       first included, every valid and ready output that Reset and initialization holds low must be
       low. Each reset is followed by an access on every port in its first cycle, a new
       initialization pass and new tables.

The README's known issues give the state of each of these tests.

Node ordering and run-line pool tests
-------------------------------------

These tests cover route changes ordered per cluster rather than per /16, the run lines of a stage
shared by every node size, and compact roots and overlays of 512 runs. Each runs under full-rate
lookups with the command watchdog, and every response is checked by the command model, whose lock
key is the cluster. A test that needs an exact status beside the model's checks it itself. Overlap
is reported as the changes in flight at once, estimated as the batch size times the mean latency
of one change issued alone over the batch's span from first push to last completion, together with
the most change contexts busy at once (read through the backdoor).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``node_siblings``
     - One VRF of both families. Sixteen changes pushed at once under 10.1/16 (twelve /32 adds in
       existing clusters of different /24s and four /24 modifies), the same number of /32 adds
       under sixteen different /16s, and sixteen /48 adds in sibling /40 clusters under
       2001:db8::/32. Prints the overlap of each batch and fails when a batch under one /16 or
       one /32 runs fewer than two changes at once.
   * - ``node_header_pair``
     - 10.1.2.0/24 over 10.1.2.1/32, and 2001:db8:1::/48 over a /56: six rounds, alternating the
       command order, of a modify of the full-length prefix pushed together with an add of a
       sibling below it (a /32 and a /56). Lookups across the /24 after both completed must show
       both changes.
   * - ``node_two_creators``
     - Four rounds under /16s with nothing below them: 10.x.2.1/32 and 10.x.5.0/24 added at once,
       and an IPv6 /48 and /24 under one empty /16, in alternating order. Both must forward, the
       unit audit must find no leaked unit, and the record numbers in use must grow by exactly one
       per new cluster and /8 sub-record.
   * - ``node_txn_fence``
     - Four rounds of a slow change followed by a transaction under the same /16 (begin, two /32
       adds, one of them in the slow change's cluster, a /24 modify, a /32 modify, commit). The
       slow change is a /32 add pushed while host-memory reads take 4,000 to 5,000 cycles, which
       affects every read issued in that window, or a /128 add. Lookups of the transaction's
       prefixes run until the commit completes.
   * - ``node_removed_wait``
     - Four rounds in which the last route of a cluster is deleted with an add into that cluster
       pushed right behind it: a /32 alone in its /24, a /24 alone under its /16 (with a /32 add
       and the /24 re-added behind it) and an IPv6 /56 alone under its /48. Unit audit at the end.
   * - ``node_waiting_full``
     - 48 changes cycling through six /32s of one cluster (add, modify, delete in turn), with an
       add to another cluster or VRF after every fourth, then the same with /64s of one IPv6
       cluster. Every completion must follow the per-cluster order, and the test prints how many
       of the other changes completed before the cluster's last.
   * - ``node_sibling_add_delete``
     - Six rounds of an add and a delete (in some rounds also a modify) of one /32 and one /56 in
       existing clusters, pushed together with adds that create sibling clusters and so hold the
       common parent, in alternating order. Unit audit at the end.
   * - ``cmd_drain_concurrent``
     - A direct-root VRF with 150 routes and three compact VRFs. Eight rounds of a /8 add or
       modify, /16 and /24 adds under it and 24 changes spread over the direct-root VRF and the
       others, with sweeps of the /8's /16s during the round and after 30,000 cycles. Every other
       round starts with 66 spaced /16 adds, which lift the overlay above the drain threshold so
       that the round's edits start a drain. Commands must complete while a drain is open. Prints
       the changes refused with ``CAPACITY``, the drains opened, the cycles they were open and the
       commands completed meanwhile.
   * - ``direct_release``
     - A direct-root VRF filled with 260 random IPv4 routes (40% of lengths 12 to 16), so that its
       overlay drains, and then emptied by deletes in random order under traffic. Its
       configuration to a compact root is repeated every 20,000 cycles while it fails with
       ``BUSY`` (at most 40 times), and another VRF then takes the direct root with ``OK``. Lookups
       over all 256 /8s of the new owner see none of the old routes, before and after both VRFs
       get new routes. Prints the refusals.
   * - ``pool_quarters_then_lines``
     - Eight compact VRFs. Single-route stage-2 clusters (quarter nodes, 14 per /16) added until
       the first refusal. Every request up to four quarters for each run line that is not
       leaf-backed (3,584 at the testbench's sizes) must succeed, and one must be refused before
       four per run line (4,096). Quarters are then added one at a time until one is refused alone.
       Three quarters are deleted, which must raise stage 2's free and deferred quarters by three.
       While the stage has no more whole free lines than at the lone refusal, four half nodes
       grown by one route to a line node and a quarter node grown to a half must all be refused
       with ``CAPACITY``, because the capacity check counts whole lines only.
   * - ``delete_after_fill``
     - Compact VRFs enough for a quarter node in every stage 1 run line. /17 adds under adjacent
       /16s, each a single-route stage 1 cluster, until the first refusal with ``CAPACITY``. Every
       added /17 is then deleted with ``OK``, deleted again and 64 /17s never added are deleted
       with ``NOT_FOUND``, and 40 /17 adds must succeed, with unit audits after the fill, after the
       deletes and at the end.
   * - ``delete_grows_node_when_full``
     - One compact VRF with four stage 1 quarter nodes, each a /17 over three /19s with one result,
       which share a run, and three-route clusters under adjacent /16s (half nodes of six entries).
       Single-route clusters of further VRFs then fill stage 1's pool until the first refusal with
       ``CAPACITY``, and adds go on one at a time until one is refused alone. The middle /19 of
       every quarter node is deleted, which splits the run and makes the node a half. After 15,000
       cycles one /19 of a complete three-route cluster is deleted for every one of those deletes
       still outstanding (at least one), which shrinks it to a quarter and gives a half back.
       Every delete must complete with ``OK`` in any order within the command watchdog, followed
       by sweeps of the changed clusters and unit audits after the fill and at the end.
   * - ``delete_absent_when_full_ipv6``
     - Compact VRFs with IPv6 only, enough for a quarter node in every stage 1 run line. /20 adds
       under adjacent /16s, each a single-route stage 1 cluster, until the first refusal with
       ``CAPACITY``. While the pool is full, 72 absent prefixes of lengths 17, 20, 24, 32, 48, 64,
       100 and 128 are deleted with ``NOT_FOUND``. Every added /20 is then deleted with ``OK``, the
       deletes are repeated with the refused adds and new absent prefixes (``NOT_FOUND``), and 40
       /20 adds must succeed, with unit audits after the fill, after the deletes and at the end.
   * - ``delete_split_when_full``
     - Three stage 1 quarter nodes in a compact VRF, each a /17 over three /19s with one result at
       0, 32 and 64 (one run of 96 addresses). Fillers of three /19s with different results (half
       nodes) under other /16s of four VRFs, eight /16s at a time, until an add is refused with
       ``CAPACITY``, then the refused adds one at a time until one is refused alone. The middle /19
       of every target is then deleted back to back, which splits the run and grows the node to a
       half, with a next-hop write behind the deletes. Every command completes with ``OK`` within
       the command watchdog (builds A and B). The three deletes hung on the fixed-class allocator.
   * - ``txn_delete_when_full``
     - Three stage 1 quarter nodes of a /17 and a /18, and fillers of one /17 each under /16s of
       eight VRFs until a lone add is refused. A transaction then deletes the /18 of every target,
       and its commit and a next-hop write follow back to back. Every command completes with
       ``OK``, the staged deletes before the commit, and lookups see the deletes only after the
       commit's flip (builds A and B). The second staged delete hung on the fixed-class allocator.
   * - ``txn_delete_many_when_full``
     - As ``txn_delete_when_full`` with 24 targets deleted in one transaction. A staged delete may
       also complete with ``CAPACITY`` and no effect, for lack of room on the transaction's chain
       or because its new nodes do not fit beside the live ones, and the commit must then publish
       the others.
   * - ``delete_grow_then_give_when_full``
     - VRFs 1 and 2 with compact roots and host memory at 8 to 40 cycles. In 40 /16s of VRF 1 a
       /23 over a /25 at 0 and /24s from 2 to 15 (a stage 1 line node of 15 runs whose first
       entry holds a child with leaf), and in 16 more a /23 over a /25 at 0 and /24s at 2, 4 and so
       on up to 16 with one result (a fence node whose run line 0 is leaf-backed). Fillers of
       eleven routes, a /23 over a /25 at 0 and at 16 and /24s at 2 to 14 (19 runs over two
       leaf-backed run lines), go under fresh /16s of both VRFs, one route of eight fillers in
       turn, until an add is refused, and the refused adds then go one at a time until one is
       refused alone. With host memory at 50 to 400 cycles, the /24 at 3 of every line node is
       deleted, which grows it to a fence node that needs one more leaf-backed line, and the /25
       of every fence node, which gives its leaf-backed line back, and a next-hop write follow
       back to back. Every command completes with ``OK`` within the command watchdog, followed by
       sweeps of the changed clusters and a unit audit (build B).
   * - ``txn_delete_leaf_when_full``
     - The setup and fill of ``delete_grow_then_give_when_full`` with 18 targets in VRF 1, each
       the filler's routes and a /24 at 18 (20 runs). One transaction deletes the /24 at 18 of
       every target, and its commit and a next-hop write follow back to back. The begin, the
       commit and the write complete with ``OK``. Each staged delete completes before the commit,
       with ``OK`` or with ``CAPACITY`` and no effect, and lookups after the commit see exactly
       the deletes that completed with ``OK`` (build B).
   * - ``ipv6_delete_two_levels_when_full``
     - An IPv6 compact VRF with six targets, each a /113 over three /115s with one result at level
       13 under quarter nodes at levels 1 and 9, which both sit in stage 1. Stage 1 is filled by
       /20 adds (level 1) and /84 adds (level 9) until a lone add is refused, and the six middle
       /115s are deleted back to back. Every delete completes with ``OK``.
   * - ``root_delete_when_full``
     - Up to 400 compact VRFs, each with a /9, 16 spread /16s, three adjacent /16s with one result,
       a /12 and a /14, added until the root node memory refuses an add alone. The middle /16 of
       the three is then deleted in six VRFs back to back, which splits a root run. Every delete
       completes with ``OK``. The command model accepts ``CAPACITY`` for root-level adds during the
       fill only.
   * - ``root_512_runs``
     - 510 adjacent /16s with distinct leaves in a compact VRF, 512 runs. One more adjacent /16
       must fail with ``CAPACITY``, a /24 under one of the /16s (no new run) must succeed, a /24
       under an empty /16 (two runs) must fail, and a modify must succeed.
   * - ``direct_txn_overlay_limit``
     - A transaction on an empty direct-root VRF: 255 spaced /16 adds (two overlay runs each) and
       one adjacent /16 reach 512 runs and must succeed, one more /16 must fail with ``CAPACITY``,
       a modify at the limit must succeed and the commit must publish them.
   * - ``cmd_burst_loaded``
     - A direct-root VRF loaded through commands with 2,000 routes (``+LOAD_ROUTES``) in the
       reference paper's length mix under 48 /16s, and four compact VRFs. Then 2,000 changes, 60%
       on the loaded VRF. The testbench's stage memories hold a few thousand such routes, not 64K.
   * - ``ipv6_cmd_burst_mix``
     - 2,000 IPv6 changes in the provider length mix with 4% past /80 over eight VRFs, 40% of
       them in one VRF under one /16.
   * - ``cmd_burst_mixed``
     - 2,000 changes over eight compact VRFs of both families, half IPv4 in the reference paper's
       length mix and half IPv6 in the provider length mix with 4% past /80.
   * - ``cmd_burst_one16``
     - 2,000 IPv4 changes of lengths 17 to 32 under 10.1/16 in one VRF. The figure has no target.

The four burst tests run with host-memory latency of 50 to 400 cycles, full-rate lookups and the
response port always ready, and print one line in a fixed form: the burst's name, the changes, the
cycles from the first push to the last completion, the cycles per change with its target (at most
1,440) and the lookup slots lost beyond the write slot (target none). ``+BURST_CHANGES`` changes the
number of changes. They end with the unit audit.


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
   * - ``cmd_route_basic``
     - A route to an unconfigured VRF (``BAD_COMMAND``), then a compact VRF configured with miss
       action punt. One prefix of every length from 0 to 32 added, each checked at its edges, just
       outside them and inside, then each modified and checked, one moved to an ECMP group.
       ``EXISTS``, ``NOT_FOUND`` for modify and delete, ``BAD_COMMAND`` for length 33, an address
       bit beyond the length, group 4096, a reserved bit in words 0 and 1, opcode 0xF, next-hop
       action 3 and miss action 3. Deletes from /32 down to /0. A second VRF with one child /16 in
       every other /16 up to the 513th root run, which fails with ``CAPACITY``, then a delete and an
       add that fits again. ``FLIPS`` above zero.
   * - ``cmd_route_churn``
     - 1,500 random adds, modifies and deletes (the reference paper's length mix, some of 16 or
       less) over three compact VRFs of 12 /16s each and a direct-root VRF, with 6% that must fail
       with ``EXISTS`` or ``NOT_FOUND``, changes to one prefix back to back, random request gaps
       and random response back-pressure with holds of up to 120 cycles. Completions by polling.
   * - ``cmd_default_delete``
     - Default routes of a compact and a direct-root VRF, and an IPv6 default route, deleted,
       added again with another result, modified and deleted under traffic with half of the keys
       random. Responses of the default route and both miss actions.
   * - ``cmd_grace``
     - With host-memory latency of 4 to 20 cycles, 48 pairs of an add and a delete of one prefix
       pushed back to back (a /24 in an existing /16, a /24 in a new /16, a /32 and a /12), each
       followed by another add, with lookups aimed at the prefix. Prints how many pairs completed
       within 85 cycles of each other.
   * - ``cmd_cross16``
     - Up to 40 routes of alternating results added one by one in a stage-1 cluster and in a
       stage-2 cluster, so the node passes from quarter to half to line to fence, then modified and
       deleted in random order back to empty. All 256 key bytes of the cluster are looked up after
       every change.
   * - ``cmd_dense``
     - One /16 with a /24 and a /32 at every address, then its /32s deleted. One /16 with 255
       distinct /24s and a /17, beside one address that holds a /32 and the /17 match. 256 /32s of
       alternating results under a /24. One /16 whose every address holds a /32 child and the
       match of a /23 of its own. Every key byte of each cluster, and a key inside every child.
   * - ``cmd_last_route``
     - On a compact and a direct-root VRF, under a covering /8: the only route of a /16 (lengths
       24, 17, 32 and 20) added and deleted, in a covered and an uncovered /16, and the last longer
       route of a /16 that keeps its own /16 route. Repeated on the direct-root VRF after a wait
       for its drain.
   * - ``cmd_ecmp_swap``
     - Four ECMP groups written through weight and member commands, routes and a default route on
       them, then 80 member replacements and weight rewrites at random intervals under full-rate
       traffic with random hashes, in groups of eight that complete before the next group.
   * - ``cmd_nh_barrier``
     - Thirty rounds of a route modified away from next hop N and a route moved away from ECMP
       group G, each followed at once by a rewrite of N's action and of G's members, with every
       lookup aimed at the two routes. A lookup that saw a route before its modify must see the old
       action and members. Each round completes before the next.
   * - ``cmd_txn``
     - Twelve transactions of six changes in one /16 with a next-hop write and an ECMP member
       replacement between begin and commit, and in some a weight write. Lookups aimed at the
       staged prefixes see none of them until the commit. Commit without begin, begin twice and
       commit twice fail with ``TXN_ORDER``, changes of another VRF and changes right after the
       commit go on meanwhile.
   * - ``cmd_commit_held``
     - Three transactions whose commit is pushed while the response port is held and the
       completion buffer is full. The commit must complete within 20,000 cycles of the hold, before
       the port is released. A next-hop write pushed behind it is reported as completed during or
       after the hold.
   * - ``cmd_flip_every_slot``
     - With host-memory latency of 1 to 8 cycles, 800 changes over eight compact VRFs under
       full-rate traffic. The bank-select flops of the VRFs are watched, and flips one write slot
       (16 cycles) apart must occur. Prints the number of flips, of such pairs, and the longest run.
   * - ``cmd_host_error``
     - 600 changes over two VRFs with SLVERR and DECERR on chosen record reads and writes, spaced
       so that a retried write succeeds. A change may fail with ``HOST_MEMORY`` and must then have
       had no effect. At least one does, no more than the failed reads, and ``HOST_ERRORS`` counts
       at least the error bursts. 150 changes without errors follow.
   * - ``cmd_record_write_fatal``
     - Every host write fails from a random burst on, so the record agent stops. 240 adds of fresh
       /24s under eight /16s that no other route uses complete ``OK`` or ``FATAL``, none
       ``HOST_MEMORY``. ``STATUS`` bit 1 and ``IRQ_STATUS`` bit 2 are set. One walk of each
       ``FATAL`` add decides whether it was published, the model takes that answer, and lookups are
       checked against it. At least one ``FATAL`` add must be published (its record write failed)
       and one not. Adds after the stop complete ``FATAL`` unpublished, and the unit audit at the
       end finds no leak.
   * - ``cmd_failed_add_subrecord``
     - A compact root filled to 512 runs. A /24 and a /12 under new /8s, and then four /24s under
       one new /8 pushed together, fail with ``CAPACITY``. Records in use return to their count,
       and after the record agent has written its cache back, the top record in host memory links
       none of the three /8s. With room made, four adds under another new /8 pushed together
       succeed and take five records (one sub-record, four cluster records).
   * - ``cmd_direct_nested``
     - A direct-root VRF with 0/4, 10/8, 10.16/12 and longer routes: the /12 and then the /8
       deleted at once, before any drain, and added again, then deleted with 20,000 cycles between,
       after the drain, and the last route of a /16 under the overrides deleted.
   * - ``cmd_burst``
     - 2,000 IPv4 changes over eight compact VRFs of 32 /16s with host-memory latency of 50 to 400
       cycles, full-rate lookups and the response port always ready. Prints one line with the
       cycles from the first push to the last completion, the cycles per change (target at most
       1,440) and the lookup slots lost beyond the write slot (target none), and fails when a
       target is missed.
   * - ``publisher_commit_then_begin``
     - Four compact VRFs under full-rate lookups: a begin of one VRF, adds of a /6 and a /7 in two
       others, the first VRF's commit and a begin of the fourth, pushed back to back. Every command
       must complete with ``OK`` within the command watchdog, in four rounds with the roles rotated
       and then 120 random steps over five VRFs in which root-level changes of two other VRFs come
       before a commit and a begin of another VRF follows it at once.
   * - ``txn_flip_every_slot``
     - Eight compact VRFs of both families, with IPv6 routes past /80 so that lookups recirculate,
       host-memory latency of 1 to 8 cycles and lookups of both families at full rate. In each of
       16 rounds four of the VRFs, each half in turn because four transactions may be open, open
       a transaction and stage three changes each, and once all are staged the four commits are
       pushed back to back. The bank-select flops are watched: no VRF flips while its changes are
       staged, each flips exactly once for its commit, and flips one write slot apart and flips
       while a recirculated lookup is in flight must occur. Prints the shortest spacing of two
       flips.
   * - ``reserve_wait_alone``
     - Two compact VRFs with one /20 under each of 446 /16s, so that the 448 stage-1 quarter units
       of the testbench hold one free unit beside the delete reserve of one. A delete in the one
       /16 with two /20s replaces its quarter node and frees the old quarter deferred, and an add
       under a new /16 is pushed at once with no other command queued, so its reservation of one
       quarter can only wait for the open epoch to drain. It must complete with ``OK`` within the
       command watchdog. ``FREE_COUNT`` and ``DEFERRED_COUNT`` of the class are read at each step
       (adding up to 2, then 1 and 1, then adding up to 1), and a further add under a new /16 must
       complete with ``CAPACITY``.
   * - ``ipv6_cmd_levels``
     - A compact VRF of both families with random IPv6 routes of every level. One IPv6 prefix of
       every length from 0 to 128 added, checked at its edges, just outside them and inside,
       modified and checked, one moved to an ECMP group, deleted from /128 down to /0. All 129
       added again and deleted from /0 up to /128, so every deeper node keeps its routes while its
       ancestors are copied. Then all added in random order without waiting, and a third modified
       and the rest deleted in random order. Every recirculated response at 92 cycles.
   * - ``ipv6_cmd_neighbours``
     - A /127 with the /128 of each half and the /128 just beside it, added and deleted in both
       orders, with every address from two below to two above the pair looked up after each
       change. A route ending exactly at /80, a /81 under it, a /81 alone and a /81 in the other
       half of the /80, changed one at a time and checked at all their edges. Then the same routes
       added and deleted back to back under traffic for six rounds.
   * - ``ipv6_cmd_full_rate``
     - Four VRFs of both families built through commands (40% of the IPv6 adds past /80). IPv4
       lookups alone, every response at 44 cycles. 20,000 lookups of both families at full rate
       with the port always ready, then 300 changes of both families under the same traffic. Every
       response at its due edge, at least 1,000 recirculated, each at 92 cycles.
   * - ``ipv6_cmd_backpressure``
     - The same tables and traffic with the response port ready half of the time, then holds of up
       to 300 cycles, then changes of both families under back-pressure. The completion buffer must
       fill, and every response must be presented at its due edge.
   * - ``ipv6_cmd_churn``
     - 1,500 random changes over four compact VRFs of both families, 70% of them IPv6 with the
       provider length mix and 30% past /80, 6% that must fail, under lookups of both families with
       random back-pressure and holds of up to 120 cycles. Completions by polling.
   * - ``ipv6_cmd_default_delete``
     - An IPv6 default route beside deep routes, deleted, added again, modified and deleted under
       traffic with 40% random keys, then random keys with no default route (miss action punt).
   * - ``ipv6_cmd_flip_every_slot``
     - With host-memory latency of 1 to 8 cycles, 800 IPv6 changes (60% past /80) over eight VRFs
       under full-rate traffic that is 90% IPv6. Flips one write slot apart and flips while a
       recirculated lookup is in flight must occur.
   * - ``ipv6_cmd_ecc_second_pass``
     - An IPv6 table built through commands, with no change in flight. Besides 200 random changes
       it holds 24 /88 routes under one /80, so that a second pass reads a fence node at stage 1.
       The block's lines are copied into the testbench's images through the backdoor, a
       recirculating key whose walk of the copy gives the route model's match is chosen, and a
       double-bit error is injected into a run word (twice) and a fence word that its second pass
       reads. Lookups with that key must punt with
       the ECC-error flag, ``ECC_UNCORRECTABLE``, ``ECC_LAST`` and ``IRQ_STATUS`` bit 1 must show it,
       and after the word is repaired the key answers normally.
   * - ``ipv6_cmd_both_families``
     - Ten transactions of IPv4 and IPv6 changes on one VRF under lookups of both families. The
       bank-select flop of the VRF must flip exactly once between the begin's completion and the
       commit's, and the scoreboard holds both families to one version.
   * - ``ipv6_cmd_burst``
     - 2,000 IPv6 changes (the provider length mix, 8% past /80) over eight compact VRFs of 32 /16s
       with host-memory latency of 50 to 400 cycles and full-rate lookups of both families. Prints
       the same line as ``cmd_burst`` and fails when a target is missed.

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
   * - ``owed``
     - Inserts, modifies made in place and deletes in two VRFs whose generations stay unpublished,
       until the rewrite queue holds 31 rewrites. Before each request the port's ready must follow
       the model's count of rewrites owed (one per insert or delete, none per modify in place) and
       the queue's two-entry margin. After one VRF's flip its ``o_owed`` bit must clear while the
       other VRF's stays set, and both clear after the second flip.

The top-level tests of build B (``dv/tests/top_b.list``) change host routes through commands, and
the command model checks them like any other route change. In build B it leaves /32 and /128 routes
out of the compact-root run count and also allows ``CAPACITY`` for a host route's modify, because
whether a full table has a place for the new copy depends on the hashes. It counts host-route
changes queued inside open transactions and expects ``BUSY`` for each one past the 15 of the
interface. The testbench builds ``kl_lpm`` with a 256-slot table (``TB_HOST_LINES`` = 32) and
4-bit host-route generations (``TB_HOST_GENERATION_BITS``), and counts the host-route unit's events
as cover points (``host.relocation``, ``host.to_trie``, ``host.own_step``, ``host.commit_step``,
``host.release``, ``host.generation_limit`` and others), which each test requires.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``host_random``
     - 500 random /32 adds, modifies and deletes (6% that must fail) over two VRFs with a few /24s
       of the trie over them, under lookups that hit, miss and probe the neighbouring addresses.
   * - ``host_full``
     - 310 /32s, more than the 256 slots, at full rate: relocation chains, routes taken by the trie,
       adds sent as probes while the trie holds host routes, modifies and deletes wherever the route
       lives, the table emptied and filled again.
   * - ``host_readd``
     - Forty routes, each deleted, added, modified, deleted and added again back to back (inside one
       grace period), three times, with lookups aimed at them.
   * - ``host_txn``
     - Twelve rounds of a transaction holding host and trie changes, beside a second VRF whose host
       changes are alternately inside and outside a transaction, commits at random delays.
   * - ``host_staged_limit``
     - Three rounds of one transaction holding 20 modifies of settled /32s (two rewrites each) and
       3 adds, each command waited for, so the model expects the last 8 to fail with ``BUSY``. A /32
       add of another VRF outside the transaction and then the commit must complete while staged
       rewrites fill 30 of the 32 places.
   * - ``host_dual_family``
     - IPv4 /32s and IPv6 /128s in one VRF, both families enabled, half of the lookups IPv6.
   * - ``host_generation_wrap``
     - 160 changes of one VRF back to back with 4-bit generations: the generation reaches its limit,
       waits for its routes to settle, and starts again from zero.
   * - ``host_route_waits_aside``
     - With host-memory latency of 400 cycles, adds of lengths 25 to 32 in one /24 and then a /20 add
       of another VRF, pushed back to back, in three rounds. The /20 must complete before the /32,
       which waits aside behind the earlier changes of its node.

Capacity
--------

``make capacity`` builds one provider-edge route set in three IPv4 placements and checks that the
full-size defaults of ``kl_lpm`` hold each of them. The set has 524,288 IPv4 and 131,072 IPv6
routes over 1,024 VRFs. Four VRFs are large (78% of the IPv4 and half of the IPv6 routes), and the
other 1,020 have heavy-tailed sizes of about 110 IPv4 and 60 IPv6 routes on average and up to
about 1,200 IPv4 routes. IPv6 tables are built from provider /32 allocations under a few /16s, with 46%
/48, 14% /64, 14% /32, 10% /56, 8% /33 to /47, and the rest spread from /17 to /128 (5% longer than
/80). They are the same in every placement. Every IPv4 table has the length mix of the ``make
bits`` tables.

.. list-table:: IPv4 placements
   :header-rows: 1

   * - Placement
     - Where the IPv4 prefixes lie
     - Misses that fail the target
   * - Clustered (the capacity shape)
     - The /16 clustering of the ``make bits`` tables. Prefixes longer than 16 lie under a
       heavy-tailed choice of about one /16 per 17 routes, 30% of the /16 routes over those /16s,
       and the other /16 routes and the shorter prefixes anywhere in the unicast space.
     - Every miss
   * - Random
     - Every prefix of every table at a random address of the unicast space (1.0.0.0 to
       223.255.255.255), as in the random ``make bits`` table.
     - Every miss except compact roots past 512 runs, which are listed with their runs
   * - Blocks
     - The four largest tables as in the random placement. Every prefix of a compact VRF at a random
       address inside one /8, drawn for that VRF.
     - Every miss

Every cluster is expanded and merged into runs by the rules of the cluster formats in the
microarchitecture specification, and pass-2 levels count in stages 1 to 6. The four largest IPv4
tables take the direct roots with their overlays drained, and every other table, the IPv6 tables
included, has a compact root in the root node memory. Record numbers are one per cluster and one per
/8 sub-record, beside the 6,144 fixed top and run-list records. A /8 sub-record keeps its record
number until reset after the last route under its /8 is deleted, so churn that empties a /8 of a
table leaves a record number taken beyond this count, which the margin of ``RECORD_COUNT`` above the
demand must cover. Each memory must hold the demand below, where the reserve is the specification's
eight worst-case reservations of one change in that memory, which only reservations draw on, and the
deferred units of one grace period are taken as the same units again, because a change unlinks at
most what it rebuilds.

.. list-table:: What each memory must hold
   :header-rows: 1

   * - Memory
     - Demand counted
   * - Leaf-backed lines of a stage
     - Fence run lines that hold a child with leaf, and the reserve (256 lines in stages 1 to 6, 128
       in stages 7 and 8)
   * - Run-line pool of a stage
     - Line nodes and fence run lines, quarter and half nodes packed four and two to a line, a
       fragmentation margin of one eighth of those packed lines, the reserve, and the reserve again
       for deferred units
   * - Fence lines of a stage
     - Fence nodes, the reserve (16 lines in stages 1 to 6, 8 in stages 7 and 8), and as many
       deferred
   * - Root run-line pool
     - Compact roots packed as in the stages with the same margin, the reserve of 256 lines (eight
       rebuilds of a 512-run root), and 384 deferred lines, because a grace period of 91 cycles
       holds at most six descriptor write slots and a flip replaces at most the roots of both
       families
   * - Root fence lines
     - Roots of more than 16 runs, 8 reserved and 12 deferred
   * - Record numbers
     - Allocated and fixed records, 120 reserved (eight adds of a /128, 15 records each) and 120
       deferred
   * - Compact roots
     - The runs of every compact root, against the specification's limit of 512
   * - Direct roots
     - Four

A compact root that would pass 512 runs cannot be built, so it is counted in the root pool as a
root of 512 runs and listed as a miss. The fragmentation margin is an allowance for a table built
in an ordinary order, not a bound, because an order of adds and deletes that leaves one live
quarter in many lines strands more (see the design review of the pool). The script also fails when it cannot read a default, when a
size does not fit its field (17-bit line numbers, 16-bit root line numbers, 20-bit record numbers)
or when a table does not reach its route count. The run takes about 20 seconds, and the output is
kept in ``build/capacity/capacity.txt``.

.. list-table:: Results (``make capacity``, seed 1)
   :header-rows: 1

   * - Placement
     - Result
     - Largest shares
   * - Clustered
     - Fits. Largest compact root 423 runs.
     - Stage 4 pool 78.5%, stage 5 pool 74.6%, stage 6 pool 66.7%, stage 3 fence lines 67.4%,
       stage 3 leaf-backed lines 61.3%, stage 1 pool 60.3%, record numbers 37.3%
   * - Random
     - Every memory fits. 72 compact VRFs of 257 to 1,173 routes (40,031 routes in all) need
       compact roots of 514 to 2,315 runs (known miss).
     - Stage 1 pool 97.6%, record numbers 82.9%, root pool 80.3%
   * - Blocks
     - Fits. Largest compact root 258 runs.
     - Stage 1 pool 91.7%, stage 4 pool 78.5%, record numbers 67.2%

Seeds 2 to 4 give the same picture (stage 1 pool at most 97.7% and 68 to 73 compact roots of up to
2,424 runs in the random placement).

A compact root spends one run on each /16 that holds a longer prefix and, unless the next /16 is
used too, one on the gap after it. Placed at random over the unicast space, nearly every route of a
compact VRF lies in a /16 of its own, so a VRF needs about two runs per route and one of more than
about 255 routes cannot fit the 512 runs that two root reads reach. Only four VRFs can have a
direct root, so no size of the root memories changes this. A compact VRF of a provider edge is a VPN
table, whose prefixes lie in the customer's own address blocks, and placed at random inside those
blocks it takes at most one run per /16 of the blocks. Blocks that span up to about 500 /16s
therefore always fit, and one /8 takes at most 258 runs. The blocks placement is the random
placement that such a table can have, and the random placement is kept to show the limit.

Formal proof of the node allocator
----------------------------------

SymbiYosys checks ``kl_node_alloc`` in the harness ``kl_node_alloc_formal``
(``dv/formal/node_alloc``), where every input is free except as the assumptions below restrict it.
The harness connects the allocator to an epoch tracker and to the shadow ``kl_node_alloc_props``,
which keeps every pool quarter and list unit that is out and the epochs that still hold a freed one.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - Walk stages
     - 1
   * - Run lines of the stage's pool
     - 3, of which 2 are leaf-backed
   * - Root run lines
     - 2
   * - Fence lines, root fence lines, record numbers
     - 2 each
   * - Deferred fifo of a pool
     - 4 entries
   * - Reserve, leaf-backed reserve and fence reserve
     - 1 each
   * - Lookups in flight per epoch
     - at most 2

The environment admits and releases lookups, allocates only from a class's reservation and only a
unit the allocator offers, returns no more than is reserved, and frees only a piece or unit that is
out, with its own class. Under these assumptions the following are asserted at every cycle after
reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Single allocation
     - An allocated piece's quarters or unit are not out already, and two kinds of a pool never take
       a quarter of the same line at one edge
   * - Reuse after the grace period
     - No allocated quarter or unit is still held by an epoch that had lookups in flight when it
       was freed deferred
   * - Range
     - An allocated piece lies in its pool, on a leaf-backed line for the leaf-backed kind, and is
       aligned to its size
   * - Conservation
     - For a list, free, deferred and allocated units add up to its capacity. For a pool, the shown
       free and deferred quarters and the quarters out add up to no more than its capacity,
       because buffered and searching pieces are not shown

``make formal`` runs two tasks of ``kl_node_alloc.sby`` side by side, each with a limit of 12
minutes that fails the target when it is reached. The ``bmc`` task proves the properties with
``abc bmc3`` for every trace of 16 cycles that starts with a reset cycle. This is a bounded proof.
A pool piece that is allocated, freed and carved again needs more than 16 cycles, because the fill,
the free and the second fill each pass the five-stage search one after the other, so for the pools
the bounded proof checks first allocations only. The ``cover`` task (``smtbmc yices``, depth 18)
reaches a reservation that waits, one refused for capacity, one refused by the reserve check, a
quarter carved from a line whose other quarters are out, a free that makes a line whole again, and
a leaf-backed line lent to the line kind. The run time grows steeply with the depth. On a loaded
eight-core machine the ``bmc`` task took about 5 minutes, 2 of them for its last cycle.

``kl_ram`` is replaced in the harness by ``kl_ram_model``, a flop array behind the same ports that
stores the check bits and returns the data without decoding it. No word is flipped or poisoned in
these runs, so the decoder would pass the data through unflagged. The error paths are covered by
the ECC tests.

Two goals are open. The ``prove`` task adds lemmas for k-induction that tie the free lists' counts
and rings to their RAMs and the pools' budgets to the shadow, but its induction step fails at the
pool conservation lemma. Closing it needs invariants that tie a pool's counts to its mask word,
its level-1 word and summary, the search in flight and the entries of its deferred fifo. ``make
formal`` does not run this task. ``abc pdr`` on the same properties without the lemmas did not
finish within 10 minutes. Two cover points are dropped, a quarter that a lookup held given back to
the bitmaps after its grace period and that quarter allocated again. A longer cover run reached
neither in the 22 cycles after reset, and each further cycle costs minutes.

Planned tests
-------------

These cases have no test yet.

.. list-table::
   :header-rows: 1

   * - Test
     - What it will check
   * - ``host_write_fatal``
     - The fatal host-memory status after eight failed attempts of one write.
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
     - Build B: a host route added and never removed stays visible over more than 2^18 flips of its
       VRF, run with a shortened generation width in the testbench.
   * - ``alloc_pool_churn`` (unit)
     - Random reservations, allocations and immediate and deferred frees of quarters, halves, lines,
       leaf-backed lines and fence lines in a small pool, with epochs draining at random: allocated
       plus free plus deferred equals capacity in quarters at every edge, no piece is granted twice,
       no deferred piece is granted before its epoch drains, and a line is granted whole only with
       all four mask bits set.
   * - ``alloc_fragmented`` (unit)
     - An 8-line pool holding a half in line 0 and one quarter in each of lines 1 to 7 (23 free
       quarters, no whole line): a reservation of one line fails with ``CAPACITY`` when nothing is
       deferred and waits when a whole line is deferred, and reservations of quarters and halves are
       granted.
   * - ``alloc_owner`` (unit)
     - A reservation short in one pool waits, a later one with demand only in another pool is
       granted, and a later one with demand in the short pool waits until the first is granted.
       Then, from the node-lock model's ``nodes_no_owner`` and ``nodes_retries_unordered``: three
       requesters, the first owning a pool and the second waiting short in it without ownership;
       when the first is granted, a new reservation with budget in that pool must wait until the
       second has been answered again and owns it.
   * - ``reserve_eight_fit``
     - A stage filled at the testbench's sizes to exactly the worst growth of eight changes above
       its reserve, then eight adds that each copy or create a cluster of that stage, pushed at
       once so that every check meets changes in flight that have allocated their new lines: none
       completes with ``CAPACITY``, and every lookup matches the reference model. Taken from the
       counterexample of ``nodes_supply_unspent`` (an add issued while an earlier add holds S's
       new line fails), it fails with the supply of the specification (design review, row 56).
   * - ``reserve_header_pair_full``
     - 10.1.2.0/24 over 10.1.2.1/32 with stage 2 down to one worst reservation and its lines
       deferred, and stage 1 short: a modify of the /24, then an add of 10.1.4.0/23, in both
       command orders, with the epoch held open by traffic. Both complete within the watchdog, the
       /23 waits in the waiting set holding no budget, and an assertion finds no lock held while a
       reservation waits. From ``nodes_reserve_behind_place`` (the /23 granted behind the modify's
       place) and ``nodes_lock_then_reserve`` (a lock held by a waiting reservation).
   * - ``capacity_fill_delete_refill``
     - A stage filled until adds fail with ``CAPACITY``, then deletes of its routes (every one
       ``OK``, none waiting beyond a grace period), then adds again, which succeed until the
       reserve. From ``nodes_no_reserve``, where a full stage without its reserve leaves a delete
       waiting for ever.
   * - ``leaf_lines_filled``
     - Stage 1's leaf-backed lines filled with 10.k.0.0/20 over 10.k.x.1/32 in one VRF until adds
       of that shape fail with ``CAPACITY``; then an add of 172.16.3.0/24 in another VRF and
       deletes of the /32s complete with ``OK``.
   * - ``root_reserve_deferred``
     - A compact VRF whose root memory is near its reserve with root lines deferred, and changes
       under several of its /16s at once: every change completes, the publisher never waits for
       root units while a context holds a lock (assertion), and every response matches the
       reference model. From ``nodes_root_unreserved``, where a publisher with its own root
       reservation waits for a deferred root line while the change behind it holds its locks.
   * - ``pool_fill_lines``
     - Fill a stage with single-route clusters (quarter nodes), delete every second one, then add
       routes that need line nodes: each add is granted while whole lines remain and fails with
       ``CAPACITY`` exactly when the reservation check of the specification says, and lookups of
       the remaining routes never change.
   * - ``root_512_runs``
     - A compact root built up to 512 runs and looked up over all its runs, then one more edit that
       would need 513: ``CAPACITY``, with the root and lookups unchanged.
   * - ``direct_txn_overlay_limit``
     - A transaction on a direct-root VRF staging edits until one is refused with ``CAPACITY`` at
       the chain's limit, and with a chain deep enough, at 512 runs: the refused change has no
       effect and the commit publishes every earlier one.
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
   * - ``cmd.<opcode>.<status>``
     - A completion of the opcode with the status
     - ``cmd_route_basic`` (add, modify and delete ``OK``, ``EXISTS``, ``NOT_FOUND``,
       ``BAD_COMMAND``, ``CAPACITY``), ``cmd_route_churn``, ``cmd_ecmp_swap``, ``cmd_nh_barrier``,
       ``cmd_txn`` (begin and commit ``OK`` and ``TXN_ORDER``)
   * - ``cmd.interrupt``, ``cmd.polling``
     - Completions collected on the interrupt or by polling
     - 
   * - ``cmd.commit_while_held``
     - A commit completed while the response port was held with the completion buffer full
     - ``cmd_commit_held`` (checked by its own steps)
   * - ``scoreboard.command_window``
     - A response checked while an uncertain change covered its address
     - ``cmd_route_basic``, ``cmd_route_churn``
   * - ``flip.consecutive_write_slots``
     - Two flips one write slot apart
     - ``cmd_flip_every_slot``, ``ipv6_cmd_flip_every_slot``, ``txn_flip_every_slot``
   * - ``flip.while_recirculating``
     - A flip of a watched VRF while a recirculated lookup is in flight
     - ``ipv6_cmd_flip_every_slot``, ``txn_flip_every_slot``
   * - ``lookup.recirculation_decided_by_change``
     - A lookup whose recirculation an uncertain change decided, seen re-entering
     - 
   * - ``host.read_error``, ``host.write_error``
     - An error response given to a record read, a record write
     - ``cmd_host_error``
   * - ``change.fatal_published``, ``change.fatal_unpublished``
     - A ``FATAL`` route change found published, and one found not published
     - ``cmd_record_write_fatal``
   * - ``change.subrecord_shared``
     - Concurrent adds under a new /8 that share one sub-record
     - ``cmd_failed_add_subrecord``
   * - ``drain.beside_changes``
     - A command completed while an overlay drain was open
     - ``cmd_drain_concurrent``
   * - ``direct.released``
     - A direct root given up by an emptied VRF and taken by another
     - ``direct_release``
   * - ``ecc.change_list_skipped``, ``ecc.change_list_corrected``, ``ecc.fence_leak``
     - A unit-list entry skipped as uncorrectable and one corrected, a damaged fence line counted
     - ``ecc_change_list``, ``ecc_fence_replace``
   * - ``ecc.exact.<memory>``, ``ecc.random.punt``
     - Exact ECC counts checked for a memory kind, a punt on a randomly injected word (in
       ``ecc_random_deep``, on the word placed for the lookups alone)
     - ``ecc_random`` (descriptor, root run, walk run and next hop, and the punt),
       ``ecc_random_deep`` (the punt)
   * - ``ecc.lookup_counts``
     - The lookup counters and ``ECC_LOOKUP_LAST`` compared with the walks' events
     - ``ecc_host_churn``
   * - ``ecc.host.unreached_double``, ``ecc.host.reached_double``, ``ecc.host.route_word_double``,
       ``ecc.host.repaired``
     - A double-bit word in a host-way line that no key of the test hashes to, in one that keys
       hash to, in the word of a route, and a double-bit word written clean again
     - ``ecc_host_churn``
   * - ``ecc.host.change_over_double``, ``ecc.host.lost_route_change``
     - A host-route change of a key with a double-bit word in a candidate line, and one of a route
       whose own word holds it
     - ``ecc_host_churn``
   * - ``ecc.random.stacked_skipped``
     - A random injection that skipped a word already holding an error (counted, not required)
     - ``ecc_random``, ``ecc_random_deep``
   * - ``ecc.punt.<memory>``, ``ecc.punt.<memory>.pass2``
     - A punt whose first uncorrectable word was in the memory, in the first or the second pass
     - ``ecc_random_deep`` (every memory its tables reach, ``TB_WALK_RUN.pass2``, and
       ``TB_HOST_WAY`` in build B)
   * - ``ecc.injected.<memory>.<bits>``
     - A random injection of one or two bits into the memory (counted, not required)
     - 
   * - ``reset.host_outstanding``, ``reset.completions_held``, ``reset.transaction_open``
     - A reset with host-memory transactions open, with completions waiting, with a transaction
       open
     - ``reset_churn``
