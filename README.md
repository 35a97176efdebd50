# Ferrierite-LL

Ferrierite-LL is the module-side link layer of a persistent-memory module. It
runs eight PHY lanes at 20 Gb/s with 256-byte flits, corrects any single-lane
burst of up to 57 bits with eight interleaved RS(32,29) codewords over
GF(2^8), and checks a CRC-32 after correction. An uncorrectable flit is never
replayed: the link goes viral, fences persistence at the last clean flit and
resynchronizes credits and sequence numbers. Lane degrade and credit
repartition happen under live traffic. The block runs on one clock at 333 MHz
and is written in SystemVerilog for the ASAP7 PDK.

The repository also holds the first companion block, the persistence-domain
controller `fer_pdc`: the module's energy-backed write buffer, which serves
reads, completes persistence barriers and drains every released write to
the media within the hold-up energy when power fails. It is usable alone and
shares only the RAM and synchronizer wrappers with the link.

## Link

```
                      +----------------------------------------------------+
 media response ----->| fer_tx_packer -> fer_fec_enc -> fer_lane_tx        |----> PHY transmit
                      |      ^    ^                         ^ viral        |      (4 or 8 lanes)
                      |      |    |   fer_contain ----------+              |
                      |      |    |       ^  |                             |
 media request  <-----| fer_rx_unpack <- fer_rx_check <- fer_fec_dec <-    |<---- PHY receive
 commit port    <-----|  (fer_rx_credit)      |          fer_lane_rx       |
                      |                  fer_reconfig <------'             |
 APB4, irq     <----->| fer_csr (registers, counters, error log)           |
                      +----------------------------------------------------+
```

### Features

| feature | where | top-level tests |
|---|---|---|
| three classes (request, response, persistent flush), slot packing, NOP and control flits, per-class credit gating | `fer_tx_packer` | `top_traffic`, `top_throughput` |
| lane striping at x8 and x4, alignment markers, marker lock, 128 UI deskew, any-4-of-8 remap | `fer_lane_tx`, `fer_lane_rx`, `fer_lane_rx_lane` | `top_skew`, `top_remap`, `top_standby_skew` |
| RS(32,29) SSC-DSD code, single-symbol correction with lane attribution, fixed latency | `fer_fec_enc`, `fer_fec_dec` | `top_burst`, `top_latency` |
| CRC-32 after correction, sequence check, verdict | `fer_rx_check` | `top_contain_crc`, `top_contain_sequence` |
| slot buffer in a 1R1W RAM, media request stream, commit port, credit return | `fer_rx_unpack`, `fer_rx_credit` | `top_traffic`, `top_flush_stall`, `top_fence_wrap` |
| viral containment, fence at the last clean sequence, resync handshake, bring-up drain | `fer_contain` | `top_uncorrectable`, `top_resync_order`, `top_ack_lost`, `top_reset` |
| lane health windows, degrade, agreed switch, recovery remap through markers, loss of lock by silence | `fer_reconfig`, `fer_lane_rx_lane` | `top_health_degrade`, `top_degrade`, `top_sw_switch`, `top_recovery`, `top_switch_window`, `top_valid_stuck_active`, `top_marker_pair` |
| bring-up with a lane dead from reset in either direction or trailing the others past its FIFO, status and interrupt for fewer than four lanes | `fer_lane_rx`, `fer_reconfig` | `top_bring_dead_rx3`, `top_bring_dead_tx5`, `top_bring_dead_both`, `top_bring_block_reset_2`, `top_bring_slip_rx4`, `top_slip_active`, `top_bring_short`, `top_bring_short_x4`, `top_bring_no_recovery` |
| credit repartition by withholding | `fer_rx_credit` | `top_shrink_full`, `top_shrink_grow`, `top_repartition_contain` |
| APB4 registers, shadow commit, first-error log, counters, interrupt | `fer_csr`, `fer_csr_events`, `fer_csr_log`, `include/fer_regs.h` | `top_bringup`, `top_burst`, `top_bring_short`, `top_switch_dropped` |

The build has one default (`NUM_LANES` 8, `SLOT_DEPTH` 128). The shipped
builds are 8 lanes with 64, 128, 192 and 256 slots, and 4 lanes with 128
slots.

## Persistence-domain controller

```
                 +-------------------------------------------------------------+
 request  ------>| fer_pdc_intake --> fer_pdc_buffer (entries, data RAM) ----+ |
 commit   ------>|                      |        |                          | |
                 |                      |   fer_pdc_drain (issue, retries) -+-|----> media command
                 |        fer_pdc_flush <+        ^                           |<---- write acknowledge
 response <------| fer_pdc_read (hits, misses, response RAM) <---------------|<---- read data
                 | fer_pdc_energy (capacity, usage)   fer_pdc_pfail (record) |<---- pf_i, holdup_low_i
 APB4, irq <---->| fer_pdc_csr (registers, counters, error log)              |----> pf_active_o, pf_done_o
                 +-------------------------------------------------------------+
```

### Features

