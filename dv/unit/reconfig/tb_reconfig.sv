module tb_reconfig;
  import fer_pkg::*;

  parameter int unsigned NUM_LANES = 8;

  localparam int unsigned WatchdogCycles = 1_500_000;
  localparam int unsigned GapPeriod = 16;
  localparam int unsigned HealthLatency = 4;
  localparam int unsigned NumBuckets = 8;
  localparam int unsigned BucketMax = 1023;
  localparam int unsigned DegradeBudget = 1000;
  localparam lane_map_t FullMap = (NUM_LANES == 8) ? 8'hff : 8'h0f;
  localparam lane_map_t AllLanes = FullMap;

  // clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle = 0;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // dut ports
  logic verdict_valid;
  rx_verdict_t verdict;
  dec_report_t report;
  lane_map_t rx_map;
  logic [NUM_LANES-1:0] rx_lane_locked;
  logic rx_active_lost;
  logic [NUM_LANES-1:0] rx_missing;
  logic rx_recovery_req;
  lane_map_t rx_recovery_map;
  lane_map_t tx_map;
  logic tx_marker;
  logic [FlitPosW-1:0] tx_flit_pos;
  logic tx_flit_sent;
  seq_t tx_seq;
  link_state_e link_state;
  logic [NUM_LANES-1:0] lane_enable;
  logic [7:0] health_threshold;
  logic [15:0] bucket_flits;
  logic [FlitPosW-1:0] switch_margin;
  logic [15:0] recovery_delay;
  logic sw_rcfg_req;
  lane_map_t sw_rcfg_map;
  rcfg_op_e rcfg_op;
  lane_map_t rcfg_map;
  seq_t rcfg_seq;
  lane_map_t tx_next_map;
  logic tx_recovery_req;
  lane_map_t tx_recovery_map;
  logic switch_busy;
  logic switch_done;
  logic recovery_remap;
  logic degrade_request;
  logic [NUM_LANES-1:0] lane_lost;
  logic lanes_short;
  logic sw_rcfg_dropped;
  int gap_period;
  int marker_distance;

  tb_reconfig_framer #(
      .FULL_MAP(FullMap)
  ) u_framer (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .next_map_i  (tx_next_map),
      .gap_period_i(gap_period),
      .map_o       (tx_map),
      .marker_o    (tx_marker),
      .flit_pos_o  (tx_flit_pos),
      .flit_sent_o (tx_flit_sent),
      .seq_o       (tx_seq),
      .distance_o  (marker_distance)
  );

  fer_reconfig #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .report_i          (report),
      .rx_map_i          (rx_map),
      .rx_lane_locked_i  (rx_lane_locked),
      .rx_active_lost_i  (rx_active_lost),
      .rx_missing_i      (rx_missing),
      .rx_recovery_req_i (rx_recovery_req),
      .rx_recovery_map_i (rx_recovery_map),
      .tx_map_i          (tx_map),
      .tx_marker_i       (tx_marker),
      .tx_flit_pos_i     (tx_flit_pos),
      .tx_flit_sent_i    (tx_flit_sent),
      .tx_seq_i          (tx_seq),
      .link_state_i      (link_state),
      .lane_enable_i     (lane_enable),
      .health_threshold_i(health_threshold),
      .bucket_flits_i    (bucket_flits),
      .switch_margin_i   (switch_margin),
      .recovery_delay_i  (recovery_delay),
      .sw_rcfg_req_i     (sw_rcfg_req),
      .sw_rcfg_map_i     (sw_rcfg_map),
      .rcfg_op_o         (rcfg_op),
      .rcfg_map_o        (rcfg_map),
      .rcfg_seq_o        (rcfg_seq),
      .tx_next_map_o     (tx_next_map),
      .tx_recovery_req_o (tx_recovery_req),
      .tx_recovery_map_o (tx_recovery_map),
      .switch_busy_o     (switch_busy),
      .switch_done_o     (switch_done),
      .recovery_remap_o  (recovery_remap),
      .degrade_request_o (degrade_request),
      .lane_lost_o       (lane_lost),
      .lanes_short_o     (lanes_short),
      .sw_rcfg_dropped_o (sw_rcfg_dropped)
  );

  int errors;
  int checks;
  string scenario;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic bit lanes_narrow(input lane_map_t lane_map);
    return map_width(lane_map) == 4'd4;
  endfunction

  longint worst_degrade = 0;

  // partner flits
  // Every 4 or 5 cycles a verdict arrives carrying the partner's link-control
  // message and the decoder's report, as at x8.
  logic stream_on;
  rcfg_op_e host_op;
  lane_map_t host_map;
  seq_t host_seq;
  verdict_e next_verdict;
  dec_report_t report_queue[$];
  longint last_verdict_cycle;
  int flits_received;

  // lane health model
  int model_bucket[MaxLanes][NumBuckets];
  int model_idx;
  int model_count;
  int model_length;

  function automatic int model_window(input int lane);
    int sum = 0;
    for (int bucket = 0; bucket < NumBuckets; bucket++) sum += model_bucket[lane][bucket];
    return sum;
  endfunction

  task automatic model_reset();
    foreach (model_bucket[lane, bucket]) model_bucket[lane][bucket] = 0;
    model_idx = 0;
    model_count = 0;
    model_length = 1;
  endtask

  task automatic model_flit(input dec_report_t flit_report);
    int symbols[MaxLanes];
    foreach (symbols[lane]) symbols[lane] = 0;
    for (int cw = 0; cw < NumCodewords; cw++) begin
      if (flit_report.status[cw] == CW_CORRECTED) symbols[flit_report.lane[cw]]++;
    end
    for (int lane = 0; lane < MaxLanes; lane++) begin
      model_bucket[lane][model_idx] += symbols[lane];
      if (model_bucket[lane][model_idx] > BucketMax) model_bucket[lane][model_idx] = BucketMax;
    end
    model_count++;
    if (model_count >= model_length) begin
      model_idx = (model_idx + 1) % NumBuckets;
      for (int lane = 0; lane < MaxLanes; lane++) model_bucket[lane][model_idx] = 0;
      model_count  = 0;
      model_length = (bucket_flits == 0) ? 1 : int'(bucket_flits);
    end
  endtask

  // four healthy locked lanes with the lowest windows, lower lane first on ties
  function automatic lane_map_t model_choice();
    lane_map_t choice = '0;
    int picked = 0;
    bit healthy[MaxLanes];
    for (int lane = 0; lane < MaxLanes; lane++) begin
      healthy[lane] = lane < NUM_LANES && rx_lane_locked[lane] && lane_enable[lane] &&
          !(health_threshold != 0 && model_window(lane) > health_threshold);
    end
    while (picked < 4) begin
      int best = -1;
      for (int lane = 0; lane < MaxLanes; lane++) begin
        if (healthy[lane] && !choice[lane] && (best < 0 || model_window(lane) < model_window(best)))
          best = lane;
      end
      if (best < 0) return '0;
      choice[best] = 1'b1;
      picked++;
    end
    return choice;
  endfunction

  function automatic bit model_degrade();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rx_map[lane] && health_threshold != 0 && model_window(lane) > health_threshold)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic dec_report_t clean_report();
    dec_report_t flit_report = '0;
    return flit_report;
  endfunction

  // corrections on random lanes with the given chance per codeword
  function automatic dec_report_t random_report(input int percent, input lane_map_t lanes);
    dec_report_t flit_report = '0;
    for (int cw = 0; cw < NumCodewords; cw++) begin
      int pick = $urandom_range(99);
      if (pick < percent) begin
        int lane;
        do lane = $urandom_range(MaxLanes - 1); while (!lanes[lane]);
        flit_report.status[cw] = CW_CORRECTED;
        flit_report.lane[cw] = LaneIdW'(lane);
        flit_report.position[cw] = SymPosW'($urandom_range(31));
        flit_report.syndrome[cw] = 24'($urandom);
      end else if (pick < percent + 2) begin
        flit_report.status[cw] = CW_UNCORRECTABLE;
        flit_report.lane[cw]   = LaneIdW'($urandom_range(MaxLanes - 1));
      end
    end
    return flit_report;
  endfunction

  // a burst on one lane corrects a symbol in every codeword
  function automatic dec_report_t burst_report(input int lane);
    dec_report_t flit_report = '0;
    for (int cw = 0; cw < NumCodewords; cw++) begin
      flit_report.status[cw] = CW_CORRECTED;
      flit_report.lane[cw]   = LaneIdW'(lane);
    end
    return flit_report;
  endfunction

  // With align_to_sent a verdict lands in the cycle the packer takes a flit,
  // so that a switch is planned while the sequence steps.
  bit align_to_sent;

  // the partner was reset and sends control flits with the cold-start flag
  bit host_cold;

  always begin
    @(negedge clk);
    verdict_valid = 1'b0;
    if (align_to_sent) while (!tx_flit_sent) @(negedge clk);
    if (rst_n && stream_on) begin
      dec_report_t flit_report;
      flit_report = (report_queue.size() != 0) ? report_queue.pop_front() : clean_report();
      verdict = '0;
      verdict.verdict = next_verdict;
      verdict.link_ctl.opcode = host_op;
      verdict.link_ctl.lane_map = host_map;
      verdict.link_ctl.switch_seq = host_seq;
      verdict.link_ctl.credit_return = 24'($urandom);
      verdict.hdr.seq = seq_t'(flits_received);
      verdict.hdr.ftype = host_cold ? FLIT_CONTROL : FLIT_PAYLOAD;
      verdict.resync.cold_start = host_cold;
      report = flit_report;
      verdict_valid = 1'b1;
      last_verdict_cycle = cycle;
      flits_received++;
      model_flit(flit_report);
      @(negedge clk);
      verdict_valid = 1'b0;
      repeat ($urandom_range(2, 3)) @(negedge clk);
    end
  end

  // the window counts against the model, before every verdict
  bit window_check_on;
  int window_checks;

  always @(negedge clk) begin
    if (rst_n && window_check_on && cycle == last_verdict_cycle + 3) begin
      window_checks++;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        check(
            u_dut.u_health.window[lane] === model_window(lane), $sformatf(
            "lane %0d window %0d, model %0d", lane, u_dut.u_health.window[lane], model_window(lane)
            ));
      end
    end
  end

  // link-control fields of the flits this side sends
  typedef struct {
    seq_t      seq;
    rcfg_op_e  op;
    lane_map_t lane_map;
    seq_t      switch_seq;
  } sent_t;

  sent_t sent_log[$];

  always @(posedge clk) begin
    if (rst_n && tx_flit_sent) begin
      sent_t entry;
      entry.seq = tx_seq;
      entry.op = rcfg_op;
      entry.lane_map = rcfg_map;
      entry.switch_seq = rcfg_seq;
      sent_log.push_back(entry);
    end
  end

  // The margin follows the distance to the next switch point, so every plan
  // meets the margin exactly and must take that point, not the one after.
  bit margin_tracks;
  int margin_offset;

  always @(negedge clk) begin
    if (margin_tracks) begin
      int margin;
      margin = marker_distance + margin_offset;
      switch_margin <= FlitPosW'((margin >= 4 && margin <= 63) ? margin : 4);
    end
  end

  // margin in force when the controller planned its switch point
  rcfg_op_e previous_op;
  int plan_margin;
  int edge_hits;

  always @(negedge clk) begin
    if (rcfg_op != previous_op && (rcfg_op == RCFG_GRANT || rcfg_op == RCFG_SWITCH))
      plan_margin = int'(switch_margin);
    previous_op <= rcfg_op;
  end

  // status pulses
  int done_pulses;
  int remap_pulses;
  int dropped_pulses;
  longint done_cycle;

  always @(posedge clk) begin
    if (rst_n && switch_done) begin
      done_pulses++;
      done_cycle = cycle;
    end
    if (rst_n && recovery_remap) remap_pulses++;
    if (rst_n && sw_rcfg_dropped) dropped_pulses++;
  end

  // setup
  task automatic reset_dut();
    rst_n = 1'b0;
    stream_on = 1'b0;
    window_check_on = 1'b0;
    verdict_valid = 1'b0;
    verdict = '0;
    report = '0;
    rx_map = FullMap;
    rx_lane_locked = '1;
    rx_active_lost = 1'b0;
    rx_missing = '0;
    rx_recovery_req = 1'b0;
    rx_recovery_map = '0;
    link_state = LINK_ACTIVE;
    lane_enable = '1;
    health_threshold = '0;
    bucket_flits = 16'd1024;
    switch_margin = FlitPosW'(8);
    recovery_delay = '0;
    margin_tracks = 1'b0;
    margin_offset = 0;
    align_to_sent = 1'b0;
    host_cold = 1'b0;
    sw_rcfg_req = 1'b0;
    sw_rcfg_map = '0;
    host_op = RCFG_NONE;
    host_map = '0;
    host_seq = '0;
    next_verdict = VERDICT_CLEAN;
    report_queue.delete();
    sent_log.delete();
    gap_period = GapPeriod;
    flits_received = 0;
    last_verdict_cycle = -100;
    done_pulses = 0;
    remap_pulses = 0;
    dropped_pulses = 0;
    edge_hits = 0;
    previous_op = RCFG_NONE;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic wait_flits(input int count);
    int target = flits_received + count;
    while (flits_received < target) @(negedge clk);
  endtask

  // settings change only once the last flit has reached the windows
  task automatic wait_reports_drained();
    while (report_queue.size() != 0) @(negedge clk);
    wait_flits(1);
    repeat (3) @(negedge clk);
  endtask

  task automatic software_request(input lane_map_t lane_map);
    @(negedge clk);
    sw_rcfg_map = lane_map;
    sw_rcfg_req = 1'b1;
    @(negedge clk);
    sw_rcfg_req = 1'b0;
  endtask

  // the last flit sent with the given opcode, waiting for one up to a limit
  task automatic await_sent_op(input rcfg_op_e op, input int limit_cycles, output bit found,
                               output sent_t entry);
    int start = sent_log.size();
    found = 1'b0;
    for (int waited = 0; waited < limit_cycles && !found; waited++) begin
      @(negedge clk);
      for (int index = start; index < sent_log.size(); index++) begin
        if (sent_log[index].op == op) begin
          found = 1'b1;
          entry = sent_log[index];
        end
      end
    end
  endtask

  // Every flit of one request carries its number, the sequence of the first
  // flit that carried it.
  function automatic bit request_numbered(input int mark, output seq_t number);
    bit first = 1'b1;
    for (int index = mark; index < sent_log.size(); index++) begin
      if (sent_log[index].op == RCFG_REQUEST) begin
        if (first) number = sent_log[index].seq;
        first = 1'b0;
        if (sent_log[index].switch_seq != number) return 1'b0;
      end
    end
    return !first;
  endfunction

  // a reject of the given request number, waiting for one up to a limit
  task automatic await_reject(input seq_t number, input int limit_cycles, output bit found);
    int start = sent_log.size();
    found = 1'b0;
    for (int waited = 0; waited < limit_cycles && !found; waited++) begin
      @(negedge clk);
      for (int index = start; index < sent_log.size(); index++) begin
        found |= sent_log[index].op == RCFG_REJECT && sent_log[index].switch_seq == number;
      end
    end
  endtask

  // no flit sent since the mark carried the opcode
  function automatic bit sent_none_since(input int mark, input rcfg_op_e op);
    for (int index = mark; index < sent_log.size(); index++) begin
      if (sent_log[index].op == op) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The announced sequence is the first flit after a marker at least the
  // margin after the first flit that carried it, and that marker is the only
  // one carrying the new map first.
  task automatic check_switch_point(input sent_t first, input lane_map_t old_map,
                                    input lane_map_t new_map, input string what);
    int lead = int'(seq_t'(first.switch_seq - first.seq));
    int index;
    check(lead >= plan_margin && lead < plan_margin + MarkerPeriodFlits, $sformatf(
          "%s: switch sequence %0d is %0d flits after flit %0d, margin %0d",
          what,
          first.switch_seq,
          lead,
          first.seq,
          plan_margin
          ));
    if (lead == plan_margin) edge_hits++;
    while (tx_map != new_map) @(negedge clk);
    while (u_framer.first_seq.size() < u_framer.markers) @(negedge clk);
    index = u_framer.markers - 1;
    check(u_framer.first_seq[index] == first.switch_seq, $sformatf(
          "%s: first flit after the switch marker is %0d, announced %0d",
          what,
          u_framer.first_seq[index],
          first.switch_seq
          ));
    check(
        u_framer.marker_map[index] == new_map && index > 0 &&
              u_framer.marker_map[index-1] == old_map,
        $sformatf(
        "%s: markers carried %h then %h, expected %h then %h",
        what,
        u_framer.marker_map[index-1],
        u_framer.marker_map[index],
        old_map,
        new_map
        ));
  endtask

  // tests
  task automatic test_windows();
    $display("windows: random corrections against the model");
    reset_dut();
    window_check_on = 1'b1;
    stream_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      bucket_flits = 16'($urandom_range(0, 24));
      next_verdict = verdict_e'($urandom_range(0, 5));
      for (int flit = 0; flit < 60; flit++) begin
        report_queue.push_back(random_report($urandom_range(0, 40), AllLanes));
      end
      wait_reports_drained();
    end
    // bursts fill buckets to their limit
    next_verdict = VERDICT_CLEAN;
    bucket_flits = 16'd400;
    for (int flit = 0; flit < 800; flit++) report_queue.push_back(burst_report(flit % 2 * 3));
    wait_reports_drained();
    begin
      bit saturated = 1'b0;
      foreach (model_bucket[lane, bucket]) saturated |= model_bucket[lane][bucket] == BucketMax;
      check(saturated, "windows: no bucket reached its limit");
    end
    check(!degrade_request && rcfg_op == RCFG_NONE, "windows: request with the threshold off");
    stream_on = 1'b0;
    window_check_on = 1'b0;
  endtask

  task automatic test_threshold();
    lane_map_t expected;
    int bad_lane;
    longint crossing;
    bit found;
    sent_t entry;
    $display("threshold: crossing, chosen map and report");
    reset_dut();
    health_threshold = 8'd20;
    bucket_flits = 16'd32;
    window_check_on = 1'b1;
    stream_on = 1'b1;
    for (int flit = 0; flit < 100; flit++) report_queue.push_back(random_report(6, AllLanes));
    wait_reports_drained();
    check(!degrade_request, "threshold: request below the threshold");
    bad_lane = $urandom_range(NUM_LANES - 1);
    report_queue.delete();

    // one corrected symbol per flit on the bad lane until its window passes
    crossing = -1;
    while (crossing < 0) begin
      dec_report_t flit_report = clean_report();
      flit_report.status[0] = CW_CORRECTED;
      flit_report.lane[0]   = LaneIdW'(bad_lane);
      report_queue.push_back(flit_report);
      wait_flits(1);
      if (model_degrade()) crossing = last_verdict_cycle;
      else check(!degrade_request, "threshold: request before the crossing");
    end
    stream_on = 1'b0;
    forever begin
      @(negedge clk);
      if (cycle >= crossing + HealthLatency) break;
      check(!degrade_request, "threshold: request raised early");
    end
    check(degrade_request, $sformatf(
          "threshold: no request %0d cycles after the crossing", HealthLatency));
    expected = model_choice();
    if (NUM_LANES == 8) begin
      stream_on = 1'b1;
      await_sent_op(RCFG_REQUEST, 200, found, entry);
      check(found && entry.lane_map == expected, $sformatf(
            "threshold: request for %h, expected %h", entry.lane_map, expected));
      check(switch_busy, "threshold: not busy while requesting");

      // rejected, lane health asks again only after the next marker
      begin
        int   mark;
        int   markers;
        seq_t number;
        check(request_numbered(0, number), "threshold: request numbers differ");
        host_op  = RCFG_REJECT;
        host_map = '0;
        host_seq = number;
        while (switch_busy) @(negedge clk);
        host_op = RCFG_NONE;
        mark = sent_log.size();
        markers = u_framer.markers;
        while (u_framer.markers == markers) @(negedge clk);
        check(sent_log.size() > mark && sent_none_since(mark, RCFG_REQUEST),
              "threshold: asked again before the next marker");
        await_sent_op(RCFG_REQUEST, 200, found, entry);
        check(found && entry.lane_map == expected, "threshold: no request after the marker");
      end
    end else begin
      stream_on = 1'b1;
      wait_flits(50);
      check(sent_none_since(0, RCFG_REQUEST), "threshold: the 4-lane build sent a request");
      check(!switch_busy, "threshold: the 4-lane build started a switch");
    end
    stream_on = 1'b0;
    window_check_on = 1'b0;
  endtask

  // lowest windows with ties and unlocked lanes, over many settings
  task automatic test_choice();
    bit found;
    sent_t entry;
    $display("choice: lowest windows, ties to the lower lane, locks and enables");
    for (int round = 0; round < 24; round++) begin
      int bad_lane;
      lane_map_t expected;
      reset_dut();
      health_threshold = 8'd12;
      bucket_flits = 16'd64;
      stream_on = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int count = (round % 3 == 0) ? 2 : $urandom_range(0, 3) * 3;
        for (int symbol = 0; symbol < count; symbol++) begin
          dec_report_t flit_report = clean_report();
          flit_report.status[symbol%NumCodewords] = CW_CORRECTED;
          flit_report.lane[symbol%NumCodewords]   = LaneIdW'(lane);
          report_queue.push_back(flit_report);
        end
      end
      wait_reports_drained();
      if (NUM_LANES == 8) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if ($urandom_range(5) == 0) rx_lane_locked[lane] = 1'b0;
          if ($urandom_range(7) == 0) lane_enable[lane] = 1'b0;
        end
      end
      bad_lane = $urandom_range(NUM_LANES - 1);
      rx_lane_locked[bad_lane] = 1'b1;
      lane_enable[bad_lane] = 1'b1;
      report_queue.push_back(burst_report(bad_lane));
      report_queue.push_back(burst_report(bad_lane));
      wait_reports_drained();
      expected = model_choice();
      if (NUM_LANES == 8 && expected != '0) begin
        await_sent_op(RCFG_REQUEST, 200, found, entry);
        check(found && entry.lane_map == expected, $sformatf(
              "choice %0d: request for %h, expected %h", round, entry.lane_map, expected));
      end else begin
        wait_flits(40);
        check(sent_none_since(0, RCFG_REQUEST), $sformatf(
              "choice %0d: a request with fewer than four healthy lanes", round));
      end
      check(degrade_request, $sformatf("choice %0d: degrade not reported", round));
      stream_on = 1'b0;
    end
  endtask

  // a lane outside the receive map passing the threshold asks for nothing
  task automatic test_standby_lane();
    $display("standby: a lane outside the receive map");
    if (NUM_LANES != 8) return;
    reset_dut();
    rx_map = 8'h0f;
    health_threshold = 8'd10;
    stream_on = 1'b1;
    for (int flit = 0; flit < 4; flit++) report_queue.push_back(burst_report(6));
    wait_reports_drained();
    wait_flits(20);
    check(!degrade_request && sent_none_since(0, RCFG_REQUEST),
          "standby: request for a lane outside the receive map");
    stream_on = 1'b0;
  endtask

  // this side requests, the partner grants, both switch
  task automatic run_request_and_grant(input lane_map_t new_map, input string what);
    lane_map_t old_map = tx_map;
    bit found;
    sent_t request;
    sent_t announce;
    int mark;
    longint grant_cycle;
    seq_t grant_seq;
    seq_t number;
    mark = sent_log.size();
    await_sent_op(RCFG_REQUEST, 400, found, request);
    check(found && request.lane_map == new_map, $sformatf(
          "%s: request for %h, expected %h", what, request.lane_map, new_map));
    if (!found) return;
    wait_flits($urandom_range(0, 10));
    check(request_numbered(mark, number), $sformatf("%s: request numbers differ", what));

    // a reject of another number changes nothing
    host_op  = RCFG_REJECT;
    host_seq = number + seq_t'(1);
    wait_flits(2);
    check(rcfg_op == RCFG_REQUEST, $sformatf("%s: request dropped on a foreign reject", what));

    // the partner grants with its own switch sequence
    grant_seq = seq_t'(flits_received + 100);
    @(negedge clk);
    host_op = RCFG_GRANT;
    host_map = new_map;
    host_seq = grant_seq;
    grant_cycle = cycle;
    mark = sent_log.size();
    await_sent_op(RCFG_SWITCH, 400, found, announce);
    check(found && announce.lane_map == new_map, $sformatf(
          "%s: no switch announcement for %h", what, new_map));
    if (!found) return;
    check_switch_point(announce, old_map, new_map, what);
    check(!switch_done, $sformatf("%s: done before the receive map changed", what));

    // the partner's transmitter switches, and the receiver adopts its map
    host_op = RCFG_NONE;
    repeat ($urandom_range(1, 40)) @(negedge clk);
    rx_map = new_map;
    repeat (4) @(negedge clk);
    check(done_pulses == 1, $sformatf("%s: %0d done pulses", what, done_pulses));
    check(!switch_busy, $sformatf("%s: still busy after done", what));
    if (old_map == 8'hff && lanes_narrow(new_map)) begin
      check(done_cycle - grant_cycle < DegradeBudget, $sformatf(
            "%s: %0d cycles from grant to done, budget %0d",
            what,
            done_cycle - grant_cycle,
            DegradeBudget
            ));
      worst_degrade = (done_cycle - grant_cycle > worst_degrade) ? done_cycle - grant_cycle
          : worst_degrade;
    end
    done_pulses = 0;
  endtask

  task automatic test_software();
    lane_map_t maps[4] = '{8'h3c, 8'hc3, 8'h0f, 8'hff};
    $display("software: requests, switch points and done");
    reset_dut();
    stream_on = 1'b1;
    if (NUM_LANES != 8) begin
      software_request(8'h0f);
      software_request(8'h03);
      wait_flits(40);
      check(sent_none_since(0, RCFG_REQUEST) && !switch_busy && dropped_pulses == 0,
            "software: the 4-lane build sent a request or reported a drop");
      stream_on = 1'b0;
      return;
    end
    foreach (maps[index]) begin
      switch_margin = FlitPosW'($urandom_range(4, 63));
      repeat ($urandom_range(0, 300)) @(negedge clk);
      software_request(maps[index]);
      run_request_and_grant(maps[index], $sformatf("software %h", maps[index]));
    end
    check(dropped_pulses == 0, $sformatf(
          "software: %0d dropped pulses for requests that started", dropped_pulses));
    stream_on = 1'b0;
  endtask

  task automatic test_software_refused();
    int mark;
    $display("software: refused requests");
    if (NUM_LANES != 8) return;
    reset_dut();
    stream_on = 1'b1;
    mark = sent_log.size();

    // a lane of the map not locked
    rx_lane_locked[2] = 1'b0;
    software_request(8'h0f);
    // a lane of the map disabled
    rx_lane_locked[2] = 1'b1;
    lane_enable[5] = 1'b0;
    software_request(8'h30 | 8'h0c);
    lane_enable[5] = 1'b1;
    // three lanes, and the current map
    software_request(8'h07);
    software_request(8'hff);
    // containment and sync
    link_state = LINK_CONTAIN;
    software_request(8'hf0);
    link_state = LINK_SYNC;
    software_request(8'hf0);
    link_state = LINK_ACTIVE;
    wait_flits(40);
    check(sent_none_since(mark, RCFG_REQUEST) && !switch_busy,
          "software: a refused request was sent");
    check(dropped_pulses == 0, $sformatf(
          "software: %0d dropped pulses without a switch in progress", dropped_pulses));

    // a request while one is in progress keeps the first map and is reported
    software_request(8'hf0);
    wait_flits(4);
    software_request(8'h0f);
    wait_flits(20);
    check(rcfg_op == RCFG_REQUEST && rcfg_map == 8'hf0, $sformatf(
          "software: request %0d for %h, expected the first, f0", rcfg_op, rcfg_map));
    check(dropped_pulses == 1, $sformatf(
          "software: %0d dropped pulses for one request during a switch", dropped_pulses));
    dropped_pulses = 0;

    // the partner rejects the request by its number
    begin
      seq_t number;
      check(request_numbered(mark, number), "software: request numbers differ");
      host_op  = RCFG_REJECT;
      host_map = '0;
      host_seq = number;
    end
    wait_flits(2);
    host_op = RCFG_NONE;
    wait_flits(2);
    check(!switch_busy && rcfg_op == RCFG_NONE, "software: still requesting after a reject");
    stream_on = 1'b0;
  endtask

  // The partner requests and this side grants. The grant must repeat until
  // the partner's announcement or a change of the receive map, even past
  // this side's own switch.
  task automatic run_grant(input lane_map_t new_map, input string what);
    lane_map_t old_map = tx_map;
    bit found;
    bit by_marker;
    sent_t grant;
    int mark;
    @(negedge clk);
    host_op = RCFG_REQUEST;
    host_map = new_map;
    host_seq = seq_t'(flits_received);
    mark = sent_log.size();
    await_sent_op(RCFG_GRANT, 400, found, grant);
    check(found && grant.lane_map == new_map, $sformatf("%s: no grant for %h", what, new_map));
    if (!found) return;
    check(switch_busy, $sformatf("%s: not busy after the grant", what));
    host_op   = RCFG_NONE;

    // the partner is heard at a random time, by its announcement or its marker
    by_marker = $urandom_range(1);
    fork
      check_switch_point(grant, old_map, new_map, what);
      begin
        bit granting = 1'b0;
        repeat ($urandom_range(1, 1200)) @(negedge clk);
        for (int index = mark; index < sent_log.size(); index++) begin
          granting |= sent_log[index].op == RCFG_GRANT;
          if (granting) begin
            check(
                sent_log[index].op == RCFG_GRANT && sent_log[index].switch_seq == grant.switch_seq,
                $sformatf(
                "%s: flit %0d carried %0d instead of the grant",
                what,
                sent_log[index].seq,
                sent_log[index].op
                ));
          end
        end
        if (by_marker) begin
          rx_map = new_map;
        end else begin
          host_op  = RCFG_SWITCH;
          host_seq = seq_t'(flits_received + 90);
        end
        mark = sent_log.size();
        wait_flits(3);
        host_op = RCFG_NONE;
      end
    join
    wait_flits(2);
    check(sent_log[$].op == RCFG_NONE, $sformatf("%s: grant still sent once heard", what));
    if (!by_marker) begin
      check(!switch_done && done_pulses == 0, $sformatf("%s: done before the receive map", what));
      rx_map = new_map;
    end
    repeat (4) @(negedge clk);
    check(done_pulses == 1, $sformatf("%s: %0d done pulses", what, done_pulses));
    check(!switch_busy, $sformatf("%s: still busy after done", what));
    done_pulses = 0;
  endtask

  task automatic test_partner();
    lane_map_t maps[5] = '{8'h0f, 8'hf0, 8'h5a, 8'hff, 8'h33};
    $display("partner: grants at every margin and phase");
    reset_dut();
    stream_on = 1'b1;
    if (NUM_LANES != 8) begin
      host_op  = RCFG_REQUEST;
      host_map = 8'h0f;
      wait_flits(30);
      check(!switch_busy && !sent_none_since(0, RCFG_REJECT),
            "partner: the 4-lane build did not reject");
      stream_on = 1'b0;
      return;
    end
    for (int round = 0; round < 26; round++) begin
      lane_map_t next = maps[round%5];
      margin_tracks = round >= 10;
      margin_offset = (round >= 20) ? 1 : 0;
      align_to_sent = round >= 16;
      if (!margin_tracks)
        switch_margin = FlitPosW'((round == 0) ? 4 : (round == 1) ? 63 : $urandom_range(4, 63));
      gap_period = (round % 2 == 0) ? GapPeriod : 0;
      repeat ($urandom_range(0, 400)) @(negedge clk);
      run_grant(next, $sformatf("partner round %0d, %h", round, next));
    end
    margin_tracks = 1'b0;
    align_to_sent = 1'b0;
    check(edge_hits >= 5, $sformatf("partner: the margin was met exactly in %0d plans", edge_hits));
    stream_on = 1'b0;
  endtask

  task automatic test_partner_refused();
    int mark;
    bit found;
    sent_t entry;
    $display("partner: rejected requests");
    if (NUM_LANES != 8) return;
    reset_dut();
    stream_on = 1'b1;
    mark = sent_log.size();

    // not active, and the number stays rejected once the link is
    link_state = LINK_CONTAIN;
    host_op = RCFG_REQUEST;
    host_map = 8'h0f;
    host_seq = 12'd100;
    await_reject(12'd100, 100, found);
    check(found && !switch_busy, "partner: no reject of number 100 in containment");
    link_state = LINK_ACTIVE;
    await_reject(12'd100, 100, found);
    wait_flits(10);
    check(found && !switch_busy && sent_none_since(mark, RCFG_GRANT),
          "partner: a rejected number was not rejected again");
    link_state = LINK_SYNC;
    host_seq   = 12'd101;
    await_reject(12'd101, 100, found);
    check(found, "partner: no reject in sync");
    link_state = LINK_ACTIVE;

    // a lane not locked
    rx_lane_locked[1] = 1'b0;
    host_seq = 12'd102;
    await_reject(12'd102, 100, found);
    check(found && !switch_busy, "partner: no reject for an unlocked lane");
    host_op = RCFG_NONE;
    rx_lane_locked[1] = 1'b1;
    wait_flits(4);
    check(sent_none_since(mark, RCFG_GRANT), "partner: a refused request was granted");

    // a request while a switch is in progress
    host_op  = RCFG_REQUEST;
    host_map = 8'hf0;
    host_seq = 12'd103;
    await_sent_op(RCFG_GRANT, 100, found, entry);
    host_op = RCFG_NONE;
    wait_flits(2);
    host_op  = RCFG_REQUEST;
    host_map = 8'h0f;
    host_seq = 12'd104;
    await_reject(12'd104, 100, found);
    check(found, "partner: no reject while switching");
    host_op = RCFG_NONE;
    wait_flits(2);
    check(rcfg_op == RCFG_GRANT, "partner: grant not resumed after the reject");

    // A granted switch goes ahead through containment. The partner lost every
    // grant and keeps asking, so the grant goes on past the switch.
    link_state = LINK_CONTAIN;
    host_op = RCFG_REQUEST;
    host_map = 8'hf0;
    host_seq = 12'd103;
    while (tx_map != 8'hf0) @(negedge clk);
    mark = sent_log.size();
    wait_flits(20);
    check(sent_none_since(mark, RCFG_REJECT) && sent_log[$].op == RCFG_GRANT,
          "partner: repeated request refused after the switch");
    host_op  = RCFG_SWITCH;
    host_seq = seq_t'(flits_received + 70);
    wait_flits(3);
    host_op = RCFG_NONE;
    check(switch_busy && done_pulses == 0 && rcfg_op == RCFG_NONE,
          "partner: grant after the announcement, or done before the receive map");
    rx_map = 8'hf0;
    repeat (4) @(negedge clk);
    check(done_pulses == 1, "partner: granted switch did not finish in containment");
    link_state = LINK_ACTIVE;

    // The receive map already is the requested one, as after a recovery in
    // one direction, so only the announcement ends the grant.
    done_pulses = 0;
    rx_map = 8'h0f;
    host_op = RCFG_REQUEST;
    host_map = 8'h0f;
    host_seq = 12'd200;
    await_sent_op(RCFG_GRANT, 100, found, entry);
    host_op = RCFG_NONE;
    wait_flits(30);
    check(rcfg_op == RCFG_GRANT && switch_busy, "partner: grant ended without the announcement");
    host_op  = RCFG_SWITCH;
    host_seq = seq_t'(flits_received + 70);
    while (tx_map != 8'h0f) @(negedge clk);
    host_op = RCFG_NONE;
    repeat (4) @(negedge clk);
    check(done_pulses == 1 && !switch_busy, "partner: switch to the receive map did not finish");
    stream_on = 1'b0;
  endtask

  // messages are read from every flit that passed the crc, and only those
  task automatic test_verdicts();
    verdict_e readable[4] = '{VERDICT_SEQ, VERDICT_VIRAL, VERDICT_PROTOCOL, VERDICT_CLEAN};
    bit found;
    sent_t entry;
    $display("verdicts: messages of failed and dropped flits");
    if (NUM_LANES != 8) return;
    reset_dut();
    stream_on = 1'b1;
    host_op = RCFG_REQUEST;
    host_map = 8'h0f;
    next_verdict = VERDICT_CRC;
    wait_flits(20);
    next_verdict = VERDICT_UNCORRECTABLE;
    wait_flits(20);
    check(!switch_busy && sent_none_since(0, RCFG_GRANT) && sent_none_since(0, RCFG_REJECT),
          "verdicts: a message of a failed flit was read");
    foreach (readable[index]) begin
      lane_map_t next = (index % 2 == 0) ? 8'h0f : 8'hff;
      next_verdict = readable[index];
      host_op = RCFG_REQUEST;
      host_map = next;
      await_sent_op(RCFG_GRANT, 200, found, entry);
      check(found && entry.lane_map == next, $sformatf(
            "verdicts: request in a flit with verdict %0d not read", readable[index]));
      host_op = RCFG_NONE;
      while (tx_map != next) @(negedge clk);
      rx_map = next;
      wait_flits(2);
      check(!switch_busy, $sformatf("verdicts: switch to %h did not finish", next));
    end
    next_verdict = VERDICT_CLEAN;
    stream_on = 1'b0;
  endtask

  // both sides request at once, and this side yields
  task automatic test_both();
    bit found;
    sent_t entry;
    $display("both: simultaneous requests");
    if (NUM_LANES != 8) return;
    reset_dut();
    stream_on = 1'b1;
    software_request(8'h0f);
    host_op  = RCFG_REQUEST;
    host_map = 8'hf0;
    await_sent_op(RCFG_GRANT, 200, found, entry);
    check(found && entry.lane_map == 8'hf0, "both: did not yield to the partner");
    check(rcfg_op == RCFG_GRANT && rcfg_map == 8'hf0, "both: own request still sent");
    host_op = RCFG_SWITCH;
    check_switch_point(entry, 8'hff, 8'hf0, "both");
    host_op = RCFG_NONE;
    rx_map  = 8'hf0;
    repeat (4) @(negedge clk);
    check(done_pulses == 1, "both: switch did not finish");

    // the same against a lane-health request
    done_pulses = 0;
    health_threshold = 8'd4;
    report_queue.push_back(burst_report(5));
    while (rcfg_op != RCFG_REQUEST) @(negedge clk);
    host_op  = RCFG_REQUEST;
    host_map = 8'h3c;
    await_sent_op(RCFG_GRANT, 200, found, entry);
    check(found && entry.lane_map == 8'h3c, "both: health request did not yield");
    stream_on = 1'b0;
  endtask

  task automatic test_recovery();
    localparam int LostLane = NUM_LANES - 2;
    lane_map_t expected;
    $display("recovery: requests in the markers, both directions");
    reset_dut();
    stream_on = 1'b1;
    recovery_delay = 16'd200;
    for (int flit = 0; flit < 3; flit++) report_queue.push_back(burst_report(1));
    wait_reports_drained();

    // lost for exactly the delay asks for nothing
    @(negedge clk);
    rx_lane_locked[LostLane] = 1'b0;
    rx_active_lost = 1'b1;
    repeat (200) @(negedge clk);
    rx_active_lost = 1'b0;
    rx_lane_locked[LostLane] = 1'b1;
    wait_flits(1);
    repeat (4) @(negedge clk);
    check(!tx_recovery_req, "recovery: request before the delay");

    // lost for one cycle more than the delay
    rx_lane_locked[LostLane] = 1'b0;
    rx_active_lost = 1'b1;
    repeat (200) @(negedge clk);
    check(!tx_recovery_req, "recovery: request within the delay");
    @(negedge clk);
    expected = model_choice();
    if (NUM_LANES == 8) begin
      lane_map_t first;
      check(tx_recovery_req && tx_recovery_map == expected, $sformatf(
            "recovery: request %0b for %h, expected %h", tx_recovery_req, tx_recovery_map, expected
            ));

      // a lane of the requested map loses lock, and the map is chosen again
      first = tx_recovery_map;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (first[lane]) begin
          rx_lane_locked[lane] = 1'b0;
          break;
        end
      end
      repeat (8) @(negedge clk);
      expected = model_choice();
      check(tx_recovery_req && tx_recovery_map == expected && tx_recovery_map != first, $sformatf(
            "recovery: map %h after a lane of %h lost lock, expected %h",
            tx_recovery_map,
            first,
            expected
            ));
      rx_lane_locked = '1;
      rx_lane_locked[LostLane] = 1'b0;
      repeat (8) @(negedge clk);
      rx_map = tx_recovery_map;
      rx_active_lost = 1'b0;
      repeat (4) @(negedge clk);
      check(!tx_recovery_req && remap_pulses == 1, "recovery: request not closed");
    end else begin
      check(!tx_recovery_req, "recovery: the 4-lane build asked for a remap");
    end
    rx_lane_locked[LostLane] = 1'b1;

    // the partner asks, and the transmitter takes its map at the next marker
    if (NUM_LANES == 8) begin
      int markers;
      remap_pulses = 0;
      @(negedge clk);
      rx_recovery_req = 1'b1;
      rx_recovery_map = 8'h1e;
      markers = u_framer.markers;
      while (u_framer.markers == markers) @(negedge clk);
      check(u_framer.marker_map[markers] == 8'h1e, $sformatf(
            "recovery: next marker carried %h", u_framer.marker_map[markers]));
      repeat (4) @(negedge clk);
      check(remap_pulses == 1, "recovery: answer not reported");

      // a recovery request ends a switch in progress
      rx_recovery_req = 1'b0;
      rx_map = 8'h1e;
      software_request(8'hff);
      wait_flits(4);
      check(switch_busy, "recovery: software request not started");
      rx_recovery_req = 1'b1;
      rx_recovery_map = 8'hf0;
      wait_flits(2);
      check(!switch_busy, "recovery: switch not abandoned");
      while (tx_map != 8'hf0) @(negedge clk);
      rx_recovery_req = 1'b0;

      // A request is answered once. It still shows while a switch agreed
      // after the answer moves the transmitter away, and must not undo it.
      wait_flits(4);
      remap_pulses = 0;
      rx_recovery_req = 1'b1;
      rx_recovery_map = 8'h0f;
      while (tx_map != 8'h0f) @(negedge clk);
      repeat (4) @(negedge clk);
      check(remap_pulses == 1, "recovery: second request not answered");
      host_op  = RCFG_REQUEST;
      host_map = 8'h3c;
      host_seq = 12'd400;
      while (tx_map != 8'h3c) @(negedge clk);
      host_op = RCFG_NONE;
      markers = u_framer.markers;
      while (u_framer.markers < markers + 2) @(negedge clk);
      check(tx_map == 8'h3c && remap_pulses == 1,
            "recovery: an answered request was answered again");

      // the request drops at a marker and comes back, and is answered again
      rx_recovery_req = 1'b0;
      wait_flits(2);
      rx_recovery_req = 1'b1;
      while (tx_map != 8'h0f) @(negedge clk);
      rx_recovery_req = 1'b0;
      repeat (4) @(negedge clk);
      check(remap_pulses == 2 && !switch_busy, "recovery: a renewed request was not answered");
    end
    stream_on = 1'b0;
  endtask

  // After its own transmitter has switched the unit stays busy until the
  // receive map follows, in both roles, and a request in that window is
  // refused.
  task automatic check_window_refusals(input lane_map_t switching_to, input lane_map_t other,
                                       input seq_t number, input string what);
    int mark = sent_log.size();
    bit found;
    host_op  = RCFG_REQUEST;
    host_map = other;
    host_seq = number;
    await_reject(number, 100, found);
    check(found && switch_busy, $sformatf("%s: request in the window not rejected", what));
    host_map = switching_to;
    host_seq = number + seq_t'(1);
    wait_flits(6);
    host_op = RCFG_NONE;
    dropped_pulses = 0;
    software_request(8'h5a);
    wait_flits(6);
    check(dropped_pulses == 1, $sformatf(
          "%s: %0d dropped pulses for the software request", what, dropped_pulses));
    for (int index = mark; index < sent_log.size(); index++) begin
      sent_t entry = sent_log[index];
      bit allowed = entry.op == RCFG_NONE || (entry.op == RCFG_REJECT && entry.switch_seq == number);
      check(
          allowed, $sformatf(
          "%s: flit %0d carried %0d for %h in the window", what, entry.seq, entry.op, entry.lane_map
          ));
    end
    check(switch_busy && done_pulses == 0, $sformatf("%s: the window closed early", what));
    rx_map = switching_to;
    repeat (4) @(negedge clk);
    check(done_pulses == 1 && !switch_busy, $sformatf(
          "%s: %0d done pulses once the receive map followed", what, done_pulses));
    mark = sent_log.size();
    wait_flits(6);
    check(sent_none_since(mark, RCFG_REQUEST), $sformatf(
          "%s: the software request of the window was kept", what));
    done_pulses = 0;
  endtask

  task automatic test_window();
    bit found;
    sent_t entry;
    $display("window: requests after the own switch, before the receive map");
    if (NUM_LANES != 8) return;
    reset_dut();
    stream_on = 1'b1;
    wait_flits(20);

    // granter role, the requester heard by its announcement
    host_op  = RCFG_REQUEST;
    host_map = 8'h0f;
    host_seq = 12'd300;
    await_sent_op(RCFG_GRANT, 200, found, entry);
    check(found, "window: no grant");
    host_op  = RCFG_SWITCH;
    host_seq = seq_t'(flits_received + 90);
    while (tx_map != 8'h0f) @(negedge clk);
    host_op = RCFG_NONE;
    wait_flits(2);
    check_window_refusals(8'h0f, 8'hf0, 12'd310, "window, granter");

    // requester role, the own transmitter switching first
    software_request(8'hff);
    await_sent_op(RCFG_REQUEST, 200, found, entry);
    check(found, "window: no request");
    host_op  = RCFG_GRANT;
    host_map = 8'hff;
    host_seq = seq_t'(flits_received + 200);
    await_sent_op(RCFG_SWITCH, 200, found, entry);
    host_op = RCFG_NONE;
    while (tx_map != 8'hff) @(negedge clk);
    wait_flits(2);
    check_window_refusals(8'hff, 8'h3c, 12'd320, "window, requester");

    // A met recovery request ends a granted switch, which the partner gave
    // up, and the own switch that was planned still lands first.
    recovery_delay = 16'd50;
    host_op = RCFG_REQUEST;
    host_map = 8'h3c;
    host_seq = 12'd330;
    await_sent_op(RCFG_GRANT, 200, found, entry);
    host_op = RCFG_NONE;
    rx_lane_locked[6] = 1'b0;
    rx_active_lost = 1'b1;
    while (!tx_recovery_req) @(negedge clk);
    rx_map = tx_recovery_map;
    rx_active_lost = 1'b0;
    repeat (4) @(negedge clk);
    check(!switch_busy && done_pulses == 0 && remap_pulses == 1,
          "window: recovery did not end the granted switch");
    if (tx_map != 8'h3c) begin
      int mark = sent_log.size();
      dropped_pulses = 0;
      software_request(8'h33);
      while (tx_map != 8'h3c) @(negedge clk);
      wait_flits(2);
      check(sent_none_since(mark, RCFG_REQUEST), "window: request before the planned switch");
      check(dropped_pulses == 1, "window: request before the planned switch not reported");
    end
    rx_lane_locked[6] = 1'b1;
    software_request(8'hff);
    await_sent_op(RCFG_REQUEST, 200, found, entry);
    check(found && entry.lane_map == 8'hff, "window: no request after the recovery");

    // the partner grants, switches and is heard, then is reset before this
    // side's receive map follows, and its cold-start flag ends the switch
    host_op  = RCFG_GRANT;
    host_map = 8'hff;
    host_seq = seq_t'(flits_received + 100);
    await_sent_op(RCFG_SWITCH, 200, found, entry);
    host_op = RCFG_NONE;
    while (tx_map != 8'hff) @(negedge clk);
    wait_flits(4);
    check(switch_busy, "window: switch ended before the receive map");
    host_cold  = 1'b1;
    link_state = LINK_SYNC;
    wait_flits(2);
    check(!switch_busy && done_pulses == 0, "window: a partner reset did not end the switch");
    host_cold = 1'b0;
    link_state = LINK_ACTIVE;
    rx_map = 8'hff;
    wait_flits(2);

    // a request for the map already used both ways is rejected, not granted
    host_op  = RCFG_REQUEST;
    host_map = 8'hff;
    host_seq = 12'd340;
    await_reject(12'd340, 100, found);
    host_op = RCFG_NONE;
    wait_flits(4);
    check(found && !switch_busy, "window: a request for the current map was not rejected");
    stream_on = 1'b0;
  endtask

  // Before the first adoption a lane named by the locked lanes that stays
  // unlocked for the lock bound counts as lost and is remapped away.
  localparam int LockBoundCycles = 1536;

  task automatic hold_missing(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic test_lock_bound();
    localparam int DeadLane = NUM_LANES == 8 ? 3 : 2;
    lane_map_t expected;
    logic [NUM_LANES-1:0] dead;
    $display("lock bound: a lane dead from reset, in bring-up");
    dead = '0;
    dead[DeadLane] = 1'b1;
    reset_dut();
    rx_map = '0;
    link_state = LINK_LOCKING;
    recovery_delay = 16'd512;
    rx_lane_locked = ~dead;

    // a cycle with no lane locked starts the count again
    @(negedge clk);
    rx_missing = dead;
    hold_missing(LockBoundCycles - 10);
    rx_lane_locked = '0;
    rx_missing = '0;
    @(negedge clk);
    rx_lane_locked = ~dead;
    rx_missing = dead;
    hold_missing(LockBoundCycles);
    check(!tx_recovery_req && lane_lost == '0, "lock bound: lost before the bound");
    @(negedge clk);
    check(lane_lost == dead, $sformatf("lock bound: lost %b, expected %b", lane_lost, dead));
    if (NUM_LANES == 8) begin
      expected = model_choice();
      check(expected == 8'h17, $sformatf("lock bound: model chose %h", expected));
      check(
          tx_recovery_req && tx_recovery_map == expected, $sformatf(
          "lock bound: request %0b for %h, expected %h", tx_recovery_req, tx_recovery_map, expected
          ));

      // the partner takes the map and it is adopted
      repeat (50) @(negedge clk);
      rx_map = tx_recovery_map;
      rx_missing = '0;
      repeat (4) @(negedge clk);
      check(!tx_recovery_req && remap_pulses == 1 && lane_lost == '0,
            "lock bound: request not closed by the adoption");
    end else begin
      hold_missing(200);
      check(!tx_recovery_req, "lock bound: the 4-lane build asked for a remap");
      check(lanes_short && lane_lost == dead, "lock bound: 4-lane build not short");
    end

    // with recovery off the lane is reported and nothing is asked
    reset_dut();
    rx_map = '0;
    link_state = LINK_LOCKING;
    recovery_delay = '0;
    rx_lane_locked = ~dead;
    @(negedge clk);
    rx_missing = dead;
    hold_missing(LockBoundCycles + 2);
    check(lane_lost == dead && !tx_recovery_req, "lock bound: recovery off");

    // fewer than four lanes, then enough of them lock again
    if (NUM_LANES == 8) begin
      reset_dut();
      rx_map = '0;
      link_state = LINK_LOCKING;
      recovery_delay = 16'd512;
      rx_lane_locked = 8'h07;
      @(negedge clk);
      rx_missing = 8'hf8;
      hold_missing(LockBoundCycles);
      check(!lanes_short && !tx_recovery_req, "lock bound: short or request before the bound");
      hold_missing(2);
      check(lanes_short && lane_lost == 8'hf8 && !tx_recovery_req, $sformatf(
            "lock bound: three lanes gave short %0b lost %b request %0b",
            lanes_short,
            lane_lost,
            tx_recovery_req
            ));
      hold_missing(200);
      check(lanes_short && !tx_recovery_req, "lock bound: a request with three lanes");
      rx_lane_locked = 8'h27;
      hold_missing(1);
      rx_missing = 8'hd8;
      hold_missing(1);
      check(!lanes_short, "lock bound: short did not fall");
      hold_missing(6);
      expected = model_choice();
      check(
          expected == 8'h27 && tx_recovery_req && tx_recovery_map == expected && lane_lost == 8'hd8,
          $sformatf(
          "lock bound: after the relock request %0b for %h, lost %b",
          tx_recovery_req,
          tx_recovery_map,
          lane_lost
          ));
    end

    // after an adoption a lost active lane is reported past the recovery delay
    reset_dut();
    recovery_delay = 16'd100;
    @(negedge clk);
    rx_lane_locked = ~dead;
    rx_active_lost = 1'b1;
    rx_missing = dead;
    hold_missing(100);
    check(lane_lost == '0, "lost: reported within the delay");
    hold_missing(1);
    check(lane_lost == dead, "lost: not reported past the delay");
    rx_lane_locked = '1;
    rx_active_lost = 1'b0;
    rx_missing = '0;
    hold_missing(3);
    check(lane_lost == '0, "lost: still reported after the relock");

    // the partner's recovery request is answered in bring-up
    if (NUM_LANES == 8) begin
      int markers;
      reset_dut();
      rx_map = '0;
      link_state = LINK_LOCKING;
      remap_pulses = 0;
      @(negedge clk);
      rx_recovery_req = 1'b1;
      rx_recovery_map = 8'hf0;
      markers = u_framer.markers;
      while (u_framer.markers == markers) @(negedge clk);
      check(u_framer.marker_map[markers] == 8'hf0, $sformatf(
            "lock bound: marker in bring-up carried %h", u_framer.marker_map[markers]));
      repeat (4) @(negedge clk);
      check(remap_pulses == 1 && tx_map == 8'hf0, "lock bound: answer in bring-up not reported");
      rx_recovery_req = 1'b0;
    end
  endtask

  // A lane that locks and drops its lock again before every boundary must not
  // restart the lock bound. The expected lost lanes follow the rule of the
  // bring-up: counted from the first cycle with a missing lane, cleared only
  // by an adoption or a cycle with no lane locked.
  localparam int FlapLane = 2;
  localparam int SettleCycles = 8;

  longint flap_cycle;
  longint flap_first;
  int flap_compared;
  int flap_mismatches;
  int flap_relocks;
  longint flap_lost_cycle;
  longint flap_request_cycle;

  task automatic flap_reset_model();
    flap_cycle = 0;
    flap_first = -1;
    flap_compared = 0;
    flap_mismatches = 0;
    flap_relocks = 0;
    flap_lost_cycle = -1;
    flap_request_cycle = -1;
  endtask

  // one cycle of framer status, then the lost lanes it must give
  task automatic flap_step(input logic [NUM_LANES-1:0] locked, input logic [NUM_LANES-1:0] missing);
    logic [NUM_LANES-1:0] expected;
    rx_lane_locked = locked;
    rx_missing = missing;
    if (locked == '0) flap_first = -1;
    else if (flap_first < 0 && missing != '0) flap_first = flap_cycle;
    expected = (flap_first >= 0 && flap_cycle - flap_first >= LockBoundCycles) ? missing : '0;
    @(negedge clk);
    flap_compared++;
    if (lane_lost !== expected) begin
      flap_mismatches++;
      if (flap_mismatches <= 4) begin
        $display("flap: cycle %0d after the first missing lane, lost %b, expected %b",
                 flap_cycle - flap_first, lane_lost, expected);
      end
    end
    if (expected != '0 && flap_lost_cycle < 0) flap_lost_cycle = flap_cycle - flap_first;
    if (tx_recovery_req && flap_request_cycle < 0) flap_request_cycle = flap_cycle - flap_first;
    flap_cycle++;
  endtask

  // The lane stays missing for a relock time of one x8 to two x4 marker
  // periods, then is locked for a few cycles, which ends before the boundary.
  task automatic flap_for(input int cycles, input logic [NUM_LANES-1:0] flap);
    int done_cycles = 0;
    while (done_cycles < cycles) begin
      int missing_cycles = $urandom_range(270, 1090);
      int locked_cycles = $urandom_range(1, 10);
      for (int step = 0; step < missing_cycles && done_cycles < cycles; step++, done_cycles++) begin
        flap_step(~flap, flap);
      end
      for (int step = 0; step < locked_cycles && done_cycles < cycles; step++, done_cycles++) begin
        flap_step('1, '0);
      end
      flap_relocks++;
    end
  endtask

  task automatic test_lock_flap();
    logic [NUM_LANES-1:0] flap;
    $display("lock bound: a lane that relocks and drops again before every boundary");
    flap = '0;
    flap[FlapLane] = 1'b1;

    // flapping from the first lock to well past the bound
    reset_dut();
    rx_map = '0;
    link_state = LINK_LOCKING;
    recovery_delay = 16'd512;
    flap_reset_model();
    rx_lane_locked = ~flap;
    flap_for(2 * LockBoundCycles, flap);
    check(flap_mismatches == 0 && flap_compared == 2 * LockBoundCycles, $sformatf(
          "flap: %0d of %0d cycles gave other lost lanes than the bound",
          flap_mismatches,
          flap_compared
          ));
    check(flap_relocks >= 3, $sformatf("flap: only %0d relocks", flap_relocks));
    check(flap_lost_cycle >= LockBoundCycles, $sformatf(
          "flap: the lane never counted as lost (%0d)", flap_lost_cycle));
    if (NUM_LANES == 8) begin
      lane_map_t expected;
      check(flap_request_cycle == flap_lost_cycle, $sformatf(
            "flap: request %0d cycles, lost lane %0d cycles after the first missing lane",
            flap_request_cycle,
            flap_lost_cycle
            ));

      // the request stays up through the relocks, with a map without the lane
      for (int step = 0; step < SettleCycles; step++) flap_step(~flap, flap);
      expected = model_choice();
      check(expected != '0 && (expected & lane_map_t'(flap)) == '0, $sformatf(
            "flap: model chose %h", expected));
      check(tx_recovery_req && tx_recovery_map == expected, $sformatf(
            "flap: request %0b for %h, expected %h", tx_recovery_req, tx_recovery_map, expected));
      rx_map = tx_recovery_map;
      flap_step('1, '0);
      repeat (4) @(negedge clk);
      check(!tx_recovery_req && remap_pulses == 1 && lane_lost == '0,
            "flap: request not closed by the adoption");
    end else begin
      check(flap_request_cycle < 0, "flap: the 4-lane build asked for a remap");
    end

    // a cycle with no lane locked starts the count again, as at a partner
    // reset, and relocks alone do not
    reset_dut();
    rx_map = '0;
    link_state = LINK_LOCKING;
    recovery_delay = 16'd512;
    flap_reset_model();
    flap_for(LockBoundCycles - 200, flap);
    for (int step = 0; step < 3; step++) flap_step('0, '0);
    flap_for(LockBoundCycles + 600, flap);
    check(flap_mismatches == 0, $sformatf(
          "flap, partner reset: %0d of %0d cycles gave other lost lanes than the bound",
          flap_mismatches,
          flap_compared
          ));
    check(flap_lost_cycle >= LockBoundCycles, $sformatf(
          "flap, partner reset: the lane never counted as lost (%0d)", flap_lost_cycle));

    // with recovery off the lane is reported and nothing is asked
    reset_dut();
    rx_map = '0;
    link_state = LINK_LOCKING;
    recovery_delay = '0;
    flap_reset_model();
    flap_for(LockBoundCycles + 1200, flap);
    check(flap_mismatches == 0 && flap_lost_cycle >= LockBoundCycles && flap_request_cycle < 0,
          $sformatf(
          "flap, recovery off: %0d mismatches, lost at %0d, request at %0d",
          flap_mismatches,
          flap_lost_cycle,
          flap_request_cycle
          ));
  endtask

  // After the adoption a lane of the receive map that relocks and drops its
  // lock again before every boundary must not restart the recovery delay. The
  // model counts from the first loss and clears only at a flit received with
  // no lane lost, and gives the lost lanes of every cycle.
  localparam int ActiveDelay = 512;

  logic flit_seen;

  always @(posedge clk) flit_seen = verdict_valid;

  longint active_cycle;
  longint active_open;
  int active_compared;
  int active_mismatches;
  int active_relocks;
  int active_reads;
  longint active_lost_cycle;
  longint active_request_cycle;

  task automatic active_reset_model();
    active_cycle = 0;
    active_open = -1;
    active_compared = 0;
    active_mismatches = 0;
    active_relocks = 0;
    active_reads = 0;
    active_lost_cycle = -1;
    active_request_cycle = -1;
  endtask

  // one cycle of framer status, then the lost lanes it must give
  task automatic active_step(input logic [NUM_LANES-1:0] lost, input bit read);
    logic [NUM_LANES-1:0] expected;
    bit lost_any;
    lost_any = lost != '0;
    rx_lane_locked = ~lost;
    rx_active_lost = lost_any;
    rx_missing = lost;
    stream_on = read;
    @(negedge clk);
    if (active_open < 0 && lost_any) active_open = active_cycle;
    expected = (lost_any && active_cycle - active_open >= longint'(recovery_delay)) ? lost : '0;
    if (flit_seen && !lost_any) active_open = -1;
    if (lane_lost !== expected) begin
      active_mismatches++;
      if (active_mismatches <= 4) begin
        $display("flap, active: cycle %0d, lost %b, expected %b", active_cycle, lane_lost,
                 expected);
      end
    end
    active_compared++;
    if (expected != '0 && active_lost_cycle < 0) active_lost_cycle = active_cycle;
    if (tx_recovery_req && active_request_cycle < 0) active_request_cycle = active_cycle;
    active_cycle++;
  endtask

  // The lane is out of lock for 270 to 500 cycles, each shorter than the
  // delay, then locked for 1 to 10 with no flit received. With reads, every
  // third relock, the first included, reaches the boundary and flits are
  // received for 20 to 60 cycles.
  task automatic active_flap_for(input int cycles, input logic [NUM_LANES-1:0] flap,
                                 input bit reads);
    int done_cycles = 0;
    while (done_cycles < cycles) begin
      int missing_cycles = $urandom_range(270, 500);
      int locked_cycles = $urandom_range(1, 10);
      bit read = reads && (active_relocks % 3 == 0);
      if (read) locked_cycles = $urandom_range(20, 60);
      for (int step = 0; step < missing_cycles && done_cycles < cycles; step++, done_cycles++) begin
        active_step(flap, 1'b0);
      end
      for (int step = 0; step < locked_cycles && done_cycles < cycles; step++, done_cycles++) begin
        active_step('0, read);
      end
      active_relocks++;
      if (read) active_reads++;
    end
  endtask

  task automatic test_active_flap();
    logic [NUM_LANES-1:0] flap;
    $display("recovery delay: an active lane that relocks and drops again before every boundary");
    flap = '0;
    flap[FlapLane] = 1'b1;

    // in sync, flapping from a clean map to well past the delay
    reset_dut();
    link_state = LINK_SYNC;
    recovery_delay = 16'(ActiveDelay);
    active_reset_model();
    for (int step = 0; step < 40; step++) active_step('0, 1'b1);
    active_flap_for(4 * ActiveDelay, flap, 1'b0);
    check(active_mismatches == 0, $sformatf(
          "flap, active: %0d of %0d cycles gave other lost lanes than the delay",
          active_mismatches,
          active_compared
          ));
    check(active_relocks >= 3, $sformatf("flap, active: only %0d relocks", active_relocks));
    $display(
        "flap, active: %0d relocks, first loss at cycle 40, lost by the rule from %0d, request at %0d",
        active_relocks, active_lost_cycle, active_request_cycle);
    check(active_lost_cycle >= 40 + ActiveDelay && active_lost_cycle < 40 + 2 * ActiveDelay,
          $sformatf("flap, active: the lane counted as lost at %0d", active_lost_cycle));
    if (NUM_LANES == 8) begin
      lane_map_t expected;
      check(
          active_request_cycle == active_lost_cycle, $sformatf(
          "flap, active: request at %0d, lost lane at %0d", active_request_cycle, active_lost_cycle
          ));

      // the request stays up through the relocks, with a map without the lane
      for (int step = 0; step < SettleCycles; step++) active_step(flap, 1'b0);
      expected = model_choice();
      check(expected != '0 && (expected & lane_map_t'(flap)) == '0, $sformatf(
            "flap, active: model chose %h", expected));
      check(tx_recovery_req && tx_recovery_map == expected, $sformatf(
            "flap, active: request %0b for %h, expected %h",
            tx_recovery_req,
            tx_recovery_map,
            expected
            ));
      rx_map = tx_recovery_map;
      active_step('0, 1'b1);
      repeat (4) @(negedge clk);
      check(!tx_recovery_req && remap_pulses == 1 && lane_lost == '0,
            "flap, active: request not closed by the adoption");
    end else begin
      check(active_request_cycle < 0, "flap, active: the 4-lane build asked for a remap");
    end

    // in containment, with some relocks read through a boundary, which
    // start the count again
    reset_dut();
    link_state = LINK_CONTAIN;
    recovery_delay = 16'(ActiveDelay);
    active_reset_model();
    for (int step = 0; step < 40; step++) active_step('0, 1'b1);
    active_flap_for(12 * ActiveDelay, flap, 1'b1);
    check(active_mismatches == 0 && active_reads >= 2, $sformatf(
          "flap, contain: %0d of %0d cycles gave other lost lanes, %0d reads",
          active_mismatches,
          active_compared,
          active_reads
          ));
    check(active_lost_cycle >= 40 + ActiveDelay, $sformatf(
          "flap, contain: the lane never counted as lost (%0d)", active_lost_cycle));
    $display("flap, contain: %0d relocks, %0d read, lost by the rule from %0d, request at %0d",
             active_relocks, active_reads, active_lost_cycle, active_request_cycle);
    if (NUM_LANES == 8) begin
      check(
          active_request_cycle == active_lost_cycle, $sformatf(
          "flap, contain: request at %0d, lost lane at %0d", active_request_cycle, active_lost_cycle
          ));
    end

    // with recovery off the lane counts as lost while out of lock, and
    // nothing is asked
    reset_dut();
    link_state = LINK_SYNC;
    recovery_delay = '0;
    active_reset_model();
    for (int step = 0; step < 40; step++) active_step('0, 1'b1);
    active_flap_for(2 * ActiveDelay, flap, 1'b1);
    check(active_mismatches == 0 && active_lost_cycle == 40 && active_request_cycle < 0, $sformatf(
          "flap, recovery off: %0d mismatches, lost at %0d, request at %0d",
          active_mismatches,
          active_lost_cycle,
          active_request_cycle
          ));
  endtask

  initial begin
    errors = 0;
    checks = 0;
    window_checks = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "all";
    if (scenario == "flap") begin
      test_lock_flap();
    end else if (scenario == "flap_active") begin
      test_active_flap();
    end else begin
      test_windows();
      test_threshold();
      test_choice();
      test_standby_lane();
      test_software();
      test_software_refused();
      test_partner();
      test_partner_refused();
      test_verdicts();
      test_both();
      test_window();
      test_recovery();
      test_lock_bound();
      test_lock_flap();
      test_active_flap();
      $display("x8 to x4 from grant to done: at most %0d cycles", worst_degrade);
      if (window_checks == 0) check(1'b0, "the windows were never compared with the model");
    end
    $display("%0d checks, %0d errors, windows compared before %0d verdicts", checks, errors,
             window_checks);
    if (errors == 0 && checks > (scenario == "all" ? 100 : 4)) $display("TEST PASSED");
    else $error("reconfiguration unit test failed");
    $finish;
  end

endmodule
