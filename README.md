# Gersau-FAU 1.0

Gersau-FAU is a far-atomics and synchronization unit for one home-node slice
of a coherent many-core fabric. It executes RISC-V style AMOs on 32 and 64
bits, 64- and 128-bit compare-and-swap, hardware barriers and WAITNE waits,
one per cycle, on lines that it owns. Its ownership agent obtains those lines
from the home node. The RTL is SystemVerilog for ASAP7 at 400 MHz. The
repository also holds the home node that the FAU plugs into, a block of its
own described under Home node below.

```
 APB <--> fau_regs              request flits              responses
            | region table           |                         ^
            | error log, apply       v                         |
            +----------------> fau_ingress --- errors ----> fau_egress
                                 |      |                    ^ ^ ^
                                 |      +-- barriers --+     | | |
                                 v                     v     | | |
                               fau_sched <-- throttle -- fau_sync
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
| Opcode, alignment and region checks with error responses, eight-entry error log, lost count and interrupt | `errors`, `every_error_status`, `log_fill_tracker_tag`, `stray_fill_outstanding` |
| SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU and MAXU on 32 and 64 bits, returning and non-returning | `directed_amoadd`, `rand_all_ops` |
| CAS.D and CAS.Q, including a CAS.Q that fails on its upper half only | `rand_all_ops`, `cas_q_upper_fail` |
| Per-line arrival order through a 64-entry line table, other lines passing | `rand_amoadd_few_lines`, `rand_amoadd_many_lines`, `late_no_effect_answer` |
| One operation per cycle on a hot word through the forwarding loop | `perf_hot_counter` |
| 32 KiB owned-line store (64 sets of 8 ways) in SRAM macros, pseudo-LRU, victim write-back, two-line fill landing buffer | `rand_set_conflict`, `evict_last_op`, `perf_random_lines` |
| Ownership agent with 48 trackers, two-beat fills, a separate CompAck channel and write-back channel | `perf_random_lines`, `compack_blocked_readown`, `reserved_entry_fill` |
| Snoops on their own path, never waiting for request or response credits or trackers, answered within the snoop budget | `snoop_random`, `snoop_during_rerequest`, `snoop_in_release`, `snoop_evicting_blocked`, `snoop_evicting_no_tracker`, `snoop_crossing_writeback`, `snoop_no_credit_waiters`, `hot_row_bank`, `perf_snoop_latency`, `perf_snoop_waiters` |
| OWNED and PASSTHRU regions (16), changed at run time with APPLY once no op of the region is in flight, requests accepted before the write checked against the old table | `passthru`, `region_change_in_flight`, `apply_during_release`, `accepted_before_apply` |
| Merging of non-returning adds into per-line partials in OWNED regions, folded on write-back and snoop | `partial_eviction`, `evict_merged`, `clean_merge_evict`, `clean_merge_fold`, `clean_merge_snoop`, `merge_watched` |
| 64 hardware barriers with reset, in every request size | `barrier`, `barrier_quad`, `barrier_reset_release` |
| 256-entry wait table for WAITNE, woken by the write that changes its word, RECHECK on line loss, time-out and RETRY | `waitne_write`, `waitne_write_undo`, `waitne_nr_adds`, `waitne_word`, `waitne_timeout`, `waitne_snoop`, `waitne_evict`, `wait_table_full`, `wait_way_all_pinned`, `timeout_under_recheck`, `perf_snoop_waiters`, `restore_write` and `loss_behind_write` (`dv/unit/sync`) |
| Synchronization programs beside random atomics | `ticket_lock`, `producer_consumer` |
| Reset in mid-traffic, asserted at any point of a cycle and entered at a clock edge, and an access in the first cycle after reset | `reset_mid_traffic`, `reset_async`, `rand_init` |
| APB4 register file, described for software in `sw/fau_regs.h` | `errors`, `region_change_in_flight`, `rand_init` |

The specification is `doc/interface.rst`. The microarchitecture is in
`doc/architecture.rst`, the layout flow in `doc/physical.rst`, the protocol
models in `doc/protocol.rst`, the design review in `doc/design_review.rst`
and the testbench, proofs and cover points in `doc/verification.rst`.

## Running

The tools are those of the project's machine image: Verilator 5.052, Yosys
with `read_slang`, slang, SymbiYosys, and for `make model` the Debian package
rumur, which the target installs if it is missing. Every target takes its
parallelism from `nproc`. Builds use `JOBS` threads, `dv/run_tests.sh` runs
one case per core unless `TEST_JOBS` says otherwise, `make mutants` builds
and runs one planted fault per core (`MUTANT_WORKERS`) at `-O0`, which costs
less than optimizing a model for its one short test, and stops each run at
its first failure line, and `make formal` runs one proof per two cores
(`FORMAL_JOBS`). Where ccache is installed the simulators' C++ is compiled
through it.

The other builds compile the model's evaluation code and Verilator's runtime
at `-O1` (`SIM_OPT`) and leave the code that Verilator marks as slow
(constructors, initial and settle code, the registration of cover points) at
its default of no optimization, which shortens the builds. Four top-level
tests printed the same lines and wrote the same coverage files as before, and
ran about 1.5% slower (table below). The sync unit and the snoop filter's
unit testbench are built at `-O0` (`UNIT_OPT_sync`, `UNIT_OPT_home_sf`),
because their lists take less time at `-O0` than their optimization. The sync
unit's testbench compiles to one coroutine of about 16 MB of C++. Their tests
print the same lines and write the same coverage files on both builds.

`.ci/run` installs ccache, runs `lint` and `elab`, and then `coverage`,
`mutants`, `formal` and `reduced` one after another, each on every core.
`make coverage` runs every list of `make test` on the coverage builds, which
keep the assertions on, with the same pass criteria and summary line, so it
stands as the test run of CI and each list runs once. The performance
figures are counted in cycles and are the same on both builds. `make test`
runs the same lists on the plain builds. `make mutants` takes the unmutated
run of a row's test from the passing log of `make coverage` for the same list
line when that log is newer than every file of `rtl/`, `dv/` and the
`Makefile`, so in CI each unmutated test runs once, and otherwise runs it
itself.

```
make lint elab coverage mutants formal reduced
```

`.ci/run` must finish within two hours on a machine with two cores, so its
CPU time (user plus system) must stay under about 180 core-minutes. The run
of `.ci/run` on this release in a clean clone with an empty `HOME`, under
`/usr/bin/time` on an eight-core machine that was also running layout runs
and two syntheses, took 97.1 core-minutes of CPU time (5,415.6 s user,
410.3 s system) and 49 minutes 49 seconds of wall time: `coverage` 19
minutes, `mutants` 21, `formal` 1, `reduced` 7. It passed. On two cores it
is estimated at about 55 minutes, which has not been measured.

The changes were first measured on their own parts, on the same machine while
other jobs kept its load average between 25 and 40, so every figure in the
table carries that contention. CPU time is user plus system, from
`/usr/bin/time` or from the CPU line that Verilator prints at the end of a
test.

| part | measured with | before | after |
|------|---------------|--------|-------|
| coverage build of the top-level testbench | `make coverage` | 216.5 s | 190.4 s |
| four top-level tests on that build, both builds side by side, twice | `make coverage` | 8.39 s and 7.99 s | 8.48 s and 8.15 s |
| coverage build of the home node's top-level testbench | `make coverage` | 457.7 s | 346.2 s |
| four home node tests on that build, both builds side by side | `make coverage` | 21.3 s | 20.8 s |
| coverage build and list of the sync unit | `make coverage` | 341.2 s and 9.7 s | 113.2 s and 94.4 s |
| coverage build and list of the snoop filter's unit testbench | `make coverage` | 302.3 s and 2.3 s | 78.9 s and 16.9 s |
| `make coverage` whole, 217 passed, coverage figures as in Results | `make coverage` | 2,745 s (45.7 core-minutes) | not measured alone |
| unmutated runs of the rows' tests, 8 of the FAU and 10 of the home node | `make mutants` | 162 s | none after `make coverage` |
| M20 and M30 of `dv/mutants/mutants.tsv`, build and test, wall time | `make mutants` | wall-clock time-out after 900 s (not a kill) and 543 s | killed after 106 s and 101 s |
| FAU rows with two workers, baselines included | `make mutants` | 1,191 s (34 minutes) | not measured alone |

`make mutant-equiv` took 861.6 s of CPU time (829.3 s user, 32.3 s system),
651 s of it in the proof of M08 of `dv/mutants/home_mutants.tsv`. That proof
spends 378 s in Yosys reading and preparing the four copies of the line table
in its harness, 124 s building the solver's model and about 150 s in bounded
model checking. The proofs were not changed.

| target      | what it does                                                     |
|-------------|------------------------------------------------------------------|
| `lint`      | Verilator `-Wall` and slang on the shipped build of both blocks, waivers in `rtl/lint.vlt` |
| `elab`      | Yosys reads each whole block and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test`      | top-level and unit testbenches of both blocks, every list of `dv/tests/cases/` for the shipped build, and the known-issue lists (`*_known.list`), which it runs and reports without counting |
| `mutants`   | the planted faults of `dv/mutants/mutants.tsv` (FAU) and `dv/mutants/home_mutants.tsv` (home node), each on a copy of `rtl/`, and the equivalence proof of each row marked equivalent (`mutant-equiv`) |
| `formal`    | SymbiYosys proofs of `dv/formal/*.sby` at reduced sizes |
| `coverage`  | every list of `test` on builds with coverage, the FAU-plugged testbench included, and line and branch coverage of `rtl/` over them, at least 90% |
| `reduced`   | `lint` and `elab` of both blocks, the FAU's unit lists, `dv/tests/cases/top_reduced.list` and `dv/tests/cases/home_reduced.list` on the reduced-size build (`REDUCED=1`, in `build/reduced`) |
| `model`     | the four Murphi models, two of each block (outside CI)           |
| `synth-home` | synthesis of the home node, as `synth` does for the FAU (outside CI) |
| `synth`     | OpenROAD flow synthesis for ASAP7, timing before placement, paths between units and cells per unit (outside CI) |
| `pnr`       | OpenROAD flow layout of the reduced-size build, one run per module, and the figures of every run (outside CI) |
| `pnr-home`  | the same for the home node's reduced-size build, one run per unit (outside CI) |
| `gates`     | the reduced-size netlist in two top-level tests and a reset from unknown state (outside CI) |

