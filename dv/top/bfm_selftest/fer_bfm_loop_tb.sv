module fer_bfm_loop_tb
  import fer_tb_pkg::*;
#(
    parameter int NUM_LANES = 8
);

  localparam int Watchdog = 400_000;
  localparam int PhaseTimeout = 40_000;
  localparam int DumpFlits = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic [NUM_LANES-1:0][63:0] a_tx_data;
  logic [NUM_LANES-1:0][63:0] b_tx_data;
  logic a_tx_ready;
  logic b_tx_ready;
  logic [NUM_LANES-1:0][63:0] a_rx_data;
  logic [NUM_LANES-1:0][63:0] b_rx_data;
  logic [NUM_LANES-1:0] a_rx_valid;
  logic [NUM_LANES-1:0] b_rx_valid;
  logic [NUM_LANES-1:0] ab_block_lock;
  logic [NUM_LANES-1:0] ab_elec_idle;
  logic [NUM_LANES-1:0] ba_block_lock;
  logic [NUM_LANES-1:0] ba_elec_idle;

  fer_host_bfm #(
      .NUM_LANES(NUM_LANES)
  ) u_host_a (
      .clk(clk),
      .rst_n(rst_n),
      .tx_data(a_tx_data),
      .tx_ready(a_tx_ready),
      .rx_data(a_rx_data),
      .rx_valid(a_rx_valid),
      .rx_block_lock(ba_block_lock)
  );

  fer_host_bfm #(
      .NUM_LANES(NUM_LANES)
  ) u_host_b (
      .clk(clk),
      .rst_n(rst_n),
      .tx_data(b_tx_data),
      .tx_ready(b_tx_ready),
      .rx_data(b_rx_data),
      .rx_valid(b_rx_valid),
      .rx_block_lock(ab_block_lock)
  );

  fer_lane_channel #(
      .NUM_LANES(NUM_LANES)
  ) u_channel_ab (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(a_tx_data),
      .in_elec_idle('0),
      .in_ready(a_tx_ready),
      .out_data(b_rx_data),
      .out_valid(b_rx_valid),
      .out_block_lock(ab_block_lock),
      .out_elec_idle(ab_elec_idle)
  );

  fer_lane_channel #(
      .NUM_LANES(NUM_LANES)
  ) u_channel_ba (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(b_tx_data),
      .in_elec_idle('0),
      .in_ready(b_tx_ready),
      .out_data(a_rx_data),
      .out_valid(a_rx_valid),
      .out_block_lock(ba_block_lock),
      .out_elec_idle(ba_elec_idle)
  );

  // scoreboard, one expected queue per direction

  slot_t expected_ab[$];
  slot_t expected_ba[$];
  int errors = 0;
  int delivered_ab = 0;
  int delivered_ba = 0;
  int poisoned_ab = 0;
  int poisoned_ba = 0;
  int serial = 0;
  flit_t dump_q[$];
  bit [2:0] dump_kinds_seen;
  bit dumping = 1'b1;

  function automatic bit same_slot(slot_t left, slot_t right);
    return left.cls == right.cls && left.data == right.data && left.meta == right.meta;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic check_slot(input string direction, ref slot_t expected[$], input slot_t seen,
                            input string how);
    if (expected.size() == 0)
      fail($sformatf("%s: unexpected %s slot meta %h", direction, how, seen.meta));
    else begin
      slot_t head = expected.pop_front();
      if (!same_slot(head, seen))
        fail($sformatf("%s: %s slot meta %h, expected meta %h", direction, how, seen.meta, head.meta
             ));
    end
  endtask

  always @(posedge clk) begin
    while (u_host_b.rx_slot_q.size() != 0) begin
      check_slot("a to b", expected_ab, u_host_b.rx_slot_q.pop_front(), "delivered");
      delivered_ab++;
    end
    while (u_host_a.poisoned_q.size() != 0) begin
      check_slot("a to b", expected_ab, u_host_a.poisoned_q.pop_front().slot, "poisoned");
      poisoned_ab++;
    end
    while (u_host_a.rx_slot_q.size() != 0) begin
      check_slot("b to a", expected_ba, u_host_a.rx_slot_q.pop_front(), "delivered");
      delivered_ba++;
    end
    while (u_host_b.poisoned_q.size() != 0) begin
      check_slot("b to a", expected_ba, u_host_b.poisoned_q.pop_front().slot, "poisoned");
      poisoned_ba++;
    end

    // keep a few clean flits of each kind for the code check
    while (u_host_a.sent_flit_q.size() != 0) begin
      automatic flit_t flit = u_host_a.sent_flit_q.pop_front().flit;
      automatic int kind = get_header(flit).kind;
      if (dumping && dump_q.size() < DumpFlits && kind < 3 &&
          (!dump_kinds_seen[kind] || dump_q.size() >= 3)) begin
        dump_q.push_back(flit);
        dump_kinds_seen[kind] = 1'b1;
      end
    end
    u_host_b.sent_flit_q.delete();
    u_host_a.recv_flit_q.delete();
    u_host_b.recv_flit_q.delete();
  end

  always @(posedge clk) if (u_host_a.cycle > Watchdog) $fatal(1, "watchdog: %0d cycles", Watchdog);

  // stimulus

  function automatic bit [511:0] random_data();
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[32*word+:32] = $urandom;
    return data;
  endfunction

  task automatic send_a(input int count);
    repeat (count) begin
      bit [1:0] cls = 2'($urandom_range(2));
      bit [63:0] meta = {8'haa, 6'd0, cls, 16'd0, 32'(serial++)};
      slot_t slot;
      slot.cls  = cls;
      slot.data = random_data();
      slot.meta = meta;
      slot.seq  = '0;
      expected_ab.push_back(slot);
      u_host_a.send_slot(cls, slot.data, meta);
    end
  endtask

  task automatic send_b(input int count);
    repeat (count) begin
      bit [1:0] cls = 2'($urandom_range(2));
      bit [63:0] meta = {8'hbb, 6'd0, cls, 16'd0, 32'(serial++)};
      slot_t slot;
      slot.cls  = cls;
      slot.data = random_data();
      slot.meta = meta;
      slot.seq  = '0;
      expected_ba.push_back(slot);
      u_host_b.send_slot(cls, slot.data, meta);
    end
  endtask

  task automatic wait_active(input string phase);
    int waited = 0;
    while (!(u_host_a.state == LINK_ACTIVE && u_host_b.state == LINK_ACTIVE)) begin
      @(posedge clk);
      if (++waited > PhaseTimeout) begin
        fail($sformatf(
             "%s: link not active after %0d cycles (a %s, b %s)",
             phase,
             waited,
             u_host_a.state.name(),
             u_host_b.state.name()
             ));
        return;
      end
    end
  endtask

  task automatic wait_quiet(input string phase);
    int waited = 0;
    while (expected_ab.size() != 0 || expected_ba.size() != 0 ||
           u_host_a.state != LINK_ACTIVE || u_host_b.state != LINK_ACTIVE) begin
      @(posedge clk);
      if (++waited > PhaseTimeout) begin
        fail($sformatf(
             "%s: %0d slots a to b and %0d b to a still owed after %0d cycles",
             phase,
             expected_ab.size(),
             expected_ba.size(),
             waited
             ));
        return;
      end
    end
  endtask

  // one trigger must give exactly one episode on each side
  task automatic check_episodes(input string phase, input int a_before, input int b_before);
    if (u_host_a.episodes != a_before + 1 || u_host_b.episodes != b_before + 1)
      fail($sformatf(
           "%s: episodes a %0d to %0d, b %0d to %0d",
           phase,
           a_before,
           u_host_a.episodes,
           b_before,
           u_host_b.episodes
           ));
  endtask

  task automatic containment_case(input string phase, input int which);
    int a_before = u_host_a.episodes;
    int b_before = u_host_b.episodes;
    int poisoned_before = poisoned_ab;
    send_a(60);
    send_b(60);
    repeat (20) @(posedge clk);
    case (which)
      0: begin
        u_channel_ab.stuck_lane(1, 64'hdead_beef_0bad_f00d);
        u_channel_ab.stuck_lane(NUM_LANES - 1, 64'h0123_4567_89ab_cdef);
        repeat (12) @(posedge clk);
        u_channel_ab.release_lane(1);
        u_channel_ab.release_lane(NUM_LANES - 1);
      end
      1: u_host_a.inject_bad_crc_next();
      2: u_host_a.skip_seq_next();
      3: u_host_a.send_protocol_error_next();
      4: u_host_b.force_viral();
      default: u_channel_ab.dropout(0, 6);
    endcase
    repeat (200) @(posedge clk);
    wait_quiet(phase);
    check_episodes(phase, a_before, b_before);
    if (which < 4 && poisoned_ab == poisoned_before)
      $display("%s: no slot a to b was poisoned", phase);
    $display("%s: episodes a %0d b %0d, poisoned a to b %0d", phase, u_host_a.episodes,
             u_host_b.episodes, poisoned_ab - poisoned_before);
  endtask

  task automatic switch_case(input string phase, input bit requester_a, input bit [7:0] map);
    int a_before = u_host_a.episodes;
    int b_before = u_host_b.episodes;
    int waited = 0;
    longint unsigned start = u_host_a.cycle;
    send_a(300);
    send_b(300);
    repeat (30) @(posedge clk);
    if (requester_a) u_host_a.request_switch(map);
    else u_host_b.request_switch(map);
    while (u_host_a.tx_map != map || u_host_b.tx_map != map) begin
      @(posedge clk);
      if (++waited > PhaseTimeout) begin
        fail($sformatf(
             "%s: maps a %b b %b after %0d cycles", phase, u_host_a.tx_map, u_host_b.tx_map, waited
             ));
        return;
      end
    end
    $display("%s: both transmitters on %b after %0d cycles", phase, map, u_host_a.cycle - start);
    wait_quiet(phase);
    if (u_host_a.episodes != a_before || u_host_b.episodes != b_before)
      fail($sformatf("%s: containment ran", phase));
  endtask

  // a lane stuck both ways is lost, and each side asks for a map without it
  task automatic recovery_case(input string phase, input int lane);
    int a_before = u_host_a.episodes;
    int b_before = u_host_b.episodes;
    int waited = 0;
    u_host_a.verbose = $test$plusargs("verbose");
    u_host_b.verbose = $test$plusargs("verbose");
    u_host_a.recovery_delay = 300;
    u_host_b.recovery_delay = 300;
    send_a(200);
    send_b(200);
    repeat (30) @(posedge clk);
    u_channel_ab.stuck_lane(lane, 64'h5a5a_c3c3_0ff0_a55a);
    u_channel_ba.stuck_lane(lane, 64'h3c3c_a5a5_f00f_5aa5);
    while (u_host_a.tx_map[lane] || u_host_b.tx_map[lane]) begin
      @(posedge clk);
      if (++waited > PhaseTimeout) begin
        fail($sformatf(
             "%s: maps a %b b %b after %0d cycles", phase, u_host_a.tx_map, u_host_b.tx_map, waited
             ));
        return;
      end
    end
    wait_quiet(phase);
    u_channel_ab.release_lane(lane);
    u_channel_ba.release_lane(lane);
    check_episodes(phase, a_before, b_before);
    $display("%s: maps a %b b %b, episodes a %0d b %0d", phase, u_host_a.tx_map, u_host_b.tx_map,
             u_host_a.episodes, u_host_b.episodes);
  endtask

  task automatic check_code(input string build_dir, input string script);
    int file;
    string path = {build_dir, "/encoder_flits.hex"};
    int status;
    if (dump_q.size() < DumpFlits || dump_kinds_seen != 3'b111) begin
      fail($sformatf("code check: only %0d flits kept (kinds %b)", dump_q.size(), dump_kinds_seen));
      return;
    end
    file = $fopen(path, "w");
    if (file == 0) begin
      fail({"code check: cannot write ", path});
      return;
    end
    foreach (dump_q[index]) $fdisplay(file, "%h", dump_q[index]);
    $fclose(file);
    status = $system({"python3 ", script, " ", path});
    if (status != 0) fail($sformatf("code check: %s exited with %0d", script, status));
  endtask

  initial begin
    string build_dir;
    string script;
    int corrected_before;
    if (!$value$plusargs("build_dir=%s", build_dir)) build_dir = ".";
    if (!$value$plusargs("code_check=%s", script)) script = "";

    // skew and valid gaps on every lane
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      u_channel_ab.set_skew(lane, $urandom_range(128));
      u_channel_ba.set_skew(lane, $urandom_range(128));
      u_channel_ab.set_gap_phase(lane, $urandom_range(15));
      u_channel_ba.set_gap_phase(lane, $urandom_range(15));
    end
    u_channel_ab.set_ready_phase($urandom_range(15));
    u_channel_ba.set_ready_phase($urandom_range(15));

    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    wait_active("bring-up");
    $display("bring-up: active at cycle %0d", u_host_a.cycle);
    if (u_host_a.episodes != 0 || u_host_b.episodes != 0) fail("bring-up: episodes counted");

    // traffic both ways, with a slow drain on b to run out of credits
    u_host_b.rx_drain_rate = 20;
    send_a(400);
    send_b(400);
    wait_quiet("traffic");
    u_host_b.rx_drain_rate = 100;
    $display("traffic: %0d a to b, %0d b to a, cycle %0d", delivered_ab, delivered_ba,
             u_host_a.cycle);
    dumping = 1'b0;

    // one correctable burst straddling two words of lane 2
    corrected_before = u_host_b.rx_corrected_symbols;
    send_a(90);
    repeat (10) @(posedge clk);
    u_channel_ab.inject_burst(2, u_channel_ab.next_bit(2) + 64 * 8 + 40, 57);
    wait_quiet("burst");
    if (u_host_b.rx_corrected_symbols - corrected_before < 7)
      fail($sformatf(
           "burst: %0d symbols corrected", u_host_b.rx_corrected_symbols - corrected_before));
    if (u_host_a.episodes != 0 || u_host_b.episodes != 0) fail("burst: containment ran");

    // random correctable bursts both ways
    corrected_before = u_host_b.rx_corrected_symbols + u_host_a.rx_corrected_symbols;
    u_channel_ab.set_random_bursts(60, '1);
    u_channel_ba.set_random_bursts(60, '1);
    send_a(300);
    send_b(300);
    wait_quiet("random bursts");
    u_channel_ab.set_random_bursts(0, '0);
    u_channel_ba.set_random_bursts(0, '0);
    repeat (100) @(posedge clk);
    if (u_host_a.episodes != 0 || u_host_b.episodes != 0) fail("random bursts: containment ran");
    $display("random bursts: %0d injected, %0d symbols corrected",
             u_channel_ab.random_bursts + u_channel_ba.random_bursts,
             u_host_b.rx_corrected_symbols + u_host_a.rx_corrected_symbols - corrected_before);

    containment_case("uncorrectable", 0);
    containment_case("bad crc", 1);
    containment_case("sequence gap", 2);
    containment_case("protocol error", 3);
    containment_case("software viral", 4);
    containment_case("dropout", 5);

    if (NUM_LANES == 8) begin
      switch_case("degrade to x4", 1'b1, 8'h0f);
      switch_case("x4 to x4", 1'b0, 8'hf0);
      switch_case("upgrade to x8", 1'b1, 8'hff);
      recovery_case("lane recovery", 2);
    end

    if (u_host_a.partner_errors != 0 || u_host_b.partner_errors != 0
        || u_host_a.message_errors != 0 || u_host_b.message_errors != 0)
      fail("partner marker or message errors counted");
    if (script == "") fail("code check: no +code_check script given");
    else check_code(build_dir, script);

    $display("delivered a to b %0d, b to a %0d; poisoned a to b %0d, b to a %0d", delivered_ab,
             delivered_ba, poisoned_ab, poisoned_ba);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
