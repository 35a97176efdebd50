// Random mixed events on a fixed seed: traffic over a small set of lines so
// that requests meet, commits after bursts or coalesced, discards after a
// cold start, media latency, reordering, back-pressure and errors, response
// port stalls, budget and mode changes, resets and power failures.
int random_episodes;
int random_resets;
int random_power_fails;

task automatic random_media();
  u_media.set_latency($urandom_range(4, 1), $urandom_range(40, 4));
  u_media.in_order = $urandom_range(3) == 0;
  case ($urandom_range(3))
    0: u_media.set_ready_pace(PaceRandom, $urandom_range(90, 20));
    1: u_media.set_ready_pace(PaceBursty, 50, $urandom_range(30, 1));
    default: u_media.set_ready_pace(PaceAlways);
  endcase
  u_media.write_error_percent = $urandom_range(3) == 0 ? $urandom_range(8) : 0;
  u_media.read_error_percent = $urandom_range(3) == 0 ? $urandom_range(5) : 0;
  case ($urandom_range(3))
    0: u_req.set_response_pace(PaceRandom, $urandom_range(90, 30));
    1: u_req.set_response_pace(PaceBursty, 50, $urandom_range(40, 2));
    default: u_req.set_response_pace(PaceAlways);
  endcase
endtask

task automatic random_registers();
  apb_write(RegRetryLimit, $urandom_range(3));
  apb_write(RegDrainHigh, $urandom_range(DEPTH));
  apb_write(RegCommitWait, $urandom_range(40, 4));
  if ($urandom_range(1)) set_rule_energy($urandom_range(DEPTH), $urandom_range(6), $urandom_range(3, 1));
  else set_capacity($urandom_range(DEPTH));
  set_ctrl($urandom_range(4) != 0, $urandom_range(5) == 0);
endtask

task automatic random_traffic(int requests, int lines);
  int burst;
  burst = 0;
  for (int i = 0; i < requests; i++) begin
    int pick;
    int gap;
    logic [ADDR_W-1:0] line;
    pick = $urandom_range(99);
    gap = $urandom_range(3) == 0 ? $urandom_range(4) : 0;
    line = line_at($urandom_range(lines - 1));
    if (pick < 55) begin
      write(line, gap);
      burst++;
    end else if (pick < 85) read(line, gap);
    else flush(gap);
    if (burst >= $urandom_range(24, 1) && $urandom_range(3) != 0) begin
      if ($urandom_range(30) == 0) discard($urandom_range(2));
      else commit($urandom_range(2));
      burst = 0;
    end
    if ($urandom_range(200) == 0) begin
      wait_requests("burst");
      random_media();
    end
    if (u_req.request_q.size() > 64) wait_requests("queue");
  end
  commit();
endtask

task automatic test_random();
  int episodes;
  int lines;
  needs = NeedReads | NeedFlushes | NeedWrites;
  if (!$value$plusargs("episodes=%d", episodes)) episodes = 6;
  idle_limit = 60000;
  u_req.stall_commit = 16;
  random_episodes = 0;
  random_resets = 0;
  random_power_fails = 0;
  for (int episode = 0; episode < episodes; episode++) begin
    int ending;
    lines = $urandom_range(3) == 0 ? 8 : $urandom_range(DEPTH * 2, 16);
    random_registers();
    random_media();

    // a discard after a cold start drops what the failed link left unreleased
    if (episode > 0 && $urandom_range(2) == 0) begin
      for (int i = 0; i < $urandom_range(6, 1); i++) write(line_at($urandom_range(lines - 1)));
      discard();
    end
    random_traffic($urandom_range(600, 100), lines);
    wait_requests("episode traffic");
    ending = $urandom_range(9);
    random_episodes++;
    if (ending < 6) begin
      u_media.write_error_percent = 0;
      u_media.read_error_percent = 0;
      u_media.set_ready_pace(PaceAlways);
      u_req.set_response_pace(PaceAlways);
      set_ctrl(1'b1, 1'b0);
      commit();
      wait_settled($sformatf("episode %0d", episode));
    end else if (ending < 8) begin
      // reset in mid-traffic, the media keeping its commands
      for (int i = 0; i < 40; i++) begin
        if ($urandom_range(1)) write(line_at($urandom_range(lines - 1)));
        else read(line_at($urandom_range(lines - 1)));
      end
      commit();
      cycles($urandom_range(30));
      reset_block($urandom_range(4, 1));
      random_resets++;
      apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
    end else begin
      u_media.write_error_percent = $urandom_range(1) ? 0 : 5;
      for (int i = 0; i < 20; i++) write(line_at($urandom_range(lines - 1)));
      if ($urandom_range(1)) commit();
      power_fail_and_wait($sformatf("episode %0d", episode));
      random_power_fails++;
      u_media.write_error_percent = 0;
      u_req.set_response_pace(PaceAlways);
      wait_pending_responses();
      u_supply.restore();
      reset_block();
      apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
    end
  end
  u_req.set_response_pace(PaceAlways);
  u_media.set_ready_pace(PaceAlways);
  $display("random: %0d episodes, %0d resets, %0d power failures", random_episodes, random_resets,
           random_power_fails);
endtask