## Results

Measured on this release with the make targets named. Targets are those of
the requirements.

| figure | target | measured | make target |
|--------|--------|----------|-------------|
| hot counter, 64 requesters on one 8-byte word, ops per cycle | at least 0.95 | 1.000 | `make test` (perf_hot_counter) |
| random lines, 60-cycle fill, ops per cycle | at least 0.45 | 0.490 | `make test` (perf_random_lines) |
| random lines, 96-cycle fill, ops per cycle | at least 0.45 | 0.484 | `make test` (perf_random_lines) |
| snoop to a line with 64 ops queued, cycles to the last answer beat | at most 24 | 15, and 14 with background traffic | `make test` (perf_snoop_latency) |
| snoop next to a hot row in one of its banks, worst of 12 snoops, cycles to the last answer beat | at most 24 | 17 and 16 (seeds 291 and 296) | `make test` (hot_row_bank) |
| snoop to a line with parked waiters while writes of its set are in flight, worst of 64 snoops, cycles from acceptance to the last answer beat | at most 24 | 17 on both seeds (461 and 462), with and without response credits | `make test` (perf_snoop_waiters) |
| store snoop read, `sched_store_snoop` to the first answer beat offered, slowest of the store unit test's listed seeds | at most 12, the store's share of the 24 | 11 shipped, 10 reduced | `make test`, `make reduced` (store unit test) |
| top-level and unit tests, shipped build | all pass | 119 passed, 0 failed (`top.list` 98, scheduler 1, store 11, sync 9) | `make coverage`, which runs the lists of `make test` |
| unit tests and short top-level lists of both blocks, reduced build | all pass | 69 passed, 0 failed | `make reduced` |
| SymbiYosys proofs, reduced build | all pass | all passed | `make formal` |
| planted faults | at most two waived | 29 killed, 1 proved equivalent, none waived | `make mutants` |
| RTL line coverage | at least 90% | 99.2% (481 of 485) | `make coverage` |
| RTL branch coverage | at least 90% | 99.5% (977 of 982) | `make coverage` |
| cover points of the test plan | every point reached or excluded with a reason | the check passed | `make coverage` |
| protocol model `fau_home` | no violation | 412,115 states, no error | `make model` |
| pipeline model `fau_pipe` | no violation | 677,724 states, no error | `make model` |
| setup slack before placement, slow corner, 2.5 ns clock | at least 0 | +253.0 ps (436,595 cells, 29 macros) | `make synth` |
| gate-level netlist, reduced size, `directed_amoadd` seed 1 and `rand_amoadd_few_lines` seed 11 | pass | not run on this release: the reduced netlist was synthesized, and the Verilator build of it stopped once on a testbench error since mended and was then killed when the machine ran out of memory | `make gates` |
| gate-level netlist from unknown state, control outputs after reset | known on every cycle | not run on this release | `make gates` |

The test, coverage, planted-fault, proof and reduced-build figures of both
blocks are from one run of `.ci/run` in a clean clone of this release's RTL
and tests, with an empty `HOME`. After that run only the README changed.
`make model` and `make synth` were run on this release's RTL.

## Layout runs

The whole block is too large for one layout run. The reduced-size build
(`FAU_REDUCED=1`) synthesizes to 176,910 cells, the shipped build to
438,778, and the flow routes about 30,000 cells an hour here. `make pnr`
therefore lays out the reduced-size build module by module, one run after
another: the scheduler, the synchronization unit, ingress, egress, the ALU,
the agent and the register file as units, and the store as its five
submodules, because its line-wide paths do not shrink with the table sizes.
Every run is below 40,000 cells before placement, and `PNR_RUNS` selects
runs. Each run times its ports with the budgets of `syn/constraint.sdc`,
counted from the clock pin of one of its own flops, so the parts of a path
between units add up to the period with a wire allowance of 100 ps per
crossing. The constraints and flow settings are described in
`doc/physical.rst`.