| feature | where | top-level tests |
|---|---|---|
| one ordered request stream of writes, reads and flushes at one per cycle, admission by space only | `fer_pdc_intake` | `pdc_budget_write_rate`, `pdc_budget_read_rate`, `pdc_p1_unreleased_burst` |
| circular write buffer with newest and newest-released flags per line, commit and discard as parallel flag copies, hit holds, in-order retirement of out-of-order outcomes | `fer_pdc_buffer` | `pdc_same_line`, `pdc_p8_discard_lookup`, `pdc_p9_hit_reuse`, `pdc_p10_commit_lookup` |
| in-order drain at one line per cycle, retries ahead of new issues, superseding by an issued younger write, lost writes, read-miss marks, media arbitration with drain priority | `fer_pdc_drain` | `pdc_p2_miss_order`, `pdc_p3_supersede_ok`, `pdc_p3_supersede_lost`, `pdc_p13_retry_offered`, `pdc_budget_commit_latency` |
| read hits from the buffer, misses to the media with `READS` in flight, response RAM, response arbitration | `fer_pdc_read` | `pdc_budget_hit_latency`, `pdc_budget_miss_latency`, `pdc_p7_read_after_loss`, `pdc_p11_miss_discard` |
| flush queue with the protected and media rules, failure of every waiting flush at a discard or a loss | `fer_pdc_flush` | `pdc_p6_flush_fail_all`, `pdc_budget_flush_latency` |
| shadowed energy settings, capacity by an iterative divider, usage, protection | `fer_pdc_energy` | `pdc_budget_change`, `pdc_p15_budget_short`, `pdc_energy_ledger` |
| power-fail sequence (stop, drain, record, done), filters, deadline and hold-up-low aborts, retry reserve, shutdown record with its CRC-32 | `fer_pdc_pfail`, `fer_pdc_drain` (retry reserve) | `pdc_pf_deadline`, `pdc_pf_holdup_low`, `pdc_p4_retry_reserve`, `pdc_p14_pf_at_reset`, `pdc_budget_record_latency`, `pdc_random_abort` |
| wait for `mc_idle_i` after a reset alone, with commands of the media kept | `fer_pdc_drain` | `pdc_p5_reset_inflight` |
| APB4 registers, shadow commit, counters, first-error log, interrupt | `fer_pdc_csr`, `include/fer_pdc_regs.h` | `pdc_registers` |

The default build has `DEPTH` 128, `ADDR_W` 34, `TAG_W` 10, `READS` 32 and
`FLUSHES` 16. The tests run the default build and `DEPTH` 64 and 256, and
lint and elaboration also take `DEPTH` 192 and the smallest and largest
widths of every parameter.

## Repository

| path | contents |
|---|---|
| `rtl/` | the RTL, `fer_link.f` and `fer_pdc.f` (every build of each block) and `macros.f` (simulation models of the register-file macros) |
| `include/fer_regs.h`, `include/fer_pdc_regs.h` | register headers for software |
| `dv/unit/` | unit testbenches |
| `dv/top/` | the link's top-level testbench: host link model, lane channel, media and APB models, reference model |
| `dv/top/pdc/` | the controller's top-level testbench: request, media, hold-up supply and APB models, reference model, invariant monitor |
| `dv/mutants/` | mutant tables of each block (deliberate test bugs) and their draw script |
| `formal/` | proof jobs and properties |
| `model/` | Murphi models of the link protocol and of the controller's ordering rules |
| `syn/` | constraints and layout settings |
| `doc/` | specification and reference manual (reStructuredText) |
| `tools/` | everything that names the synthesis, layout, simulation and equivalence tools, with their versions |

## Running

The test command, which CI runs, is:

