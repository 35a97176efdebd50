// credit repartition of the block's receive buffer and of the host's

task automatic write_limits(int limits[NumClasses]);
  for (int c = 0; c < NumClasses; c++) apb_write(RegLimit + 12'(4 * c), 32'(limits[c]));
  commit_shadow();
  for (int c = 0; c < NumClasses; c++) apb_check(RegActiveLimit + 12'(4 * c), limits[c]);
endtask

// waits until no class of the block is above or below its limit
task automatic wait_repartition_done(string what);
  logic [31:0] status;
  int reads;
  reads = 0;
  do begin
    cycles(20);
    apb_read(RegLinkStatus, status);
    reads++;
  end while (status[StatusRepartition] && reads < 500);
  check(!status[StatusRepartition], $sformatf("%s: repartition not finished", what));
endtask

// Once both directions are empty, every credit is back with its sender, so
// each side holds exactly what its partner's limits give.
task automatic check_quiet_credits(int block_limits[NumClasses], string what);
  logic [31:0] data;
  for (int c = 0; c < NumClasses; c++)
    check(u_host.tx_credits[c] == block_limits[c], $sformatf(
          "%s: host holds %0d credits of class %0d, the block's limit is %0d",
          what,
          u_host.tx_credits[c],
          c,
          block_limits[c]
          ));
  apb_read(RegTxCredit, data);
  for (int c = 0; c < NumClasses; c++)
    check(int'(data[10*c+:9]) == u_host.rx_limit[c], $sformatf(
          "%s: block holds %0d credits of class %0d, the host's limit is %0d",
          what,
          data[10*c+:9],
          c,
          u_host.rx_limit[c]
          ));
endtask

