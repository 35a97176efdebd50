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
| lane health windows, degrade, agreed switch, recovery remap through markers, loss of lock by silence | `fer_reconfig`, `fer_lane_rx_lane` | `top_health_degrade`, `top_degrade`, `top_sw_switch`, `top_recovery`, `top_switch_window`, `top_valid_stuck_active` |
| credit repartition by withholding | `fer_rx_credit` | `top_shrink_full`, `top_shrink_grow`, `top_repartition_contain` |
| APB4 registers, shadow commit, first-error log, counters, interrupt | `fer_csr`, `fer_csr_events`, `fer_csr_log`, `include/fer_regs.h` | `top_bringup`, `top_burst` |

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

`.ci/run` installs what a fresh machine lacks (the PyPI package `galois`,
used by the codec test to build its vectors) and runs the test command. The
tools and the commands behind each target are described in
`tools/README.rst`.

## Measured results

The figures below were measured on the default build unless the row says
otherwise. The simulator and Verilator give the same latencies. Occupancy and
switch times differ slightly between them, and the simulator's figures are
given.

| figure | target | measured | make target |
|---|---|---|---|
| received flit's last word to its first slot on the media request stream | exactly 10 cycles | 10 in every sample, corrected or not, at x8, at x4 and with the most skewed lane on standby | `make test` (`top_latency`, `top_latency_x4`, `top_standby_skew`) |
| slot accept to first transmit word | at most 6 cycles | 6 at worst | `make test` (`top_latency`) |
| uncorrectable flit to viral in an outgoing header | at most 16 cycles | 11 at worst, at x8 and at x4 with a marker and a PHY gap in the window | `make test` (`top_viral_sweep`, `top_viral_sweep_x4`) |
| slots carrying payload, all classes saturated, x8, 128 slots, credit loop of 117 to 122 cycles | at least 96% | 100% each way | `make test` (`top_throughput`) |
| the same with 64 slots | near 76% expected | 73.7% toward the block, 99.8% from it | `make test` (`top_throughput_d64`) |
| x8 to x4 degrade under full load, from the grant | within 1,000 cycles | 273 to 299 (host request), 175 to 231 (lane health) | `make test` (`top_degrade`, `top_health_degrade`) |
| worst setup slack, 3.0 ns, slow corner, default build, before placement | at least 0 | +118.7 ps | `make synth` |
| cells and area, default build | | 132,494 cells and 10 register-file macros, 21,808 um2 | `make synth` |
| line and branch coverage of the RTL | 90% | 99.7% of lines, 91.1% of branches | `make coverage` |
| proofs by k-induction, five jobs | all proved | all proved | `make formal` |
| protocol models, four runs | no error, each within five minutes | no error, 4 to 235 s | `make model` |
| mutants killed | 30, at most two proved equivalent | 28 killed, 2 proved equivalent at the ports | `make mutants` |

## Release status

The sign-off runs pass on the default build: the layout routes with no
violation and meets setup and hold at both corners, the routed netlist is
proved equal to the RTL, and the synthesized netlist passes its gate-level
runs (`make pnr`, `make gls`). The block is not yet release 1.0, because the
known issues below still hold a hang (a lane silent from reset) and two
failing random seeds that have not been analysed and may hide a fault of the
block (`top_random_credit_excess`, `top_random_module_seq`).

## Known issues

Each line is a weakness that is known and not yet fixed.

- A host-to-module lane that is silent or dead from reset blocks the first
  map adoption, so the link stays in bring-up with seven good lanes. Before
  the first adoption there is no active map, so no lane is reported lost and
  no recovery remap is requested (*Design review*, T6). This is a hang and
  keeps the block from release 1.0.
- `top_random_credit_excess` (seed 127 of the random mix) fails: after the
  mix the block holds 29 transmit credits of the request class against the
  host's limit of 22. It has not been analysed. A credit count above the
  partner's limit could overflow the host's buffer.
- `top_random_module_seq` (seed 2 of the random mix) fails in Verilator,
  whose random stream differs from the simulator's: the host receives a clean
  block flit 64 or 128 sequence numbers ahead of the last one. It has not been
  analysed, so it may be a fault of the block, and it also keeps the block
  from release 1.0.
- Two bad markers in a row on a lane of a new map block the adoption of that
  map until the lane relocks.
- Apart from the silence limit of 5 cycles, the receiver does not check the
  accepted `phy_rx_valid_i` pattern.
- No register shows that a software switch request was dropped because a
  switch was in progress.
- The switch rules for recovery and reset (a recovery request is answered
  once, the partner's cold start ends a switch, the recovery map is chosen
  again when one of its lanes fails) are not in the Murphi models. They are
  covered by the reconfiguration unit test and the top-level tests named in
  *Design review*.
- The containment model checks liveness only in a reduced configuration (one
  class, no limit change, one flit between trigger and fence). The models
  leave out a reset of one side, the recovery remap and the time-outs.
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
  4-lane build, keeps correctable bursts off alignment markers unless
  `+mix_marker_bursts` is given, checks the credits toward the host as a
  lower bound rather than an equality, and enforces the episode bound only in
  its quiet phases. Its seeds are stable for one version of the testbench
  only.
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
- About a quarter of the routed cells are hold buffers on input paths,
  because the ports are timed against an ideal external clock while the
  clock tree inserts 167 to 324 ps.
