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
`make lint`, `make elab`, `make synth-check-units`, `make pnr-check-units`, `make capacity`, `make formal`, `make test`
and `make mutants`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on builds A and B (`BUILDS="0 1"`, the values of `BUILD_B`), with the waivers in `syn/lint_waivers.vlt` |
| `make elab` | Yosys (read_slang) elaborates builds A and B at full size and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | Unit testbenches (`dv/tests/unit.list`) and top-level tests of builds A and B (`dv/tests/top.list`, `dv/tests/top_b.list`), ending with a line `N passed, N failed`; tests listed as known issues are run for at most 600 seconds (`KNOWN_TIMEOUT`) and reported but do not fail the target; tests marked long in the lists start first and have 2,700 seconds (`LONG_TIMEOUT`), and every other test has 1,800 seconds (`TEST_TIMEOUT`) |
| `make formal` | SymbiYosys bounded proof of the node allocator at a small size, for 16 cycles from reset (k-induction is open), and its cover run |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the repository (deliberate test bugs); a survivor proved equivalent is marked `equivalent` and has its `.eqy` file, or its `.sby` file and the script that runs it, in `dv/mutants/`, and the target runs that proof again and fails if it does not pass |
| `make bits` | Node memory per route on synthetic 64K-route IPv4 tables |
| `make capacity` | Node-memory lines, root lines and record numbers that 512K IPv4 and 128K IPv6 routes over 1,024 VRFs take in three IPv4 placements, with the pools' margins and reserves, against the full-size defaults of `kl_lpm` (about 20 seconds) |
| `make model` | The Murphi models of the publication protocol and of per-node ordering (outside CI, needs the Debian package `rumur`); `make model-variants` runs each with one rule removed |
| `make synth`, `make synth-unit-<unit>` | OpenROAD flow synthesis for asap7 at full size, one unit at a time, with a timing report at the slow corner (outside CI); `make synth-check-units` checks that the unit runs cover every instance of `kl_lpm`; `make synth-flat` is the whole-design run, `make synth-breakdown` counts gates per part of the 1K-line build |
| `make pnr`, `make pnr-<layout>` | OpenROAD flow layouts of the 1K-line build, unit by unit and past 40,000 cells by part, with the gate-level checks of the synthesized netlist (outside CI, see Layout); `make pnr-check-units` checks that the layouts cover every instance of `kl_lpm` and runs in CI |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and eqy, and the OpenROAD
flow scripts with the asap7 platform for synthesis and layout.

## Synthesis and layout

The full-size design is synthesized one unit at a time (`make synth`). A whole-design run at full
size (`make synth-flat`) does not finish on a shared 8-core machine: it was stopped after 45 minutes
in gate mapping. Each unit run uses the same `syn/config.mk` and `syn/constraint.sdc`, with the
sizes that `kl_lpm` gives the unit (flow variant `unit_<unit>`), and `kl_lpm` itself only connects
the units. A unit is timed at the slow corner after pre-placement buffering, with ideal clocks and
wires, on data paths only: the reset input reaches every register through a tree that is not
buffered before placement, so its paths are left to the layout run. Every unit gets the block's
clock and port budgets.

| Constraint | Value |
| --- | --- |
| Clock period | 2,777.8 ps (360 MHz) |
| Clock uncertainty | 100 ps for setup, 50 ps for hold |
| Input and output maximum delay | A quarter period (694.5 ps) |
| Input minimum delay | 30 ps |
| Output minimum delay | -30 ps, so outputs must hold until 30 ps after the edge |

Before the runs, `make synth-check-units` elaborates `kl_lpm` in both builds and fails unless every
instance in it is one of the unit runs, with the same value of every parameter; CI runs it too.
Build B adds the two host-route units and gives the CSR unit and the command dispatcher other
parameters, so those two have a second run each (`csr_b`, `cmd_dispatch_b`). A unit fails when its
synthesis or timing step ends in an error or runs longer than `SYN_TIMEOUT` seconds (7,200 unless
given), when its report lacks a section, a cell count or a slack figure, or when its worst data
setup slack is negative. `make synth` runs every unit and fails when any of them fails.

The figures below are from one run of every unit of `make synth` on the current RTL at the
constraints above, each unit by its `make synth-unit-<unit>` target on an 8-core machine that was
also running other jobs. Every unit passes. The node allocator's run was made after the last change
to its RTL, and the other 27 runs before it, on RTL and parameters that it did not change. `make
synth` was not run again as one command afterwards. The longest runs took 84 minutes (change engine)
and 62 minutes (record agent) of flow synthesis on a loaded machine, at most 3.3 GB (change engine),
and the write-slot scheduler took 51 minutes in all, 42 of them in the timing step.

The units pass tokens and addresses to each other without a register, so a path between two units is
timed in two halves against the port budgets. Its setup slack is at least the driving unit's worst
output slack plus the receiving unit's worst input slack, less the two maximum budgets (1,388.9 ps).
A unit's outputs are checked to hold for as long as a receiving unit assumes its inputs hold, so the
path's hold slack is at least the sum of the two halves' hold slacks, and both halves at 0 ps or
more give a path that holds. Each half takes the clock uncertainty that the real path takes once, so
both bounds are low by one uncertainty. Port loads and drivers are not modelled in these halves. The
unit runs report setup only, before placement and with ideal clocks, so hold between units at the
fast corner is not shown yet (see the known issues).

