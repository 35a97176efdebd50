# Ferrierite-LL

Ferrierite-LL is the module-side link layer of a persistent-memory module. It
runs eight PHY lanes at 20 Gb/s with 256-byte flits, corrects any single-lane
burst of up to 57 bits with eight interleaved RS(32,29) codewords over
GF(2^8), and checks a CRC-32 after correction. An uncorrectable flit is never
replayed: the link goes viral, fences persistence at the last clean flit and
resynchronizes credits and sequence numbers. Lane degrade and credit
repartition happen under live traffic. The block runs on one clock at 333 MHz
and is written in SystemVerilog for the ASAP7 PDK.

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

## Features

| feature | where | top-level tests |
|---|---|---|
| three classes (request, response, persistent flush), slot packing, NOP and control flits, per-class credit gating | `fer_tx_packer` | `top_traffic`, `top_throughput` |
| lane striping at x8 and x4, alignment markers, marker lock, 128 UI deskew, any-4-of-8 remap | `fer_lane_tx`, `fer_lane_rx`, `fer_lane_rx_lane` | `top_skew`, `top_remap`, `top_standby_skew` |
| RS(32,29) SSC-DSD code, single-symbol correction with lane attribution, fixed latency | `fer_fec_enc`, `fer_fec_dec` | `top_burst`, `top_latency` |
| CRC-32 after correction, sequence check, verdict | `fer_rx_check` | `top_contain_crc`, `top_contain_sequence` |
| slot buffer in a 1R1W RAM, media request stream, commit port, credit return | `fer_rx_unpack`, `fer_rx_credit` | `top_traffic`, `top_flush_stall`, `top_fence_wrap` |
| viral containment, fence at the last clean sequence, resync handshake, bring-up drain | `fer_contain` | `top_uncorrectable`, `top_resync_order`, `top_ack_lost`, `top_reset` |
| lane health windows, degrade, agreed switch, recovery remap through markers, loss of lock by silence | `fer_reconfig`, `fer_lane_rx_lane` | `top_health_degrade`, `top_degrade`, `top_sw_switch`, `top_recovery`, `top_switch_window`, `top_valid_stuck_active`, `top_marker_pair` |
| bring-up with a lane dead from reset in either direction, status and interrupt for fewer than four lanes | `fer_lane_rx`, `fer_reconfig` | `top_bring_dead_rx3`, `top_bring_dead_tx5`, `top_bring_dead_both`, `top_bring_short`, `top_bring_short_x4` |
| credit repartition by withholding | `fer_rx_credit` | `top_shrink_full`, `top_shrink_grow`, `top_repartition_contain` |
| APB4 registers, shadow commit, first-error log, counters, interrupt | `fer_csr`, `fer_csr_events`, `fer_csr_log`, `include/fer_regs.h` | `top_bringup`, `top_burst`, `top_bring_short`, `top_switch_dropped` |

The build has one default (`NUM_LANES` 8, `SLOT_DEPTH` 128). The shipped
builds are 8 lanes with 64, 128, 192 and 256 slots, and 4 lanes with 128
slots.

## Repository

| path | contents |
|---|---|
| `rtl/` | the RTL, `fer_link.f` (every build) and `macros.f` (simulation models of the register-file macros) |
| `include/fer_regs.h` | register header for software |
| `dv/unit/` | unit testbenches |
| `dv/top/` | top-level testbench: host link model, lane channel, media and APB models, reference model |
| `dv/mutants/` | mutant table (deliberate test bugs) and its draw script |
| `formal/` | proof jobs and properties |
| `model/` | Murphi models of the link protocol |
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
| `lint` | Verilator `-Wall` and slang on every shipped build, waivers with reasons in `rtl/lint.vlt` |
| `test` | every unit and top-level test in the simulator on fixed seeds, with assertions on; prints `N passed, N failed` |
| `elab` | synthesis elaboration of every shipped build, refusing latches, loops and undriven or multiply driven nets |
| `mutants` | the 30 rows of `dv/mutants/table.tsv`, each applied to a copy of `rtl/` and run against its test |
| `coverage` | the tests under Verilator with line and branch coverage |
| `formal` | the proofs in `formal/` |
| `model` | the Murphi models (needs the Debian package `rumur`), outside CI |
| `synth` | synthesis of the default build at the slow corner; `SYNTH_BUILD=4x128` takes the 4-lane build |
| `gls` | after `make synth`, `top_traffic` and `top_reset_known` on the synthesized netlist from unknown values, outside CI |
| `regress` | the random mixed-event test on 200 seeds (`REGRESS_SEEDS`, `REGRESS_BUILD`), listing failing seeds and coverage holes, outside CI |
| `pnr` | place and route, then equivalence of the routed netlist, outside CI |

`.ci/run` installs what a fresh machine lacks (make, the C++ compiler, pip
and the PyPI package `galois`, used by the codec test to build its vectors),
stops if a tool of the flow is missing, and runs the test command with
`make -k -j$(nproc)`. It repeats the summary line of every target at its end
and exits non-zero if any target failed. `make regress SIM=verilator` runs
the sweep in Verilator, and `make coverage` should be given `-j`, because the
Verilator builds compile their C++ within make's job slots. The tools and the
commands behind each target are described in `tools/README.rst`.

