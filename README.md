# Gersau-FAU 1.0

Gersau-FAU is a far-atomics and synchronization unit for one home-node slice
of a coherent many-core fabric. It executes RISC-V style AMOs on 32 and 64
bits, 64- and 128-bit compare-and-swap, hardware barriers and WAITNE waits,
one per cycle, on lines that it owns. Its ownership agent obtains those lines
from the home node. The RTL is SystemVerilog for ASAP7 at 400 MHz.

```
 APB <--> fau_regs              request flits              responses
            | region table           |                         ^
            | error log, apply       v                         |
            +----------------> fau_ingress --- errors ----> fau_egress
                                 |      |                    ^ ^ ^
                                 |      +-- barriers --+     | | |
                                 v                     v     | | |
                               fau_sched <-- rechecks -- fau_sync
                                 |  |                    ^   |
                                 |  +-- merge completions ---|-+
                                 v                       |   |
                               fau_alu --- sync events --+   |
                                 |  +----- responses --------+
                                 v
                               fau_store
                                 |
                               fau_agent
                                 |
              ReadOwn, CompAck, fill, write-back, snoop, snoop response
```

## Features

Release 1.0 has every feature of the requirements. Each is exercised by the
top-level tests named beside it (`dv/tests/cases/top.list`), against the
reference model.

| feature | top-level tests |
|---------|-----------------|
| Request channel with 128 credits and a 128-entry request buffer | `backpressure`, `egress_no_credit`, `rand_init` |
| Opcode, alignment and region checks with error responses, eight-entry error log, lost count and interrupt | `errors`, `every_error_status` |
| SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU and MAXU on 32 and 64 bits, returning and non-returning | `directed_amoadd`, `rand_all_ops` |
| CAS.D and CAS.Q, including a CAS.Q that fails on its upper half only | `rand_all_ops`, `cas_q_upper_fail` |
| Per-line arrival order through a 64-entry line table, other lines passing | `rand_amoadd_few_lines`, `rand_amoadd_many_lines`, `late_no_effect_answer` |
| One operation per cycle on a hot word through the forwarding loop | `perf_hot_counter` |
| 32 KiB owned-line store (64 sets of 8 ways) in SRAM macros, pseudo-LRU, victim write-back, two-line fill landing buffer | `rand_set_conflict`, `evict_last_op`, `perf_random_lines` |
| Ownership agent with 48 trackers, two-beat fills, a separate CompAck channel and write-back channel | `perf_random_lines`, `compack_blocked_readown`, `reserved_entry_fill` |
| Snoops on their own path, never waiting for request credits or trackers, answered within the snoop budget | `snoop_random`, `snoop_during_rerequest`, `snoop_in_release`, `snoop_evicting_blocked`, `snoop_evicting_no_tracker`, `snoop_crossing_writeback`, `hot_row_bank`, `perf_snoop_latency` |
| OWNED and PASSTHRU regions (16), changed at run time with APPLY once no op of the region is in flight | `passthru`, `region_change_in_flight`, `apply_during_release` |
| Merging of non-returning adds into per-line partials in OWNED regions, folded on write-back and snoop | `partial_eviction`, `evict_merged`, `clean_merge_evict`, `clean_merge_fold`, `clean_merge_snoop`, `merge_watched` |
| 64 hardware barriers with reset, in every request size | `barrier`, `barrier_quad`, `barrier_reset_release` |
| 256-entry wait table for WAITNE with write wake-up, RECHECK on line loss, time-out and RETRY | `waitne_write`, `waitne_word`, `waitne_timeout`, `waitne_snoop`, `waitne_evict`, `wait_table_full`, `wait_way_all_pinned`, `timeout_under_recheck` |
| Synchronization programs beside random atomics | `ticket_lock`, `producer_consumer` |
| Reset in mid-traffic and an access in the first cycle after reset | `reset_mid_traffic`, `rand_init` |
| APB4 register file, described for software in `sw/fau_regs.h` | `errors`, `region_change_in_flight`, `rand_init` |

The specification is `doc/interface.rst`. The microarchitecture is in
`doc/architecture.rst`, the layout flow in `doc/physical.rst`, the protocol
models in `doc/protocol.rst`, the design review in `doc/design_review.rst`
and the testbench, proofs and cover points in `doc/verification.rst`.