| Unit (`make synth-unit-<unit>`) | Standard cells | Macros | Worst data setup slack | Worst data path, cells after its start: logic (with buffers) |
| --- | --- | --- | --- | --- |
| Root stage (`root_stage`) | 199,434 | 1,352 | +427.6 ps | `u_root_run_ram.line_r[1134]` to `o_token[42]`, 22 (34) |
| Walk stage 1 (`walk1`) | 98,145 | 1,032 | +467.4 ps | `u_run_ram.line_r[529]` to `o_token[55]`, 22 (33) |
| Walk stage 2 (`walk2`) | 43,964 | 344 | +406.9 ps | `u_run_ram.line_r[497]` to `o_token[22]`, 23 (36) |
| Walk stage 3 (`walk3`) | 43,344 | 336 | +457.9 ps | `u_run_ram.line_r[384]` to `o_token[49]`, 22 (35) |
| Walk stage 4 (`walk4`) | 42,438 | 312 | +442.2 ps | `u_run_ram.line_r[502]` to `o_token[64]`, 21 (34) |
| Walk stage 5 (`walk5`) | 35,227 | 248 | +456.2 ps | `u_run_ram.line_r[525]` to `o_token[53]`, 23 (30) |
| Walk stage 6 (`walk6`) | 35,338 | 248 | +403.7 ps | `u_run_ram.line_r[521]` to `o_token[47]`, 22 (33) |
| Walk stage 7 (`walk7`) | 31,248 | 192 | +419.0 ps | `u_run_ram.line_r[529]` to `o_token[43]`, 20 (34) |
| Walk stage 8 (`walk8`) | 30,927 | 192 | +403.0 ps | `u_run_ram.line_r[497]` to `o_token[40]`, 22 (37) |
| Result stage (`result_stage`) | 35,132 | 288 | +565.2 ps | `u_ecmp_boundary_ram.line_r[349]` to `o_ecc[33]`, 22 (29) |
| Front end (`front_end`) | 11,405 | 0 | +1,032.2 ps | `i_cb_free` to `o_admit`, 6 (8) |
| Completion buffer (`completion_buffer`) | 15,682 | 0 | +1,411.3 ps | `i_write_index[2]` to `entry_r[76][7]`, 7 (16) |
| Epoch tracker (`epoch_tracker`) | 319 | 0 | +1,449.1 ps | `count_r[2][3]` to `o_live[0]`, 8 (12) |
| CSR unit (`csr`) | 44,598 | 16 | +1,161.2 ps | `i_unit_leaks[0]` to `counter_r[7][31]`, 16 (21) |
| Sum of the lookup side | 667,201 | 4,560 | | |
| Command dispatcher with its waiting and aside sets (`cmd_dispatch`) | 79,360 | 0 | +624.6 ps | `i_context_busy[2]` to `o_cmd_ready`, 12 (20) |
| Result writer (`result_writer`) | 14,663 | 0 | +1,481.4 ps | `state_r[1]` to `o_slot_req[1610]`, 1 (12) |
| Write-slot port multiplexer (`slot_port_mux`) | 7,820 | 0 | +1,004.5 ps | `i_valid[1]` to `o_req[1000]`, 2 (8) |
| Allocator multiplexer (`alloc_mux`) | 1,137 | 0 | +1,078.5 ps | `i_reserve_valid[0]` to `o_reserve_count[260]`, 3 (7) |
| Write-slot scheduler (`slot_scheduler`) | 204,993 | 152 | +630.6 ps | `i_req[5131]` to `o_req_ready[2]`, 10 (18) |
| Scrubber (`scrubber`) | 8,653 | 0 | +1,092.0 ps | `i_rsp[1680]` to `line_r[187]`, 12 (26) |
| Record agent (`record_agent`) | 63,922 | 21 | +249.8 ps | `u_writer.order_head_r[1]` to a `u_slots.u_state_ram` macro, 31 (57) |
| Root publisher with the root builder (`root_publisher`) | 130,997 | 162 | +863.5 ps | `i_chain[29]` to `o_chain_ready`, 10 (11) |
| Node allocator, run-line pools and free lists (`node_alloc`) | 224,154 | 593 | +98.8 ps | `g_stage[5].u_pool.u_search.u_masks.line_r[13]` to a `g_stage[5].u_pool.u_search.u_level1` macro, 39 (57) |
| Change engine as one run (`change_engine`) | 408,826 | 76 | +312.0 ps | `i_unit_valid[6]` to `o_alloc[36]`, 13 (28) |
| Host-route generations, build B (`host_generation`) | 3,402 | 0 | +435.0 ps | `i_flip_vrf[1]` to `o_publish_generation[17]`, 15 (21) |
| Host-route table, build B (`host_table`) | 62,059 | 102 | +874.1 ps | `i_slot[3]` to a `g_way[0].u_way_ram` macro, 15 (27) |
| CSR unit, build B (`csr_b`) | 45,636 | 16 | +1,067.3 ps | `i_unit_leaks[0]` to `counter_r[7][28]`, 16 (24) |
| Command dispatcher, build B (`cmd_dispatch_b`) | 84,818 | 0 | +596.5 ps | `i_context_busy[1]` to `o_cmd_ready`, 15 (21) |

The lookup-side bounds for the paths between units, from the same runs: root stage to walk stage 1
+91.6 ps, walk stages 1 to 2 +160.7 ps, 2 to 3 +73.4 ps, 3 to 4 +96.4 ps, 4 to 5 +54.0 ps, 5 to 6
+116.9 ps, 6 to 7 +62.4 ps, 7 to 8 +13.8 ps (walk stage 7's output slack +419.0 ps, walk stage 8's
input slack +983.7 ps) and walk stage 8 to the result stage +95.8 ps. Each bound takes a unit's
worst input slack over all its inputs, which in the memory stages is a path to a RAM macro, not the
token input. The worst path of every memory stage runs from the raw codeword register after the bank
multiplexer (`line_r`) through SECDED correction and the compare-and-select logic to the token
output, which feeds the next stage's RAM address. Paths between the update-side units are not
bounded here.

