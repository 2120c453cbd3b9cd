# Koratla-LPM

Koratla-LPM is an SRAM-based longest-prefix-match route lookup engine for a provider-edge router's
forwarding ASIC. It is sized for 512K IPv4 and 128K IPv6 routes across 1,024 VRFs and answers one
lookup per slot (15 of every 16 cycles) at a fixed latency of 44 cycles, in one 360 MHz clock domain.

```
                 +-----------+   +------------+   +--------------+        +--------------+
 lookup req ---->| front end |-->| root stage |-->| walk stage 1 |- ... ->| walk stage 8 |
 (valid/ready)   | slots,key |   | descriptors|   | fence + run  |        | fence + run  |
                 +-----------+   | direct/    |   +--------------+        +--------------+
                      |          | compact    |                                  |
                      v          +------------+                                  v
                 +-----------+        ^                                  +--------------+
 lookup rsp <----| completion|<-------|----------------------------------| result stage |
 (in order)      | buffer 96 |        |  write slots (one cycle in 16)   | ECMP, next   |
                 +-----------+        |                                  | hop, action  |
                                      |                                  +--------------+
 AXI4-Lite ----->+-----+   +----------+--------------------------------------+
 irq <-----------| csr |-->| update side: dispatch, record agent, builders,  |<----> AXI4 master
                 +-----+   | allocator, publisher, slot scheduler, epochs    |       (host records)
                           +--------------------------------------------------+
```

The specification is in `doc/interface.rst` (ports, registers, commands, ordering, reset) and
`doc/microarchitecture.rst` (pipeline, formats, publication). `include/kl_lpm_regs.h` is the register
header for software.

## Building and testing

The test command is `make test`. CI runs `bash .ci/run`, which installs what is missing and runs
`make lint`, `make elab`, `make formal`, `make test` and `make mutants`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on build A, with the waivers in `syn/lint_waivers.vlt` |
| `make elab` | Yosys (read_slang) elaborates build A at full size and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and top-level tests from `dv/tests/*.list`, ending with a line `N passed, N failed` |
| `make formal` | SymbiYosys proof (k-induction) and cover run of the node allocator at a small size |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the repository (deliberate test bugs) |
| `make bits` | Node memory per route on synthetic 64K-route IPv4 tables |
| `make model` | The Murphi models of the publication protocol (outside CI, needs the Debian package `rumur`); `make model-variants` runs each with one rule removed |
| `make synth` | OpenROAD flow synthesis for asap7 of the full-size design one unit at a time (`make synth-unit-<unit>` runs one), each with a timing report at the slow corner (outside CI) |
| `make synth-small`, `make synth-flat` | The whole design in one flow run, with 1K-line stage memories or at full size (the full-size run does not finish, see known issues) |
| `make synth-breakdown` | Yosys generic gates of the 1K-line build by unit, RAM wrapper and SECDED codec |

The tools are Verilator 5.052, slang, Yosys with read_slang, and the OpenROAD flow scripts with the
asap7 platform for synthesis.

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
modelled in these halves. The write-slot ports are live in a unit run but tied off in `kl_lpm` while
the update side is not built, so unit figures include slot-port logic that a whole-design run
removes. This is most visible in the CSR unit (37,898 cells alone, about 14,500 gates inside the
1K-line build), whose command reader is tied off at the top.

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
| Sum | 574,364 | 4,068 | | |

Every unit meets 2.78 ns, so no path needed a fix. The worst path of every memory stage runs from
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

The unit layouts are timed against the port budgets, and the paths between them are bounded as
above. Layout adds buffers, so a unit close to the limit (CSR unit, result stage) may need its slot
ports tied off as in `kl_lpm`.

## Features that work

- Admission in 15 of every 16 cycles, gated only by a free completion-buffer entry, with key
  formation, epoch tags and a 96-entry completion buffer that returns responses in request order
  under back-pressure.
- The IPv4 lookup pipeline: descriptor banks with per-VRF bank select, compact roots and direct
  roots with overlays (scope length, replacement leaf, child modes), eight walk stages with quarter,
  half, line and fence nodes, header and attached entries, and the result stage with ECMP member
  choice by folded flow hash and next-hop actions.
- IPv6 lookups whose longest match ends within the first pass (prefixes up to /80).
- SECDED on every RAM, punt with the ECC-error flag on an uncorrectable word a lookup uses, and
  poison writes. Error counters and the last uncorrectable location in the CSRs.