## Measured results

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
| end of reset to the link active, one lane dead or silent from reset toward the block, toward the host, or one each way | at most 3,600 cycles | 2,787 (toward the block, lanes 0, 3 and 7), 3,323 (toward the host), 3,326 (each way) | `make test` (`top_bring_dead_rx0`, `top_bring_dead_rx3`, `top_bring_dead_rx7`, `top_bring_silent_rx3`, `top_bring_dead_tx5`, `top_bring_dead_both`) |
| new map adopted after two bad markers on one of its lanes, from the switch marker on the last lane | the specification's bound, 1,110 cycles | 1,099 (x8 to x4), 553 (x4 to x4), 825 (x4 to x8) | `make test` (`top_marker_pair`) |
| random mixed-event test in the simulator, with bursts on alignment markers | every seed passes | 200 of 200 (default build), 100 of 100 (64 slots), 100 of 100 (4 lanes) | `make regress`, `make regress REGRESS_BUILD=8x64 REGRESS_SEEDS=100`, `make regress REGRESS_BUILD=4x128 REGRESS_SEEDS=100` |
| the same in Verilator | every seed passes | 199 of 200 (default build, seed 58 fails, known issue), 100 of 100 (64 slots), 100 of 100 (4 lanes) | `make regress SIM=verilator` with the same settings |
| worst setup slack, 3.0 ns, slow corner, before placement | at least 0 | +97.2 ps (default build), +158.3 ps (4-lane build) | `make synth`, `make synth SYNTH_BUILD=4x128` |
| cells and area before placement, default build | | 133,628 cells and 10 register-file macros, 21,920 um2 | `make synth` |
| layout of the default build: routed nets, router DRC violations | all routed, none | 201,635 of 201,635 nets routed, 0 violations | `make pnr` |
| worst slack after routing, 3.0 ns, setup and hold, WC and BC corners | at least 0 | WC setup +107.6 ps, hold +40.6 ps; BC setup +871.6 ps, hold +6.9 ps | `make pnr` |
| cells and area after routing | | 199,271 cells (48,935 of them hold buffers) and 10 macros, 27,562 um2 | `make pnr` |
| routed netlist against the RTL, macros as boxes | proved | proved | `make pnr` |
| synthesized netlist from unknown values: `top_traffic` (2 seeds) and `top_reset_known` (2 seeds) with every control output known after reset | pass | 4 passed | `make gls` |
| line and branch coverage of the RTL | 90% | 99.9% of lines, 93.4% of branches, merged from the Verilator runs of `.ci/run` on the final RTL (its gate stopped on `top_random_marker_burst`, since listed as known failing) | `make coverage` |
| proofs by k-induction, five jobs | all proved | all five proved | `make formal` |
| protocol models | no error, each within five minutes | switch model 1,226,618 states in 51 s and pipeline model 395,432 states in 137 s, no error; both containment runs stopped by the five-minute limit with no error found (two threads on a loaded machine) | `make model` |
| mutants killed | 30, at most two proved equivalent | 28 killed, 2 proved equivalent at the ports | `make mutants` |

Timing the ports against a virtual clock with the routed tree's insertion
(179 to 356 ps at the flops) was tried on the layout and is not shipped,
because it missed hold at BC (see the known issues). Each column is one
`make pnr` run of the default build.

| figure | ideal port clock, RTL before this release | virtual port clock, first attempt | virtual port clock, final RTL | ideal port clock, final RTL (shipped) |
|---|---|---|---|---|
| cells (macros apart) | 207,118 | 198,922 | 200,011 | 199,271 |
| hold buffers | 56,252 | 46,617 | 45,055 | 48,935 |
| area with the 10 macros | 27,965 um2 | 27,427 um2 | 27,471 um2 | 27,562 um2 |
| worst hold slack, BC | +11.5 ps | -10.9 ps | -26.3 ps | +6.9 ps |

Worst setup slack from each input before placement, in ps, at 3.0 ns on the
slow corner (`make synth`, `make synth SYNTH_BUILD=4x128`). `rst_ni` is a
false path before placement and `pprot_i` is unused.

| input | default build | 4-lane build |
|---|---|---|
| `commit_ready_i` | +1502.1 | +1437.4 |
| `media_req_ready_i` | +535.5 | +565.9 |
| `media_rsp_class_i` | +887.5 | +922.6 |
| `media_rsp_data_i` | +1924.3 | +1950.3 |
| `media_rsp_meta_i` | +1924.5 | +1950.4 |
| `media_rsp_valid_i` | +1080.9 | +1192.0 |
| `paddr_i` | +545.7 | +922.9 |
| `penable_i` | +860.5 | +761.4 |
| `phy_rx_block_lock_i` | +2013.9 | +2013.9 |
| `phy_rx_data_i` | +97.2 | +158.3 |
| `phy_rx_elec_idle_i` | +2013.9 | +2013.9 |
| `phy_rx_valid_i` | +1079.6 | +1100.6 |
| `phy_tx_ready_i` | +2013.9 | +2013.9 |
| `psel_i` | +859.5 | +747.6 |
| `pstrb_i` | +1255.7 | +1167.5 |
| `pwdata_i` | +1278.3 | +1217.7 |
| `pwrite_i` | +905.5 | +990.2 |

