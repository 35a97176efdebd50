// lane switches, recovery and lane faults on a new map

task automatic full_load();
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
endtask

function automatic void clear_latency_figures();
  rx_latency_samples = 0;
  rx_latency_corrected_samples = 0;
  rx_latency_min = 1 << 30;
  rx_latency_max = -1;
  rx_latency_corrected_min = 1 << 30;
  rx_latency_corrected_max = -1;
  tx_latency_samples = 0;
  tx_latency_max = -1;
endfunction

// software asks for x8 to x4, x4 to another x4 and x4 to x8 under full load
task automatic test_sw_switch();
  logic [7:0] maps[3];
  maps = '{8'h0F, 8'h3C, 8'hFF};
  wait_link_up("software switch");
  full_load();
  cycles(2000);
  foreach (maps[i]) begin
    longint took;
    switch_link(maps[i], 1'b1, took);
    measure($sformatf("switch_to_%02h_cycles", maps[i]), took);
    check(took >= 0 && took <= 1000, $sformatf(
          "switch to %b took %0d cycles from the grant, the limit is 1000", maps[i], took));
    cycles(1500);
  end
  check(u_model.episodes == 0, $sformatf("%0d episodes during the switches", u_model.episodes));
endtask

// The host and software ask for different maps within a few cycles, so the
// requests cross on the link, and the block yields to the host.
task automatic test_both_request();
  logic [7:0] host_maps[3];
  logic [7:0] software_maps[3];
  int crossed;
  host_maps = '{8'hF0, 8'hFF, 8'h0F};
  software_maps = '{8'h0F, 8'h3C, 8'hFF};
  crossed = 0;
  wait_link_up("both request");
  full_load();
  cycles(2000);
  for (int round = 0; round < 3; round++) begin
    int requests_before;
    int rejects_before;
    longint took;
    apb_write(RegRcfgMap, 32'(software_maps[round]));
    requests_before = module_requests_seen;
    rejects_before  = u_host.switch_rejects;
    apb_write(RegCommand, CommandRcfg);
    cycles(4 * round);
    switch_link(host_maps[round], 1'b0, took);
    if (module_requests_seen > requests_before) crossed++;
    check(u_host.switch_rejects == rejects_before, "the host's request was rejected");
    cycles(1500);
  end
  check(crossed > 0, "the block's request never reached the host, so no requests crossed");
  $display("note: %0d of 3 rounds had both requests on the link", crossed);
  check(u_model.episodes == 0, $sformatf("%0d episodes during the switches", u_model.episodes));
endtask

// An uncorrectable flit in the switchover: a host flit just before its
// switch, the host's first flit on the new map, and a block flit that the host
// loses as it announces.
task automatic test_switch_uncorrectable();
  logic [7:0] maps[3];
  maps = '{8'h0F, 8'hFF, 8'hF0};
  wait_link_up("switch with an uncorrectable flit");
  full_load();
  cycles(2000);
  for (int round = 0; round < 3; round++) begin
    int episodes_before;
    int host_episodes_before;
    longint took;
    episodes_before = u_model.episodes;
    host_episodes_before = u_host.episodes;
    fork
      switch_link(maps[round], 1'b0, took);
      begin
        while (!(u_host.switch_state == fer_tb_pkg::SWITCH_ANNOUNCING && u_host.switch_seq_valid))
        tick();
        if (round < 2) corrupt_host_flit(u_host.switch_seq - 1 + round);
        else u_host.lose_rx_flits = 1;
      end
    join
    wait_link_up("resync after the switch");
    check(u_host.episodes == host_episodes_before + 1, $sformatf(
          "round %0d: the host saw %0d episodes for one bad flit",
          round,
          u_host.episodes - host_episodes_before
          ));
    check(u_model.episodes == episodes_before + 1, $sformatf(
          "round %0d: the block raised viral %0d times for one bad flit",
          round,
          u_model.episodes - episodes_before
          ));
    cycles(1500);
  end
endtask

// two lanes of one word of the host flit with this sequence, which must not
// have started yet
task automatic corrupt_host_flit(seq_t seq);
  int index;
  fer_tb_pkg::sent_flit_t started;
  do begin
    int count;
    count = u_host.tx_flits_started;
    while (u_host.tx_flits_started == count) tick();
    started = u_host.tx_started;
    index   = u_host.tx_flits_started - 1;
  end while (started.seq != seq);
  u_model.expect_trigger(index, index);
  for (int lane = 0; lane < 2; lane++)
    u_to_module.inject_burst(physical_lane(started.map, lane), 64 * (started.first_word + 1), 8);
endtask

// correctable bursts on lanes that the new x4 map selected, both directions
task automatic test_new_map_burst();
  localparam logic [7:0] Target = 8'h5A;
  logic [31:0] corrected_before[NUM_LANES];
  int corrected_expected[NUM_LANES];
  int host_corrected_before[8];
  longint took;
  wait_link_up("bursts on a new map");
  disable_lane_health();
  full_load();
  cycles(1000);
  switch_link(Target, 1'b0, took);
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    apb_read(RegCountCorrected + 12'(4 * lane), corrected_before[lane]);
    corrected_expected[lane] = 0;
  end
  foreach (host_corrected_before[lane])
    host_corrected_before[lane] = u_host.rx_corrected_per_lane[lane];

  u_to_host.set_random_bursts(40, NUM_LANES'(Target));
  repeat (40) begin
    int index;
    int lane;
    int length;
    longint start;
    fer_tb_pkg::sent_flit_t started;
    next_host_flit(index, started);
    lane   = physical_lane(started.map, $urandom_range(3));
    length = $urandom_range(57, 1);
    start  = 64 * (started.first_word + $urandom_range(6)) + $urandom_range(63);
    u_to_module.inject_burst(lane, start, length);
    corrected_expected[lane] += int'((start + length - 1) / 8 - start / 8 + 1);
    cycles($urandom_range(80, 40));
  end
  u_to_host.set_random_bursts(0, '0);
  cycles(500);
  check(u_model.episodes == 0, $sformatf("%0d episodes for correctable bursts", u_model.episodes));
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    logic [31:0] count;
    apb_read(RegCountCorrected + 12'(4 * lane), count);
    check(count - corrected_before[lane] == corrected_expected[lane], $sformatf(
          "lane %0d counted %0d corrected symbols for bursts touching %0d bytes",
          lane,
          count - corrected_before[lane],
          corrected_expected[lane]
          ));
    if (Target[lane])
      check(u_host.rx_corrected_per_lane[lane] > host_corrected_before[lane], $sformatf(
            "the host corrected nothing on lane %0d of the new map", lane));
  end
  check(u_to_host.random_bursts > 20, $sformatf(
        "only %0d bursts towards the host", u_to_host.random_bursts));
endtask

// A lane stuck in both directions is left through a recovery remap carried in
// the markers, at x8 or on a lane of a new x4 map, and the lane comes back
// into use through a software switch once it is released.
task automatic test_recovery(bit from_x4);
  int lane;
  int waited;
  logic [31:0] recoveries_before;
  logic [31:0] data;
  int episodes_before;
  longint took;
  wait_link_up("recovery");
  full_load();
  u_host.recovery_delay = 512;
  cycles(1500);
  lane = 2;
  if (from_x4) begin
    switch_link(8'h0F, 1'b0, took);
    lane = 1;
    cycles(1000);
  end
  apb_read(RegCountRecovery, recoveries_before);
  episodes_before = u_model.episodes;
  u_to_module.stuck_lane(lane, 64'hDEAD_BEEF_0BAD_F00D);
  u_to_host.stuck_lane(lane, 64'hDEAD_BEEF_0BAD_F00D);
  cycles(200);
  waited = 0;
  while (waited < 30000 && !(host_active() && rst_n && !viral && !u_host.rx_map[lane]
         && !u_host.tx_map[lane])) begin
    tick();
    waited++;
  end
  check(!u_host.rx_map[lane] && !u_host.tx_map[lane], $sformatf(
        "lane %0d still in the maps (host receives on %b, sends on %b)",
        lane,
        u_host.rx_map,
        u_host.tx_map
        ));
  wait_link_up("resync after recovery");
  measure("recovery_cycles", waited);
  check($countones(u_host.rx_map) == 4 && $countones(u_host.tx_map) == 4, $sformatf(
        "maps %b and %b after recovery", u_host.rx_map, u_host.tx_map));
  apb_read(RegMapStatus, data);
  check(
      data[7:0] == u_host.rx_map && data[15:8] == u_host.tx_map, $sformatf(
      "block maps %h, host receives on %b and sends on %b", data[15:0], u_host.rx_map, u_host.tx_map
      ));
  apb_read(RegCountRecovery, data);
  check(data > recoveries_before, "no recovery counted");
  check(u_model.episodes > episodes_before && u_model.episodes <= episodes_before + 3, $sformatf(
        "%0d episodes for one stuck lane", u_model.episodes - episodes_before));
  cycles(2000);

  u_to_module.release_lane(lane);
  u_to_host.release_lane(lane);
  cycles(3000);
  switch_link(FullMap, 1'b1, took);
  check(took >= 0, "no return to x8 after the lane was released");
  cycles(2000);
endtask

// R7: receive latency and viral latency at x4 with the most skewed lane, by
// the full 128 UI, on standby in both directions
task automatic test_standby_skew();
  longint took;
  wait_link_up("standby skew");
  disable_lane_health();
  full_load();
  cycles(1000);
  switch_link(8'h0F, 1'b0, took);
  drain_both_ways();
  clear_latency_figures();
  latency_rounds(200);
  viral_sweep_rounds(6);
endtask

// Lane health: correctable bursts on one lane take its window count over the
// default threshold, and the block asks for the four best lanes, which the
// host grants under full load.
task automatic test_health_degrade();
  localparam int BadLane = 5;
  logic [31:0] degrades_before;
  longint took;
  wait_link_up("lane health degrade");
  apb_check(RegActiveHealthThreshold, 16);
  apb_read(RegCountDegrade, degrades_before);
  full_load();
  cycles(1000);
  u_to_module.set_random_bursts(40, NUM_LANES'(1 << BadLane));
  switch_link(8'h0F, SwitchByHealth, took);
  u_to_module.set_random_bursts(0, '0);
  measure("degrade_health_cycles", took);
  check(took >= 0 && took <= 1000, $sformatf(
        "degrade took %0d cycles from the grant, the limit is 1000", took));
  check_counter(RegCountDegrade, degrades_before + 1, "degrade");
  check(u_model.episodes == 0, $sformatf("%0d episodes during the degrade", u_model.episodes));
  cycles(2000);
endtask