The flow's memory check refuses a memory of more than 4,096 bits, so the write-slot scheduler's
lanes keep their queue entries in packed arrays, which the flow maps to registers, and the root
builder's three-line output queue is a packed shift register. The record agent keeps the per-beat
valid and dirty bits of its slots in its beat-state RAM (five `fakeram_512x8` macros beside the
cache RAM's sixteen `fakeram7_2048x39`) behind a cache of 16 lines; its worst data path runs from
the head of the write-back order queue (`u_writer.order_head_r[1]`) to the write data of a
beat-state RAM macro (`wd_in[6]`).

The node allocator holds one run-line pool per walk stage and one for the root run lines, a free
list of fence lines per walk stage, and free lists of the root fence lines and the record numbers.
Its worst data path runs in a pool's search pipeline, from the registered mask word through SECDED
correction, the choice of line and its new mask to the encoded write data of the level-1 bitmap
RAM. Each pool forms the spare lines of its reservation check from registers in the cycle of the
check, and an edge's allocations, returns and grant reach them only through a register of short sums
(see Reservations in the pool allocator in `doc/microarchitecture.rst`). The worst input path runs
from the free class input to the record numbers' available count, with +100.3 ps, and the worst
output path has +1,361.2 ps. Flow synthesis took 31 minutes.

`make synth` runs the change engine whole: eight contexts, the copy path for ancestor copies and the
cluster builder, 408,826 cells with 16 `fakeram7_256x32` macros (the contexts' unit lists) and the
cluster builder's 60 `fakeram7_64x28`. Its worst data path runs from the allocator's unit-valid
input (`i_unit_valid[6]`) to the allocation request output (`o_alloc[36]`), with +312.0 ps. Its
parts keep targets of their own, which `make synth` does not run. `make synth-unit-change_context`
synthesizes one context (`kl_change_context` with the sizes that `kl_change_engine` gives its
contexts and index 0; the eight contexts differ only in the index constants of their edit and error
words) to 40,791 cells with two `fakeram7_256x32` macros (its created and unlinked unit lists); its
worst data path runs from a unit-valid input (`i_unit_valid[38]`) to an allocation request output
(`o_alloc[12]`), with +529.9 ps. `make synth-unit-change_engine_rest` synthesizes `kl_change_engine`
with its eight contexts kept as black boxes, which OpenROAD reads as macros whose inputs must arrive
a quarter period before the clock and whose outputs are valid a quarter period after it, the budgets
of the context's own run, so a path between a context and the rest of the engine is timed in two
halves like a path between two units. It maps to 105,103 cells with the cluster builder's 60
`fakeram7_64x28`, and its worst data path starts at context 0's copy-path request (`o_copy_request`)
with the full output budget and ends at the same context's line-valid input (`i_line_valid`), with
+138.8 ps. Eight contexts and that run give 431,431 cells, against 408,826 as one run.

### Where the cells are

`make synth-breakdown` counts 1,964,452 Yosys generic gates in the 1K-line build (every root and
walk-stage memory at 1K lines, the update side included) before mapping, macros excluded. It keeps
the hierarchy and runs only a fast optimization, so its counts are well above the cells that the
flow maps: the eight change contexts count 910,792 generic gates here, and the flow maps one
context at full size to 40,791 cells. On the lookup side (root, walk and result stages, CSR unit,
front end, completion buffer and epoch tracker, 408,656 gates) the RAM wrappers with their SECDED
codecs hold 297,662 gates (73%). In the whole build the 425 decoders and 850 encoders count
341,224 gates, and the RAM wrappers with their codecs 423,932.

| Part of the 1K-line build | Generic gates |
| --- | --- |
| Change engine: eight contexts 910,792 (their controls 587,632), the rest 69,368 | 980,160 |
| Eight walk stages, 27,914 to 27,933 each (RAM wrappers and codecs 19,909 each) | 223,374 |
| Node allocator | 181,912 |
| Write-slot scheduler | 188,721 |
| Root stage: four direct roots 63,344, root fence and run RAMs 21,751 each | 129,715 |
| Root publisher | 103,029 |
| Record agent | 55,146 |
| Result stage | 34,787 |
| Command dispatcher | 27,037 |
| CSR unit | 18,702 |
| Result writer, scrubber, node and allocator multiplexers, completion buffer, front end, epoch tracker and `kl_lpm` | 21,869 |

The codecs scale with word width, not depth. A 320-bit root run word takes 1,079 gates to encode
and 1,952 more to correct, and the four words of every fence and run line are corrected in
parallel. The direct roots keep
65,536 entries at every size. The wrapper builds each from 256 banks of `fakeram_256x64`, the
smallest footprint, so its read data passes a 256-to-1 multiplexer of 55 bits (about 14,000 gates
per root). Building them from `fakeram7_2048x39` (32 banks of two columns) would cut that to about
1,700 gates and 768 macros fewer in total, for 20% more macro area (9% with halos). That change is
not made, because it trades silicon area for layout effort.

### Where the write-slot scheduler's cells are

`make synth-breakdown-slot_scheduler` counts 188,721 Yosys generic gates in the scheduler at the
full size. Most of them move data rather than decide anything: each lane selects the accepted
port's payload and merges the read data of its members, and the scheduler routes every lane's
response to five ports of full request width.

| Part of the write-slot scheduler | Generic gates |
| --- | --- |
| Lane logic (port select, read merge, stage, slot and response registers), wide lane 45,530, each fence lane 19,038, run lanes 13,989 and 12,146 | 109,741 |
| SECDED codecs of the five payload RAMs (40 decoders, 80 encoders) | 41,736 |
| Scheduler logic (admission and the response routing to the ports) | 32,099 |
| Payload RAM wrappers without their codecs | 3,935 |
| Flip ordering | 1,210 |

### Layout

`make pnr` lays out the 1K-line build: every root and walk-stage memory at 1K lines, as the
requirements set, and every other memory at its full size. The layouts are listed in
`syn/layouts.mk`. All of them use `syn/config.mk` and `syn/constraint.sdc`, with the clock, port
budgets and corners of the synthesis runs. A layout is a unit of `kl_lpm` or, where a unit is past
40,000 cells, a part of a unit at the parameters it has there. The rest of such a unit is a layout
of its own in which each part is a black box. Its views are written from the part's ports
(`scripts/syn_black_box.py`): an input must be stable from a quarter period before the clock edge
until 30 ps after it, and an output changes between 30 ps and a quarter period after the edge. These
are the budgets that the part's own layout is timed against, so a path into or out of a part is
timed in two halves, like a path between two units. The parts and their black boxes are:

| Unit | Parts laid out alone (black boxes in the unit's own layout) |
| --- | --- |
| Root stage (`root_stage`) | the four direct-root RAM wrappers (`root_direct_ram`, one layout), the root fence and run RAM wrappers (`root_line_ram`, one layout) |
| CSR unit (`csr`, `csr_b`) | command FIFO (`command_fifo`), completion FIFO (`completion_fifo`) |
| Command dispatcher (`cmd_dispatch`, `cmd_dispatch_b`) | command check (`cmd_check`, `cmd_check_b`), waiting set (`cmd_waiting`), node locks (`cmd_locks`), aside set (`cmd_aside`) |
| Change engine (`change_engine`) | the eight change contexts (`change_context0` to `change_context7`), the cluster builder (`cluster_builder`) |
| Root publisher (`root_publisher`) | root builder (`root_builder`, itself without its two list RAM wrappers, `root_list_ram`), root copy unit (`root_copy`) |
| Record agent (`record_agent`) | record cache RAM wrapper (`record_cache_ram`), slots (`record_slots`) |
| Write-slot scheduler (`slot_scheduler`) | the two fence lanes, two run lanes and the wide lane (`fence_lane0`, `fence_lane1`, `run_lane0`, `run_lane1`, `wide_lane`) |
| Node allocator (`node_alloc`) | the run-line pools (`stage_pool` for stages 1, 2, 4, 5 and 6, `stage3_pool`, `stage7_pool` for stages 7 and 8, `root_pool`), the fence free lists (`fence_list`, `fence_list7`), the root fence list (`root_fence_list`) and the record numbers (`record_list`) |
| Host-route table, build B (`host_table`) | the four way RAM wrappers (`host_way_ram`, one layout) |

The other units are laid out whole: the front end, completion buffer, epoch tracker, the eight walk
stages, the result stage, the result writer, the write-slot port multiplexer, the allocator
multiplexer, the scrubber and the host-route generations. Identical instances share one layout. `make pnr-check-units`, which CI runs, elaborates `kl_lpm` in both
builds at the 1K-line sizes and fails unless every instance is a layout with the same parameters,
and every black box of a layout is an instance of the unit that matches its part layout, down to
layouts without black boxes. The 65 layouts cover every instance of both builds.

A layout (`make pnr-<layout>`) takes these steps:

1. Flow synthesis. The layout fails if it has more than 40,000 standard cells, macros and black
   boxes not counted.
2. A square core that holds the cells and macros at 40% utilization, or is larger where the port
   pins, at least four routing tracks apart, need the perimeter, with a margin of 2 um
   (`scripts/pnr_floorplan.py`).
3. The macros stand in columns from the left edge of the core, grouped by RAM and bank, in pairs
   of columns with their halos abutting and a 10 um channel of rows after every pair
   (`syn/pnr_macros.tcl`). The rows are cut around every macro and its halo, which are also
   placement blockages (`syn/pnr_macro_blockages.tcl`). The power grid has M5 straps at a
   pitch of 2.16 um, so every RAM macro has a strap of each net across its M4 power pins
   (`syn/pnr_pdn.tcl`).
4. Placement, clock tree, global and detailed routing by the stock flow to its final report. Hold
   is repaired to a margin of 20 ps, and hold buffers may exceed the resizer's default of 20% of
   the design, up to the resizer's largest share of 100% (`syn/pnr_hooks.tcl`). A bit that a unit
   passes from an input straight to an output must take 70 ps at the fast corner to meet the
   minimum port budgets, the hold uncertainty and the margin, and a register behind an input about
   85 ps. Hold repair may therefore use the platform's hold buffers (`HB1xp67` to `HB4xp67`), which
   its dont-use list otherwise keeps out with the other xp67 cells. Legalization may move a cell
   up to 100 um, because the resizer puts some buffers on RAM pins inside the macro columns.
5. The checks of `syn/pnr_check.tcl` and `scripts/pnr_report_check.py` on the final database after
   extraction with the platform's extraction rules: every signal net with two or more pins is
   routed, the router's DRC report lists no violation, and the worst setup and hold slack at the
   slow (WC) and fast (BC) corners are 0 ps or more.

`make pnr` runs `make pnr-check-units`, every layout (`PNR_JOBS` at a time, 2 unless given, each
with `PNR_CORES` threads, 4 unless given), and then the gate-level checks (`make pnr-gate`). Every
layout runs even when another fails, and the target fails when any layout or check fails. A flow
step that runs longer than `PNR_TIMEOUT` seconds (14,400 unless given) fails its layout.

#### Results

`make pnr` does not pass yet, and it has not been run as one command. The layouts below were run
one at a time by their `make pnr-<layout>` targets on an 8-core machine that was running other
layouts and CI at the same time. The flow settings changed while they ran, as each failure below
was mended, and the layouts that had passed were not run again on the final settings. Each row
names the settings that it ran with.

| Layout | Cells after synthesis (macros) | Result | Run with |
| --- | --- | --- | --- |
| Front end (`front_end`) | 11,385 (0) | Passed: 14,816 cells on a 64 um core, every net routed, no DRC violation, setup +674.8 ps (WC) and +999.6 ps (BC), hold +51.0 ps (WC) and +0.3 ps (BC), 75 minutes of flow | no hold margin, hold buffers of BUFx2 up to 100% of the design (the check step was run by hand after the make run that started it was stopped) |
| Completion buffer (`completion_buffer`) | 15,682 (0) | Passed: 15,272 cells on a 74 um core, every net routed, no DRC violation, setup +870.0 ps (WC) and +1,143.0 ps (BC), hold +54.1 ps (WC) and +1.5 ps (BC), 77 minutes | as the front end |
| Allocator multiplexer (`alloc_mux`) | 1,137 (0) | Passed: 5,095 cells, most of the 3,958 added ones hold buffers, every net routed, no DRC violation, setup +633.2 ps (WC) and +939.2 ps (BC), hold +66.7 ps (WC) and +8.5 ps (BC), 20 minutes | hold margin 20 ps, BUFx2 hold buffers |
| Epoch tracker (`epoch_tracker`) | 319 (0) | Passed: 370 cells, every net routed, no DRC violation, setup +1,350.0 ps (WC) and +1,687.9 ps (BC), hold +71.9 ps (WC) and +19.2 ps (BC), 4 minutes | hold margin 20 ps, BUFx2 hold buffers |
| Host-route generations, build B (`host_generation`) | 3,402 (0) | Passed: 5,606 cells on an 80 um core (pins), every net routed, no DRC violation, setup +42.0 ps (WC) and +726.8 ps (BC), hold +80.2 ps (WC) and +13.5 ps (BC), 48 minutes | the final settings |

Layouts that failed, with the mend that followed, not run again to the end since:

- Allocator multiplexer, first run: hold -8.8 ps at BC after extraction, where the repair on
  global-route parasitics had seen none negative. Mended by the hold margin of 20 ps; the row above
  is the run after it.
- Root line RAM (`root_line_ram`, 21,737 cells, 48 macros): detailed placement found no row for a
  clock load cell in a sliver between two macro halos, and on the next run for a buffer placed
  inside the macro columns. Mended by abutting halos, placement blockages, the channels of rows
  and the reach of 100 um.
- Walk stage 1 (28,608 cells, 168 macros): the flow's macro placer had not placed the macros after
  55 minutes (replaced by the column placement), then detailed placement failed on a long-wire
  buffer inside the macro columns (mended as above).
- Result stage (35,132 cells, 288 macros): the power grid left some `fakeram_512x8` macros without
  a strap (mended by the M5 pitch), and a later run's global placement was stopped by the
  out-of-memory killer at 8.4 GB with other layouts running.
- Allocator multiplexer, the write-slot port multiplexer (5,144 port pins) and the result writer
  (3,608): the port pins did not fit on a die sized for the cells, and then the port multiplexer's
  detailed routing had thousands of violations and 17 GB after 18 minutes at two tracks between
  pins. Mended by sizing the die for the pins and spacing them four tracks apart.
- CSR unit as one layout: 44,598 cells after synthesis, over the limit. Mended by laying out its
  two FIFOs apart; its rest has 16,419 cells and 18 macros. That rest, the result writer (14,663
  cells), the scrubber (8,727) and the host-route generations (3,402) then stopped at the
  resizer's limit of hold buffers after 21,250, 24,703, 17,711 and 4,671 BUFx2 buffers. Mended by
  releasing the platform's hold buffers to hold repair, after which the host-route generations
  took 236 hold buffers in the clock tree step and passed (above).

Stopped before the end on the final settings, to leave the machine to CI:

- Walk stage 1: after two hours, about 80 minutes of them in the timing repair of its clock tree
  step, with a worst setup slack of -833 ps (WC, placement parasitics).
- Root stage without its RAM wrappers (21,921 cells, 10 macros of which 6 are black boxes): in its
  clock tree step, after a global placement of about an hour.
- Direct-root RAM wrapper (`root_direct_ram`, 28,203 cells, 256 macros) and the CSR unit without its
  FIFOs (16,419 cells, 18 macros): in global routing. The CSR unit's clock tree step took 12,453
  hold buffers.

Not laid out at all in this session: walk stages 2 to 8, the command and completion FIFOs, the CSR
unit of build B, and every layout of the command dispatcher, change engine, root publisher, record
agent, write-slot scheduler, node allocator and host-route table with their parts.

The gate-level checks (`mk/gate.mk`) have not run on the whole block. `make pnr-gate-reset`
synthesizes the 1K-line build with the hierarchy kept (`SYNTH_HIERARCHICAL=1`; 1 hour 47 minutes,
5.7 GB, about 1.69 million cells), and simulates it from X in Icarus with the platform's cell models
and the macro models (`dv/gate/kl_gate_reset_tb.sv`): one rising edge with `i_rst_n` low, as the
interface specification asks, then every output of `kl_lpm` must be known for 64 cycles, and the
outputs held low in reset must be low. Compiling that netlist in Icarus takes about 17 GB by
measurements on unit netlists, which this machine did not have free. `make pnr-gate-test` runs
`cmd_fifo_init` seed 1 on a netlist at the top-level testbench's sizes in Verilator, behind a
stand-in `kl_lpm` (`dv/gate/kl_lpm.sv`) and a backdoor interface that fails the test on any access
(`dv/gate/kl_tb_backdoor_if.sv`). Of the top-level tests that are not long, `cmd_fifo_init` is the
one found to run without the backdoor. Verilator accepts the cell models, but building the whole
netlist would take about 48 GB. The test passed, with the same 66,261 cycles as on the RTL, on a
build in which only the CSR unit, the completion buffer and the epoch tracker were netlists, which
no target runs.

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
  per-/16 locks, a waiting set of 16 entries, per-VRF fences for begin and commit, and barriers,
  eight change contexts (`kl_change_engine`) that walk the shadow records through the record agent,
  rebuild clusters, copy ancestors with one pointer replaced and write new lines through the write
  slots, the root publisher (`kl_root_publisher`) with compact roots, overlays of direct-root VRFs
  drained into the direct roots in the background, default routes, VRF configuration, transactions
  and one bank flip per version (up to four queued edits of one table folded into one rebuild and
  flip, the next VRF's job started while up to two flips wait in the write-slot scheduler, and
  fences of different VRFs at the publisher together, so that commits of different VRFs flip in
  consecutive write slots), and
  the result writer (`kl_result_writer`) for next-hop and ECMP writes. The top-level tests add,
  modify and delete IPv4 routes of every length under full-rate lookups and check every response
  against the versioned reference model.
- Run-line pools: the run lines of every walk stage, and the root run lines, are one pool shared by
  quarter, half, line and leaf-backed line nodes, with a free mask per line, two levels of summary
  bitmaps, best-fit carving through a five-edge search and a deferred FIFO released by epoch
  (`kl_pool`, unit tests `pool` and `node_alloc`). A node that grows while its size's pieces are
  used up takes a piece of any whole free line of its stage.
- Deletes that find too few node units are set aside. A delete walks before it reserves, so a
  missing prefix answers `NOT_FOUND` with every pool full, asks its old nodes' classes after the
  walk, and parks a level that its budget does not cover until it has reserved the rest. When that
  exact ask, or its root edit, is refused, the delete frees what it built and gives up its context,
  and the dispatcher keeps it and its lock in an aside set of 16 (`kl_cmd_aside`) while later
  commands run. It is issued again after a completion or a grace period. It completes with
  `CAPACITY` only when nothing running or pending can give units back, or after 2 x 2^20 to
  3 x 2^20 cycles, as the interface's ordering rules state. Adds and modifies are refused with
  `CAPACITY` at issue when they would leave less than a reserve of one delete's worst budget per
  memory, and the root publisher checks the root reserve for every job that holds an add or a
  modify (`delete_after_fill`, `delete_grows_node_when_full`, `delete_absent_when_full_ipv6`,
  `delete_split_when_full`, `txn_delete_when_full`, `txn_delete_many_when_full`,
  `delete_grow_then_give_when_full`, `txn_delete_leaf_when_full`, `root_delete_when_full`, the
  change engine's unit tests `full` and `delete_park`, the dispatcher's unit tests
  `cmd_dispatch_1` and `_2`, and the publisher's `root_publisher_retry`).
- Every cluster of an 8-bit stride fits: a fence node takes one entry per run, and the leaf of a
  child with a covering match of its own sits in the stage's leaf memory.
- The shadow record agent with its AXI4 master and 32-record write-back cache, the write-slot
  scheduler, and the node allocator with its 45 classes, whose conservation, single allocation and
  reuse after the grace period are proved at a small size for 16 cycles from reset (`make formal`).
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
| Cycles per change over a 2,000-change IPv4 burst, host memory at 50 to 400 cycles | at most 1,440 | 975 | `make test` (`top_cmd_burst_1`) |
| Lookup slots lost during that burst beyond the reserved one | none | 0 | `make test` (`top_cmd_burst_1`) |
| Cycles per change over a 2,000-change IPv6 burst, host memory at 50 to 400 cycles | at most 1,440 | not measured: the test has not run to its end (see known issues) | `make test` (`top_ipv6_cmd_burst_1`) |
| Cycles per change over 2,000 IPv4 changes beside a loaded table, over the IPv6 length mix, over both families, and under one /16 | at most 1,440 (none under one /16) | 1,237 beside a loaded table, 1,526 over both families (fails the target, run alone without the test runner's limit), 1,518 under one /16; the IPv6 mix not measured (see known issues) | `make test` (`top_cmd_burst_loaded_1`, `top_ipv6_cmd_burst_mix_1`, `top_cmd_burst_mixed_1`, `top_cmd_burst_one16_1`) |
| Changes in flight at once, sixteen changes of sibling clusters under one /16 | none stated | 1.22 (at most one change context busy); 2.30 under sixteen /16s; 0.65 for sixteen IPv6 /48s under one /32 | `make test` (`top_node_siblings_1`) |
| Node memory per route, 64K-route IPv4 tables with the reference paper's shape | at most 128 bits | 67.1 (worst of three tables, leaf lines included), 80.2 with random placement; direct root 48.0 beside it; no misses | `make bits` |
| Full-size memories holding 512K IPv4 and 128K IPv6 routes over 1,024 VRFs, with margins and reserves | every memory holds them | The capacity shape (clustered) fits: stage 4 pool 78.5%, stage 5 pool 74.6%, stage 3 leaf-backed lines 61.3%, stage 1 pool 60.3%, record numbers 37.3%, largest compact root 423 of 512 runs. Compact VRFs placed at random inside one /8 each fit (stage 1 pool 91.7%). Placed at random over the unicast space every memory fits (stage 1 pool 97.6%, record numbers 82.9%), but 72 compact roots do not (514 to 2,315 runs, see known issues) | `make capacity` |
| Scrubber pass without changes | none stated | 4,308,989 cycles (11.97 ms at 360 MHz) at the full size; 4,206,657 cycles (11.69 ms) at the testbench's sizes under lookups | `make test` (`scrubber_1`, `top_scrub_correct_1`) |
| Scrubber pass with one change every 1,440 cycles (250,000 per second) | none stated | 4,206,607 cycles (11.69 ms) at the testbench's sizes, against 4,206,592 with no changes | `make test` (`top_scrub_pass_churn_1`) |
| Worst data setup slack at the slow corner, full size, each lookup-side unit | 0 ps or more at 2,777.8 ps | +403.0 ps (walk stage 8), worst of the 14 units; root stage +427.6 ps | `make synth` (`make synth-unit-<unit>`) |
| Worst setup slack of a path between two units, full size, bound from the two halves | 0 ps or more at 2,777.8 ps | At least +13.8 ps (walk stage 7 to walk stage 8) on the lookup side, a bound that is low by one setup uncertainty; paths between update-side units not bounded | `make synth` (`make synth-unit-<unit>`) |
| Hold slack of a path between two units at the fast corner | 0 ps or more | Shown by halves for the five layouts that passed (worst +0.3 ps, front end, at BC after extraction); the other units are not laid out to the end yet (see known issues) | `make pnr-<layout>` |
| Standard cells and macros at full size, sum of the lookup-side units | none (a layout holds at most 40,000 cells) | 667,201 cells and 4,560 macros; root stage 199,434 cells, walk stage 1 98,145 | `make synth` (`make synth-unit-<unit>`) |
| Worst data setup slack at the slow corner, full size, each update-side unit | 0 ps or more at 2,777.8 ps | +98.8 ps (node allocator), worst of the update-side and build-B units; record agent +249.8 ps, change engine +312.0 ps | `make synth` (`make synth-unit-<unit>`) |
| Generic gates of the 1K-line build in RAM wrappers and codecs | none | 297,662 of the lookup side's 408,656 (73%); 423,932 of the whole build's 1,964,452 | `make synth-breakdown` |
| Mutants | 30 rows, at most two waived | 69 rows: 59 killed, 3 proved equivalent (M36 by eqy, M54 and M55 by sby), 2 waived, 3 whose line is gone (M16, M41, M64), 2 do not build (M23, M69) | `make mutants` |

## Known issues

- The specification's reservation rule is only partly in the RTL. The node allocator section of
  `doc/microarchitecture.rst` states one run-line pool per stage with offered units carved against
  held budgets, a reservation made before a change's first lock that is only granted or answered
  wait, `CAPACITY` decided at issue on a change's worst net growth against a reserve of eight
  worst-case reservations per memory (and per stage's leaf-backed lines apart), the owner rule and
  the root share. The node-lock model runs these rules (`make model`: `nodes_reservations` 730,098
  states in 50 s, `nodes_stage_full` 264,274 in 17 s, `nodes_failures` 741,476 in 46 s, each run
  alone by its `make build/model/<run>` target, not as one `make model`) and `make model-variants`
  fails as expected for each old rule (first lock then reserve, a place held while waiting, no
  owner, no reserve, the root outside the reservation). The RTL builds the pools, and the rule of
  the microarchitecture's subsection Reservations in the pool allocator: adds and modifies reserve
  a quarter, a half, 16 lines, 16 leaf-backed lines and a fence line per level at issue, checked
  against a reserve of one delete's worst budget per memory that decides capacity only, budgets
  rather than growth are compared, deletes reserve their old nodes' classes after their walk, there
  is no owner rule, and the root publisher reserves its own root units with a check for jobs that
  hold an add or a modify instead of a root share. The model found three open faults in the rule
  as stated (design review rows 56 to 58), which the built rule does not meet either: units that a
  change in flight has taken are missing from the supply, a waiting reservation that is not the
  owner can be overtaken without bound, and at the testbench's sizes a leaf-backed reserve of eight
  worst reservations refuses every add. The first of these starts earlier in the pools: their
  covers terms count whole free lines, so a piece that a pool carves into an offered buffer for a
  granted budget leaves the supply when it is carved, and a checked request's answer can change by
  one line from one cycle to the next with no event on the allocator's ports. This follows from the
  rule as written and was not measured. The message and pipeline models were not run again.

- Route changes are still locked per /16 in the RTL, because the change contexts do not yet ask for
  ancestor locks. `kl_cmd_dispatch` has the waiting set of 16 entries and the per-VRF fences for
  begin and commit of the specification, so a change whose lock is held waits aside while later
  commands issue. Its lock table keys a change by its VRF, family and address bits 127:112 (the VRF
  alone at the root level) instead of the node name of its first lock, and the `i_lock_*` ports,
  ancestor locks taken deepest-first and an edit answered when accepted and when published are not
  built (see the dispatch section of the microarchitecture). Changes of sibling clusters under one
  /16 therefore still run one at a time. The review of the per-node design (rows 46 to 50 of the design review) found
  three High faults: a reservation
  that waits while its change holds its first lock can deadlock against the holder of a lower lock,
  a change that fails without an edit can complete before an earlier change of its node, and a
  failed add frees a /8 sub-record that is still linked. The fixes of the first two are in the
  specification and in the node-lock model (`nodes_failures` in `make model`, and one variant each
  in `make model-variants`), but not in the RTL, which needs them only once ancestor locks are
  built. The third is fixed in the per-/16 RTL and the specification (row 48). The High rows of the
  review of the pool and 512-run roots (31, 32, 33 and 35: record numbers cut to 17 bits, two
  waiting reservations owning each other's pools, the drain reading past 256 runs, and the chain
  check ignoring an IPv6 change's unlinked units) are fixed in the specification, and of them only
  row 33 is built, because the pool allocator is not in the RTL and the root edit does not carry the
  unlinked count. Rows 34, 36 to 45, 49 and 50 are open.
  Node-name locks with ancestor locks taken deepest-first were built together with the fix of row
  46 in the free lists (a reservation waits only when deferred units cover it beside the units that
  granted reservations hold). With both, `node_siblings` ran 2.56 changes at once under one /16,
  but 17 update tests in the part of `make test` that was run (among them `cmd_burst`,
  `cmd_route_churn`, `cmd_dense`, `ecc_random` and three IPv6 change tests) ended on `CAPACITY`
  completions at the testbench's sizes, so neither is in the RTL. That the free-list rule causes those completions is likely,
  because the fixed classes at the testbench's sizes are smaller than eight contexts'
  reservations, but it was not probed.
- IPv6 route changes at the top level fail. A change above /16 reserves 16 leaf-backed lines of
  every stage it walks per level, so a deep IPv6 change needs 32 of a stage's 128 in the testbench.
  A waiting reservation is served before any new one, and a wait closes the epoch (see the epochs
  section of the microarchitecture). With the waiting set, the per-VRF fences, the record agent's
  beat-state RAM and the error paths merged (`make test`, seed 1 unless named), `ipv6_cmd_full_rate`
  and `ipv6_cmd_backpressure` failed at edge 2,674,322 on an add of a /128 that completed with
  `CAPACITY` where the model expects `OK`. With deletes set aside `ipv6_cmd_backpressure` passes
  (2,706,569 edges, 594 s in `make test`) and is off the known list, and so is `ipv6_cmd_full_rate`,
  which passes in 391 s. `ipv6_cmd_flip_every_slot` stops on the command watchdog
  (no completion for 30,000 cycles with 73 commands outstanding, the oldest an add of a /107 queued
  at edge 67,003). Whether those `CAPACITY` completions come from the quarter classes of the next
  entry has not been probed. Runs with the probing plusargs of the verification document show slow
  progress, not a stall. Before ancestor copies took a path of their own and fences of several
  VRFs went to the publisher together, `ipv6_cmd_churn` seeds 1 and 2 reached the testbench's cycle
  watchdog at 4,000,000 cycles. With both they pass (598 s and 580 s in the last `make test`) and
  are off the known list. Seed 1 of
  `ipv6_cmd_churn` (`+CMD_TRACE`) on the earlier design completed 1,477 of its 1,718
  commands by the watchdog, about 95 in every 250,000 cycles from start to end, the last at edge
  3,998,365. With `+STATUS_EVERY=250000` it had 89 commands outstanding at every sample from edge
  1,069,867 on, the command FIFO full and the completion FIFO empty, and no deferred units. At the
  last sample 393 of the 448 stage-4 quarters were in use, the fullest class. Its oldest command had
  waited up to 615,822 cycles (an add of a /128 at edge 3,580,368). `ipv6_cmd_flip_every_slot` with
  `+CMD_PROGRESS_LIMIT=400000` completed every command within that limit, but with gaps of at least
  38,961 cycles between completions and single commands outstanding for more than 1,284,000 cycles
  (an add of a /56 queued at edge 67,966). It then failed, before deletes reserved after their walk, at edge 3,871,417 on a delete of a /128
  that completed with `CAPACITY` while 441 of the 448 stage-4 quarters were in use (`+STATUS_EVERY`)
  and about 692 of its 1,056 commands had completed. `ipv6_cmd_levels` stopped at edge 1,070,529 on
  the scoreboard's limit and not on a wrong response. A random lookup of VRF 500 at
  2001:db8:85a3:42:1000:8a2e:370:d71, admitted at edge 1,070,437 and answered at 1,070,529 with the
  /4 route (next hop 604), had the adds of /5 to /42 on its path queued back to back and none
  complete. Those 38 changes over five lock keys give 28,431 versions, and the response is that of
  the version without any of them. With `+SEARCH_LIMIT=40000` the test stopped 59 edges later on
  47,385 versions, of which one gave the response. The scoreboard now searches such a window key by
  key. A run of seed 1 with that search and `+FACTOR_CHECK` went past both of those lookups and had
  not ended after 42 minutes of processor time, and in `make test` (without `+FACTOR_CHECK`)
  seed 1 reaches the test runner's 30-minute limit, so its outcome is not known and the test stays
  known. Earlier probes, before the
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
  drain publishes its overlay holds back the rebuilds of every VRF until it is done.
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
  top-level test fills a root class. The exact reservation is refused only in the unit tests
  `root_publisher_retry_1` and `_2`, so a delete's `RETRY` from the publisher is not reached at the
  top level.
- The top-level scoreboard decides ECC punts from a walk that reads each memory at the sampling
  edge of the pipeline table in the microarchitecture, so it rests on those offsets and on which
  words a lookup uses. The interface specification lists, per memory, the words whose errors a
  lookup counts, and has lookup-side counters (`ECC_LOOKUP_CORRECTED`, `ECC_LOOKUP_UNCORRECTABLE`
  and `ECC_LOOKUP_LAST`). The walks count the lookups' ECC events by those rules, and the tests
  compare the lookup-side counters with them exactly, under route churn and the scrubber as well.
  The counters of all readers are compared exactly only where lookups are the only readers, and as
  lower bounds otherwise, because update-side and scrubber reads count too. Before lookups counted
  only the words they use, `ECC_UNCORRECTABLE` read 13 against the walks' 6 uncorrectable reads on
  build A seed 2 with lookups alone, and 98 against 84 on build B seed 1. A probe of the events
  traced both excesses to ECMP member words other than the chosen member (7 and 14 reads), and
  under traffic the same runs also counted unused quarters of walk run lines. `ecc_random_deep`
  runs with the scrubber off, because a backdoor write of a new table version is invisible to the
  rule that drops a stale scrubber write-back. The random injection skips a word that already
  holds an error, because three flipped bits can decode as a single-bit error, which SECDED cannot
  detect. `ecc_random_deep` now places a double-bit word on the walk of one generated lookup,
  sent three times among the lookups alone, so its punt cover point is reached by construction.
  On the merged design `csr_map`, `ecc_punt`, `ecc_random` (seeds 1 to 3) and `ecc_random_deep`
  seed 1 pass on build A, and `ecc_punt` and `ecc_random_deep` (seeds 1 and 2) on build B.
- `ecc_host_churn` (build B) fails on seeds 1 and 2. On the design before lookups counted only the words
  they use, a host route whose slot word was made uncorrectable was added again with `OK`, and a
  later modify of it completed with `NOT_FOUND` (cycles 128,317 and 86,030), where the interface
  specification has the add place a new copy that later changes find. Seed 2 stops at edge 105,786
  on a lookup answered by a host route (next hop 266, /32) where the model expects a miss. It has
  not been traced, so whether it is a misforward or a departure of the model from the
  specification is not known. Seed 1 stopped on an add of a /32 host route that completed with
  `EXISTS` where the model expected `OK` (edge 128,116) until host routes whose node is busy waited
  aside in the dispatcher, and then passed once in `make test`. With the delete mend it fails at
  edge 82,833 on a lookup of a /32 host route of VRF 370 answered with a drop where the model
  expects that route (next hop 1,597), in the `make test` of the merge. Neither failure was traced,
  and the delete mend changes no part of build B's host-route path, so the seed's outcome is
  likely to depend on timing; it is listed again.
- `ecc_random_deep` seed 2 fails on build A on the merged design: every counter check passes
  (lookup reads and counters equal in both phases), but the cover point
  `ecc.punt.TB_WALK_RUN.pass2` is not reached, because no random double-bit word of this run lay on
  the second pass of an IPv6 lookup's walk through a run line. The test does not place one there,
  which is a weakness of the test.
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
- `cmd_flip_every_slot` fails: no two flips come one write slot apart. The publisher folds queued
  edits of one table into one flip and starts the next VRF's job while up to two flips wait in the
  scheduler, but the run took about as long as before those changes (752,320 cycles against
  755,329), so the publisher is not what spaces the flips. A monitor of the cluster builder in the
  testbench (not kept) counted, over the first 700,000 cycles of seed 1, 416,986 cycles with the
  builder held before ancestor copies had a path of their own. Its 820 rebuilds held it for 508
  cycles on average (up to 894): 237 for the streamed read of the record's 192 position and child
  beats (up to 623), 262 for the expansion, 2 for the allocator and 5 for the node port. A rebuild
  waited 132 cycles for the builder on average and a copy 227. With the copy path and new records
  built without a read, 865 rebuilds (102 of new records) held it for 480 cycles on average, a
  rebuild waited 124 cycles and a copy none, and the run took 702,592 cycles for 968 commands and
  792 flips (723,239 for 779 before), none one write slot apart. The streamed read of a record that
  the warm read has just cached takes 235 cycles on average for its 192 beats in that run, so under
  the load of eight contexts and the publisher the record agent does not stream cached beats at one
  beat per cycle (192 beats in 198 cycles with three other clients in `make test`
  (`record_agent_1`)). Where the stream loses its cycles has not been probed. The publisher takes
  245 cycles on average (82 at least) from an edit to its flip request, and the flip leaves at most
  17 cycles after that request. Two flips therefore come one write slot apart only when queued
  writes of its group hold the first flip in the scheduler for most of the next job, which needs
  another VRF's edit ready at the publisher by then. Configurations run alone, so they cannot do it.
  Sending fences of different VRFs to the publisher together did not change it either (seed 1, 791
  flips in 721,627 cycles, none one write slot apart), because the test has no transactions.
- `txn_flip_every_slot` passes on seeds 1 and 2. Seed 2 failed on the command watchdog before any
  transaction was opened, with no command completing for 30,000 cycles while the tables were built
  through IPv6 and IPv4 changes (cycle 288,079 with fences of several VRFs at the publisher, 261,753
  before). With ancestor copies on a path of their own as well it passes (96 s in `make test`). On
  seed 1 the four commits of a round reach the publisher while the first one's flip waits, a commit
  writes no descriptor, and 24 of the 64 commit flips came one write slot after the previous
  (shortest spacing 16 cycles, the last commit of a round completed 173 to 230 cycles after the
  first push).
- The testbench's command model orders route changes by the cluster that the prefix length ends
  in, so it does not follow the first-lock rule for a change to a cluster's full-length prefix,
  which the specification orders with the changes of the child below it. It therefore accepts such
  a change and a change inside that child completing in either order (`node_header_pair` checks
  only the final lookups). The key table grows by one entry per cluster named and is never pruned.
- `node_siblings` fails: changes of sibling clusters under one /16 still run one at a time. On seed
  1, with the waiting set, twelve /32 adds in different /24s of 10.1/16 pushed with four /24
  modifies took 37,117 cycles, 1.22 changes in flight at once against a single change's 2,830
  cycles, with at most one change context busy. Sixteen /48 adds in sibling /40 clusters under
  2001:db8::/32 ran 0.65 at once with one context busy, while sixteen /32 adds under sixteen /16s
  ran 2.30 at once with all eight contexts busy. The dispatcher locks a change's whole /16 instead
  of the clusters on its path.
- `direct_txn_overlay_limit` fails because it expects more than the specification allows. It
  expects every staged edit of one transaction on an empty direct-root VRF to be accepted up to an
  overlay of 512 runs, but a staged edit is refused with `CAPACITY` once its transaction's chain
  lacks room for 97 units, and at the chain depth of 256 that comes first. On seed 1 the 43rd
  spaced /16 add (an overlay of 87 runs) completes with `CAPACITY`. Counting the fence line and run
  lines that each earlier edit replaced gives about 165 units on the chain at that point, which
  matches the rule. The verification plan's case, a refusal at the chain's limit and then 512 runs
  with a deeper chain, needs the chain in the command model and a build with a deeper chain.
- `pool_quarters_then_lines` fails: stage 2 refuses the 449th single-route cluster with
  `CAPACITY` (seed 1, edge 524,284) while its other classes hold free run lines, because quarter
  nodes still have a fixed class of 448 at the testbench's sizes. The test's later steps (three
  quarters freed, line-node growth refused, a quarter rebuilt) have not run. A full run requests
  up to 4,104 quarter nodes, about 1,600 cycles each on this design, which may not fit in the
  test runner's 30 minutes on a loaded machine.
- Deletes set aside for units (design review rows 80 to 89). While changes of other VRFs keep a
  context busy, a delete set aside is issued again after every completion, which near a full memory
  costs contexts and record reads, and it completes with `CAPACITY` only at its age limit of
  2 x 2^20 to 3 x 2^20 cycles, with the later commands of its VRF and node waiting as long. With 16
  changes in progress or set aside no further route change starts, so a delete that would give
  units back can wait behind the set, and a delete set aside can then fail by the quiet rule
  although the later delete would have freed what it needs. With node-name locks an entry will have
  to keep only its first lock (row 83). No top-level test reaches the age limit, the limit of 16, a
  fatal status with deletes set aside, or two deletes set aside that need each other's units; the
  dispatcher's unit tests `cmd_dispatch_1` and `_2` do. A delete that splits a run of a compact root
  at 511 or 512 runs fails with `CAPACITY`, as the interface states for a run list past 512 runs, as
  can an overlay's delete during a long drain or a transaction (row 76). The reserve decides
  capacity only, so the adds in flight together can take free lines below it by what they build,
  and deletes then wait aside for them.
- `ipv6_delete_two_levels_when_full` is listed known because it has not been seen to end: filling
  stage 1's pool of 1,024 lines with IPv6 quarter nodes takes about 4,000 adds under full-rate
  lookups, and a run on the merge's design was still filling after 40 minutes on a loaded machine,
  past the test runner's 30 minutes, and as a known issue it now runs for 600 seconds in
  `make test`. On the fixed-class allocator it hung at its deletes (seed 1, oldest delete queued at
  edge 863,456). The fills of `delete_split_when_full` (1,200 to 1,450 s here) and
  `delete_after_fill` (1,687 s) are near 1,800 seconds too, so they are marked long, start first
  and have 2,700 seconds.
- `reserve_wait_alone` still counts stage 1's quarters as a fixed class of 448 units with a
  delete reserve of one, so on the run-line pool it fails at its first reading of `FREE_COUNT`.
  With a pool, an add alone waits for the open epoch only when fewer whole leaf-backed lines are
  free than one level's budget of 16 while the capacity check, which counts deferred whole lines,
  still passes. That needs more than 16 whole leaf-backed lines deferred at once in a full stage,
  and the test has no such setup yet.
- An add or modify whose root edit is in a job whose exact root reservation is refused fails with
  `CAPACITY` at publication, not at issue as the specification says, and a delete folded into the
  same job sends its edit again.
- `ipv6_cmd_burst_mix` fails. Seed 1 fails at edge 2,747,308: an add of an IPv6 /56 completes with
  `CAPACITY` where the model expects `OK` (the IPv6 capacity issue above, not probed further).
  `cmd_burst_mixed` fails: seed 1 takes 1,526 cycles per change over 2,000 IPv4 and IPv6 changes
  (3,053,694 cycles), above the target of 1,440, with no lookup slot lost beyond the write slot. Run
  alone it ends after about 10 minutes on a loaded machine, and in `make test` it stops at the 600
  seconds of a known issue. The burst draws from the random stream that the design's timing also
  shifts, so runs on different designs do not apply the same changes. `cmd_burst_loaded` loads
  2,000 routes in the reference paper's shape, not 64K, because the testbench's stage memories hold
  only a few thousand.
- The cluster builder is held for about 490 cycles per rebuild of a record that is read: the
  262-cycle expansion and the streamed read of the record's 192 position and child beats, which
  takes 224 cycles on average in `cmd_burst` seed 1 and 228 in `cmd_burst_mixed` (new records are
  not read), up to 473. With one change at a time, under one /16 in `cmd_burst_one16`, it takes 205
  cycles on average and at most 209, so the cycles are lost while other clients use the record
  agent. Where they are lost has not been probed. The read of one rebuild and the expansion of
  another do not overlap, because the builder has one set of prefix and child memories. These
  figures come from a monitor in the testbench that was not kept.
- The node-ordering tests `node_header_pair`, `node_two_creators`, `node_txn_fence`,
  `node_removed_wait`, `node_waiting_full` and `node_sibling_add_delete` pass with the waiting set
  and per-VRF fences, but the dispatcher still locks whole /16s, so they show the command order
  kept, not the per-cluster cases of the review. In `node_waiting_full` (seed 1) 11 of the 12
  changes of other clusters (IPv4) and all 12 (IPv6) completed before the last change of the busy
  cluster, and `node_two_creators` passed its record-number check. `node_txn_fence` slows its first
  change by raising the host-memory model's read latency to 4,000 to 5,000 cycles for every read
  issued while that change starts, because the model has no per-request latency.
- The overlay drain's walk runs beside the publisher's other jobs, and the drained table keeps
  changing (`cmd_drain_concurrent`), but one drain is open at a time. A request for another table
  while one is queued is dropped, and that table's next edit above the threshold asks again, so a
  table whose edits stop while another drains keeps its overlay above the threshold until then.
  The walk still costs two direct-root write slots per entry under the captured runs (a run of a
  /4 alone about 131,000 cycles, an overlay over all 65,536 entries about 2.1 million), and its
  publication waits for a commit while the VRF has a transaction open. A drain that meets more
  uncorrectable entries than its rebuild list holds walks again from the first one it could not
  list, so each further four entries cost another partial pass.
- A direct root is given up only when its owner's tables are empty, its overlay holds no run and
  the drain's count of entries holding a leaf or a child is zero. A configuration refused while the
  overlay still holds runs queues a drain, so the host must configure again once that drain has
  published, and a table emptied by deletes usually answers `BUSY` first (once in
  `direct_release` seed 1, with 30 entries still in use and the drain open). A root whose drain read an entry uncorrectable keeps its owner until reset,
  because its count is then unknown. The count is kept from the drain's own reads and writes, which
  is exact only while no other writer touches the direct roots (the scrubber writes back corrected
  words of the same value).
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
- With IPv4 prefixes placed at random over the whole unicast space, 72 compact VRFs of 257 to 1,173
  routes (40,031 routes in all) need compact roots of 514 to 2,315 runs against the specification's
  limit of 512 (`make capacity`, seed 1). Each of their routes lies in a /16 of its own and costs
  about two root runs, and two root reads reach no more than 512 runs, so no memory size fixes
  it. Every memory holds that placement, and so does every compact root when each compact VRF's
  prefixes are placed at random inside one /8 of its own (at most 258 runs). `make capacity`
  lists the 72 VRFs and does not fail on them.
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
- `make pnr` does not pass. Of its 65 layouts, five have passed: the host-route generations on the
  final flow settings, and the front end, completion buffer, allocator multiplexer and epoch
  tracker on earlier ones. None of the others has been laid out to the end on the final settings; the ones that failed and what was
  mended are listed under Layout, Results. The memory units did not reach routing: walk stage 1
  had a worst setup slack of -833 ps (to `o_token[66]`, WC, on placement parasitics) in the
  timing repair of its clock tree step, against +467.4 ps in its unit synthesis run at full size,
  because its RAM columns spread over 370 um of the core. The gate-level checks did not run on the
  whole block, for lack of memory (see Layout). The update side's parts have not been laid out.
- Cells over the 40,000-cell layout limit at full size: the change engine (408,826 cells, its rest
  without the contexts 105,103), node allocator (224,154), write-slot scheduler (204,993), root
  stage (199,434), root publisher (130,997), walk stage 1 (98,145), command dispatcher (79,360,
  84,818 in build B), record agent (63,922), host-route table (62,059), CSR unit (44,598, 45,636 in
  build B) and walk stages 2 to 4 (42,438 to 43,964). `make pnr` lays these out by part in the
  1K-line build (see Layout). The write-slot scheduler's timing step took 42 minutes of its limit
  of 7,200 s on a loaded machine in the run above; the reports that take most of it have not been
  changed.
- Hold between units at the fast corner is shown only by halves, and only for the layouts that
  passed (see Layout): each half meets the minimum port budgets with the hold uncertainty, which
  bounds a path between two units. No run times hold on the assembled design, because no layout
  assembles the units and `make synth-flat` does not finish.
- `kl_lpm.sv` is about 1,100 lines, most of them port connections, past the house limit of about
  600 lines of logic per file. The root publisher, the change context and its level builder are
  split by concern into files within that limit (`kl_root_sequencer.sv`, `kl_root_waiters.sv`,
  `kl_change_control.sv`, `kl_change_publish.sv`, `kl_change_lists.sv`,
  `kl_change_level_sequence.sv`, `kl_change_level_rebuild.sv`), and their wiring tops
  `kl_root_publisher.sv` (523 lines other than blanks, comments, declarations and assertions, most
  of them port connections) and `kl_change_context.sv` (489) hold the instances.
- Ready and valid outputs of several units (`o_req_ready`, `o_rsp_valid`, the allocator's, the
  dispatcher's, the engine's and the publisher's handshakes, the write-slot lanes' valids) are gated
  by `i_rst_n` without a register, so that nothing transfers in a reset cycle, and a path runs from
  that input to them.
- There is no coverage target yet, and the formal target covers only the node allocator.
- The node allocator's formal proof is bounded to 16 cycles from reset, too few for a pool piece to
  be allocated a second time. Its k-induction does not close, because a pool's counts are not yet
  tied to its mask, summary and deferred-fifo state by lemmas, and the cover points for a quarter
  given back and allocated again after its grace period are beyond the depth the cover run reaches.
