# Koratla-LPM

Koratla-LPM is an SRAM-based longest-prefix-match route lookup engine for a provider-edge router's
forwarding ASIC. It is sized for 512K IPv4 and 128K IPv6 routes across 1,024 VRFs and answers one
lookup per slot (15 of every 16 cycles) at a fixed latency of 44 cycles (92 for an IPv6 lookup that
recirculates), in one 360 MHz clock domain. Route changes arrive as commands over AXI4-Lite, are
built into free lines from shadow records in host memory, and are published by one descriptor bank
flip per version while lookups run at full rate.

```
                 +-----------+   +------------+   +--------------+        +--------------+
 lookup req ---->| front end |-->| root stage |-->| walk stage 1 |- ... ->| walk stage 8 |
 (valid/ready)   | slots,key |   | descriptors|   | fence, run,  |        | fence, run,  |
                 | recirc.   |   | direct/    |   | leaf lines   |        | leaf lines   |
                 +-----------+   | compact    |   +--------------+        +--------------+
                      |    ^     +------------+                                  |
                      v    |          ^          (IPv6 second pass)              v
                 +-----------+        |                                  +--------------+
 lookup rsp <----| completion|<-------|----------------------------------| result stage |
 (in order)      | buffer 96 |        |  write slots (one cycle in 16)   | ECMP, next   |
                 +-----------+        |                                  | hop, action  |
                                      |                                  +--------------+
                           +----------+---------------------------------------------+
 AXI4-Lite --->+-----+     | write-slot scheduler, scrubber, node allocator, epochs |
 irq <---------| csr |     +----------^------------------^--------------------------+
               +--+--+                |                  |
                  | commands   +------+------+    +------+-------+    +--------------+
                  +----------->| dispatcher  |--->| change engine|--->| root         |
                   completions | result      |    | 8 contexts,  |    | publisher    |
                  <------------| writer      |    | cluster bld. |    | root builder |
                               +-------------+    +------+-------+    +------+-------+
                                                         |                   |
                                                  +------+-------------------+------+
                                                  | record agent, 32-record cache   |<--> AXI4 master
                                                  +---------------------------------+     (host records)
```

The specification is in `doc/interface.rst` (ports, registers, commands, ordering, reset) and
`doc/microarchitecture.rst` (pipeline, formats, records, update path, publication). The test plan is
`doc/verification.rst`, the review findings are in `doc/design_review.rst`, and the protocol models
are described in `doc/protocol_model.rst`. `include/kl_lpm_regs.h` is the register header for
software.

## Building and testing

The test command is `make test`. CI runs `bash .ci/run`, which installs what is missing and runs
`make lint`, `make elab`, `make capacity`, `make formal`, `make test` and `make mutants`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on builds A and B (`BUILDS="0 1"`, the values of `BUILD_B`), with the waivers in `syn/lint_waivers.vlt` |
| `make elab` | Yosys (read_slang) elaborates builds A and B at full size and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | Unit testbenches (`dv/tests/unit.list`) and top-level tests of builds A and B (`dv/tests/top.list`, `dv/tests/top_b.list`), ending with a line `N passed, N failed`; tests listed as known issues are run and reported but do not fail the target |
| `make formal` | SymbiYosys proof (k-induction) and cover run of the node allocator at a small size |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the repository (deliberate test bugs); a survivor proved equivalent is marked `equivalent` and has its `.eqy` file, or its `.sby` file and the script that runs it, in `dv/mutants/`, and the target runs that proof again and fails if it does not pass |
| `make bits` | Node memory per route on synthetic 64K-route IPv4 tables |
| `make capacity` | Node-memory lines, root lines and shadow records that 512K IPv4 and 128K IPv6 routes over 1,024 VRFs take, against the full-size defaults of `kl_lpm` (about 20 seconds) |
| `make model` | The Murphi models of the publication protocol and of per-node ordering (outside CI, needs the Debian package `rumur`); `make model-variants` runs each with one rule removed |
| `make synth`, `make synth-unit-<unit>` | OpenROAD flow synthesis for asap7 at full size, one unit at a time, with a timing report at the slow corner (outside CI); `make synth-flat` is the whole-design run, `make synth-breakdown` counts gates per part of the 1K-line build |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and eqy, and the OpenROAD
flow scripts with the asap7 platform for synthesis.

## Synthesis and layout

The full-size design is synthesized one unit at a time (`make synth`). A whole-design run at full
size (`make synth-flat`) does not finish on a shared 8-core machine: it was stopped after 45 minutes
in gate mapping. Each unit run uses the same `syn/config.mk` and `syn/constraint.sdc`, with the sizes
that `kl_lpm` gives the unit (flow variant `unit_<unit>`), and `kl_lpm` itself only connects the
units. The fourteen runs take about an hour on a shared machine, the root stage longest (9 to 21
minutes), and a synthesis step peaks below 1 GB. A unit is timed at the slow corner after
pre-placement buffering, with ideal clocks and wires, on data paths only: the reset input reaches
every register through a tree that is not buffered before placement, so its paths are left to the
layout run. The unit's ports get the block's port budgets of a quarter period each way.

The units pass tokens and addresses to each other without a register, so a path between two units
is timed in two halves. Its slack is at least the driving unit's worst output slack plus the
receiving unit's worst input slack, less the two budgets (1,390 ps). Port loads and drivers are not
modelled in these halves. The fourteen lookup-side runs (with the CSR unit) were made before the
update side was wired into `kl_lpm`, so the 1K-line breakdown below counts a build whose write-slot
ports were tied off. The update-side units were run afterwards from the same configuration.