A unit's `rst_n` is the synchronized reset, driven by a flop of the
synchronizer, so every run gives it port delays like any other input and
times the recovery and removal of every flop that it resets, at both
corners. Only the false path from the block's own `rst_n` into the
synchronizer is left out, and only at the top of each block. `make pnr`
reports the worst recovery and removal slack of each run beside its setup
and hold slack, and a run with no timed reset pin fails. A run is clean when
every net is routed, the router reports no violation and no corner has
negative setup, hold, recovery or removal slack. A run that did not finish
is given with the figures of the last stage it completed, from the flow's
reports.

Runs of `make pnr` on this release's RTL and constraints, with the reset
timed:

| run | cells | macros | core area (um2) | utilization | WC setup | WC hold | WC recovery | WC removal | BC setup | BC hold | BC recovery | BC removal | DRC | unrouted | clean |
|-----|------:|-------:|----------------:|------------:|---------:|--------:|------------:|-----------:|---------:|--------:|------------:|-----------:|----:|---------:|-------|
| `fau_agent` | 11,790 | 2 | 4,932 | 43.5% | +431.4 | +18.4 | +994.2 | +38.0 | +681.1 | +0.9 | +1,094.7 | +35.3 | 0 | 0 | yes |
| `fau_ingress` | 13,492 | 9 | 8,935 | 42.8% | +131.0 | +72.0 | +953.6 | +105.2 | +357.8 | +7.4 | +1,065.2 | +76.6 | 0 | 0 | yes |
| `fau_alu` | 10,498 | 0 | 3,668 | 42.4% | +147.4 | +29.4 | +1,156.8 | +29.4 | +230.2 | +15.0 | +1,179.9 | +31.7 | 0 | 0 | yes |
| `fau_sched` | 12,595 | 0 | 3,965 | 41.3% | +202.8 | +23.4 | +804.9 | +23.4 | +365.9 | +16.0 | +1,000.9 | +29.6 | 0 | 0 | yes |
| `fau_regs` | 20,834 | 0 | 5,926 | 44.4% | +278.2 | +17.6 | +641.5 | +17.6 | +649.3 | +17.4 | +917.8 | +25.9 | 0 | 0 | yes |
| `fau_sync` | 26,163 | 2 | 13,360 | 40.6% | +369.8 | +44.3 | +864.2 | +44.3 | +797.1 | +18.4 | +1,017.8 | +44.3 | 0 | 0 | yes |
| `fau_store_fill` | 7,439 | 0 | 2,159 | 45.2% | +106.7 | +49.6 | +1,102.5 | +49.6 | +210.3 | +26.8 | +1,158.9 | +41.3 | 0 | 0 | yes |
| `fau_store_tags` | 11,309 | 8 | 7,900 | 41.6% | +11.8 | +36.2 | +735.7 | +36.2 | +160.2 | +11.8 | +965.5 | +35.6 | 0 | 0 | yes |

The `fau_sync` run above is its second attempt on this RTL; the detailed
router of the first was killed when the machine ran out of memory, and the
second resumed from the first one's global routing. Of the store's five
submodules, the fill and tags runs are clean; the runs of the partial sums,
the banks, the outbound path and `fau_egress` had not finished when this
release was made, and none of the older runs below timed the reset.

Runs of `make pnr` made before this release, under the port budgets of the
current constraints but with the false path from `rst_n` in every run, so
without reset timing, and on the RTL before this release's repairs. A run
that did not finish is given with the figures of the last stage it
completed.

| run | attempts | how far it got | figures | clean |
|-----|---------:|----------------|---------|-------|
| `fau_store_banks` | 3 | detailed routing, first pass at 30% (850 violations open) | after clock tree synthesis no setup violation and 3,421 hold buffers; after global routing worst setup slack +15.2 ps over both corners, no hold violation, 231 more hold buffers, 32% utilization | not finished |
| `fau_store_partial` | 2 | global routing | after clock tree synthesis, with the bank request and grant ports still at the default budget: worst setup slack -778.7 ps (`merge_ok`, 1,049 endpoints), no hold violation and no hold buffer, insertion delay 205 to 239 ps at WC | not finished |
| `fau_store_out` | 0 | not started | | not run |
| `fau_agent` | 2 | finished | 11,783 cells, 2 macros, core 4,932 um2, 43.5% utilization; WC setup +434.5, WC hold +17.2, BC setup +674.0, BC hold +0.5 ps, TNS 0; 0 DRC violations, 0 unrouted nets. The first attempt, on the RTL before the agent's two-entry slices, failed setup by 362.2 ps after clock tree synthesis on `agent_store_fill_valid` and was stopped in global routing | yes |
| `fau_ingress` | 1 | finished | 14,055 cells, 9 macros, core 8,940 um2, 43.2% utilization; WC setup +436.1, WC hold +73.1, BC setup +725.3, BC hold +1.6 ps, TNS 0; 0 DRC violations, 0 unrouted nets | yes |
| `fau_regs` | 1 | finished | 20,711 cells, no macro, core 5,888 um2, 44.5% utilization; WC setup +362.9, WC hold +46.0, BC setup +658.7, BC hold +12.7 ps, TNS 0; 0 DRC violations, 0 unrouted nets | yes |
| `fau_sync` | 3 | finished. The first attempt, under the port budgets before this release's splits, was stopped in detailed routing. The second routed with 0 DRC violations and failed setup by 388.0 ps at WC and 232.2 ps at BC on one endpoint, an ALU event (`alu_sync_evt`) through the unit into `sync_store_unwatch_valid` in the same cycle, which the RTL no longer has | 18,324 cells, 2 macros, core 10,710 um2, 40.6% utilization; WC setup +245.6, WC hold +44.7, BC setup +411.4, BC hold +14.2 ps, TNS 0; 0 DRC violations, 0 unrouted nets | yes |
| `fau_alu` | 1 | finished | 10,371 cells, no macro, core 3,573 um2, 42.6% utilization; WC setup +148.3, WC hold +57.4, BC setup +231.1, BC hold +14.4 ps, TNS 0; 0 DRC violations, 0 unrouted nets | yes |
| `fau_egress` | 2 | detailed routing: the router of the second attempt was stopped by the machine running out of memory at 10% of its first pass, and its restart from the stored global routing had not finished when this release was made | after global routing 18,335 cells, 42.1% utilization of a 6,190 um2 core, worst setup slack +431.0 ps and worst hold slack +20.0 ps, no setup or hold violation, no hold buffer | not finished |