// The request class fills its whole allotment in the block's buffer while
// the media side takes nothing, and is then cut to a third while the
// response class grows into the freed entries.
task automatic test_shrink_full();
  int full[NumClasses];
  int limits[NumClasses];
  int most;
  logic [31:0] status;
  for (int c = 0; c < NumClasses; c++) full[c] = default_limit(SLOT_DEPTH, c);
  limits = '{full[0] / 3, SLOT_DEPTH - full[0] / 3 - full[2], full[2]};
  wait_link_up("shrink");
  u_media.set_request_pace(PaceNever);
  repeat (full[0] + 12) begin
    logic [SlotDataBits-1:0] data;
    for (int w = 0; w < SlotDataBits / 32; w++) data[32*w+:32] = $urandom();
    u_host.send_slot(ClassRequest, data, {16'hB0B1, 16'(test_seed()), 32'(host_sent_slots)});
    host_sent_slots++;
  end
  cycles(1000);
  check(u_host.tx_credits[ClassRequest] == 0 && u_host.tx_backlog() == 12, $sformatf(
        "request class not full: host holds %0d credits with %0d slots waiting",
        u_host.tx_credits[ClassRequest],
        u_host.tx_backlog()
        ));

  write_limits(limits);
  u_model.repartition(limits);
  apb_read(RegLinkStatus, status);
  check(status[StatusRepartition], "no repartition shown while the class is over its limit");

  // the class drains, and its first freed credits are withheld
  u_media.set_request_pace(PaceRandom, 50);
  most = 0;
  for (int waited = 0; waited < 3000; waited++) begin
    tick();
    if (u_host.tx_credits[ClassRequest] > most) most = u_host.tx_credits[ClassRequest];
  end
  check(most <= limits[0], $sformatf(
        "host held %0d request credits after the cut to %0d", most, limits[0]));
  wait_repartition_done("shrink");
  drain_both_ways();
  check_quiet_credits(limits, "after the shrink");
  check(u_model.episodes == 0, $sformatf("%0d episodes", u_model.episodes));
endtask

// Both sides move entries from requests to responses under saturated
// traffic and then back, each shrink meeting a grow of another class.
task automatic test_shrink_grow();
  int limits[2][NumClasses];
  limits[0] = '{SLOT_DEPTH / 8, SLOT_DEPTH * 5 / 8, SLOT_DEPTH / 4};
  for (int c = 0; c < NumClasses; c++) limits[1][c] = default_limit(SLOT_DEPTH, c);
  wait_link_up("shrink and grow");
  u_media.set_request_pace(PaceAlways);
  media_saturate(1'b1);
  host_traffic_on = 1'b1;
  host_backlog_target = 16;
  cycles(2000);
  for (int step = 0; step < 2; step++) begin
    write_limits(limits[step]);
    u_model.repartition(limits[step]);
    u_host.set_limits(128, 128 - limits[step][0] - limits[step][2], limits[step][0],
                      limits[step][2]);
    cycles(4000);
    wait_repartition_done("shrink and grow");
  end
  drain_both_ways();
  check_quiet_credits(limits[1], "after two repartitions");
  check(u_model.episodes == 0, $sformatf("%0d episodes", u_model.episodes));
endtask

longint fence_accepted_cycle;

always @(posedge clk)
  if (rst_n && commit_valid && commit_ready && commit_fence && !commit_cold)
    fence_accepted_cycle = u_timing.cycle;

task automatic check_grant(int expected[NumClasses], string what);
  for (int c = 0; c < NumClasses; c++)
    check(u_host.partner_grant[c] == expected[c], $sformatf(
          "%s: resync granted %0d credits of class %0d, the limit in force on entry to sync was %0d",
          what,
          u_host.partner_grant[c],
          c,
          expected[c]
          ));
endtask

// Limits committed during containment take effect in the registers at once.
// The resync grant is frozen when the block enters sync, the cycle after its
// fence is accepted. The first episode commits before that acceptance, which
// the media side holds back, so the new limits are granted. The second
// commits in sync, while the host's own fence is slow, so the grant keeps the
// earlier limits and the new ones follow as an ordinary repartition.
task automatic test_repartition_contain();
  int before_fence[NumClasses];
  int in_sync[NumClasses];
  longint committed;
  logic [31:0] status;
  before_fence = '{SLOT_DEPTH / 4, SLOT_DEPTH / 2, SLOT_DEPTH / 4};
  for (int c = 0; c < NumClasses; c++) in_sync[c] = default_limit(SLOT_DEPTH, c);
  wait_link_up("repartition in containment");
  full_load();
  cycles(2000);

  // commit before the fence is accepted
  u_media.commit_delay_min = 300;
  u_media.commit_delay_max = 300;
  fence_accepted_cycle = -1;
  u_host.inject_bad_crc_next();
  while (!viral) tick();
  write_limits(before_fence);
  committed = u_timing.cycle;
  apb_read(RegLinkStatus, status);
  check(status[2:0] == StateContain, $sformatf(
        "link state %0d after the commit, expected contain", status[2:0]));
  u_model.set_owned(before_fence);
  while (viral && fence_accepted_cycle < 0) tick();
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  check(fence_accepted_cycle > committed,
        "the fence was accepted before the limits were committed");
  $display("note: limits committed by cycle %0d, fence accepted in cycle %0d", committed,
           fence_accepted_cycle);
  wait_link_up("resync after a commit in contain");
  check_grant(before_fence, "commit in contain");
  cycles(2000);

  // commit in sync, after the fence is accepted
  u_host.fence_delay   = 400;
  fence_accepted_cycle = -1;
  u_host.inject_bad_crc_next();
  while (!viral) tick();
  while (viral && fence_accepted_cycle < 0) tick();
  write_limits(in_sync);
  $display("note: fence accepted in cycle %0d, limits committed by cycle %0d",
           fence_accepted_cycle, u_timing.cycle);
  apb_read(RegLinkStatus, status);
  check(viral && status[2:0] == StateSync, $sformatf(
        "link state %0d after the commit, expected sync", status[2:0]));
  wait_link_up("resync after a commit in sync");
  u_host.fence_delay = 0;
  check_grant(before_fence, "commit in sync");
  u_model.repartition(in_sync);
  cycles(3000);
  wait_repartition_done("after resync");
  drain_both_ways();
  check_quiet_credits(in_sync, "after the repartition");
  check(u_model.episodes == 2, $sformatf("%0d episodes for two bad flits", u_model.episodes));
endtask
