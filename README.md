# Koratla-LPM

Koratla-LPM is an SRAM-based longest-prefix-match route lookup engine for a provider-edge router's
forwarding ASIC. It is sized for 512K IPv4 and 128K IPv6 routes across 1,024 VRFs and answers one
lookup per slot (15 of every 16 cycles) at a fixed latency of 44 cycles (92 for an IPv6 lookup that
recirculates), in one 360 MHz clock domain.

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
| `make lint` | Verilator `-Wall` and slang `-Wextra` on builds A and B (`BUILDS="0 1"`, the values of `BUILD_B`), with the waivers in `syn/lint_waivers.vlt` |
| `make elab` | Yosys (read_slang) elaborates builds A and B at full size and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and top-level tests from `dv/tests/*.list`, ending with a line `N passed, N failed` |
| `make formal` | SymbiYosys proof (k-induction) and cover run of the node allocator at a small size |
| `make mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the repository (deliberate test bugs) |
| `make bits` | Node memory per route on synthetic 64K-route IPv4 tables |
| `make model` | The Murphi models of the publication protocol (outside CI, needs the Debian package `rumur`); `make model-variants` runs each with one rule removed |
| `make synth`, `make synth-small` | OpenROAD flow synthesis for asap7 at full size or with 1K-line stage memories, and a timing report at the slow corner (outside CI) |

The tools are Verilator 5.052, slang, Yosys with read_slang, and the OpenROAD flow scripts with the
asap7 platform for synthesis.

## Features that work

- Admission in 15 of every 16 cycles, gated only by a free completion-buffer entry, with key
  formation, epoch tags and a 96-entry completion buffer that returns responses in request order
  under back-pressure.
- The IPv4 lookup pipeline: descriptor banks with per-VRF bank select, compact roots and direct
  roots with overlays (scope length, replacement leaf, child modes), eight walk stages with quarter,
  half, line and fence nodes, header and attached entries, and the result stage with ECMP member
  choice by folded flow hash and next-hop actions.
- IPv6 lookups of every prefix length. A lookup that still holds a child after walk stage 8
  recirculates once, taking the admission slot 48 cycles after its own, and walks stages 1 to 6
  over address bits 47:0. It responds 92 cycles after admission with the response port ready.
- SECDED on every RAM, punt with the ECC-error flag on an uncorrectable word a lookup uses, and
  poison writes. Error counters and the last uncorrectable location in the CSRs.
- The initialization pass after reset, the CSR map, the command FIFO (commands are held there, see
  known issues), the completion FIFO and the interrupt.
- Murphi models of the publication and reclamation protocol: every design configuration passes
  `make model`, and `make model-variants` shows each removed rule failing.
- Standalone units of the update side, each with its own testbench, not yet wired into the top
  level: the cluster builder (`kl_cluster_builder`), the root builder (`kl_root_builder`), the
  shadow record agent with its AXI4 master and record cache (`kl_record_agent`), the write-slot
  scheduler (`kl_slot_scheduler`), the node allocator (`kl_node_alloc`), whose conservation,
  single allocation and reuse after the grace period are proved at a small size, and the root
  publisher (`kl_root_publisher`) with compact roots, VRF configuration and transactions.

## Measured results

| Figure | Target | Measured | Target that measured it |
| --- | --- | --- | --- |
| Single-pass latency, response port ready | 44 cycles | 44 on every response (30,000 lookups at full rate) | `make test` (`top_ipv4_full_rate_1`) |
| Admission pattern | 15 in 16 | 15 in every 16-cycle window | `make test` (`top_ipv4_full_rate_1`) |
| Recirculated latency, response port ready | at most 96 cycles | 92 on every recirculated response | `make test` (`top_ipv6_recirculation_1`, `top_ipv6_admission_1`) |
| Admissions per 16 cycles with one in k recirculating | 15 / (1 + 1/k) (specification) | 15.000, 12.000, 11.247, 10.000, 7.500 for none, k = 4, 3, 2, 1 | `make test` (`top_ipv6_admission_1`) |
| Node memory per route, 64K-route IPv4 tables with the reference paper's shape | at most 128 bits | 67.1 (worst of three tables, leaf lines included), 80.2 with random placement; direct root 48.0 beside it; no misses | `make bits` |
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
- The root publisher does not serve direct roots yet: `VRF_CONFIGURE` with the direct bit fails with
  `BUSY`, and the overlay drain is not built.
- The scrubber is not built.
- Build B's host-route table (`kl_host_table`) is built and tested as a unit and searched by every
  lookup, but its request port and flip inputs are tied idle in `kl_lpm`: the dispatcher does not
  route host routes to it, the change engine does not fall back to the trie on `CAPACITY`, and the
  publisher does not advance descriptor generations. No command places a route in the table yet, and
  the build B runs of five top-level tests (`dv/tests/top_b.list`) check only that an empty table
  changes no response.
- From random initial state the top-level testbench stops at the first clock edge, in builds A and
  B alike, on the descriptor RAM's `a_write_mask` assertion (a write-slot write with no word enabled
  before reset takes hold). The build B runs are marked `known` for it. With
  `+verilator+rand+reset+0` the five build B runs pass.
- `make synth` at full size has not finished: it was stopped after 45 minutes in gate mapping on a
  loaded machine, so full-size timing is not measured.
- `make pnr` does not exist yet. The layout size has 355,858 cells, far above the 40,000-cell limit
  for one layout, largely because the four direct roots keep 65,536 entries at every size.
- `o_req_ready` and `o_rsp_valid` (and the allocator's and CSR unit's readies) are gated by
  `i_rst_n` without a register, so that nothing transfers in the first cycle of a reset, and a path
  runs from that input to those outputs.
- There is no coverage target yet, and the formal target covers only the node allocator.