The nine runs below were laid out before the current port budgets, with 500 ps
of external delay on every port counted from the ideal clock edge, and their
cells include the hold buffers that those port delays made necessary. Of
them, ingress, the register file, the agent, the synchronization unit and
the ALU were laid out again under the current constraints, and egress was
started (above). The register file needs 2,339 fewer cells than under the
earlier port delays.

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

Cells per unit before placement. The shipped size is from `make synth` on
the last release's RTL, the reduced size from the synthesis that `make gates`
ran in the release before it, the same flow run as `make synth FAU_REDUCED=1`.
Macros count as cells.

| unit | cells, reduced | flops | macros | area (um2) | cells, shipped | flops | area (um2) |
|------|------:|------:|-------:|-----------:|------:|------:|-----------:|
| `fau_ingress` | 10,612 | 1,596 | 9 | 3,535.8 | 11,820 | 1,772 | 4,120.4 |
| `fau_sched` | 13,965 | 1,681 | 0 | 1,818.7 | 103,688 | 10,398 | 12,611.8 |
| `fau_alu` | 9,750 | 1,836 | 0 | 1,443.1 | 9,990 | 1,883 | 1,494.7 |
| `fau_store` | 78,891 | 7,706 | 16 | 22,532.8 | 161,978 | 19,062 | 33,254.9 |
| `fau_store_tags` (tags and state) | 9,927 | 1,368 | 8 | 3,120.1 | 41,437 | 6,425 | 7,473.2 |
| `fau_store_banks` | 7,677 | 59 | 8 | 11,712.3 | 7,957 | 59 | 11,740.7 |
| `fau_store_fill` | 6,266 | 1,138 | 0 | 866.4 | 6,622 | 1,144 | 927.7 |
| `fau_store_partial` | 17,682 | 1,687 | 0 | 2,255.0 | 48,261 | 5,005 | 5,953.4 |
| `fau_store_out` (outbound path) | 37,339 | 3,454 | 0 | 4,579.1 | 57,701 | 6,429 | 7,160.0 |
| `fau_agent` | 10,372 | 2,228 | 2 | 1,990.9 | 23,377 | 4,665 | 3,890.8 |
| `fau_sync` | 18,601 | 3,144 | 2 | 4,261.0 | 92,405 | 10,133 | 13,822.4 |
| `fau_egress` | 17,413 | 3,442 | 0 | 2,495.9 | 17,429 | 3,442 | 2,506.5 |
| `fau_regs` | 17,271 | 3,033 | 0 | 2,373.5 | 18,032 | 3,037 | 2,431.6 |
| `fau_top` | 176,910 | 24,677 | 29 | 40,457.7 | 438,778 | 54,408 | 74,142.6 |

In the shipped build the scheduler's line table holds 89,399 of its cells. In
the reduced-size build the response queue of egress (16 responses in flops)
and the region table of the register file are as large as the scheduler,
because neither is scaled by `FAU_REDUCED`.

## Known issues

No known issue corrupts data, hangs the block or leaves out a feature of the
requirements.

- Five connections between units miss the default split of 1,200 ps on each
  side in `make synth`: scheduler to tags, tags to partial sums, ALU to tags,
  banks to scheduler and scheduler to ingress. Their
  largest parts lie on different ports or on paths through a third unit, so
  their ports now carry splits of their own that add up to the period with
  100 ps of wire per crossing (`doc/physical.rst`, Constraints and Paths
  between units). The largest parts are the scheduler's lookup into the tag
  RAM address (1,761 ps in the scheduler, 268 ps in the tags) and the
  release through the hit into the tags' way state (175 ps and 1,436 ps).
  The splits were checked against the worst path through every crossing pin
  of those ports in the full-size netlist before placement, and no module
  run has been made under them.
- Five more kinds of path passed a unit in the same cycle with no budget for
  the unit in the middle, each with at least 1,066 ps of slack in
  `make synth`. An ALU event no longer reaches the synchronization unit's
  unwatch, and the banks that refuse the ALU's read now leave the banks from
  a flop, so no bank request reaches the ALU in its cycle. Neither change
  alters what the block does in any cycle, because the tags keep a watched
  bit that is set and unwatched in one cycle, and the banks' flop holds what
  the ALU's own copy held. The figures of the top-level and store unit tests
  are the same as before. The ALU's stall through the
  scheduler, the dirty, watch and pending queries through the tags, the fold
  adders' partials through the partial sums and the snoop read announcement
  through the partial sums and the outbound path have splits of their own
  (`doc/physical.rst`, Paths between units). Their end parts were taken from
  the RTL, not measured. `make synth` and `make gates` were not run after
  these changes. The third run of `fau_sync` and the first of `fau_alu` under
  the current constraints are clean on this RTL, and no other module run has
  been made on it, so the new splits of the scheduler, the tags, the partial
  sums and the outbound path have not been checked in a layout run.
- `make pnr` is not clean on every module. Every run times the reset of its
  flops. On this release's RTL and constraints `fau_agent`, `fau_ingress`,
  `fau_alu`, `fau_sched`, `fau_regs` and `fau_sync` are clean (Layout runs),
  and so are `fau_store_fill` and `fau_store_tags`; the runs of
  `fau_store_partial`, `fau_store_banks`, `fau_store_out` and `fau_egress`
  had not finished when this release was made. Before this
  release these runs were made:
  - `fau_store_banks`: the first attempt stopped in floorplanning, because
    the power grid left an M2 channel above a macro unconnected with 2 um
    halos (PDN-0179). The second was stopped in clock tree synthesis when the
    budgets of the bank requests and grants were added, since the arbiter's
    request-to-grant path had no budget before. The third, with 4 um halos,
    reached detailed routing with no setup or hold violation after global
    routing. It was stopped at 30% of the router's first pass, at 12 GB of
    memory and with too little time left to finish.
  - `fau_store_partial`: the first attempt reached global routing and was
    stopped to correct the port list of the bank requests. Clock tree
    synthesis left no hold violation and added no hold buffer, where port
    delays counted from the ideal edge had needed 13,693 in the banks and
    27,839 in the outbound path. Setup failed by 778.7 ps on the lookups that
    the partial sums answer in the same cycle (`merge_ok`, `snp_acc`), which
    do not fit their budgets. The second attempt was stopped in
    floorplanning to free the machine for `make gates`.
  - `fau_store_out` was not run. It must run alone and needs more than an
    hour, and no such window was left.
  - Of the nine runs clean under the earlier port delays, `fau_ingress`,
    `fau_regs` and `fau_agent` were run again (see Layout runs). The second
    attempt of `fau_sync`, under this release's port splits, routed with no
    DRC violation and failed setup by 388.0 ps on one path that passed the
    unit in the same cycle, from an ALU event to the unwatch. That path was
    taken out of the RTL, and the third attempt is clean.
    `fau_egress` missed after two attempts: the first had not finished when
    the last release was made, and in the second the detailed router was
    killed when the machine ran out of memory. Its best figures are those
    after global routing, with no setup or hold violation (worst setup slack
    +431.0 ps, worst hold slack +20.0 ps).