| Unit (`make synth-unit-<unit>`) | Standard cells | Macros | Worst data setup slack | Worst path, logic cells (with buffers) |
| --- | --- | --- | --- | --- |
| Root stage (`root_stage`) | 189,195 | 1,332 | +535.0 ps | `u_root_run_ram.line_r[871]` to `o_token[18]`, 24 (34) |
| Walk stage 1 (`walk1`) | 88,932 | 960 | +602.3 ps | `u_run_ram.line_r[529]` to `o_token[34]`, 24 (32) |
| Walk stage 2 (`walk2`) | 38,128 | 320 | +600.5 ps | `u_run_ram.line_r[223]` to `o_token[46]`, 23 (36) |
| Walk stage 3 (`walk3`) | 36,214 | 288 | +559.4 ps | `u_run_ram.line_r[497]` to `o_token[33]`, 23 (33) |
| Walk stage 4 (`walk4`) | 36,243 | 288 | +570.8 ps | `u_run_ram.line_r[327]` to `o_token[23]`, 24 (34) |
| Walk stage 5 (`walk5`) | 23,775 | 144 | +558.0 ps | `u_run_ram.line_r[528]` to `o_token[45]`, 24 (36) |
| Walk stage 6 (`walk6`) | 24,062 | 144 | +536.7 ps | `u_run_ram.line_r[465]` to `o_token[42]`, 23 (34) |
| Walk stage 7 (`walk7`) | 23,725 | 144 | +658.6 ps | `u_run_ram.line_r[481]` to `o_token[38]`, 23 (32) |
| Walk stage 8 (`walk8`) | 23,819 | 144 | +607.2 ps | `u_run_ram.line_r[341]` to `o_token[24]`, 23 (33) |
| Result stage (`result_stage`) | 35,517 | 288 | +1,119.1 ps | `u_ecmp_boundary_ram.line_r[544]` to a `u_next_hop_ram` macro, 23 (37) |
| Front end (`front_end`) | 855 | 0 | +1,201.7 ps | `i_cb_free` to `o_admit`, 3 (7) |
| Completion buffer (`completion_buffer`) | 15,682 | 0 | +1,512.9 ps | `i_write_index[2]` to `entry_r[76][7]`, 8 (17) |
| Epoch tracker (`epoch_tracker`) | 319 | 0 | +1,550.8 ps | `count_r[2][3]` to `o_live[0]`, 9 (14) |
| CSR unit (`csr`) | 37,898 | 16 | +1,472.2 ps | `i_init_index[14]` to a `u_command_ram` macro, 5 (15) |
| Sum of the lookup side | 574,364 | 4,068 | | |
| Command dispatcher with its waiting set and node lock table (`cmd_dispatch`) | 86,515 | 0 | +513.7 ps | `i_lock_level[21]` to `o_lock_grant[5]` |
| Result writer (`result_writer`) | 14,663 | 0 | +1,583.0 ps | `state_r[1]` to `o_slot_req[1610]`, 2 (14) |
| Write-slot port multiplexer (`slot_port_mux`) | 7,820 | 0 | +1,105.6 ps | `i_valid[1]` to `o_req[1000]`, 2 (8) |
| Allocator multiplexer (`alloc_mux`) | 1,134 | 0 | +1,165.1 ps | `i_free_valid[0]` to `o_free_class[0]`, 3 (8) |
| Write-slot scheduler (`slot_scheduler`) | 189,192 | 152 | +679.4 ps | `i_req[5134]` to `g_fence_lane[1].u_lane.stage_data_r[431]`, 19 (35) |
| Record agent (`record_agent`) | 63,783 | 21 | +305.8 ps | `u_writer.order_head_r[0]` to a `u_slots.u_state_ram` macro, 33 (61) |
| Root publisher with the root builder (`root_publisher`) | 118,184 | 156 | +1,046.7 ps | `i_record_rsp_valid` to a `u_builder` list RAM macro, 11 (27) |
| Node allocator, 45 classes (`node_alloc`) | 158,589 | 753 | +250.5 ps | `i_reserve_count[36]` to `g_class[8].u_free_list.available_r[20]`, 28 (42) |
| Change context, one of eight (`change_context`) | 35,641 | 2 | +679.1 ps | `i_unit_valid[5]` to `o_alloc[34]`, 11 (22) |
| Change engine without its contexts, with the cluster builder (`change_engine_rest`) | 80,228 | 60 | +143.6 ps | `g_context[5].u_context` (`o_builder_request`) to `o_node_req[162]`, 8 (37) |
| Change engine, eight contexts and the rest | 365,356 | 76 | +143.6 ps | as the row above |
| Change engine as one run (`change_engine`) | did not finish (stopped in gate mapping after 110 minutes) | | | |

The update-side units take the sizes that `kl_lpm` gives them. All nine were timed (the change
engine by part), and all meet 2.78 ns. Before the staged payload write the write-slot scheduler had the least margin (179,749 cells, +53.4 ps): its worst data paths started at the slot
number input (`i_slot[0]`, a front-end register) and passed the slot arbitration and the SECDED
write encoder to a lane's payload macro. Each lane now holds an accepted write in a stage register
for a cycle and registers its slot hits one cycle ahead, so the arbitration ends at the stage
register and the encoder starts from it. `make synth-unit-slot_scheduler` with that change maps in
36 minutes of flow synthesis to 189,192 cells and 152 `fakeram7_64x28` macros. Its worst path now
runs from a port request input (`i_req[5134]`) through a fence lane's port selection to that lane's
stage register, with +679.4 ps over all paths and over data paths alone. The report's 40 worst
data paths and its worst input and output paths had not been written when this table was, because
the timing step was still running on the shared machine. Since that run, a scrubber write-back
takes its data from the scrubber's port instead of the lane's payload RAM, which adds a three-way
select in front of every lane's slot write-data register, and the scheduler has not been run
again. The write-slot
port multiplexer now takes its round robin from `kl_change_arbiter`. `make synth-unit-slot_port_mux`
with that change gives 7,820 cells (4,019 before it), and its worst path runs from a port's valid
input through the grant to the request output, with +1,105.6 ps.