```
make lint test elab mutants coverage formal
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on every shipped build of both blocks, waivers with reasons in `rtl/lint.vlt` |
| `test` | every unit and top-level test in the simulator on fixed seeds, with assertions on; prints `N passed, N failed`. Each top-level run prints what its checkers compared and fails when a check it depends on never ran, and a run listed in `dv/known_failing.txt` is excused only when a check failed |
| `elab` | synthesis elaboration of every shipped build of both blocks, refusing latches, loops and undriven or multiply driven nets |
| `mutants` | the 30 rows of `dv/mutants/table.tsv` (link) and the 30 of `dv/mutants/pdc_table.tsv` (controller), each applied to a copy of `rtl/` and run against its test |
| `coverage` | the tests under Verilator with line and branch coverage |
| `formal` | the proofs in `formal/` |
| `model` | the Murphi models of both blocks on two verifier threads (needs the Debian package `rumur`), outside CI; `model-liveness-full` checks the containment model's liveness at full size and `model-variants` each rule choice set back, also outside CI |
| `synth` | synthesis of the link's default build at the slow corner; `SYNTH_BUILD=4x128` takes the 4-lane build, and `SYNTH_BLOCK=pdc` the controller's default build |
| `gls` | after `make synth`, the link's `top_traffic` and `top_reset_known` on its synthesized netlist from unknown values; with `SYNTH_BLOCK=pdc`, after `make synth SYNTH_BLOCK=pdc`, the controller's `pdc_pf_unreleased` and `pdc_reset_known` on its netlist; outside CI |
| `regress` | the link's random mixed-event test on 200 seeds from seed 1 (`REGRESS_SEEDS`, `REGRESS_FIRST`, `REGRESS_BUILD`), listing failing seeds and coverage holes, outside CI |
| `pdc-regress` | the controller's random test on 50 seeds from seed 1 (`PDC_REGRESS_SEEDS`, `PDC_REGRESS_FIRST`, `PDC_REGRESS_DEPTH`), outside CI; with `'pdc_random_sweep_d128.args=+test=random +abort_mix'` (the depth as in `PDC_REGRESS_DEPTH`) its power failures are aborted too |
| `pnr` | place and route of the link's default build, or with `SYNTH_BLOCK=pdc` of the controller's, then equivalence of the routed netlist, outside CI |

`.ci/run` installs what a fresh machine lacks (make, the C++ compiler, pip
and the PyPI package `galois`, used by the codec test to build its vectors),
stops if a tool of the flow is missing, and runs the test command with
`make -k -j$(nproc)`. It repeats the summary line of every target at its end
and exits non-zero if any target failed. `make regress SIM=verilator` runs
the sweep in Verilator, and `make coverage` should be given `-j`, because the
Verilator builds compile their C++ within make's job slots. The tools and the
commands behind each target are described in `tools/README.rst`.

## Measured results

### Link

The figures below were measured on the default build unless the row says
otherwise, on the design as it stands in this repository. Latencies are the
same in the simulator and in Verilator. Occupancy and switch times differ
slightly between them, because the two draw different random numbers from
one seed, and the simulator's figures are given.

| figure | target | measured | make target |
|---|---|---|---|
| received flit's last word to its first slot on the media request stream | exactly 10 cycles | 10 in every sample, corrected or not, at x8, at x4, with the most skewed lane on standby and with a silent standby lane | `make test` (`top_latency`, `top_latency_x4`, `top_standby_skew`, `top_valid_stuck_standby`) |
| slot accept to first transmit word | at most 6 cycles | 6 at worst | `make test` (`top_latency`, `top_latency_x4`) |
| uncorrectable flit to viral in an outgoing header | at most 16 cycles | 12 at worst, at x8 and at x4 with a marker and a PHY gap in the window | `make test` (`top_viral_sweep`, `top_viral_sweep_x4`) |
| slots carrying payload, all classes saturated, x8, 128 slots, credit loop of 117 to 123 cycles | at least 96% | 100% each way | `make test` (`top_throughput`) |
| the same with 64 slots | near 76% expected | 74.5% toward the block, 99.8% from it | `make test` (`top_throughput_d64`) |
| x8 to x4 degrade under full load, from the grant | within 1,000 cycles | 191 to 263 (host request), 197 to 235 (lane health) | `make test` (`top_degrade`, `top_health_degrade`) |
| silent active lane to the link active on four lanes | | 829 cycles | `make test` (`top_valid_stuck_active`) |
| end of reset to the link active, one lane dead or silent from reset toward the block, toward the host, or one each way | at most 3,600 cycles | 2,239 (toward the block, lanes 0, 3 and 7, and lane 3 silent), 2,235 (toward the host), 2,248 (each way) | `make test` (`top_bring_dead_rx0`, `top_bring_dead_rx3`, `top_bring_dead_rx7`, `top_bring_silent_rx3`, `top_bring_dead_tx5`, `top_bring_dead_both`) |
| end of a reset of the block alone to the link active, host on 0x0F, lane 2 toward the block dead from the reset, nine host marker phases | at most 3,600 cycles | 2,311 to 3,334 | `make test` (`top_bring_block_reset_0` to `top_bring_block_reset_448`) |
| end of reset to the link active, lane 4 toward the block 14 words behind the others, alone and beside dead lane 3 | at most 3,600 cycles | 2,268 (alone, on 0x0F), 2,268 (beside lane 3, on 0x27) | `make test` (`top_bring_slip_rx4`, `top_bring_slip_dead`) |
| active lane 4 slipping 14 words under traffic at x8 to the host on four lanes | | 1,281 cycles, one episode | `make test` (`top_slip_active`) |
| end of reset to the link active, one lane toward the block dropping its lock after every second marker (lanes 0 and 5, beside dead lane 3, for 10 markers only) or before every marker | at most 3,600 cycles | 2,239 in each | `make test` (`top_bring_flap_rx0`, `top_bring_flap_rx5`, `top_bring_flap_dead`, `top_bring_flap_settle`, `top_bring_flap_before_rx3`) |
| end of reset to the link active, lane 5 toward the host 14 words behind the others | at most 3,600 cycles | 2,235 | `make test` (`top_bring_slip_tx5`) |
| end of a reset of the block alone to the link active, host on x8, lane 2 dead, five host marker phases | at most 3,600 cycles | 2,041 to 2,518 | `make test` (`top_bring_block_reset_x8_0` to `top_bring_block_reset_x8_192`) |
| the same with the host on 0x0F, all 65 phases of the marker period | at most 3,600 cycles | 2,259 to 3,334, 65 of 65 | `make test` with `BLOCK_RESET_PHASES` set to every phase |
| first loss of lock of a flapping active lane to `LOST`, recovery delay 1,000 and 512 cycles | the delay plus one marker period | 1,004 and 516 | `make test` (`top_flap_active`, `top_flap_active_each`) |
| new map adopted after two bad markers on one of its lanes, from the switch marker on the last lane | the specification's bound, 1,110 cycles | 1,099 (x8 to x4), 553 (x4 to x4), 825 (x4 to x8) | `make test` (`top_marker_pair`) |
| random mixed-event test in the simulator, with bursts on alignment markers, release RTL before the two lock fixes (not rerun on the default build since) | every seed passes | 200 of 200 (default build, seeds 1 to 200) | `make regress` |
| the same in Verilator, release RTL before the two lock fixes | every seed passes | 200 of 200 (default build, seeds 1 to 200) | `make regress SIM=verilator` |
| random mix on the 64-slot and 4-lane builds, 100 seeds each, RTL with both lock fixes | every seed passes | simulator: 98 of 100 on 8x64 (seed 30 a testbench fault since fixed, seed 97 a fault of the block, see the known issues) and 100 of 100 on 4x128; Verilator: 100 of 100 on each | `make regress REGRESS_BUILD=8x64 REGRESS_SEEDS=100`, `REGRESS_BUILD=4x128`, with and without `SIM=verilator` |
| the same on the RTL before the late-lane fix and the lock bound of 1,536 | every seed passes | simulator: 200 of 200 and 299 of 300 (default build, seeds 1 to 200 and 201 to 500, seed 244 a testbench fault since fixed), 100 of 100 and 100 of 100 (64 slots, seeds 1 to 100 and 101 to 200), 100 of 100 and 100 of 100 (4 lanes, the same seeds); Verilator: 200 of 200 (default build, seeds 1 to 200, after the model's placement fix), 299 of 300 (seeds 201 to 500, seed 343 a testbench fault since fixed), 100 of 100 (64 slots and 4 lanes, seeds 1 to 100) | `make regress` with `REGRESS_FIRST`, `REGRESS_SEEDS` and `REGRESS_BUILD`, and `SIM=verilator` |
| worst setup slack, 3.0 ns, slow corner, before placement | at least 0 | +195.6 ps (default build), +89.7 ps (4-lane build) | `make synth`, `make synth SYNTH_BUILD=4x128` |
| cells and area before placement, default build | | 133,772 cells and 10 register-file macros, 21,944 um2 | `make synth` |
| layout of the default build: routed nets, router DRC violations | all routed, none | 193,313 of 193,313 nets routed, 0 violations | `make pnr` |
| worst slack after routing, 3.0 ns, setup and hold, WC and BC corners | at least 0 | WC setup +377.3 ps, hold +53.0 ps; BC setup +831.0 ps, hold +4.9 ps | `make pnr` |
| cells and area after routing | | 190,929 cells (39,868 of them hold buffers: 14,131 behind inputs, 6 toward outputs, 25,731 between registers) and 10 macros, 26,571 um2; clock arrival at the flops 321.4 to 376.9 ps at WC and 197.2 to 230.5 ps at BC | `make pnr` |
| routed netlist against the RTL, macros as boxes | proved | proved | `make pnr` |
| synthesized netlist from unknown values: `top_traffic` (2 seeds) and `top_reset_known` (2 seeds) with every control output and transmit lane known after reset | pass | 4 passed | `make gls` |
| line and branch coverage of the RTL of both blocks | 90% | 98.9% of lines (3,025 of 3,058), 93.0% of branches (22,352 of 24,028), merged from the Verilator runs of `.ci/run` on the final RTL | `make coverage` |
| proofs by k-induction, five jobs | all proved | all five proved | `make formal` |
| protocol models, two verifier threads | no error, each run within five minutes | containment model 15,110,930 states in 185 s (safety and deadlock, full size) and 3,322,152 in 52 s (liveness, one class, no limit change), switch model 586,550 in 4 s, pipeline model 395,432 in 24 s, no error (machine shared with other builds, load average 11 to 28) | `make model` |
| containment model liveness at full size | no error | 15,110,930 states in 436 s, no error | `make model-liveness-full` |
| rule choices of the link's models set back to an earlier rule | a counterexample each | 10 of 10 | `make model-variants` |
| mutants of the link killed | 30, at most two proved equivalent | 28 killed, 2 proved equivalent at the ports | `make mutants` |

The inputs are timed against a virtual clock whose 145 ps latency is a
lower bound of the earliest flop arrival in the routed tree, and the outputs
against the ideal clock (*Verification*, Layout). The clock tree is driven
from one wide root buffer, and the hold repair margin is 15 ps. Each column
is one `make pnr` run of the default build. The figures of the last column
are those above.

| figure | ideal port clock, release RTL | virtual input clock and root buffer, release RTL | the same with the tree's buffer list and a 15 ps margin, release RTL | the same, RTL before the last containment fix | the same, shipped RTL |
|---|---|---|---|---|---|
| cells (macros apart) | 200,170 | 188,745 | 183,796 | 183,961 | 190,929 |
| hold buffers (inputs, outputs, between registers) | 49,293 (20,778, 34, 28,481) | 36,522 (12,459, 26, 24,037) | 32,375 (13,112, 7, 19,256) | 31,005 (12,121, 15, 18,869) | 39,868 (14,131, 6, 25,731) |
| clock arrival at the flops, WC | 308.9 to 363.4 ps | 272.8 to 338.8 ps | 259.8 to 311.7 ps | 293.0 to 352.4 ps | 321.4 to 376.9 ps |
| clock arrival at the flops, BC | 178.5 to 219.6 ps | 153.3 to 203.4 ps | 153.7 to 193.9 ps | 179.6 to 222.1 ps | 197.2 to 230.5 ps |
| WC setup, hold | +24.7, +43.1 ps | +492.9, +29.1 ps | +513.5, +46.6 ps | +478.2, +67.4 ps | +377.3, +53.0 ps |
| BC setup, hold | +833.7, +6.1 ps | +853.4, +10.8 ps | +853.6, +7.0 ps | +830.3, +7.8 ps | +831.0, +4.9 ps |
| routed nets, DRC violations | 202,544, 0 | 191,129, 0 | 186,180, 0 | 186,346, 0 | 193,313, 0 |
| routed netlist against the RTL | proved | proved | proved | proved | proved |

Worst setup slack from each input before placement, in ps, at 3.0 ns on the
slow corner (`make synth`, `make synth SYNTH_BUILD=4x128`). `rst_ni` is a
false path before placement and `pprot_i` is unused.

| input | default build | 4-lane build |
|---|---|---|
| `commit_ready_i` | +1512.0 | +1506.2 |
| `media_req_ready_i` | +387.9 | +575.1 |
| `media_rsp_class_i` | +824.8 | +942.0 |
| `media_rsp_data_i` | +1950.0 | +1936.1 |
| `media_rsp_meta_i` | +1950.0 | +1950.4 |
| `media_rsp_valid_i` | +1041.5 | +1198.8 |
| `paddr_i` | +269.0 | +784.9 |
| `penable_i` | +855.1 | +940.1 |
| `phy_rx_block_lock_i` | +2013.9 | +2013.9 |
| `phy_rx_data_i` | +195.6 | +257.9 |
| `phy_rx_elec_idle_i` | +2013.9 | +2013.9 |
| `phy_rx_valid_i` | +1029.8 | +1137.0 |
| `phy_tx_ready_i` | +2013.9 | +2013.9 |
| `psel_i` | +854.1 | +970.5 |
| `pstrb_i` | +1249.7 | +1165.5 |
| `pwdata_i` | +1286.4 | +1214.3 |
| `pwrite_i` | +900.5 | +958.2 |

### Persistence-domain controller

The figures were measured on the default build unless the row says
otherwise, those of tests in the simulator. The ports are timed against a
virtual clock whose 120 ps latency is a lower bound of the earliest flop
arrival in the routed tree, the outputs included (*Persistence-domain
controller verification*, Synthesis and layout).

| figure | target | measured | make target |
|---|---|---|---|
| writes only, media always ready, commits after every burst | one write per cycle, no stall | 1.000 writes per cycle, 0 stall cycles | `make test` (`pdc_budget_write_rate`) |
| reads only, response port ready, hits, and misses with a media latency of `READS` cycles | one read per cycle, no stall | hits 1.000, misses 1.000, no stall | `make test` (`pdc_budget_read_rate`) |
| read hit, accept to `rsp_valid_o` | at most 6 cycles | 6 | `make test` (`pdc_budget_hit_latency`) |
| read miss, accept to `mc_valid_o` | at most 4 cycles | 4 | `make test` (`pdc_budget_miss_latency`) |
| released write, commit to `mc_valid_o` | at most 4 cycles | 3 | `make test` (`pdc_budget_commit_latency`) |
| protected flush, from the later of its accept and its commit to `rsp_valid_o` | at most 4 cycles | 4 | `make test` (`pdc_budget_flush_latency`) |
| filtered power fail to `req_ready_o` low | at most 2 cycles | 2 | `make test` (`pdc_budget_pf_stop`) |
| drain issue rate in a power failure, media always ready, first `CAPACITY` lines | one line per cycle | 1.000 | `make test` (`pdc_budget_pf_drain_rate`) |
| last drain acknowledge to the record command, an earlier acknowledge counted from the drain step's first cycle | at most 4 cycles | 4 after a durable and after a losing acknowledge in the last stop cycle and in the first two drain cycles, 4 behind a read miss loaded without room and after a spent retry reserve | `make test` (`pdc_budget_record_latency`, `pdc_pf_record_after_loss`, `pdc_pf_record_ack_*`, `pdc_pf_record_before_waiting_miss`, `pdc_pf_record_after_spent_reserve`) |
| energy: the hold-up model's store at the record's acknowledge, costs set by the specification's rule | never below zero | 279 of 681 units left, never below zero | `make test` (`pdc_energy_ledger`) |
| worst setup slack, 3.0 ns, slow corner, before placement, every input and output with its port budget | at least 0 | +231.1 ps, from `md_id_i` to the drain's held miss mark (every path from `rst_ni` through logic at least +430.8 ps) | `make synth SYNTH_BLOCK=pdc` |
| cells and area before placement | | 96,478 cells and 21 register-file macros, 19,326 um2 | `make synth SYNTH_BLOCK=pdc` |
| synthesized netlist from unknown values: `pdc_pf_unreleased` (traffic and a power failure, 1 seed) and `pdc_reset_known` (2 seeds), with every control output low in reset and known after it | pass | 3 passed | `make gls SYNTH_BLOCK=pdc` |
| the same netlist with every top-level test of the default build but `pdc_pf_record_before_waiting_miss` (`READS` 8), a probe outside the target | | 108 of 108 runs passed | `make gls SYNTH_BLOCK=pdc` with `GLS_TESTS` and `GLS_DIR` set |
| layout: routed nets, router DRC violations | all routed, none | 145,690 of 145,690 nets routed, 0 violations | `make pnr SYNTH_BLOCK=pdc` |
| worst slack after routing, 3.0 ns, setup and hold, WC and BC corners | at least 0 | WC setup +658.7 ps, hold +64.1 ps; BC setup +917.0 ps, hold -5.6 ps (missed on one path, see the known issues) | `make pnr SYNTH_BLOCK=pdc` |
| worst recovery and removal slack of `rst_ni` at the flops after routing, WC and BC corners | at least 0 | WC recovery +1368.5 ps, removal +86.7 ps; BC recovery +1708.1 ps, removal +86.2 ps | `make pnr SYNTH_BLOCK=pdc` |
| cells and area after routing | | 141,533 cells (33,957 of them hold buffers: 17,380 behind inputs, 70 toward outputs, 16,507 between registers) and 21 macros, 23,173 um2; clock arrival at the flops 314.1 to 355.7 ps at WC and 190.9 to 224.0 ps at BC | `make pnr SYNTH_BLOCK=pdc` |
| routed netlist against the RTL, macros as boxes | proved | proved | `make pnr SYNTH_BLOCK=pdc` |
| line and branch coverage of the controller's RTL files, from the same merged Verilator runs of `.ci/run` | 90% | 97.7% of lines (1,362 of 1,394), 92.3% of branches (10,274 of 11,126) | `make coverage` |
| proofs by k-induction at small sizes | all proved | 4 of 5 proved, `pdc_flush` a counterexample in 10 cycles (known failing) | `make formal` |
| controller models, two verifier threads | no error, each run within five minutes | message model 5,334,294 states in 93 s, the same without power failure 530,861 in 9 s, pipeline model 408,336 in 40 s, no error (load average 11 to 28) | `make model` |
| rule choices of the controller's models set back | a counterexample each | 15 of 15 | `make model-variants` |
| mutants of the controller killed | 30, at most two proved equivalent | 28 killed, 2 proved equivalent at the ports (row 2, which steers only the buffer's own assertion scan, and row 33, which sets a drain flag that only an assertion reads) | `make mutants MUTANTS_ONLY=pdc` |

## Release status

The link is release 1.0 with three fixes: a lane that relocks no longer
restarts the lock bound before the first adoption, nor the recovery delay
after it (*Design review*, B6 and B7), and a software or lock-loss trigger
in the verdict cycle of a clean control flit leaves that flit in the last
clean sequence. On the final RTL the default build
routes with no violation and meets setup and hold at WC and BC, the routed
netlist is proved equal to the RTL, both builds meet the clock in synthesis,
the synthesized netlist passes its gate-level runs, and the protocol models
find no error within their limit (`make synth`, `make pnr`, `make gls`,
`make model`). The 64-slot sweep of this work found one fault of the block:
a grant of a host request that the host ended by taking the block's recovery
request leaves the lane switch in progress, so every later switch request
is refused while traffic goes on (`top_random_grant_recovery_d64`, known
failing). No test, seed or review case shows data lost or corrupted, and
the other known issues are weaknesses and figures.

The persistence-domain controller is new and not yet released. Every unit
is in RTL and wired into `fer_pdc`, the default build meets the clock in
synthesis, and its synthesized netlist passes its gate-level runs from
unknown values (`make gls SYNTH_BLOCK=pdc`). Its layout routes with no
violation, meets setup and the reset's recovery and removal at WC and BC and
hold at WC, but misses hold at BC by 1.0 ps, and the routed netlist is
proved equal to the RTL (`make pnr SYNTH_BLOCK=pdc`). Its known issues below
list the tests that still fail.

## Known issues

### Link

Each line is a weakness that is known and not yet fixed.

- The reference model allows a class to grow after resync by the largest
  growth that any one set of limits in force since the block left sync
  allows, rather than adding growth across several sets. A growing, a
  shrinking and again a growing limit before the host is active could give a
  false failure, though never hide a fault of the block. For one resync of
  `top_random_owned_x4` only the total of the host's grant is checked,
  because a limit commit fell within the mix's settle window after the fence.
- The seeds kept from earlier failures (`top_random_credit_excess`,
  `top_random_module_seq`, `top_random_switch_stuck`,
  `top_random_window_verilator`, `top_random_growth_returns`,
  `top_random_owned_x4`, `top_random_marker_burst`, `top_random_unplaced`,
  `top_random_cold_poison`, `top_random_reader_wait`) were faults of the
  testbench, not of the block (*Verification*, Random mixed events and
  Regression). The last four were a block flit formed in the cycle `viral_o`
  fell, which the model did not place and which rightly carried no returns,
  a poison check that did not allow for a cold start before a restart, and a
  limit commit that the model applied at a verdict the block never gave
  while its reader waited on an out-of-step lane of a new map. All of them
  pass in both simulators.
- Two bad markers in a row on a lane of a new map, at the marker before the
  switch and at the one that carries the map, hold its adoption back by one
  to three marker periods (at most 1,110 cycles, *Lane framing and deskew*),
  so the flits sent meanwhile are lost and containment follows.
- Before placement the output paths are checked against the ideal clock
  while the inputs carry the virtual clock's 145 ps latency, so synthesis
  times the outputs 145 ps tighter than the layout does.
- Apart from the silence limit of 5 cycles, the receiver does not check the
  accepted `phy_rx_valid_i` pattern.
- The switch rules for recovery and reset (a recovery request is answered
  once, the partner's cold start ends a switch, the recovery map is chosen
  again when one of its lanes fails) are not in the Murphi models. They are
  covered by the reconfiguration unit test and the top-level tests named in
  *Design review*.
- Within `make model` the containment model checks liveness with one class
  and no limit change, because the verifier's liveness pass runs on one
  thread and takes the full configuration past five minutes. `make
  model-liveness-full` checks the full configuration (15,110,930 states in
  436 s, no error). The models leave out a reset of one side, the recovery
  remap, lane lock, lanes that never lock with the lock bound, and the
  time-outs (*Link protocol*, Model checking).
- The receive-buffer proof runs at 8 entries, below the shipped depths of 64
  to 256, because the induction did not finish at 64. The lane proof covers
  the 4-lane build only.
- Mutants 12 and 28 are waived as equivalent. Each changes a register that
  only arms an assertion, and the proof shows only that the unit's ports are
  unchanged.
- The 64-slot build measures 74.5% occupancy toward the block against the
  specification's expectation near 76%. The 120-cycle loop leaves out the
  time the host holds each returned credit until its next flit, so each
  credit is away about 122.6 cycles (*Verification*, Results).
- At x4 the flit right after an alignment marker has a two-cycle accept
  window instead of three.
- The random mix draws no switch, lane-health or recovery events on the
  4-lane build, and no dead lane at its resets there. Toward the host it sees
  the block's transmit credits only at reads of `TX_CREDIT` and once idle,
  within the returns in flight at a read. Its seeds are stable for one
  version of the testbench only.
- The reference model does not predict which host flits the block drops when
  the block triggers after a restart's resync while the host is still in
  sync, so `top_sync_restart_trigger` makes its software request only until
  the restart is fenced. The completion rules of "restart before leaving" and
  "`L` past the payload stop" sit in the host model, and their tests check the
  block's fences, causes and delivered slots.
- A host that follows the protocol never sends a request inside the switch
  window, so `top_switch_window` sends one through a test hook of the host
  model.
- The register block was split in two and checked by the tests. An
  equivalence check of the split proved all but the shadow registers, which
  were checked only for 12 cycles from reset.
- The gate-level runs use the typical-corner cell models without delays, on
  the synthesized (not the routed) netlist of the default build.
- The inputs are timed against a virtual clock whose latency of 145 ps is a
  lower bound of the earliest flop arrival (153 to 197 ps in the routed
  trees), and the outputs against the ideal clock, so output hold is checked
  only at the ideal edge with a minimum output delay of 0. On the shipped
  layout 39,868 of 190,929 cells are hold buffers: 14,131 behind inputs, set
  mainly at WC where the latest flop is at 377 ps, 6 toward outputs, and
  25,731 between registers. Most of the last pad a flop's path back through
  its enable multiplexer, where the 50 ps clock uncertainty and the 15 ps
  repair margin set the padding, not the tree. A latency closer to the
  earliest arrival was not tried.
- The safety run of the containment model is the longest run of `make
  model` and depends on the machine's load. It took 209 s and 264 s at a
  load average of about 20 and 292 s at about 32 on an 8-core machine shared
  with other builds, against the five-minute limit. Its time on two free
  cores was not measured.
- `.ci/run` was timed on an 8-core machine. From a fresh clone with an
  empty home folder it took 13 minutes 7 seconds with both blocks on the
  final RTL and testbench and no other work on the machine, against 29
  minutes 23 seconds on an earlier tree with other builds beside it and 23
  minutes 47 seconds for the link alone on the release tree. Its time on two cores was
  not measured.
- A lane of the active receive map that loses its lock shortly after each
  boundary at which the map is read, once a flit has been received,
  restarts the recovery delay each time. The link then goes through a
  containment episode at every drop and is not remapped, and if the readable
  window is shorter than the resync it could stay in sync. This was found by
  reasoning and no test makes it (*Design review*, B7).
- The model's credit-return check stops for the rest of an activation at a
  block flit that the host cannot read and at a flit that follows a lost one.
  Each run prints how many flits it left unchecked and why (11 in seeds 1 to
  200 of the Verilator sweep). Two of the model's error branches, a flit
  formed before `viral_o` fell and an activation with no control flit of the
  block at the host, were never reached.
- The check that a marker of the block names the lane's rank in the map is
  left out of a run in which a burst hit a marker toward the host, because a
  corrupted lane number can still pass the marker's CRC-8.
- The model's 12-cycle window, in which a response slot taken before a reset
  of the block may be lost, is stated in the verification chapter only and
  has not been traced to a rule of *Interface specification*.
- Seed 97 of the random mix on the 64-slot build (`top_random_grant_recovery_d64`,
  known failing) leaves a lane switch in progress for good. The host asks
  for a map and, in the same cycle, takes the block's recovery request,
  which ends its own request. The block grants the host's map after its
  receive map is already the recovery map, `LINK_STATUS.SWITCH` stays set
  and every later switch request is rejected. Traffic goes on. The rules do
  not say what a granter does when the request it granted was ended by a
  recovery, and the block was not changed.
- A lane that drops its lock after every third marker
  (`top_flap_active_third`, known failing) is counted lost and the block
  adopts the recovery map that the host switched to, but `CNT_RECOVERY`
  stays at 0, because the block's request ends before its receive map
  equals the requested map.
- A lane that drops its lock before every second marker is read for a
  period between drops, so the recovery delay restarts at each loss, as the
  rules allow. A run showed 20 containment episodes with no remap. Nothing
  bounds the number of episodes, and no test asserts one.
- On the 4-lane build a flapping lane never sets `LANE_STATUS.SHORT`,
  because it is usable for a few cycles at each relock, although the link
  cannot come up. `LOST` and the `LANE_LOST` interrupt report it.
- The random mix starts a flapping lane at every fourth reset on the 8-lane
  build only.
- `top_clean_past_stop` may pass by timing alone, because the host model's
  restart can race the check that the test makes of it. This comes from a
  review of the test, not from a failing run.

### Persistence-domain controller

- The reference model takes a write whose loss could equally have been a
  supersede as superseded, counts a loss still open when the record is
  written as failed, accepts any flush completed on the protected rule from
  the cycle after a shadow commit, and does not check a flush that reaches
  the port before the model settles a loss, two cycles after its
  acknowledge. It lets two lines more than `CAPACITY` go out in a power
  failure before a line must wait, and it does not check the cycle in which
  a retry beyond the power-fail reserve is lost, which only
  `pdc_pf_retry_offered` checks. At an abort it allows a loss that a younger
  write offered after the abort turns into a supersede to count either way,
  which no run has exercised yet. Where the drain's last acknowledge comes
  in the trigger cycle or the one before, it does not take the trigger as an
  abort, accepts a record without the trigger's status and would reject the
  trigger's status with every acknowledge counted. The invariant monitor
  checks the read-miss order only for lines with no write since reset (*Persistence-domain
  controller verification*, Limits of the testbench).
- `make pdc-regress` with `+abort_mix` has run in Verilator on seeds 1 to
  10 at `DEPTH` 128 only. Seeds 1 to 30 at `DEPTH` 64, 128 and 256 ran in
  the simulator (*Persistence-domain controller verification*, Results).
- The read-miss path has a combinational path from `md_valid_i` and the kind
  bits of `md_id_i` to `mc_valid_o`, so that a read offered in the cycle its
  predecessor's data arrives keeps one read per cycle at the media. It is
  timed with the ports' 30% budgets on each side (`make synth
  SYNTH_BLOCK=pdc`).
- `pdc_budget_pf_stop` takes the filtered `pf_i` to rise one cycle before
  the filter rule of *Persistence-domain controller interface* (Power
  failure) makes it rise. Its figure is therefore one cycle above the stop
  latency by that rule, and it would fail a controller that took the two
  cycles allowed.
- The controller's models leave out `AUTO_COMMIT`, the capacity computation,
  `DRAIN_HIGH` and the arbitration priority, the deadline and
  `RECORD_WAIT`, a failed record, a reset and `mc_idle_i`, poison and the
  registers (*Persistence-domain controller models*).
- The hit hold is a count of up to `READS + 20` per entry, 256 counts of
  seven bits in the largest build.
- The controller's flush proof (`pdc_flush`, listed as known failing) finds
  a ten-cycle case: when failing acknowledges and drops hold a flush's
  completion back while head moves `DEPTH` entries past its barrier, the
  signed distance reads the barrier as ahead, so a drop fails the flush
  although its writes have retired, and without a drop the flush waits
  until head comes round again (*Persistence-domain controller proofs and
  mutants*, Cases found by the proofs).
- After a retry decided in the cycle in which the halt rises, the drain's
  issue pointer and issued flags disagree for the line that the halt drops
  on its way from the data RAM. The drain reads nothing more until reset,
  so no command is affected.
- The controller's proofs run at 4 to 8 entries, below the shipped 64 to
  256, and the read, energy, power-fail and register units have none.
- In the 192-entry build, whose `DEPTH` is not a power of two, elaboration
  finds fourteen reads in the buffer and drain units whose entry index has
  codes past the last entry, where synthesis may choose any value. Whether
  any of them can take such a code was not examined. The other shipped
  builds have no such read (`make elab`).
- The `READ_ERROR` interrupt cause can be set up to 3 cycles before the
  error log shows the read error. Read errors pass a 3-cycle delay in the
  register block so that the log is ordered by decision cycle, and the
  causes are set without it.
- Ordering the error log by decision cycle takes delay registers for the
  read error and the record's report and the clears of the last 4 cycles,
  about 250 flops of the register block.
- `pdc_random` aborts a power-fail sequence only with `+abort_mix`, which
  the four `pdc_random_abort*` tests set, and aims its aborts from an
  estimate of the drain, so where they land varies from seed to seed. The
  monitor's check of the record's latency leaves out sequences with a loss
  to the retry reserve, which only `pdc_pf_record_after_spent_reserve`
  checks.
- A shadow commit in the cycle before a sequence starts puts a new
  `PF_RETRIES` into effect at the end of the sequence's first cycle, but the
  drain judges the retries of that cycle by the old reserve. With a smaller
  new reserve, a retry loaded in that cycle or the one before can go out
  beyond it (*Persistence-domain controller registers*, Shadow commit). This
  was found by review and shown in a scratch simulation; no test of the
  suite makes it.
- The controller's gate-level runs use the typical-corner cell models
  without delays, on the synthesized netlist of the default build, and leave
  out the controller's own assertions, which synthesis does not keep.
- The four random seeds kept for faults of the controller's model were checked
  to make their cases on the current testbench and RTL in the simulator only,
  seeds 105 and 794 replacing 13 and 10, which no longer did. In Verilator the
  same seeds draw other streams.
- The recovery and removal of the controller's reset are timed only in the
  layout, after the clock tree (removal at BC is the closest, +86.2 ps, `make
  pnr SYNTH_BLOCK=pdc`). Synthesis leaves them out because the reset net is
  unbuffered before placement, and times the paths from `rst_ni` through
  logic against an estimate of that net.
- The controller's layout misses hold at BC by 5.6 ps on one path, from
  bit 483 of the buffer's RAM write line register to `wdata_in[35]` of data
  RAM column 7 (`make pnr SYNTH_BLOCK=pdc`). Hold repair aims 15 ps past
  zero on global routes, and the extracted wires took such paths into the
  macros' write data below it. Two earlier layouts of the controller on RTL
  before this release's last changes, with the same settings, gave +2.1 ps
  and -1.0 ps. A larger hold margin was not tried. The same layout has one
  hold buffer whose output slew (423 ps) passes the library's 320 ps limit,
  which the layout report does not check.
- In the controller's layout 33,957 of 141,533 cells are hold buffers,
  17,380 of them behind inputs. The inputs launch on the virtual clock at
  120 ps, 71 ps below the earliest routed flop at BC, and the latest flop at
  WC is clocked at 356 ps. A latency closer to the routed arrival was not
  tried.