- RAM wrappers that simulate the flop arrays, macro columns, banks and bank multiplexer that
  synthesis builds, with behavioural macro columns in place of the platform's macros. The RAM
  testbench runs one shape for each of the eight macros the wrapper can pick and one flop array.
- The initialization pass after reset, the CSR map, the command FIFO (commands are held there, see
  known issues), the completion FIFO and the interrupt.
- Murphi models of the publication and reclamation protocol: every design configuration passes
  `make model`, and `make model-variants` shows each removed rule failing.
- Standalone units of the update side, each with its own testbench, not yet wired into the top
  level: the cluster builder (`kl_cluster_builder`), the root builder (`kl_root_builder`), the
  shadow record agent with its AXI4 master and record cache (`kl_record_agent`), the write-slot
  scheduler (`kl_slot_scheduler`) and the node allocator (`kl_node_alloc`), whose conservation,
  single allocation and reuse after the grace period are proved at a small size.

## Measured results

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Single-pass latency, response port ready | 44 cycles | 44 on every response (30,000 lookups at full rate) | `make test` (`top_ipv4_full_rate_1`) |
| Admission pattern | 15 in 16 | 15 in every 16-cycle window | `make test` (`top_ipv4_full_rate_1`) |
| Node memory per route, 64K-route IPv4 tables with the reference paper's shape | at most 128 bits | 66.8 (worst of three tables), 80.2 with random placement; direct root 48.0 beside it; no misses | `make bits` |
| Worst data setup slack at the slow corner, full size, each unit | 0 ps or more at 2.78 ns | +535.0 ps (root stage), worst of 14 units, no failing endpoint | `make synth` |
| Worst setup slack of a path between two units, full size, bound from the two halves | 0 ps or more at 2.78 ns | at least +284.7 ps (root stage to walk stage 1) | `make synth` |
| Standard cells and macros at full size, sum of the units | at most 40,000 cells per layout | 574,364 cells and 4,068 macros; root stage 189,195 cells, walk stage 1 88,932 | `make synth` |
| Generic gates of the 1K-line build in RAM wrappers and codecs | no target | 246,842 of 337,193 (73%): SECDED codecs 136,581, direct-root wrappers 61,012 | `make synth-breakdown` |
| RAM wrapper shapes simulated with their macro structure | every macro the wrapper can pick | all eight macros and the flop array pass | `make test` (`ram_*`) |
| Worst setup slack at the slow corner, 1K-line stage memories | 0 ps or more at 2.78 ns | +950 ps after pre-placement buffering with ideal wires (355,858 cells, 2,740 macros) | `make synth-small` |
| Cycles per change over a 2,000-change burst | at most 1,440 | not measured (update path not built) | |
| Mutants | 30 rows, at most two waived | 27 killed, 2 waived, 1 does not build | `make mutants` |

## Known issues

- The update side is not built. Route changes, next-hop and ECMP writes, VRF configuration and
  transactions stay in the command FIFO and never complete, the host-memory master issues nothing, and
  every write-slot port is idle. The top-level tests install tables through the testbench's backdoor
  into the RAM models instead of through commands.
- The command dispatcher, change contexts and root publisher are not built, and the update-side
  units that are built are not wired into the top level. The tests of the requirements' corner
  cases that need route changes (default-route delete under traffic, a cluster crossing 16 runs
  under updates, ECMP member swap mid-flow, an error in a line being replaced, add and delete within
  one grace period, a VRF commit with the response port held) are planned in
  `doc/verification.rst` and not written.
- IPv6 recirculation is not built. An IPv6 lookup that still holds a child pointer after walk stage 8
  is answered with its best match so far.
- The scrubber and build B (host-route table) are not built.
- A cluster that needs more than 256 entries is refused, which includes some ordinary dense clusters
  (255 distinct /24 runs beside one address with both a child and a /17 match). A fence node can also
  lose a slot at the end of each run line, so only clusters of up to 241 entries are sure to fit.
- The whole full-size design in one flow run (`make synth-flat`) does not finish in gate mapping on a
  shared machine, so `make synth` runs unit by unit. Paths between units are bounded from the two
  units' reports, not timed end to end, and no top-level timing of the stitched unit netlists has
  been run.
- `make pnr` does not exist yet (see Layout plan). The root stage is over the 40,000-cell limit even
  with 1K-line memories, and its RAM wrappers must be laid out as separate blocks first.
- `o_req_ready` and `o_rsp_valid` (and the allocator's and CSR unit's readies) are gated by
  `i_rst_n` without a register, so that nothing transfers in the first cycle of a reset, and a path
  runs from that input to those outputs.
- There is no coverage target yet, and the formal target covers only the node allocator.