## Release status

Every feature is in, and the known issues hold no hang. A host-to-module or
module-to-host lane dead from reset no longer keeps the link in bring-up, and
its top-level tests pass in both simulators. On the final RTL the default
build routes with no violation and meets setup and hold at WC and BC, the
routed netlist is proved equal to the RTL, both builds meet the clock in
synthesis, and the synthesized netlist passes its gate-level runs (`make
synth`, `make pnr`, `make gls`).

The block is not yet release 1.0, because these are still open:

- two random runs (`top_random_marker_burst` and seed 58 of the sweep, kept
  as `top_random_unplaced`) fail in Verilator and their cause has not been
  found, so a fault of the block is not ruled out;
- `make model` fails, because the containment model runs past its time
  limit.

## Known issues

Each line is a weakness that is known and not yet fixed.

- The reference model allows a class to grow after resync by the largest
  growth that any one set of limits in force since the block left sync
  allows, rather than adding growth across several sets. A growing, a
  shrinking and again a growing limit before the host is active could give a
  false failure, though never hide a fault of the block. For one resync of
  `top_random_owned_x4` only the total of the host's grant is checked,
  because a limit commit fell within the mix's settle window after the fence.
- The four seeds kept from earlier failures (`top_random_credit_excess`,
  `top_random_module_seq`, `top_random_switch_stuck`,
  `top_random_window_verilator`) and the two that failed in the final sweeps
  (`top_random_growth_returns`, `top_random_owned_x4`) were faults of the
  testbench, not of the block (*Verification*, Random mixed events and
  Regression). The block held exactly the credits the host owned during the
  host's own unfinished shrink, the host asked for a map with a lane it had
  not relocked and its lane lock was stricter than *Lane framing and
  deskew*, the model kept a switch window open across a reset of the block,
  allowed no growth under limits committed while the block was in sync, and
  mixed the grants of two sync periods when the block fenced again right
  after leaving sync. All six pass in both simulators after the fixes.
- `top_random_marker_burst` (seed 6) and `top_random_unplaced` (seed 58 of
  the Verilator sweep) pass in the simulator and fail in Verilator. Block
  flits of each run could not be placed on the transmit pins by the model,
  which stopped the credit-return check for the only activation of the run.
  Why those flits could not be placed has not been analysed, so a fault of
  the block is not ruled out.
- Two bad markers in a row on a lane of a new map, at the marker before the
  switch and at the one that carries the map, hold its adoption back by one
  to three marker periods (at most 1,110 cycles, *Lane framing and deskew*),
  so the flits sent meanwhile are lost and containment follows.
- Before placement the thinnest path starts at `phy_rx_data_i` (+97.2 ps on
  the default build), because the receive lane's word count, state and map
  still take the marker check of the input word in the same cycle.
- Apart from the silence limit of 5 cycles, the receiver does not check the
  accepted `phy_rx_valid_i` pattern.
- The switch rules for recovery and reset (a recovery request is answered
  once, the partner's cold start ends a switch, the recovery map is chosen
  again when one of its lanes fails) are not in the Murphi models. They are
  covered by the reconfiguration unit test and the top-level tests named in
  *Design review*.
- The containment model checks liveness only in a reduced configuration (one
  class, no limit change, one flit between trigger and fence). The models
  leave out a reset of one side, the recovery remap, lanes that never lock
  with the lock bound, and the time-outs.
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
- Timing the ports against a virtual clock that carries the routed tree's
  insertion at the flops, as a chip team would, missed hold at the fast
  corner after two attempts. The best, the first, cut the hold buffers from
  56,252 to 46,617 but left BC hold at -10.9 ps on the outputs (`make pnr`).
  One constraint file serves both corners, so the latency must span the
  fast corner's earliest arrival and the slow corner's latest (179 to
  356 ps), and outputs are then checked at BC against a capture about 160 ps
  later than any flop of the tree would give. The shipped constraints
  therefore still time the ports against the ideal clock. On the final
  layout 48,935 of 199,271 cells are hold buffers: 16,912 on input paths, 147
  on output paths and 31,876 between registers, from the skew of the tree.
- `make model` fails on the containment model. Its safety search at full
  size (about 74.6 million states) and its cut-down liveness run both pass
  the five-minute limit (two threads on a loaded machine), and the model has
  not been cut down further to fit (*Link protocol*, Model checking).
- The time of `.ci/run` was measured only on a machine that other builds
  kept loaded (69 and 41 minutes from a fresh clone, *Verification*,
  Continuous integration). Its time on an unloaded machine, against the half
  hour that CI aims at, is not measured.
