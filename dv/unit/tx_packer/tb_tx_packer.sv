module tb_tx_packer;
  import fer_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned StallCycles = 64;
  localparam int unsigned AcceptToWordMax = 6;
  localparam real OccupancyTarget = 0.96;
  localparam int unsigned MeasureCycles = 4000;
  localparam int unsigned ReturnRing = 512;
  localparam int unsigned GapPeriod = 16;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // dut ports
  logic media_rsp_valid;
  logic media_rsp_ready;
  logic [ClassW-1:0] media_rsp_class;
  logic [SlotDataBits-1:0] media_rsp_data;
  logic [SlotMetaBits-1:0] media_rsp_meta;
  logic flit_valid;
  logic flit_ready;
  logic [FlitBits-1:0] flit_data;
  logic [DueW-1:0] flit_due;
  link_state_e link_state;
  logic send_control;
  resync_msg_t resync_msg;
  logic discard;
  logic credit_load;
  credit_t [NumClasses-1:0] credit_grant;
  logic credit_return_valid;
  logic [NumClasses-1:0][CreditReturnW-1:0] credit_return;
  credit_t [NumClasses-1:0] return_pending;
  logic return_take;
  logic [NumClasses-1:0][CreditReturnW-1:0] return_count;
  rcfg_op_e rcfg_op;
  lane_map_t rcfg_map;
  seq_t rcfg_seq;
  seq_t tx_seq;
  logic flit_sent;
  flit_hdr_t flit_sent_hdr;
  logic discarded;
  credit_t [NumClasses-1:0] tx_credit;

  fer_tx_packer u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .media_rsp_valid_i    (media_rsp_valid),
      .media_rsp_ready_o    (media_rsp_ready),
      .media_rsp_class_i    (media_rsp_class),
      .media_rsp_data_i     (media_rsp_data),
      .media_rsp_meta_i     (media_rsp_meta),
      .flit_valid_o         (flit_valid),
      .flit_ready_i         (flit_ready),
      .flit_data_o          (flit_data),
      .flit_due_i           (flit_due),
      .link_state_i         (link_state),
      .send_control_i       (send_control),
      .resync_msg_i         (resync_msg),
      .discard_i            (discard),
      .credit_load_i        (credit_load),
      .credit_grant_i       (credit_grant),
      .credit_return_valid_i(credit_return_valid),
      .credit_return_i      (credit_return),
      .return_pending_i     (return_pending),
      .return_take_o        (return_take),
      .return_count_o       (return_count),
      .rcfg_op_i            (rcfg_op),
      .rcfg_map_i           (rcfg_map),
      .rcfg_seq_i           (rcfg_seq),
      .tx_seq_o             (tx_seq),
      .flit_sent_o          (flit_sent),
      .flit_sent_hdr_o      (flit_sent_hdr),
      .discarded_o          (discarded),
      .tx_credit_o          (tx_credit)
  );

  // bookkeeping
  int cycle;
  int errors;
  int checks;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_equal(input string what, input logic [FlitBits-1:0] got,
                              input logic [FlitBits-1:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s is %0h, expected %0h", what, got, want));
  endtask

  // encoder and framer model
  // The encoder takes a flit when it is empty or when the framer takes its
  // last beat, and offers beat 0 in the next cycle. The framer takes a beat
  // every cycle at x8 and every second cycle at x4, only with the PHY ready,
  // and sends one marker word before every 64th flit.
  typedef struct packed {
    logic       enc_valid;
    logic [1:0] enc_beat;
    logic       half;
    logic       marker;
    logic [5:0] flit_pos;
  } framer_t;

  typedef struct packed {
    framer_t    next;
    logic       take;
    logic [1:0] beat;
    logic       load;
  } framer_step_t;

  function automatic framer_step_t framer_step(input framer_t state, input logic ready,
                                               input logic x4);
    framer_step_t result;
    result.next = state;
    result.take = 1'b0;
    result.beat = state.enc_beat;
    result.load = !state.enc_valid;
    if (ready) begin
      if (state.half) begin
        result.next.half = 1'b0;
      end else if (state.marker && (!state.enc_valid || state.enc_beat == 2'd0)) begin
        result.next.marker = 1'b0;
      end else if (state.enc_valid) begin
        result.take = 1'b1;
        result.next.half = x4;
        result.next.enc_beat = state.enc_beat + 2'd1;
        if (state.enc_beat == 2'd0) begin
          result.next.flit_pos = state.flit_pos + 6'd1;
        end
        if (state.enc_beat == 2'd3) begin
          result.next.enc_valid = 1'b0;
          result.load = 1'b1;
          result.next.marker = (state.flit_pos == 6'd0);
        end
      end
    end
    if (result.load) begin
      result.next.enc_valid = 1'b1;
      result.next.enc_beat  = 2'd0;
    end
    return result;
  endfunction

  // cycles until beat 0 of the next flit is taken, with the PHY ready
  function automatic int framer_due(input framer_t state, input logic x4);
    framer_step_t result;
    framer_t probe;
    probe = state;
    for (int n = 0; n < 16; n++) begin
      result = framer_step(probe, 1'b1, x4);
      if (result.take && result.beat == 2'd0) return n;
      probe = result.next;
    end
    return 15;
  endfunction

  framer_t framer;
  framer_step_t framer_plan;
  logic x4_mode;
  logic phy_ready;
  int gap_phase;

  // slots in flight through the model
  typedef struct {
    logic [ClassW-1:0]       slot_class;
    logic [SlotDataBits-1:0] data;
    logic [SlotMetaBits-1:0] meta;
    int                      accept_cycle;
    bit                      exempt;
  } slot_rec_t;

  slot_rec_t offered;
  bit offer_taken;
  slot_rec_t accepted[$];
  slot_rec_t encoder_slots[$];

  // stimulus knobs
  int source_rate;
  int class_weight[NumClasses];
  int return_delay;
  int pending_rate;
  bit random_fields;

  // credit and return models
  int model_credit[NumClasses];
  int return_line[ReturnRing][NumClasses];
  int return_carry[NumClasses];
  int model_pending[NumClasses];
  seq_t model_seq;
  bit discarded_expected;

  // measurements
  int latency_max[2];
  int latency_count[2];
  bit measuring;
  int measured_flits;
  int measured_slots;
  int since_flit;
  int discards_seen;
  int discard_pulses;
  int control_flits;
  int nop_flits;
  int payload_flits;
  int clamp_returns;
  int load_takes;
  int credit_holds;

  function automatic logic [ClassW-1:0] pick_class();
    int total;
    int draw;
    total = 0;
    for (int c = 0; c < NumClasses; c++) total += class_weight[c];
    draw = $urandom_range(total - 1);
    for (int c = 0; c < NumClasses; c++) begin
      if (draw < class_weight[c]) return ClassW'(c);
      draw -= class_weight[c];
    end
    return ClassW'(0);
  endfunction

  function automatic logic [SlotDataBits-1:0] random_data();
    logic [SlotDataBits-1:0] value;
    for (int w = 0; w < SlotDataBits / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  task automatic model_reset();
    framer = '0;
    accepted.delete();
    encoder_slots.delete();
    media_rsp_valid = 1'b0;
    offer_taken = 1'b0;
    model_seq = '0;
    discarded_expected = 1'b0;
    since_flit = 0;
    for (int c = 0; c < NumClasses; c++) begin
      model_credit[c]  = 0;
      return_carry[c]  = 0;
      model_pending[c] = 0;
      for (int r = 0; r < ReturnRing; r++) return_line[r][c] = 0;
    end
  endtask

  // inputs held quiet in reset, so nothing stale is taken at its release
  task automatic drive_idle();
    media_rsp_valid = 1'b0;
    flit_ready = 1'b0;
    flit_due = '0;
    credit_return_valid = 1'b0;
    credit_return = '0;
    return_pending = '0;
  endtask

  // drive, just after the rising edge
  task automatic drive_cycle();
    phy_ready = ((cycle + gap_phase) % GapPeriod) != 0;
    flit_due = DueW'(framer_due(framer, x4_mode));
    framer_plan = framer_step(framer, phy_ready, x4_mode);
    flit_ready = framer_plan.load;

    if (offer_taken) begin
      media_rsp_valid = 1'b0;
      offer_taken = 1'b0;
    end
    if (!media_rsp_valid && ($urandom_range(99) < source_rate)) begin
      offered.slot_class = pick_class();
      offered.data = random_data();
      offered.meta = {$urandom, $urandom};
      offered.exempt = 1'b0;
      media_rsp_valid = 1'b1;
    end
    media_rsp_class = offered.slot_class;
    media_rsp_data = offered.data;
    media_rsp_meta = offered.meta;

    credit_return_valid = 1'b0;
    credit_return = '0;
    for (int c = 0; c < NumClasses; c++) begin
      int due_now;
      due_now = return_line[cycle%ReturnRing][c] + return_carry[c];
      return_line[cycle%ReturnRing][c] = 0;
      if (due_now > 255) begin
        return_carry[c] = due_now - 255;
        due_now = 255;
      end else begin
        return_carry[c] = 0;
      end
      credit_return[c] = CreditReturnW'(due_now);
      if (due_now != 0) credit_return_valid = 1'b1;
    end

    for (int c = 0; c < NumClasses; c++) begin
      if ($urandom_range(99) < pending_rate) begin
        model_pending[c] += $urandom_range(3);
      end
      if ($urandom_range(999) == 0) model_pending[c] = 250 + $urandom_range(6);
      if (model_pending[c] > 256) model_pending[c] = 256;
      return_pending[c] = credit_t'(model_pending[c]);
    end

    if (random_fields && ($urandom_range(63) == 0)) begin
      rcfg_op = rcfg_op_e'($urandom_range(4));
      rcfg_map = lane_map_t'($urandom);
      rcfg_seq = seq_t'($urandom);
      resync_msg = resync_msg_t'({$urandom, $urandom});
    end
  endtask

  // expected flit from the model's own view of the stream
  task automatic check_flit();
    logic [FlitBits-1:0] want;
    flit_hdr_t hdr;
    link_ctl_t ctl;
    resync_msg_t resync;
    int count;
    slot_rec_t slot;

    hdr = '0;
    hdr.seq = model_seq;
    ctl = '0;
    ctl.opcode = rcfg_op;
    ctl.lane_map = rcfg_map;
    ctl.switch_seq = rcfg_seq;
    want = '0;
    count = 0;

    if (send_control) begin
      hdr.ftype = FLIT_CONTROL;
      resync = resync_msg;
      resync.next_seq = model_seq + seq_t'(1);
      want[8*SlotAreaByte+:64] = resync;
      for (int s = 0; s < accepted.size(); s++) accepted[s].exempt = 1'b1;
      control_flits++;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        ctl.credit_return[c] = CreditReturnW'((model_pending[c] > 255) ? 255 : model_pending[c]);
        if (model_pending[c] > 255) clamp_returns++;
      end
      if (discard || accepted.size() == 0) begin
        hdr.ftype = FLIT_NOP;
        nop_flits++;
      end else begin
        hdr.ftype = FLIT_PAYLOAD;
        payload_flits++;
        if (accepted.size() > NumSlots) begin
          fail($sformatf("%0d slots waiting at a flit boundary", accepted.size()));
        end
        count = (accepted.size() > NumSlots) ? NumSlots : accepted.size();
        for (int k = 0; k < count; k++) begin
          slot = accepted.pop_front();
          hdr.slot_valid[k] = 1'b1;
          hdr.slot_class[k] = slot.slot_class;
          want[8*(SlotAreaByte+k*72)+:SlotBits] = {slot.meta, slot.data};
          encoder_slots.push_back(slot);
        end
      end
    end
    want[8*HdrByte+:32] = hdr;
    want[8*LinkCtlByte+:64] = ctl;

    expect_equal("flit header", 2048'(flit_data[31:0]), 2048'(hdr));
    expect_equal("link control", 2048'(flit_data[95:32]), 2048'(ctl));
    expect_equal("flit", flit_data, want);
    expect_equal("sent header", 2048'(flit_sent_hdr), 2048'(hdr));
    expect_equal("return take", 2048'(return_take), 2048'(!send_control));
    if (!send_control) begin
      expect_equal("return count", 2048'(return_count), 2048'(ctl.credit_return));
      for (int c = 0; c < NumClasses; c++) model_pending[c] -= ctl.credit_return[c];
    end
    if (!flit_sent) fail("flit taken without flit_sent_o");

    for (int k = 0; k < count; k++) begin
      return_line[(cycle+return_delay)%ReturnRing][hdr.slot_class[k]]++;
    end
    if (measuring && !send_control) begin
      measured_flits++;
      measured_slots += count;
    end
    model_seq++;
  endtask

  // sample, at the falling edge
  task automatic sample_cycle();
    int credit_next [NumClasses];
    int head_credit;

    checks++;
    if (discarded !== discarded_expected) fail("discarded_o does not follow the discarded slot");
    discard_pulses += int'(discarded);
    discarded_expected = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      checks++;
      if (tx_credit[c] !== credit_t'(model_credit[c])) begin
        fail($sformatf("class %0d credit %0d, expected %0d", c, tx_credit[c], model_credit[c]));
      end
    end
    checks++;
    if (tx_seq !== model_seq) fail($sformatf("tx_seq_o %0d, expected %0d", tx_seq, model_seq));

    // media stream
    for (int c = 0; c < NumClasses; c++) begin
      credit_next[c] = credit_load ? int'(credit_grant[c]) :
          model_credit[c] + (credit_return_valid ? int'(credit_return[c]) : 0);
    end
    head_credit = credit_load ? int'(credit_grant[media_rsp_class]) : model_credit[media_rsp_class];
    if (flit_valid && discard && !media_rsp_ready) fail("slot not taken while discarding");
    if (media_rsp_ready && !discard && link_state != LINK_ACTIVE)
      fail("slot taken with the link down");
    if (media_rsp_ready && !discard && send_control) fail("slot taken before a control flit");
    if (media_rsp_valid && !discard && head_credit == 0) begin
      credit_holds++;
      if (media_rsp_ready) fail($sformatf("class %0d slot taken without credit", media_rsp_class));
    end
    if (media_rsp_valid && media_rsp_ready) begin
      offer_taken = 1'b1;
      if (discard) begin
        discards_seen++;
        discarded_expected = 1'b1;
      end else begin
        offered.accept_cycle = cycle;
        accepted.push_back(offered);
        credit_next[media_rsp_class]--;
        if (credit_load) load_takes++;
      end
    end
    for (int c = 0; c < NumClasses; c++) model_credit[c] = credit_next[c];

    // framer, then the encoder load
    if (framer_plan.take && framer_plan.beat == 2'd0) begin
      int width;
      width = int'(x4_mode);
      while (encoder_slots.size() != 0) begin
        slot_rec_t slot;
        int latency;
        slot = encoder_slots.pop_front();
        latency = cycle + 1 - slot.accept_cycle;
        if (!slot.exempt) begin
          checks++;
          latency_count[width]++;
          if (latency > latency_max[width]) latency_max[width] = latency;
          if (latency > AcceptToWordMax) begin
            fail(
                $sformatf(
                "slot accepted at %0d reached the pins after %0d cycles", slot.accept_cycle, latency
                ));
          end
        end
      end
    end
    framer = framer_plan.next;

    if (flit_valid && flit_ready) begin
      since_flit = 0;
      check_flit();
    end else begin
      since_flit++;
      if (flit_sent) fail("flit_sent_o without a flit taken");
      if (return_take) fail("return_take_o without a flit taken");
      if (framer_plan.load) framer.enc_valid = 1'b0;
    end

    if (discard) accepted.delete();

    if (since_flit > StallCycles)
      $fatal(1, "cycle %0d: no flit taken for %0d cycles", cycle, since_flit);
  endtask

  // reset, checking both handshakes stay closed and no event is reported
  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    model_reset();
    repeat (length) begin
      @(negedge clk);
      checks++;
      if (media_rsp_ready !== 1'b0 || flit_valid !== 1'b0) fail("handshake open in reset");
      checks++;
      if (discarded !== 1'b0 || flit_sent !== 1'b0 || return_take !== 1'b0)
        fail("event reported in reset");
    end
    rst_n = 1'b1;
  endtask

  // handshakes and events known out of reset
  always @(posedge clk) begin
    if (rst_n && $isunknown({media_rsp_ready, flit_valid, flit_sent, return_take}))
      fail("a handshake or event output is unknown");
  end

  // A counter of discarded slots samples discarded_o at the clock edge, so the
  // pulse is checked there too, from the first edge after reset.
  logic slot_discarded_q;

  always @(posedge clk) begin
    if (rst_n) begin
      checks++;
      if (discarded !== slot_discarded_q)
        fail("discarded_o at the clock edge does not follow a discarded slot");
    end
    slot_discarded_q <= rst_n && media_rsp_valid && media_rsp_ready && discard;
  end

  // per-cycle process
  bit in_reset;

  initial begin
    forever begin
      @(posedge clk);
      #0.5;
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
      if (!rst_n) begin
        drive_idle();
      end else begin
        drive_cycle();
        @(negedge clk);
        if (rst_n) sample_cycle();
      end
    end
  end

  // stimulus phases, every change made after the edge
  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #1.0;
  endtask

  task automatic set_link(input link_state_e state, input bit discard_on, input bit control_on);
    link_state = state;
    discard = discard_on;
    send_control = control_on;
  endtask

  task automatic load_credits(input int req, input int rsp, input int flush);
    step(1);
    credit_grant[0] = credit_t'(req);
    credit_grant[1] = credit_t'(rsp);
    credit_grant[2] = credit_t'(flush);
    credit_load = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      return_carry[c] = 0;
      for (int r = 0; r < ReturnRing; r++) return_line[r][c] = 0;
    end
    step(1);
    credit_load = 1'b0;
  endtask

  // bring-up: drain, resync, then active with the given grant
  task automatic bring_up(input int req, input int rsp, input int flush);
    set_link(LINK_LOCKING, 1'b0, 1'b0);
    step(20);
    set_link(LINK_DRAIN, 1'b1, 1'b0);
    step(40 + $urandom_range(40));
    set_link(LINK_SYNC, 1'b1, 1'b1);
    step(20 + $urandom_range(20));
    set_link(LINK_ACTIVE, 1'b0, 1'b0);
    load_credits(req, rsp, flush);
  endtask

  // containment episode with a resync, the grant loaded as discard ends
  task automatic episode(input int req, input int rsp, input int flush, input bit load_in_active);
    set_link(LINK_CONTAIN, 1'b1, 1'b0);
    step(10 + $urandom_range(60));
    set_link(LINK_SYNC, 1'b1, 1'b1);
    step(10 + $urandom_range(30));
    if (load_in_active) begin
      set_link(LINK_ACTIVE, 1'b0, 1'b0);
      load_credits(req, rsp, flush);
    end else begin
      load_credits(req, rsp, flush);
      set_link(LINK_ACTIVE, 1'b0, 1'b0);
    end
  endtask

  task automatic measure(input string label, input int width);
    real occupancy;
    step(300);
    measured_flits = 0;
    measured_slots = 0;
    measuring = 1'b1;
    step(MeasureCycles);
    measuring = 1'b0;
    occupancy = real'(measured_slots) / real'(NumSlots * measured_flits);
    $display("%s: %0d slots in %0d flits, occupancy %0.2f%%", label, measured_slots,
             measured_flits, 100.0 * occupancy);
    checks++;
    if (occupancy < OccupancyTarget) begin
      fail($sformatf(
           "%s occupancy %0.2f%% below %0.0f%%", label, 100.0 * occupancy, 100.0 * OccupancyTarget
           ));
    end
  endtask

  task automatic random_traffic(input int cycles);
    int elapsed;
    elapsed = 0;
    while (elapsed < cycles) begin
      int span;
      span = 100 + $urandom_range(400);
      source_rate = 20 + $urandom_range(80);
      for (int c = 0; c < NumClasses; c++) class_weight[c] = $urandom_range(4);
      if (class_weight[0] + class_weight[1] + class_weight[2] == 0) class_weight[1] = 1;
      return_delay = 10 + $urandom_range(200);
      case ($urandom_range(
          5
      ))
        0: episode(1 + $urandom_range(3), $urandom_range(2), $urandom_range(2), 1'b1);
        1:
        episode(20 + $urandom_range(60), 20 + $urandom_range(60), 10 + $urandom_range(40),
                $urandom_range(1));
        2: begin
          set_link(LINK_LOCKING, 1'b0, 1'b0);
          step(20);
          set_link(LINK_ACTIVE, 1'b0, 1'b0);
        end
        3: begin
          // a control flit while slots wait, off the latency budget
          send_control = 1'b1;
          step(1 + $urandom_range(10));
          send_control = 1'b0;
        end
        4: load_credits(100 + $urandom_range(150), $urandom_range(5), 250);
        default: ;
      endcase
      step(span);
      elapsed += span;
    end
  endtask

  task automatic run_width(input logic x4, input int reset_cycles);
    x4_mode = x4;
    gap_phase = $urandom_range(GapPeriod - 1);
    source_rate = 60;
    class_weight = '{1, 1, 1};
    return_delay = 120;
    pending_rate = 30;
    apply_reset(reset_cycles);
    bring_up(64, 64, 64);

    // saturated, ample credit
    source_rate  = 100;
    return_delay = 120;
    measure(x4 ? "x4 saturated" : "x8 saturated", int'(x4));

    // random back-pressure, starvation and episodes
    random_traffic(12000);

    // mid-traffic reset, then saturated again
    source_rate  = 100;
    class_weight = '{1, 1, 1};
    step(1);
    apply_reset(3);
    bring_up(64, 64, 64);
    source_rate  = 100;
    return_delay = 120;
    measure(x4 ? "x4 saturated after reset" : "x8 saturated after reset", int'(x4));
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    x4_mode = 1'b0;
    gap_phase = 0;
    media_rsp_valid = 1'b0;
    media_rsp_class = '0;
    media_rsp_data = '0;
    media_rsp_meta = '0;
    flit_ready = 1'b0;
    flit_due = '0;
    credit_load = 1'b0;
    credit_grant = '0;
    credit_return_valid = 1'b0;
    credit_return = '0;
    return_pending = '0;
    rcfg_op = RCFG_NONE;
    rcfg_map = '0;
    rcfg_seq = '0;
    resync_msg = '0;
    random_fields = 1'b1;
    measuring = 1'b0;
    set_link(LINK_LOCKING, 1'b0, 1'b0);
    latency_max   = '{0, 0};
    latency_count = '{0, 0};

    run_width(1'b0, 5);
    run_width(1'b1, 5);

    $display("accept to first word: x8 max %0d over %0d slots, x4 max %0d over %0d slots",
             latency_max[0], latency_count[0], latency_max[1], latency_count[1]);
    $display("flits: %0d payload, %0d nop, %0d control; %0d slots discarded, %0d pulses",
             payload_flits, nop_flits, control_flits, discards_seen, discard_pulses);
    $display("%0d clamped returns, %0d takes in a load cycle, %0d cycles held for credit",
             clamp_returns, load_takes, credit_holds);

    if (latency_count[0] == 0 || latency_count[1] == 0) fail("no slot latency measured");
    if (control_flits == 0 || nop_flits == 0 || payload_flits == 0) fail("a flit type never sent");
    if (discards_seen == 0) fail("no slot discarded");
    if (credit_holds == 0) fail("no slot held for credit");
    if (clamp_returns == 0) fail("no credit return clamped");
    if (discard_pulses != discards_seen) fail("discard pulses do not match discarded slots");

    if (errors == 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