The record agent did not finish gate mapping in two earlier runs of 95 and about 100 minutes,
because 212,645 of its 228,177 generic gates were the per-beat valid and dirty registers of its 32
slots and their multiplexers. Those bits are now kept in the beat-state RAM (five
`fakeram_512x8` macros beside the cache RAM's sixteen `fakeram7_2048x39`) behind a cache of 16
lines. `make synth-unit-record_agent` of the current RTL gives 63,783 cells and 21 macros. Its
worst data path runs from the head of the write-back order queue (`u_writer.order_head_r[0]`)
through the write-back beat's line lookup and state update to the write data of a beat-state RAM
macro, with +305.8 ps. The worst input and output paths have +893.3 ps and +1,053.8 ps.

The root publisher also stopped in the memory check, on the root builder's three-line output queue (5,216 bits as the flow counts it). That queue is now a packed shift
register. The unit passes the memory check and `make synth-unit-root_publisher` maps it to 118,184
cells with 28 `fakeram7_256x32` and 128 `fakeram7_64x28` macros (111,053 cells before the split
into files by concern and the drain's direct entry rebuild). Its worst data path runs from the
record response valid input (`i_record_rsp_valid`) through the root builder's write select and the
SECDED encoder of its list RAM to the data pins of a `fakeram7_64x28` macro, with +1,046.7 ps.

The node allocator passes the memory check and maps in 34 minutes of gate mapping (ABC) to 158,589
cells with 437 `fakeram7_2048x39` and 316 `fakeram_512x8` macros. Before buffering its worst path
runs from `i_free_unit` through the SECDED encoder of class 44's list RAM to the data pins of that
RAM's 254 macros, an unbuffered fanout. Pre-placement buffering inserts 27,072 buffers, and the
worst data path then runs from the reservation count input through a class's fit check to its
available count register, with +250.5 ps. The change engine also passes the memory
check, but gate mapping of its 276,367 generic gates as one run (`make synth-unit-change_engine`)
had not finished after 97 minutes, and the run was stopped at 110 minutes, so it has no result. A count with the hierarchy kept (the script of
`make synth-breakdown-slot_scheduler` with `kl_change_engine` as top) gives 390,114 generic gates,
of which 327,505 are the eight change contexts, each with its own walk (`kl_change_walk`, 17,558
gates, 11,416 of them multiplexers), level builder (`kl_change_level`, 14,453) and context control
(about 8,900). The multiplexers select the level slot, record and beat word by registered indices
(`record_r[level_r]`, `old_r[...]`, `beat_word(beat_data_r, ...)`) in every context. The cluster
builder with its RAMs is about 40,000 gates.

`make synth` therefore runs the change engine by part, from the same configuration and constraints.
`make synth-unit-change_context` synthesizes one context (`kl_change_context` with the sizes that
`kl_change_engine` gives its contexts and index 0). The eight contexts differ only in the index
constants of their edit and error words. One context maps to 35,641 cells with two
`fakeram7_256x32` macros (its created and unlinked unit lists). Its worst data path runs from the
allocator's unit-valid input (`i_unit_valid[5]`) through 11 logic cells and 11 buffers to the
allocation request output (`o_alloc[34]`), with +679.1 ps. Before the context and its level builder
were split into files by concern it mapped to 35,253 cells with +718.4 ps. `make synth-unit-change_engine_rest`
synthesizes `kl_change_engine` with its eight contexts kept as black boxes. OpenROAD reads each
context as a macro whose inputs must arrive a quarter period before the clock and whose outputs are
valid a quarter period after it, the budgets that the context's own run gives its ports, so a path
between a context and the rest of the engine is timed in two halves like a path between two units.
The engine is the sum of eight contexts and that run, with the macros of the contexts' unit lists
and the cluster builder's 60 `fakeram7_64x28` and without the eight black boxes.

The engine without its contexts maps in 18 minutes of flow synthesis to 80,228 cells. Its worst
path starts at context 5's builder request with the full input budget of 695 ps and passes the
builder arbitration and the fanout tree of its grant to the node request output, with +143.6 ps.
The bound for a path between two units is negative here (the context's worst output slack
+718.4 ps plus +143.6 ps, less 1,390 ps), but the two worst halves are on different pins. The
builder request is driven directly by a register in the level builder (`builder_hold_r`), so the
real path is shorter than its budget by about 600 ps.

Every lookup-side unit meets 2.78 ns, so no path needed a fix. The worst path of every memory stage runs from
the raw codeword register after the bank multiplexer (`line_r`) through SECDED correction and the
compare-and-select logic to the token output, which feeds the next stage's RAM address. The worst
bound for a path between two units is +284.7 ps, from the root stage (worst output slack +535.0 ps)
to walk stage 1 (worst input slack +1,139.7 ps). The memory read itself (macro, bank multiplexer
and `line_r`) is not among the 40 worst paths of any unit, even with the 48 banks of walk stage
1's run memory.

### Where the cells are

Most of the 355,858 cells of the 1K-line build sit in the RAM wrappers. `make synth-breakdown`
counts 337,193 Yosys generic gates in that build before mapping (macros excluded), and 246,842 of
them (73%) are in the 27 `kl_ram` instances with their SECDED codecs.

| Part of the 1K-line build | Generic gates |
| --- | --- |
| SECDED codecs: 158 decoders, each with its own check encoder, and 158 write encoders | 136,581 |
| Wrapper logic of the four direct roots, almost all in their 256-to-1 bank multiplexers | 61,012 |
| Wrapper logic of the other 23 RAMs (read line registers, bank multiplexers, write paths) | 49,249 |
| Unit logic (walk stages and walk selects, root stage and root combine, result stage, CSR unit, front end) | 90,351 |

The codecs scale with word width, not depth. A 320-bit root run word takes 1,079 gates to encode
and 1,952 more to correct, and the four words of every fence and run line are corrected in
parallel. The direct roots keep
65,536 entries at every size. The wrapper builds each from 256 banks of `fakeram_256x64`, the
smallest footprint, so its read data passes a 256-to-1 multiplexer of 55 bits (about 14,000 gates
per root). Building them from `fakeram7_2048x39` (32 banks of two columns) would cut that to about
1,700 gates and 768 macros fewer in total, for 20% more macro area (9% with halos). That change is
not made, because it trades silicon area for layout effort.

### Where the write-slot scheduler's cells are

`make synth-breakdown-slot_scheduler` counts 173,633 Yosys generic gates in the scheduler at the
full size, with the staged payload write. Most of them move data rather than decide anything: each
lane selects the accepted port's payload and merges the read data of its members, and the
scheduler routes every lane's response to five ports of full request width.

| Part of the write-slot scheduler | Generic gates |
| --- | --- |
| Lane logic (port select, read merge, stage, slot and response registers), wide lane 35,150, each fence lane 17,163, each run lane about 12,600 | 94,613 |
| SECDED codecs of the five payload RAMs (40 decoders, 80 encoders) | 41,736 |
| Scheduler logic (admission and the response routing to the ports) | 32,139 |
| Payload RAM wrappers without their codecs | 3,935 |
| Flip ordering | 1,210 |

### Layout plan

`make pnr` is not built yet. It will lay out the stage memories at 1K lines, as the requirements
set, and one unit at a time from the same configuration and constraints, because the 1K-line build
is about nine times the 40,000-cell limit for one layout. The root stage is over the limit even at
1K lines (112,272 gates, of which 63,344 are the direct roots), so it will be laid out one level down.

| Layout | Size at 1K lines |
| --- | --- |
| Each walk stage | about 21,700 gates (1K-line fence and run RAMs) |
| Result stage | 35,517 cells (its memories do not depend on the stage size) |
| CSR unit | 37,898 cells as a unit |
| Front end, completion buffer, epoch tracker | 855, 15,682 and 319 cells |
| Each direct-root RAM wrapper (one layout, four instances) | 15,836 gates, 256 macros |
| Root run RAM wrapper | 21,751 gates |
| Rest of the root stage, with the RAM wrappers above as macros | 27,177 gates |

The write-slot scheduler is over the limit as a unit, so it will be laid out one level down, with
the lanes as macros in a layout of the scheduler logic and the flip ordering (33,349 gates). Each
fence lane with its payload RAM is 23,150 gates and each run lane 18,591. The wide lane with its
RAM is 56,873 gates, so its payload RAM wrapper (21,723 gates with the codecs) is laid out apart
from the lane logic (35,150 gates). The node allocator (158,589 cells) is also over the limit and
will be laid out by groups of classes, because every class is a separate free list with its own
RAM.

The other update-side units are laid out the same way, at the sizes that `kl_lpm` gives them in
the 1K-line build. The command dispatcher, result writer and the two multiplexers are under the
limit as units. The change engine is laid out as `make synth` runs it: one change-context layout
(35,641 cells at full size), placed eight times as a macro. The engine without its contexts
(80,228 cells) is still over the limit, so its cluster builder (about 40,000 generic gates with
its RAMs) is laid out apart, one level down, and the sizes of its parts have not been counted. The
root publisher (118,184 cells) is laid out one level down: the root builder logic (21,841 generic
gates), each of the builder's two list RAM wrappers (17,539, one layout) and the root copy unit
with its RAM (16,847) apart from the rest (16,923). The record agent (63,783 cells) now keeps its
beat states in a RAM behind a 16-line cache, and the sizes of its parts have not been counted
since.

The unit layouts are timed against the port budgets, and the paths between them are bounded as
above. Layout adds buffers, so a unit close to the limit (CSR unit, result stage) may need to be split.

## Features that work

- Admission in 15 of every 16 cycles, gated only by a free completion-buffer entry, with key
  formation, epoch tags and a 96-entry completion buffer that returns responses in request order
  under back-pressure.
- The lookup pipeline: descriptor banks with per-VRF bank select, compact roots and direct roots
  with overlays (scope length, replacement leaf, child modes), eight walk stages with quarter, half,
  line and fence nodes, header, attached and child-with-leaf entries with leaf lines beside the
  leaf-backed run lines, and the result stage with ECMP member choice by folded flow hash and
  next-hop actions.
- IPv6 lookups of every prefix length. A lookup that still holds a child after walk stage 8
  recirculates once, taking the admission slot 48 cycles after its own, and walks stages 1 to 6
  over address bits 47:0. It responds 92 cycles after admission with the response port ready.
- Route changes through commands, end to end: the command dispatcher (`kl_cmd_dispatch`) with
  locks per cluster (the first lock named by the node of the change, and ancestor locks that the
  change contexts ask for deepest-first), a waiting set of 16 entries, per-VRF fences for begin and commit, and barriers,
  eight change contexts (`kl_change_engine`) that walk the shadow records through the record agent,
  rebuild clusters, copy ancestors with one pointer replaced and write new lines through the write
  slots, the root publisher (`kl_root_publisher`) with compact roots, overlays of direct-root VRFs
  drained into the direct roots in the background, default routes, VRF configuration, transactions
  and one bank flip per version (up to four queued edits of one table folded into one rebuild and
  flip, and the next VRF's job started while up to two flips wait in the write-slot scheduler), and
  the result writer (`kl_result_writer`) for next-hop and ECMP writes. The top-level tests add,
  modify and delete IPv4 routes of every length under full-rate lookups and check every response
  against the versioned reference model.
- Every cluster of an 8-bit stride fits: a fence node takes one entry per run, and the leaf of a
  child with a covering match of its own sits in the stage's leaf memory.
- The shadow record agent with its AXI4 master and 32-record write-back cache, the write-slot
  scheduler, and the node allocator with its 45 classes, whose conservation, single allocation and
  reuse after the grace period are proved at a small size (`make formal`).
- SECDED on every RAM, punt with the ECC-error flag on an uncorrectable word a lookup uses, and
  poison writes. A direct entry that the overlay drain reads uncorrectable is rebuilt from the
  shadow records (`ecc_drain`). Error counters and the last uncorrectable location in the CSRs,
  and `UNIT_LEAKS`, which counts units that a change left allocated because an uncorrectable word
  named them (`ecc_change_list`, `ecc_fence_replace`).
- A unit audit in the top-level testbench that compares the allocator's counts of every class with
  the units that the published tables and transaction chains hold, at idle points of `cmd_burst`,
  `cmd_txn`, `ipv6_cmd_neighbours` and `ipv6_cmd_burst`.
- The scrubber (`kl_scrubber`), which reads every line of every lookup memory in idle write slots
  and writes back only the words that a read corrected, under `CONTROL` bit 0.
- RAM wrappers that simulate the flop arrays, macro columns, banks and bank multiplexer that
  synthesis builds, with behavioural macro columns in place of the platform's macros.
- The initialization pass after reset, the CSR map, the command FIFO, the completion FIFO and the
  interrupt.
- Build B's host-route table (`kl_host_table`) with its unit testbench. IPv4 /32 and IPv6 /128
  route commands are sent to the table first (`kl_cmd_dispatch`, `kl_host_generation`), with
  relocation chains of up to eight moves that copy before they clear, and fall to the trie when the
  table has no place or already holds the route elsewhere. Changes outside a transaction publish by a
  step of the VRF's host-route generation, changes inside one with the commit's flip, and their
  completions use the dispatcher's ordinary completion path. The build B top-level tests of random
  host routes, a table filled past its slots, delete and re-add in one grace period, both families
  in one VRF, a generation wrap and host routes inside and outside transactions of two VRFs pass.
- Murphi models of the publication and reclamation protocol and of per-node ordering of route
  changes: every design configuration passes when run to its end (`make model`; see the known
  issues for its run time), and `make model-variants` shows each removed rule failing except the
  two tag-compare variants named in the known issues.

## Measured results

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Single-pass latency, response port ready | 44 cycles | 44 on every response (30,000 lookups at full rate) | `make test` (`top_ipv4_full_rate_1`) |
| Admission pattern | 15 in 16 | 15 in every 16-cycle window | `make test` (`top_ipv4_full_rate_1`) |
| Recirculated latency, response port ready | at most 96 cycles | 92 on every recirculated response | `make test` (`top_ipv6_recirculation_1`, `top_ipv6_admission_1`) |
| Admissions per 16 cycles with one in k recirculating | 15 / (1 + 1/k) (specification) | 15.000, 12.000, 11.247, 10.000, 7.500 for none, k = 4, 3, 2, 1 | `make test` (`top_ipv6_admission_1`) |
| Cycles per change over a 2,000-change IPv4 burst, host memory at 50 to 400 cycles | at most 1,440 | 1,034 (959 with the waiting set and the earlier record agent, 1,042 with the beat-state RAM and without the waiting set, 977 before both, 948 before group publication and the flip waiters) | `make test` (`top_cmd_burst_1`) |
| Lookup slots lost during that burst beyond the reserved one | none | 0 | `make test` (`top_cmd_burst_1`) |
| Cycles per change over a 2,000-change IPv6 burst, host memory at 50 to 400 cycles | at most 1,440 | not measured: the test has not run to its end (see known issues) | `make test` (`top_ipv6_cmd_burst_1`) |
| Cycles per change over 2,000 IPv4 changes beside a loaded table, over the IPv6 length mix, over both families, and under one /16 | at most 1,440 (none under one /16) | 1,878 over both families, 1,399 under one /16 with node locks (1,476 with per-/16 locks); beside a loaded table 1,511 (1,189 before the record agent's beat-state RAM was merged); the IPv6 mix not measured (see known issues) | `make test` (`top_cmd_burst_loaded_1`, `top_ipv6_cmd_burst_mix_1`, `top_cmd_burst_mixed_1`, `top_cmd_burst_one16_1`) |
| Changes in flight at once, sixteen changes of sibling clusters under one /16 | none stated | 2.56 (all eight change contexts busy at most); 2.29 under sixteen /16s; 1.21 for sixteen IPv6 /48s under one /32 | `make test` (`top_node_siblings_1`) |
| Node memory per route, 64K-route IPv4 tables with the reference paper's shape | at most 128 bits | 67.1 (worst of three tables, leaf lines included), 80.2 with random placement; direct root 48.0 beside it; no misses | `make bits` |
| Full-size memories holding 512K IPv4 and 128K IPv6 routes over 1,024 VRFs | every memory holds them | Every memory's total fits, but six allocation classes and 15 compact roots do not (see known issues); stage 1 run lines 58.7%, stage 4 68.1%, stage 5 93.4%, shadow records 45.6% | `make capacity` |
| Scrubber pass without changes | none stated | 4,308,989 cycles (11.97 ms at 360 MHz) at the full size; 4,206,657 cycles (11.69 ms) at the testbench's sizes under lookups | `make test` (`scrubber_1`, `top_scrub_correct_1`) |
| Scrubber pass with one change every 1,440 cycles (250,000 per second) | none stated | 4,206,607 cycles (11.69 ms) at the testbench's sizes, against 4,206,592 with no changes | `make test` (`top_scrub_pass_churn_1`) |
| Worst data setup slack at the slow corner, full size, each lookup-side unit | 0 ps or more at 2.78 ns | +535.0 ps (root stage), worst of 14 units, no failing endpoint | `make synth` |
| Worst setup slack of a path between two units, full size, bound from the two halves | 0 ps or more at 2.78 ns | at least +284.7 ps (root stage to walk stage 1) | `make synth` |
| Standard cells and macros at full size, sum of the lookup-side units | none (a layout holds at most 40,000 cells) | 574,364 cells and 4,068 macros; root stage 189,195 cells, walk stage 1 88,932 | `make synth` |
| Worst data setup slack at the slow corner, full size, each update-side unit | 0 ps or more at 2.78 ns | +143.6 ps (the change engine without its contexts), worst of the 9 units, the change engine by part; write-slot scheduler (+679.4 ps) from before the scrubber write-back change | `make synth-unit-<unit>` |
| Generic gates of the 1K-line build in RAM wrappers and codecs | none | 246,842 of 337,193 (73%): SECDED codecs 136,581, direct-root wrappers 61,012 | `make synth-breakdown` |
| Mutants | 30 rows, at most two waived | 62 rows: 56 killed, 3 proved equivalent (M36 by eqy, M54 and M55 by sby), 2 waived, 1 does not build | `make mutants` |

## Known issues

- The RTL's node locks depart from the specification in the points that the microarchitecture
  lists under Locks in the RTL. A route change is not issued while a change of the cluster that
  holds its prefix is in flight or waits ahead of it, so a change of a cluster's full-length prefix
  keeps command order with the other changes of that cluster, as the testbench's command model
  expects. A context's locks are freed when it is reported done
  (`i_lock_release` is not built, and the publisher answers an edit once, after publication). A
  context that finds an ancestor created or removed by another change once its lock is granted
  starts over from its reservation with the locks it holds, instead of planning the level again. A
  change that makes a new /8 sub-record takes every ancestor lock first. This last point mends a gap
  in the specification found by reasoning, not by a test: other changes of the /8 wait for a pending
  sub-record while they hold their first locks, and the specification lets the sub-record's maker
  ask for one of those locks afterwards, which deadlocks. The dispatcher also sends one fence at a
  time to the publisher, and a host route of build B waits at the head instead of in the waiting
  set. The three High faults of the review of the per-node design (rows 46 to 48) are handled in
  the RTL: a free list answers a reservation wait only when deferred units cover it (row 46), a
  change holds its locks until its completion and a change refused for `i_fatal` waits for every
  older command (row 47), and a failed add unlinks its pending /8 sub-record before freeing it (row
  48). The High rows of the review of the pool and 512-run roots (31, 32, 33 and 35: record numbers
  cut to 17 bits, two waiting reservations owning each other's pools, the drain reading past 256
  runs, and the chain check ignoring an IPv6 change's unlinked units) are fixed in the
  specification, and of them only row 33 is built, because the pool allocator is not in the RTL and
  the root edit does not carry the unlinked count. Rows 34, 36 to 45, 49 and 50 are open.
- IPv6 route changes at the top level fail. A change above /16 reserves 16 leaf-backed lines of
  every stage it walks per level, so a deep IPv6 change needs 32 of a stage's 128 in the testbench.
  A waiting reservation is served before any new one, and a wait closes the epoch (see the epochs
  section of the microarchitecture). With the waiting set, the per-VRF fences, the record agent's
  beat-state RAM and the error paths merged (`make test`, seed 1 unless named), `ipv6_cmd_full_rate`
  and `ipv6_cmd_backpressure` fail at edge 2,674,322 on an add of a /128 that completes with
  `CAPACITY` where the model expects `OK`, `ipv6_cmd_churn` seeds 1 and 2 reach the testbench's
  cycle watchdog at 4,000,000 cycles, `ipv6_cmd_flip_every_slot` stops on the command watchdog (no
  completion for 30,000 cycles with 73 commands outstanding, the oldest an add of a /107 queued at
  edge 67,003), and `ipv6_cmd_levels` stops at edge 1,070,529 because a lookup's response matches
  none of the 20,000 table versions that the scoreboard searches. Whether those `CAPACITY`
  completions come from the quarter classes of the next entry, and whether the `ipv6_cmd_levels`
  response is wrong or only beyond the search, have not been probed. Earlier probes, before the
  waiting set, found a deep IPv6 change taking 45,000 to 60,000 cycles once three or four contexts
  share the cluster builder and the record path (waits for the builder's grant and for record reads
  dominate), and record write-back of one word at a time (42 words at about 270 cycles each), which
  the burst write-back now replaces. `ipv6_cmd_neighbours`, `ipv6_cmd_default_delete`,
  `ipv6_cmd_both_families` and `ipv6_cmd_ecc_second_pass` pass.
- `ipv6_cmd_burst` fails with `CAPACITY` where the model expects `OK`: in the last run at edge
  2,628,488 on an add of a /32, earlier at edge 2,939,275 on an add of a /48 (and before the
  reservation changes on an ECMP /111). The IPv6 burst figure is
  therefore not measured. The test now audits the allocator every 250 changes (see the unit audit in
  the verification document). Seed 1 still fails, at edge 2,939,045 on an add of a /48, after the
  audit of change 750 found every class in use equal to the units that the tables hold (2,004
  units). With audits every 100 changes (`+AUDIT_EVERY=100`) it fails at edge 3,104,484 on a modify
  of a /48, after equal audits at changes 100 to 800. No unit is leaked. The failure is exhaustion
  of the quarter class of stage 4, with stage 3 close behind: a stage has 448 quarters at the
  testbench's sizes, and at change 750 the tables held 433 stage-4 and 424 stage-3 quarters. The
  allocator's state at the failing reservation was not probed, so that the adds after the audit and
  the eight contexts in flight took the last 15 is inferred. The stimulus gives most routes from /33
  to /64 a cluster of their own at stages 3 and 4 (bits 95 to 80 are random), each a quarter node,
  and no audit found a leaf-backed line in use. A model of the stimulus's distribution (not of the
  test's random stream) fills the stage-4 quarters at change 760 to 840 over six seeds, and needs
  717 to 782 stage-4 and 641 to 701 stage-3 quarter nodes at change 2,000, so the test cannot pass
  at the testbench's sizes as written.
- `ecc_random` seed 3 failed before the reservation changes: a modify of a /29 never completed,
  the dispatcher's head waited on that change's /16 lock, and host memory went quiet. A read of the
  run and the design points at a reservation wait that no flip ended, which the changes above
  remove, but this was not shown by a probe. With the current design the test passes without
  reaching that modify, because its stimulus follows the design's timing. `reserve_wait_alone`
  now covers a reservation that waits with no other command queued and passes on seeds 1 and 2.
- An uncorrectable direct entry under an overlay drain is rebuilt from the records in the root
  publisher's unit testbench (seven entries of one drain, which takes a second pass because the
  rebuild list holds four) and in `ecc_drain` (one entry, seeds 1 and 2). The mark that keeps such
  an entry poisoned while a change is held across two drains (see the drain section of the
  microarchitecture) is exercised only in the unit testbench, which drives the held contexts
  itself. No top-level test holds a change in flight across two drains. A context held when any
  drain empties its overlay holds back the rebuilds of every VRF until it is done.
- A change context told to wait for its reservation is the only one offered to the allocator until
  it is granted or refused, so for that time (up to two grace periods, or the rest of the run of a
  change that holds the units it needs) every other context's new reservation waits too, even in
  classes with room. Near a full class this can bring changes close to one at a time. Holding back
  only reservations that touch a class in which the waiting change is short would remove it. No
  test fills a class to measure it.
- The root publisher reserves, before it opens the run-list record, one unit of every root class
  up to the format of the largest root the job can build, and gives back the rest once the edit is
  applied. When one of those classes has neither free nor deferred units, the allocator refuses
  the bound, and the job reserves the exact units after the edit, holding the record's cache slot,
  the builder and its job slot while it waits as before. So near a full root class an edit can
  still wait while holding them. The unit testbench answers wait and refuses bounds at random; no
  top-level test fills a root class.
- The top-level scoreboard decides ECC punts from a walk that reads each memory at the sampling
  edge of the pipeline table in the microarchitecture, so it rests on those offsets and on which
  words a lookup uses. The ECC counters are checked exactly only with lookups alone and errors in
  used words. Under traffic they are checked as lower bounds, because update-side and scrubber
  reads count too and the specification leaves open whether a lookup's read of a line counts
  errors in words it does not use, or in a run line under a fence entry that matched nothing.
  `ecc_random_deep` runs with the scrubber off, because a backdoor write of a new table version is
  invisible to the rule that drops a stale scrubber write-back. No test injects errors into the
  host-route ways while host routes change, and the specification does not say what a host-route
  change does when it reads an uncorrectable slot word. The random injection skips a word that
  already holds an error, because three flipped bits can decode as a single-bit error, which
  SECDED cannot detect. With lookups alone over the errors left, `ECC_UNCORRECTABLE` read 247
  against the walks' 247 uncorrectable reads on build A seed 1, 13 against 6 on seed 2, and 98
  against 84 on build B seed 1. The extra reads were not traced to a memory. Build B's walks at
  first read the host-route ways after an uncorrectable word as well, and on seed 2
  `ECC_CORRECTED` then ended at 54,112 against 54,718 walk reads. They no longer count those reads
  (see the reference model in the verification document), and the counter then lies between the
  walks' used reads and their used and unused reads together, as it does on build A. With the
  timed walk, each test on its listed seeds, `ecc_random_deep` passes on seeds 1 and 2 of build A
  and seed 1 of build B, where 112 injections went into the host-route ways and 308 lookups punted
  on a way's word, and fails on seed 2 of build B (next entry). On build A `ipv4_smoke`,
  `ipv4_full_rate` (seeds 1 and 2), `ipv4_backpressure`, `ipv4_formats`, `ipv6_single_pass`,
  `ipv6_recirculation` (seeds 1 and 2), `ipv6_backpressure`, `ipv6_admission`, `ecc_punt`,
  `ecc_random` (seeds 1 to 3), `ecc_replace_line`, `ecc_ancestor_copy`, `ecc_ecmp_replace`,
  `ecc_descriptor_rewrite`, `ecc_command_fifo`, `ecc_drain` (seeds 1 and 2),
  `ipv6_cmd_ecc_second_pass`, `cmd_host_error`, `reset_mid_traffic`, `reset_churn`, `scrub_slots`,
  `scrub_pass_churn` and `scrub_correct` pass, and on build B `ipv4_smoke`, `ipv4_full_rate`,
  `ecc_punt` and `ipv6_recirculation` pass. `scrub_correct` first reached the test runner's
  30-minute limit at a load average of 15 to 17 on 8 cores, and passed in 990 seconds when run
  again at a lower load. The other tests of both lists were not run with the timed walk.
- `ecc_random_deep` seed 2 fails on build B and is listed there as known. Every response and
  counter check passes, but the cover point `ecc.random.punt` is not reached at cycle 101,035:
  none of the 3,000 lookups alone punts, because none of the double-bit words left after the
  repairs (at most two) lies on their walks (0 uncorrectable reads, `ECC_UNCORRECTABLE` 0). The
  test does not place a double-bit word where the lookups alone must read it, which is a weakness
  of the test.
- Since the rule that lets a waiting reservation close the epoch was added, the message model's
  `messages_transactions` run explores 1,880,251 states and once took 300 seconds (`make model`, on
  a machine shared with simulator builds), the five-minute limit set for each run. The last
  `make model` ran it in 128 seconds. It has not been timed on a free machine or cut down, so a
  slower or busier machine can fail it on time.
- `make model-variants` fails on one variant of the message model. `messages_tag_compare` reports
  no error after 1,031,034 states (148 s on one thread in the last run), where the liveness
  violation `every command completes` is expected. It has not been examined further: the message
  model was last changed by the rule that lets a waiting reservation close the epoch, which may hide
  the counterexample. `messages_tag_compare_stopping`, which stopped at the 300-second limit in the
  run before, finished in the last run with no error after 1,728,883 states (221 s), as expected,
  on a machine shared with other runs. The other 22 variants, the twelve node-lock variants
  included, report their expected checks.
- `cmd_flip_every_slot` fails: no two flips come one write slot apart (796 flips for 800 changes,
  none 16 cycles after the previous). The publisher now folds queued edits of one table into one
  flip and starts the next VRF's job while up to two flips wait in the scheduler, but the run took
  about as long as before these changes (752,320 cycles against 755,329), so the publisher is not
  what spaces the flips about 945 cycles apart. With the waiting set seed 1 took 758,857 cycles for
  800 flips, none one write slot apart. The changes queue on the cluster builder. In seed 1, changes
  170 to 231 kept it held for 44,474 of 46,992 cycles, and each waited 3,116 cycles for it on
  average. A rebuild holds it for the streamed read of its record's 192 position and child beats
  (446 cycles on average and up to 977, although the warm read had cached every beat) and for the
  264-cycle expansion. The record agent now streams a span of cached beats at one beat per cycle
  (192 cached beats in 198 cycles from acceptance to the last beat while three other clients read,
  `make test` (`record_agent_1`)), and `cmd_flip_every_slot` has not been run again since. The
  publisher takes 245 cycles on average (82 at least) from an edit to its flip request, and the flip
  leaves at most 17 cycles after that request. Two flips therefore come one write slot apart only
  when queued writes of its group hold the first flip in the scheduler for most of the next job,
  which needs another VRF's edit ready at the publisher by then. Configurations run alone and
  commits go to the publisher one at a time, so they cannot do it.
- `txn_flip_every_slot` fails: commits of four VRFs pushed back to back never flip one write slot
  apart. On seed 1, with a commit handing its flip to a waiter like any other publisher job, the
  four commits of a round were pushed within 70 to 94 cycles, every one of the 64 commits flipped
  its VRF once and every lookup (273,590, 8,614 of them recirculated) answered by the model, but the
  shortest spacing of two commit flips was 64 cycles and the last commit of a round completed 297 to
  376 cycles after the first push. Seed 2 stops earlier, with the command watchdog (no completion
  for 30,000 cycles, at cycle 249,950), while four change contexts build IPv6 /128 paths one level
  every 2,700 to 4,000 cycles, a fifth retries its reservation and three more wait behind it, and
  the root publisher is idle. With the watchdog raised to 200,000 cycles in a copy of the testbench,
  seed 2 completes all 528 commands and fails only on the same cover point (shortest flip spacing 64
  cycles). The dispatcher now treats begin and commit as fences of their own VRF, and seed 1 still
  fails the same way (shortest spacing 64 cycles), because it sends one fence at a time to the
  publisher: the publisher's done pulse does not say which VRF it is for. The root publisher's unit
  testbench, which queues two commits itself, shows the second commit's flip requested while the
  first is still held in the scheduler.
- The testbench's command model orders route changes by the cluster that the prefix length ends
  in, so it does not follow the first-lock rule for a change to a cluster's full-length prefix,
  which the specification orders with the changes of the child below it. It therefore accepts such
  a change and a change inside that child completing in either order (`node_header_pair` checks
  only the final lookups). The key table grows by one entry per cluster named and is never pruned.
- `node_siblings` fails on its IPv6 case. With node locks, on seed 1, twelve /32 adds in different
  /24s of 10.1/16 pushed with four /24 modifies took 17,567 cycles, 2.56 changes in flight at once
  against a single change's 2,814 cycles, with all eight change contexts busy at most, which meets
  the test's bound of 2.0 (1.22 with per-/16 locks). Sixteen /32 adds under sixteen /16s ran 2.29
  at once. Sixteen /48 adds in sibling /40 clusters under 2001:db8::/32 ran only 1.21 at once
  (0.65 with per-/16 locks). Every one of them copies the /32 cluster and the levels above it, and
  a context holds those locks until it is reported done, which is after its publication, so the
  copies and publications of the sixteen changes run one at a time.
- `direct_txn_overlay_limit` fails because it expects more than the specification allows. It
  expects every staged edit of one transaction on an empty direct-root VRF to be accepted up to an
  overlay of 512 runs, but a staged edit is refused with `CAPACITY` once its transaction's chain
  lacks room for 97 units, and at the chain depth of 256 that comes first. On seed 1 the 43rd
  spaced /16 add (an overlay of 87 runs) completes with `CAPACITY`. Counting the fence line and run
  lines that each earlier edit replaced gives about 165 units on the chain at that point, which
  matches the rule. The verification plan's case, a refusal at the chain's limit and then 512 runs
  with a deeper chain, needs the chain in the command model and a build with a deeper chain.
- `pool_quarters_then_lines` fails: stage 2 refuses the 449th single-route cluster with
  `CAPACITY` (seed 1, edge 786,438) while its other classes hold free run lines, because quarter
  nodes still have a fixed class of 448 at the testbench's sizes. The test's later steps (three
  quarters freed, line-node growth refused, a quarter rebuilt) have not run. A full run requests
  up to 4,104 quarter nodes, about 1,600 cycles each on this design, which may not fit in the
  test runner's 30 minutes on a loaded machine.
- `cmd_burst_mixed`, `ipv6_cmd_burst_mix` and `cmd_burst_loaded` fail. With the waiting set and
  per-VRF fences, seed 1 of `cmd_burst_mixed` takes 1,878 cycles per change over 2,000 IPv4 and IPv6
  changes (3,756,606 cycles), above the target of 1,440, with no lookup slot lost beyond the write
  slot. Seed 1 of `ipv6_cmd_burst_mix` fails at edge 2,747,308: an add of an IPv6 /56 completes with
  `CAPACITY` where the model expects `OK` (the IPv6 capacity issue above, not probed further).
  Before the record agent's beat-state RAM was merged, `cmd_burst_loaded` passed at 1,189 cycles per
  change over 1,665 loaded IPv4 routes. With both merged, seed 1 takes 1,511 cycles per change over
  1,639 loaded routes (3,022,230 cycles), above the target, with no lookup slot lost beyond the
  write slot. The two runs did not apply the same changes, and whether the beat-state RAM causes the
  difference has not been measured. `cmd_burst_one16` passes at 1,399 cycles per change under one
  /16 with node locks (1,476 with per-/16 locks, no target). `cmd_burst`, `cmd_burst_mixed` and
  `cmd_burst_loaded` were not run again with node locks. `cmd_burst_loaded` loads 2,000 routes in
  the reference paper's shape, not 64K, because the testbench's stage memories hold only a few
  thousand.
- The node-ordering tests `node_header_pair`, `node_two_creators`, `node_txn_fence`,
  `node_removed_wait`, `node_waiting_full` and `node_sibling_add_delete` pass with node locks on
  the seeds of the test list. The figures that follow were measured with per-/16 locks and were
  not measured again. In `node_waiting_full` (seed 1) 11 of the 12
  changes of other clusters (IPv4) and all 12 (IPv6) completed before the last change of the busy
  cluster, and `node_two_creators` passed its record-number check. `node_txn_fence` slows its first
  change by raising the host-memory model's read latency to 4,000 to 5,000 cycles for every read
  issued while that change starts, because the model has no per-request latency.
- The overlay drain stops the publisher while it runs (two direct-root write slots per entry under
  the drained runs, so a run of a /4 alone takes about 131,000 cycles), and route changes of every
  VRF wait behind it. A drain that meets more uncorrectable entries than its rebuild list holds
  drains again from the first one it could not list, so each further four entries cost another
  partial pass. A direct root whose entries were drained is never given up by its VRF before
  reset, because the entries are not cleared.
- The record agent serves its beat states from a 16-line cache in front of the beat-state RAM. That
  every request gets its line in bounded time, when more than 16 lines are wanted in turn, rests on
  the unit testbench's random runs and on reading the design, with no proof. A read span of cached
  beats keeps fills and write-back reads off the record cache RAM for up to 256 cycles. A
  repeated write-back burst reads every cached beat of its span from the record cache RAM, clean
  ones included, and writes it to host memory again. An event of the beat-state RAM and one of the
  record cache RAM in the same cycle are reported as one, so the ECC counters can then miss one.
- `cmd_burst` seed 1 takes 1,034 cycles per change with the record agent's beat-state RAM and the
  waiting set, against 959 with the waiting set and the earlier record agent. The burst draws its
  changes from the random stream that the lookup traffic and the host-memory model also draw from,
  so such runs do not apply the same changes, and how much of the difference the record agent
  causes has not been measured.
- A change whose record write fails at the fatal host-memory stop completes with `FATAL` while it
  stays published, so the records no longer follow the tables and the block must be reset and
  reloaded. The run lines named by an uncorrectable word of a replaced node's fence line, and the
  unit of a skipped unit-list entry, stay allocated until reset, and `UNIT_LEAKS` only counts them
  (for a fence line it can count entries that were unused). `ecc_change_list` damages the unlinked
  list only, so a skipped entry of the created list (a failed change) is not tested, and no test
  makes a rebuild repeat after its lines were emitted or fails the write that unlinks a sub-record.
- A change under a /8 whose sub-record another change has just created waits, after its top-record
  read, until that change is published or has unlinked the sub-record again, so changes under a
  new /8 run one at a time until the first is published. Its cost on throughput is not measured.
- The full-size defaults do not hold 512K IPv4 and 128K IPv6 routes over 1,024 VRFs in the shape
  that `make capacity` builds (seed 1), although every memory's total does. The quarter class, an
  eighth of the ordinary run lines, is too small wherever single-route clusters dominate: stage 4
  needs 22,192 quarter-class lines against 3,584 (68.1% of all its run lines would do), stage 5
  6,926 against 896, stage 6 4,764 against 896, stage 7 1,837 and stage 8 2,198 against 896. Stage
  3's leaf-backed class needs 4,919 lines against 4,096, from IPv6 /33 to /39 routes over /48
  children. Stage 1's line class is at 96.8%. Fifteen small IPv4 VRFs of 767 to 1,173 routes in the
  reference paper's shape need compact roots of 270 to 415 runs against the limit of 256, because
  the shape puts 13% of routes at /16 and spreads most of those outside the clustered /16s, and all
  four direct roots are taken by the largest VRFs. The RTL defaults are unchanged. The specification
  now shares each stage's run lines among every node size and allows compact roots of 512 runs. The
  RTL has compact roots of 512 runs, but it still has the fixed classes and the sizes above, and
  `make capacity` still counts the fixed classes and roots of 256 runs. The pool allocator is not
  built yet.
- Build B's host routes: while the trie holds any host route (of any VRF), every host-route add goes
  to the trie, so the table stops filling until those routes are deleted. A modify of a host route
  in a full table fails with `CAPACITY` instead of moving the route to the trie. The descriptors'
  generation field is unused, and host-route generations are kept for at most four VRFs at a time
  (a host-route change in a transaction fails with `BUSY` when three other VRFs have host-route
  changes staged). The top-level testbench runs build B with 4-bit generations and a 256-slot table
  only, so the full-size generation width is covered by the unit testbench alone.
- In build B a host-route change inside a transaction fails with `BUSY` once open transactions
  hold 15 host-route changes in all, so that staged rewrites leave two of the rewrite queue's 32
  places free. The limit counts changes rather than rewrites, so it also refuses changes that would
  have queued none. That it rules out a stall of the dispatcher's head rests on reading the design
  and on one directed test (`host_staged_limit`), with no formal proof.
- Synthesis misses: the change engine does not finish as one run and is synthesized by part (eight
  contexts and the rest). The write-slot scheduler's row is from before the scrubber write-back
  change, and the rows of the root stage, the root publisher and the write-slot scheduler are from
  before the compact roots of 512 runs, whose RTL has not been synthesized. The write-slot scheduler
  (189,192 cells), node allocator, root publisher (118,184), the change engine's rest (80,228) and
  the record agent (63,783) are over the 40,000-cell layout limit, and `make pnr` does not exist yet
  (see the layout plan above).
- `kl_lpm.sv` is about 1,100 lines, most of them port connections, past the house limit of about
  600 lines of logic per file. The root publisher, the change context and its level builder are
  split by concern into files within that limit (`kl_root_sequencer.sv`, `kl_root_waiters.sv`,
  `kl_change_control.sv`, `kl_change_publish.sv`, `kl_change_lists.sv`,
  `kl_change_level_sequence.sv`, `kl_change_level_rebuild.sv`), and their wiring tops
  `kl_root_publisher.sv` (505 lines other than blanks, comments, declarations and assertions, most
  of them port connections) and `kl_change_context.sv` (489) hold the instances.
- Ready and valid outputs of several units (`o_req_ready`, `o_rsp_valid`, the allocator's, the
  dispatcher's, the engine's and the publisher's handshakes, the write-slot lanes' valids) are gated
  by `i_rst_n` without a register, so that nothing transfers in a reset cycle, and a path runs from
  that input to them.
- There is no coverage target yet, and the formal target covers only the node allocator.