- The line model of the scoreboard reports no serialization of a line's
  responses in a variant of `perf_snoop_waiters` with eight waiters per
  word (seeds 461 to 468 on this RTL), which is not in any list. A separate
  check of the dumped responses against the acceptance order found a legal
  serialization for every such line, so the model is wrong there: it keeps
  candidate orders with waiters it can no longer place until it exceeds its
  8,192 candidates, and it counts every waiter answered after the snoop
  toward its 64 late placements. A corrected model passed `top.list` and the
  variant but was not run through the planted faults and is not in this
  release. The listed test keeps at most two waiters per word.
- The scoreboard's check that a waiter whose word was changed is not
  answered RECHECK or TIMEOUT uses a non-returning operation only when the
  operation changes a word that holds A whatever the bytes outside the word
  hold. A MIN, MAX, MINU or MAXU on 8 bytes over a watched lower half, for
  example, is not used, because its effect depends on the upper half. In the
  runs of `top.list` no waiter answered RECHECK or TIMEOUT is still open to a
  later non-returning operation on its word when that operation is answered,
  so these runs pass without exercising that part of the check.
- `make gates` was not run to the end on this release. Its reduced-size
  netlist was synthesized, and the Verilator build of the netlist was killed
  when the machine ran out of memory beside layout runs.
- The three largest units are big for their job: the scheduler has 103,688
  cells, the store 161,978 and the synchronization unit 92,405 (`make synth`,
  before placement), mostly wide multiplexers over the 64 line-table entries,
  the 512 store locations and the 256 wait entries.
- `make synth` maps the design module by module. Flat synthesis did not
  finish: ABC mapping of the flattened netlist (about 358,000 generic cells)
  ran for 25, 40 and 75 minutes in three attempts without completing.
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
- Rows M05 and M10 of `dv/mutants/mutants.tsv` plant the same fault on the
  same line of `rtl/fau_store_out.sv` and differ only in spacing, so the 30
  rows hold 29 distinct faults. Both stay, since a row leaves the table only
  if it does not build or its line is gone.
- Mutant M26 is proved equivalent by a SymbiYosys comparison of the agent
  and its mutated copy from reset (`make mutant-equiv`), not by eqy. eqy
  compares partitions from any state of the mutated copy, and M26 is
  equivalent only in states reachable from reset.

## Home node

`fau_home_top` is a directory home node with a snoop filter for one slice of
the last-level cache, the first companion block of the FAU. Caching agents
ask it for lines with ReadShared and ReadOwn, it records in its snoop filter
which of the 64 agents hold each line, snoops the holders when another agent
asks, and reads and writes memory. The FAU plugs in as one agent by wiring.
It is a block of its own: package `rtl/fau_home_pkg.sv`, file list
`rtl/fau_home.f`, specification `doc/home_interface.rst`, microarchitecture
`doc/home_architecture.rst`, protocol models `doc/home_protocol.rst`, and its
own testbench (`dv/home`) and lists (`dv/tests/cases/home*.list`). It shares
only the RAM, FIFO, arbiter and reset synchronizer wrappers with the FAU, and
builds and tests without it. The home node is under development: the
features and results below are those that run today, and Known issues lists
what does not.

```
 request, CompAck, write-back             snoop response, snoop       APB
            |                                      |                  |
            v                                      v                  v
      fau_home_ingress                       fau_home_snoop      fau_home_regs
       | request buffer,                        ^    | hit data    error log,
       | CompAck      write-back beats          |    v             counters
       |         +----------------------> fau_home_data ------> fills
       v         |                          fill buffer,
      fau_home_table <-- write-back headers  write buffer
       | CAM, per-line queues,                 ^    |
       | one transaction per line, jobs        |    v
       v                                     fau_home_mem <----> memory
      fau_home_sf                             tracked writes
       4,096 entries, claims, sweep
```

### Features