## Running

The tools are those of the project's machine image: Verilator 5.052, Yosys
with `read_slang`, slang, and for `make model` the Debian package rumur, which
the target installs if it is missing.

```
make lint elab mutants coverage formal test reduced
```

| target      | what it does                                                     |
|-------------|------------------------------------------------------------------|
| `lint`      | Verilator `-Wall` and slang on the shipped build, waivers in `rtl/lint.vlt` |
| `elab`      | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test`      | top-level and unit testbenches, every line of `dv/tests/cases/*.list` |
| `mutants`   | the 30 planted faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/`, and the equivalence proof of each waived one (`mutant-equiv`) |
| `formal`    | SymbiYosys proofs of `dv/formal/*.sby` at reduced sizes |
| `coverage`  | line and branch coverage of `rtl/` over every test list, at least 90% |
| `reduced`   | `lint`, `elab`, the unit lists and `dv/tests/cases/top_reduced.list` on the reduced-size build (`REDUCED=1`, in `build/reduced`) |
| `model`     | the two Murphi models (outside CI)                               |
| `synth`     | OpenROAD flow synthesis for ASAP7, timing before placement and cells per unit (outside CI) |
| `pnr`       | OpenROAD flow layout of the reduced-size build, one run per module, and the figures of every run (outside CI) |
| `gates`     | the reduced-size netlist in two top-level tests and a reset from unknown state (outside CI) |

## Results

Measured on this release with the make targets named. Targets are those of
the requirements.

| figure | target | measured | make target |
|--------|--------|----------|-------------|
| hot counter, 64 requesters on one 8-byte word, ops per cycle | at least 0.95 | 1.000 | `make test` (perf_hot_counter) |
| random lines, 60-cycle fill, ops per cycle | at least 0.45 | 0.484 | `make test` (perf_random_lines) |
| random lines, 96-cycle fill, ops per cycle | at least 0.45 | 0.483 | `make test` (perf_random_lines) |
| snoop to a line with 64 ops queued, cycles to the last answer beat | at most 24 | 15, and 15 with background traffic | `make test` (perf_snoop_latency) |
| snoop next to a hot row in one of its banks, worst of 12 snoops, cycles to the last answer beat | at most 24 | 15 and 17 (seeds 291 and 296) | `make test` (hot_row_bank) |
| top-level and unit tests, shipped build | all pass | 98 passed, 0 failed | `make test` |
| unit tests and short top-level list, reduced build | all pass | 38 passed, 0 failed | `make reduced` |
| SymbiYosys proofs, reduced build | all pass | 16 passed, 0 failed (14 unbounded, 2 bounded) | `make formal` |
| planted faults | at most two waived | 29 killed, 1 proved equivalent (M26) | `make mutants` |
| RTL line coverage | at least 90% | 99.1% (456 of 460) | `make coverage` |
| RTL branch coverage | at least 90% | 99.5% (917 of 922) | `make coverage` |
| cover points of the test plan | every point reached or excluded with a reason | every point reached, 31 excluded | `make coverage` |
| protocol model `fau_home` | no violation | 412,115 states, no error | `make model` |
| pipeline model `fau_pipe` | no violation | 677,724 states, no error | `make model` |
| setup slack before placement, slow corner, 2.5 ns clock | at least 0 | +160.1 ps (438,101 cells, 29 macros) | `make synth` |
| gate-level netlist, reduced size, `directed_amoadd` seed 1 and `rand_amoadd_few_lines` seed 11 | pass | both pass against the reference model | `make gates` |
| gate-level netlist from unknown state, control outputs after reset | known on every cycle | known on every cycle, `fau_ready` set | `make gates` |

The figures of `make model`, `make synth` and `make gates` were measured on
the RTL before the last changes to the scheduler's issue order, snoop bank
hold and line table and to the store's bank arbitration. The other figures
were measured on this release.

## Layout runs

The whole block is too large for one layout run. The reduced-size build
(`FAU_REDUCED=1`) synthesizes to 172,518 cells, the shipped build to 438,101,
and the flow routes about 30,000 cells an hour here. `make pnr` therefore
lays out the reduced-size build module by module, one run after another: the
scheduler, the synchronization unit, ingress, egress, the ALU, the agent and
the register file as units, and the store as its five submodules, because its
line-wide paths do not shrink with the table sizes. Every run is below 40,000
cells before placement, and `PNR_RUNS` selects runs. Each run times its ports
with the external delays of `syn/constraint.sdc`, so paths between units are
timed whole only before placement (`make synth`). The flow settings are
described in `doc/physical.rst`.

Figures of `make pnr` (slack in ps, after detailed routing, with the flow's
extracted parasitics). Total negative slack is 0 at both corners in every run
listed. A run is clean when every net is routed, the router reports no
violation and no corner has negative slack. Cells include the hold buffers
that the module cut makes necessary (see `doc/physical.rst`).

| run | cells | macros | core area (um2) | utilization | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | clean |
|-----|------:|-------:|----------------:|------------:|---------:|--------:|---------:|--------:|----:|---------:|-------|
| `fau_sched` | 16,314 | 0 | 4,564 | 44.7% | +321.4 | +59.9 | +1,118.0 | +34.2 | 0 | 0 | yes |
| `fau_sync` | 20,335 | 2 | 10,710 | 41.9% | +926.3 | +70.6 | +1,296.5 | +25.9 | 0 | 0 | yes |
| `fau_ingress` | 18,746 | 9 | 8,940 | 47.1% | +1,108.8 | +90.7 | +1,317.5 | +6.6 | 0 | 0 | yes |
| `fau_egress` | 23,123 | 0 | 6,190 | 48.5% | +1,065.5 | +92.9 | +1,305.9 | +41.4 | 0 | 0 | yes |
| `fau_alu` | 13,963 | 0 | 3,793 | 48.2% | +700.8 | +59.9 | +1,373.0 | +33.3 | 0 | 0 | yes |
| `fau_agent` | 11,199 | 2 | 3,010 | 56.3% | +886.4 | +19.2 | +1,219.2 | +8.2 | 0 | 0 | yes |
| `fau_regs` | 23,050 | 0 | 5,888 | 47.4% | +906.8 | +67.3 | +1,435.6 | +33.4 | 0 | 0 | yes |
| `fau_store_tags` | 13,971 | 8 | 7,905 | 43.9% | +130.5 | +66.5 | +833.6 | +33.1 | 0 | 0 | yes |
| `fau_store_fill` | 8,964 | 0 | 2,243 | 49.1% | +798.4 | +46.2 | +1,172.4 | +28.1 | 0 | 0 | yes |

`fau_sync`, `fau_store_fill` and `fau_regs` were laid out before
`syn/hold_repair.tcl` raised the resizer's buffer limit, which they did not
reach. The `fau_sync` run predates the coverage pragmas in `fau_sync.sv`,
which change no logic. `fau_store_banks`, `fau_store_out` and `fau_store_partial` are missing from
the table (see Known issues).

Cells per unit before placement, from `make synth FAU_REDUCED=1` (reduced
size) and `make synth` (shipped size), on the RTL before the last changes to
the scheduler and the store's bank arbitration. Macros count as cells.

| unit | cells, reduced | flops | macros | area (um2) | cells, shipped | flops | area (um2) |
|------|------:|------:|-------:|-----------:|------:|------:|-----------:|
| `fau_ingress` | 10,612 | 1,596 | 9 | 3,535.8 | 11,820 | 1,772 | 4,120.4 |
| `fau_sched` | 14,188 | 1,677 | 0 | 1,816.7 | 104,663 | 10,393 | 12,759.3 |
| `fau_alu` | 10,074 | 1,828 | 0 | 1,492.4 | 11,085 | 1,875 | 1,589.9 |
| `fau_store` | 79,502 | 7,690 | 16 | 22,562.9 | 161,843 | 19,043 | 33,208.1 |
| `fau_store_tags` (tags and state) | 10,003 | 1,368 | 8 | 3,125.4 | 41,628 | 6,425 | 7,479.6 |
| `fau_store_banks` | 7,588 | 51 | 8 | 11,681.0 | 7,728 | 51 | 11,700.7 |
| `fau_store_fill` | 6,526 | 1,136 | 0 | 918.4 | 6,624 | 1,142 | 934.1 |
| `fau_store_partial` | 18,031 | 1,681 | 0 | 2,256.7 | 48,403 | 4,996 | 5,957.2 |
| `fau_store_out` (outbound path) | 37,354 | 3,454 | 0 | 4,581.3 | 57,460 | 6,429 | 7,136.5 |
| `fau_agent` | 4,885 | 1,134 | 2 | 1,196.2 | 18,700 | 3,563 | 3,053.6 |
| `fau_sync` | 18,598 | 3,144 | 2 | 4,257.9 | 94,476 | 10,133 | 14,097.3 |
| `fau_egress` | 17,353 | 3,442 | 0 | 2,494.8 | 17,438 | 3,442 | 2,497.6 |
| `fau_regs` | 17,271 | 3,033 | 0 | 2,373.5 | 18,032 | 3,037 | 2,431.6 |
| `fau_top` | 172,518 | 23,555 | 29 | 39,736.0 | 438,101 | 53,272 | 73,765.4 |

In the shipped build the scheduler's line table holds 88,294 of its cells. In the reduced-size build the response queue of egress (16 responses in
flops, 12,509 cells) and the region table of the register file are as large
as the scheduler, because neither is scaled by `FAU_REDUCED`.

## Known issues

No known issue corrupts data, hangs the block or leaves out a feature of the
requirements.

- `make pnr` is not clean on every module. Of its twelve runs, the ones in the
  table under Layout runs routed clean. Two runs missed in two attempts each:
  - `fau_store_banks` (7,588 cells before placement, eight macros): detailed
    placement found no site for two wire buffers between the macros at a 40%
    core, and at a 30% core the 13,693 hold buffers that clock tree synthesis
    added for its ports did not fit (2,390 cells unplaced).
  - `fau_store_out` (37,354 cells before placement): the first run was
    stopped in global placement for lack of time. The second reached global
    routing with 27,839 hold buffers added for its ports, a worst setup slack
    of +624.4 ps at WC and no hold violation after repair, at 60% utilization,
    and its detailed routing was killed for lack of memory (13.1 GB) at 70% of
    the first pass, with the scheduler and egress runs beside it.
- The run of `fau_store_partial` is not reported. Its first attempt stopped
  in pin placement (3,251 port bits on the edge of a 40% core), and its second,
  at the 35% core now in `syn/config.mk`, was still in detailed routing when
  these results were recorded. The first attempt of `fau_ingress` stopped at
  the resizer's buffer limit, and its second, with `syn/hold_repair.tcl`, is
  the one in the table.
- Each module of `make pnr` is laid out with 500 ps of external delay on
  every port, so paths that cross units are timed with wires only in a layout
  of the whole block, which was not run. The hold buffers on module ports
  (for example 5,049 of the agent's 11,199 cells) come from timing the ports
  against the ideal clock and would not be needed in the block.
- The three largest units are big for their job: the scheduler has 104,663
  cells, the store 161,843 and the synchronization unit 94,476 (`make synth`,
  before placement), mostly wide multiplexers over the 64 line-table entries,
  the 512 store locations and the 256 wait entries.
- `make synth` maps the design module by module. Flat synthesis did not
  finish: ABC mapping of the flattened netlist (about 358,000 generic cells)
  ran for 25, 40 and 75 minutes in three attempts without completing. The
  longest path before placement runs from the store's fold slot register
  through the bank hold into the scheduler's issue pick and next-head update
  (2.33 ns of 2.5 ns).
- Three proofs are bounded or split. Per-line order in the scheduler holds to
  depth 8 only, which does not fill the line table. The ALU's write to an
  owned location holds to depth 18, which covers only the first writes after
  a fill. That nothing of a snooped or released line stays in the store is
  proved per store submodule, with the handshakes between them assumed. No
  proof follows a request end to end. The scoreboard checks exactly one
  response per request in every simulation.
- The `fau_home` and `fau_pipe` models leave out the synchronization unit, the
  reset of the pipeline, egress credits, pressure on partial slots and real
  rows and banks (see `doc/protocol.rst`).
- Mutant M26 is proved equivalent by a SymbiYosys comparison of the agent
  and its mutated copy from reset (`make mutant-equiv`), not by eqy. eqy
  compares partitions from any state of the mutated copy, and M26 is
  equivalent only in states reachable from reset.