Each feature is exercised by the tests named beside it against the testbench's
reference (a golden value per line, single writer and several readers over
the agents' states, every fill checked, every snoop sent to a holder on the
home's record, every request answered once).

| feature | tests |
|---------|-------|
| Request channel, 128-entry request buffer, per-line queues through a 64-entry line table with its CAM, served in arrival order | `one_line_64_agents`, `request_buffer_full`, `rand_few_lines`, `rand_64_agents` |
| Channel readies from flops: request and CompAck skid queues and a write-back beat queue in ingress, write-back headers queued in the data path | `request_buffer_full`, `write_buffer_full`, `rand_mem_backpressure`, every random test |
| Every row of the grant table (ReadShared and ReadOwn against no holder, sharers, another owner with hit or miss, the requester as owner) | `grant_*` (12 tests) |
| Snoop filter of 4,096 entries (512 sets of 8 ways) in 64 `fakeram7_128x64` macros through the wrapper, four banks, pseudo-LRU, claims, stale-read replay, oldest-first waiting allocations | `sf_same_set_consecutive`, `sf_same_set_full`, `sf_set_all_busy`, `sf_waiters_other_sets`, `set_zero_after_reset`, `rand_one_set`, `dv/unit/home_sf` |
| Snoop filter bank arbitration: an update held for one cycle behind the lookup in the input register, on that lookup's set or another set of its bank, and the sweep taking a bank ahead of a lookup past the empty input register | `update_hold_one_set`, `update_hold_two_sets`, `sweep_direct_lookup` (`dv/unit/home_sf`) |
| Snoop filter evictions of owned and shared lines, with the owner's write-back crossing the eviction's snoop, and the eviction pool | `evict_owned`, `evict_shared`, `sf_evict_owned`, `sf_evict_shared`, `evict_owned_crossing_wb`, `evict_pool_empty` |
| Write-backs that join a transaction, overtake their CompAck or take a write-back pool entry, with the recorded entry judging them | `wb_overtakes_compack`, `owner_rerequest_before_wb`, `owner_rerequest_behind`, `general_pool_full_wb`, `wb_pool_full`, `grant_owned_own_miss` |
| Snoop engine: fan-out to every holder, one snoop per cycle, each agent's targets in a round robin of its own, per-agent fabric readies with a snoop held on the channel until taken or for four cycles, response checks and hit data capture | `readown_many_sharers`, `grant_owned_shared_hit_keep`, `snoop_full_queues`, `snoop_ready_toggling`, `snoop_ready_random`, `snoop_entry_fairness`, `rand_64_agents` |
| Data path: two-beat fills and write-backs, 16-line write buffer, fill buffer per line table entry, copy of hit data for memory | `write_buffer_full`, `clean_wb_after_forward`, `rand_mem_backpressure` |
| Memory interface: 32 tracked writes, reads after every tracked write of their line, out-of-order read data, write responses from the cycle after beat 1 | `wb_then_reread`, `reread_behind_write`, `perf_random_grants`, `rand_mem_backpressure`, `rand_64_agents` and `rand_many_lines` with `+MEM_WRITE_LATENCY=1` |
| Agent reset: queued requests completed without a fill, the reset requester's transaction completed, snoops counted as answered, fills withdrawn, the sweep | `reset_agent_mid_traffic`, `reset_queued_request`, `reset_queued_rerequest`, `reset_queued_victim`, `reset_requester_owner_wb`, `reset_owner_snoop_pending`, `reset_owner_wb_pending`, `reset_owner_at_lookup`, `reset_requester_fill_pending`, `reset_wb_before_compack`, `reset_after_wb`, `reset_half_wb`, `reset_first_cycle`, `reset_holder_during_txn`, `plug_fau_reset`, `plug_fau_reset_async` |
| Agent reset with messages of the agent waiting between the ports and the line table, each with the outcome the specification gives for its place | `reset_request_in_skid`, `reset_requester_at_accept`, `reset_ack_at_accept`, `reset_ack_queued`, `reset_ack_leaving_queue`, `reset_wb_after_ack`, `reset_wb_queued`, `reset_overlap_other_wb`, `reset_owner_before_snoop` |
| Home reset with every agent, entered at a clock edge, `home_ready` 136 cycles after the release | `reset_home_mid_traffic`, `reset_home_async`, `reset_first_cycle`, `line_zero_after_reset` |
| Protocol errors logged (eight entries, lost count, interrupt), the message dropped, a failed snoop hit logged at its first beat only | `err_opcode`, `err_not_ready`, `err_ack`, `err_wb_owner`, `err_wb_beat`, `err_snp_id`, `err_snp_agent`, `err_snp_beat`, `err_snp_swept_beat_gap`, `err_log_overflow`, `err_log_same_cycle`, `err_lost_saturates` |
| APB4 register file with counters, described for software in `sw/fau_home_regs.h` | `regs_reset_values`, `regs_access`, `regs_counters` |
| The FAU's RTL plugged in as agent 0 with its own reference model, beside other agents, a monitor of where its misses spend their cycles, and the random-lines figure taken only over a whole window of nearly all misses | `plug_directed_amoadd`, `plug_rand_atomics`, `plug_shared_readers`, `plug_idle_fill_latency`, `plug_perf_random_lines` (`dv/tests/cases/home_fau.list`) |

Bound checkers in `rtl/chk/fau_home_*` run in every test: one per unit and
`fau_home_top_chk` on every port of the block. Seven SymbiYosys proofs at the
reduced size cover the memory interface's read order and tracked writes, the
snoop filter's claims, waiting list and issue bound, and the line table's one
entry per line and arrival order (`dv/formal/fau_home_*`, described in
`doc/verification.rst`).

### Results

| figure | target | measured | make target |
|--------|--------|----------|-------------|
| uniform random requests over 8,192 lines from 64 agents, each with a 16-line cache that writes back its victims, at most 4 requests outstanding, half of them ReadOwn, 40-cycle memory, grants per cycle | at least 0.45 | 0.476 | `make test` (perf_random_grants) |
| first fill beat of a request for an unheld line, idle home, cycles after acceptance | at most 52 (memory 40 plus 12) | 52, and 52 with the FAU as requester | `make test` (perf_first_fill, plug_idle_fill_latency) |
| 64 agents asking for ownership of one line | served in arrival order | in arrival order, 38.9 cycles per grant | `make test` (one_line_64_agents) |
| FAU random lines through the home, ops per cycle | at least 0.45 | 0.466 to 0.472 on seeds 1 to 16 (mean 0.468), of which seeds 1 to 5, 13 and 14 are in `dv/tests/cases/home_fau.list` | `make test-home` (plug_perf_random_lines), seeds 1 to 16 on the plugged testbench of `make test` |
| home node tests | all pass | 136 passed, 0 failed (16 snoop filter unit, 101 top-level, 19 with the FAU plugged in) | `make coverage`, which runs the lists of `make test-home` |
| RTL line coverage | at least 90% | 99.2% (397 of 400), the FAU-plugged testbench included | `make coverage` |
| RTL branch coverage | at least 90% | 99.7% (780 of 782) | `make coverage` |
| cover points of the test plan | every point reached or excluded with a reason | the check passed | `make coverage` |
| SymbiYosys proofs, reduced build | all pass | all passed | `make formal` |
| message model `fau_home_node` | no violation | 443,682 states, no error | `make model` |
| pipeline model `fau_home_pipe` | no violation | 734,042 states, no error | `make model` |
| planted faults of `dv/mutants/home_mutants.tsv` | every row killed or proved equivalent, at most two waived | 24 killed, 6 proved equivalent, none waived | `make mutants` |
| setup slack before placement, slow corner, 2.5 ns clock | at least 0 | -164.1 ps (635,028 cells, 72 macros, total -17,735.4 ps), missed, see Known issues | `make synth-home` |

Cells per unit before placement, from the last run of `make synth-home` before this release, at
the shipped size. Macros count as cells.

| unit | cells | flops | macros | area (um2) |
|------|------:|------:|-------:|-----------:|
| `fau_home_ingress` | 36,549 | 3,845 | 0 | 4,336.6 |
| `fau_home_table` | 364,251 | 23,608 | 0 | 40,926.4 |
| `fau_home_sf` | 74,171 | 11,865 | 64 | 32,261.2 |
| `fau_home_snoop` | 104,219 | 12,350 | 0 | 13,309.9 |
| `fau_home_data` | 13,310 | 2,482 | 8 | 3,920.3 |
| `fau_home_mem` | 43,072 | 8,489 | 0 | 6,413.5 |
| `fau_home_regs` | 5,727 | 698 | 0 | 721.5 |
| `fau_home_top` | 641,337 | 63,348 | 72 | 101,896.1 |

The snoop filter's update queue was also measured on the snoop filter alone
at the shipped size, with the flow settings of
`syn/home_config.mk` and the port budgets of `syn/constraint.sdc`: +201.0 ps
of worst setup slack and 74,070 cells with 64 macros. Its worst path runs
from the lookup input past the empty input register into the row address of
a bank macro, and the worst path from the queue has +334.0 ps. Unit runs are
made by the flow's own make with `DESIGN_NAME` set to the unit and have no
make target of the project.

### Layout runs

The reduced-size home node synthesizes to 205,068 cells with 72 macros
(`make synth-home REDUCED=1`), too many for one layout run. `make pnr-home`
lays it out unit by unit through the same flow, from `syn/home_config.mk` and
`syn/constraint.sdc`, one run after another, and prints the figures of every
run as `make pnr` does. `PNR_HOME_RUNS` selects runs. The ports of each run
carry the budgets of `syn/constraint.sdc`, so the parts of a path between
units add up to the period with 100 ps of wire per crossing
(`doc/physical.rst`). The snoop filter's run holds its tag, state and
presence arrays in 64 `fakeram7_128x64` macros through `fau_ram_1p`, of which
the reduced build uses 4 rows each. The line table has 96,958 cells at the
reduced size, more than a run takes, so it is not in the default list and has
no run. `doc/physical.rst` gives the cells of its parts and what a layout in
submodule runs needs.

Cells per unit before placement at the reduced size, from
`make synth-home REDUCED=1` on the RTL that the runs below were made
from. Macros count as cells.

| unit | cells | flops | macros | area (um2) |
|------|------:|------:|-------:|-----------:|
| `fau_home_ingress` | 12,968 | 2,051 | 0 | 1,726.4 |
| `fau_home_table` | 96,958 | 6,428 | 0 | 10,941.5 |
| `fau_home_sf` | 31,506 | 4,475 | 64 | 26,172.8 |
| `fau_home_snoop` | 29,610 | 3,846 | 0 | 3,905.4 |
| `fau_home_data` | 12,776 | 2,418 | 8 | 3,667.4 |
| `fau_home_mem` | 15,693 | 3,103 | 0 | 2,282.9 |
| `fau_home_regs` | 5,519 | 693 | 0 | 722.0 |
| `fau_home_top` | 205,068 | 23,025 | 72 | 49,425.1 |

Runs of `make pnr-home` on this release's RTL and constraints, with the
reset timed as for the FAU and the same meaning of clean:

| run | cells | macros | core area (um2) | utilization | WC setup | WC hold | WC recovery | WC removal | BC setup | BC hold | BC recovery | BC removal | DRC | unrouted | clean |
|-----|------:|-------:|----------------:|------------:|---------:|--------:|------------:|-----------:|---------:|--------:|------------:|-----------:|----:|---------:|-------|
| `fau_home_regs` | 6,277 | 0 | 1,923 | 41.7% | +115.3 | +41.9 | +888.4 | +41.9 | +158.6 | +15.6 | +1,042.8 | +37.9 | 0 | 0 | yes |
| `fau_home_mem` | 16,248 | 0 | 5,679 | 42.1% | +221.8 | +20.0 | +979.8 | +20.0 | +336.9 | +15.6 | +1,064.9 | +29.5 | 0 | 0 | yes |
| `fau_home_ingress` | 13,961 | 0 | 4,308 | 42.7% | +6.0 | +22.4 | +845.1 | +22.4 | +219.8 | +17.2 | +1,024.3 | +28.3 | 0 | 0 | yes |
| `fau_home_data` | 15,119 | 8 | 9,213 | 42.8% | +8.6 | +43.0 | +901.2 | +43.0 | +167.3 | +16.0 | +1,059.9 | +32.8 | 0 | 0 | yes |

The data path's run above is its second attempt on this RTL. The first
missed hold at BC by 2.1 ps (total -7.2 ps) on the write buffer macros' data
pins after detailed routing; the second repairs hold with 30 ps of margin
(`syn/home_config.mk`) and is clean.
The snoop engine's run on this release's RTL, with its per-agent target
pointers, was in detailed routing when the release was made, and the snoop
filter's run was not started. Its earlier attempts on the channel-hold RTL
reached detailed routing with +101.6 ps after global routing.

Runs of `make pnr-home` made before this release, without reset timing and
on the RTL before this release's repairs:

| run | attempts | how far it got | figures | clean |
|-----|---------:|----------------|---------|-------|
| `fau_home_data` | 2 | finished. The first attempt reached detailed routing with no setup or hold violation after global routing (worst setup slack +6.2 ps on `data_ingress_wb_ready`) and its router was killed when the machine ran out of memory, at 6.1 GB of its own. The second restarted the detailed router from the first attempt's global routing on the same RTL and settings | 15,184 cells, 8 macros, core 9,213 um2, 42.9% utilization; WC setup +10.8, WC hold +39.8, BC setup +168.1, BC hold +2.2 ps, TNS 0; 0 DRC violations, 0 unrouted nets | yes |
| `fau_home_sf` | 2 | global routing. The second attempt was stopped at the start of detailed routing to free its layout slot for the register file's run | after global routing 59,591 instances with tap cells, of them 13,735 hold buffers, 64 macros with 2 um halos, core 68,337 um2, 43.0% utilization, no routing overflow; worst setup slack -100.9 ps (WC) and total -256.5 ps on 3 endpoints, worst hold slack -30.0 ps (BC) on 38 endpoints. After detailed placement the worst setup slack was +7.3 ps, and after clock tree synthesis +25.5 ps with no hold violation. The failing path enters at `table_sf_update` and passes the sweep's bank choice and the direct lookup's bank check into a macro address pin. The first attempt, on the snoop filter RTL before this release's changes and with the lookup ports at the default budget, missed setup by 295.1 ps after placement (total -305,038 ps on 1,426 endpoints) on `table_sf_lookup_valid` and was stopped. Both attempts were made on the snoop filter RTL before its update queue, which now takes every update into flops before it reaches a bank | no |
| `fau_home_snoop` | 1 | global routing, stopped at the start of detailed routing because setup was missed and no time was left for the router | 29,012 instances at floorplan, core 9,521 um2, 40.1% utilization. Worst setup slack -3.7 ps after detailed placement and +1.0 ps after clock tree synthesis (3 buffers, no hold violation), and -5.2 ps at WC after global routing on one endpoint, after the repair of seven (5 buffers and 1 hold buffer), worst hold slack +10.3 ps (BC). The failing path runs from `agent_home_snp_ready` through the snoop taken into the lost flags of every entry (`lost_q`). The RTL was changed after this attempt so that the snoop taken no longer reaches the lost check, and has not been laid out | no |
| `fau_home_mem` | 1 | detailed routing, first pass done with 3,478 violations open. The router was killed by the machine running out of memory at 6.05 GB of its own in its second pass | 15,571 instances at floorplan, core 5,679 um2, 40.1% utilization. Worst setup slack +229.2 ps after detailed placement, +217.0 ps after clock tree synthesis with no hold violation and no hold buffer, and +183.2 ps after global routing with no setup or hold violation, worst hold slack +20.6 ps (BC) | not finished |
| `fau_home_regs` | 1 | finished | 6,271 cells, no macro, core 1,923 um2, 41.7% utilization; WC setup +117.3, WC hold +48.5, BC setup +159.9, BC hold +14.7 ps, TNS 0; 0 DRC violations, 0 unrouted nets | yes |
| `fau_home_ingress` | 1 | detailed routing, stopped at half of the router's second pass (3,944 violations after the first, 3,047 open) because no time was left | 13,029 instances at floorplan, core 4,308 um2, 40.1% utilization. Worst setup slack -63.1 ps after detailed placement, +0.9 ps after clock tree synthesis with no hold violation, and -0.3 ps at WC after global routing on one endpoint, worst hold slack +16.1 ps (BC). The failing path runs from `agent_home_ack` through the agent's ready (`agent_home_ready`) into `ingress_table_ack_valid`, which has 450 ps in ingress | no |
| `fau_home_table` | 0 | not started, over 40,000 cells at the reduced size | 96,958 cells before placement | not run |

### Known issues

- The home node does not meet 400 MHz before placement. Whole runs of
  `make synth-home` at the shipped size gave -492.8 ps of worst setup slack
  (635,664 cells) on the RTL before the line table's write-back header change,
  -228.9 ps (635,066 cells, total -23,735.0 ps) after it, and -283.5 ps
  (641,337 cells, total -37,205.7 ps) on the RTL before this release's snoop
  engine changes and -164.1 ps (635,028 cells, total -17,735.4 ps) on this
  release, with the
  snoop filter's update queue and the snoop engine's lost check change. In
  the first, the worst path ran from the
  line table's write-back header stage (`wb1_q`, fan-out 201) through the OR
  of every transaction's join, keep and hold answers back into the command
  flops of every transaction, and ingress into the line table failed by
  -392.0 ps on the same OR. The entry that matches a header now takes it on
  its own answer, a dropped header waits for the release and error ports,
  and the header ready has a flop of its own. In the second and third runs
  the worst path runs from the header's agent (`wb1_q`, fan-out 199) through a
  transaction's wait for its reset requester's write-back and the line
  table's update pick into that transaction's state, and ingress into the
  line table misses by -117.1 ps (-88.3 ps in the last run). Every other
  connection between units has positive slack, the smallest +49.2 ps
  (+52.4 ps in the last run) from the header stage's valid through ingress
  back into the request CAM. The line table alone at the shipped size
  (the flow's own make with `DESIGN_NAME=fau_home_table` and
  `syn/timing.tcl`) gave -568.7 ps against its port budgets, from the header
  stage's valid (fan-out 141) through the write-back allocation into the
  request ready (`table_ingress_req_ready`, 1100 ps in the table). Both need
  the stage's valid and the agent compare of the header taken from flops of
  their own.
- A write-back header that the line table drops waits in its stage while an
  entry wants the release port, or the error port when the drop is logged.
  The wait ends because no write-back is taken while the stage is full, so the
  releases dry up, but no directed test drives it.
- The snoop filter's unit testbench fails when it runs every test in one
  sequence (an empty test name, seed 1), as the planted faults of
  `dv/unit/home_sf` run it. In `sweep_direct_lookup` a lookup of set 273 is
  replayed once when the sweep writes its set and takes 8 cycles against the
  test's bound of 4, which does not allow for that replay. The test passes
  alone on seeds 1, 2, 3, 16, 21 and 22. `make mutants` does not see it,
  because it takes the unmutated run of such a row from the log of the list's
  first line in `make coverage` (`random`, seed 1), which is not the sequence
  that the planted faults run. The eight rows on that testbench (M01, M09,
  M13, M16, M17, M19, M25 and M29) fail on their own errors at cycles 11 to
  36,380, before the unmutated sequence reaches its failure at cycle 46,334,
  so their kills stand.
- M33 of `dv/mutants/home_mutants.tsv`, a waiter flag that the snoop filter's
  waiting list leaves set in a served slot, is caught by no test and is
  proved equivalent under an assumption on the waiting list's inputs: a
  lookup flagged as a waiter reaches the compare stage only after the list
  issued its entry as a waiter, once per issue. This holds because the line
  table keeps at most one lookup of an entry in the snoop filter, which was
  read from the RTL and is not proved. The proof of M08 assumes that nothing
  reaches the line table in the first cycle after reset, which holds because
  every channel waits for `home_ready`.
- The line table is large for its job: 358,962 of the home node's 626,256
  cells in the last `make synth-home`, mostly the 64 transaction instances
  with their recorded 64-agent entries and the 64-way picks. After the split
  `fau_home_table.sv` has 748 lines and `fau_home_table_txn.sv` 651, of which
  about 250 and 160 are declarations and port connections.
- Of the home node's proofs, the two of the line table are bounded (depths 9
  and 7) and do not reach a full line table. The order among several waiters
  of one set, the snoop engine, the data path, ingress and the register file
  have no proof.
- Of the home node's layout runs, those of the register file, the memory
  interface and ingress are clean on this release's RTL and constraints, with
  the reset timed, and so is the data path's second attempt, which repairs
  hold with 30 ps of margin after the first missed hold at BC by 2.1 ps. The
  snoop engine's run on this RTL had not finished when this release was made;
  its earlier second attempt, on its new channel hold, had no setup or hold
  violation after global routing (+101.6 ps) and its detailed router was
  killed when the machine ran out of memory. The snoop filter's second
  attempt, with the lookup ports budgeted as flop outputs, met setup
  and hold after placement and clock tree synthesis, failed setup by 100.9 ps
  and hold by 30.0 ps after global routing, and was stopped before detailed
  routing. Its failing path ran from the update port through the sweep's bank
  choice and the direct lookup's bank check into the macro address. Both of
  its attempts were made on the RTL before the snoop filter's update queue,
  which now takes every update into flops before it reaches a bank, and no
  run has been made on the queue. Ingress missed setup by 0.3 ps after global
  routing on its 450 ps part of the CompAck valid (`agent_home_ack` through
  the agent's ready into `ingress_table_ack_valid`) and was stopped in
  detailed routing. The line table (96,958 cells at the reduced size,
  `make synth-home REDUCED=1`) is over the size of a run. It can be laid out
  in submodule runs once its own logic is a module, its inner connections
  have budgets and its outbound part gets a core that holds 8,682 port bits
  (`doc/physical.rst`).
  The snoop engine alone at the reduced size, synthesized by the flow's own
  make, gave +340.3 ps of worst setup slack before placement, with the path
  from `agent_home_snp_ready` to the take flop at +933 ps.
- A snoop that is not taken stays on the channel for up to four cycles
  before the next snoop is shown, so an agent whose snoop queue is full holds
  the snoops of other agents back by up to four cycles each time it comes
  round.
- The snoop filter's updates wait in a four-slot queue, release their claim
  as they are taken and give way once to the lookups of their bank, and the
  sweep takes its bank ahead of a lookup that skips the input register. No
  directed test fills the queue, and none makes the two cases that the queue
  had to handle (`doc/design_review.rst`, HREV-5): an entry that claims a way
  of another set while its own update still waits, and a waiting update that
  names an agent being swept. The queue runs in every test with traffic,
  `plug_perf_random_lines` most of all, with the snoop filter's checker and
  its queue assertions bound, and the three snoop filter proofs pass with it.
  The pipeline model `fau_home_pipe` has the queue with its four slots, the
  give-way mark, the claim released at take, the replay of lookups behind a
  waiting update and the removal of swept agents. With one set and one bank
  it never holds more than two updates, so its ready never falls, and it
  reaches neither case. A waiting update replays every lookup of the one
  set, and the sweep never reads the bank while a write waits
  (`doc/home_protocol.rst`).
- Both home protocol models are small (three agents and two lines, one set
  of two ways), and leave out beats, memory order, the write buffer, the home
  reset and the order among several waiters of one set
  (see `doc/home_protocol.rst`). The message model has one place of each
  kind between the agent ports and the line table and two requests in a
  run. It never reaches the order in which another agent's write-back header
  waits in the line table's header stage while a reset requester's
  transaction waits for its own write-back. No legal sequence that reaches
  it has been found, and the test `reset_overlap_other_wb` makes it with a
  write-back from an agent that does not own the line.
