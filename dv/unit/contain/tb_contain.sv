module tb_contain;
  import fer_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned FlitGap = 5;
  localparam int unsigned WireCycles = 21;
  localparam int unsigned SettleBound = 4000;
  localparam int unsigned FenceNever = 32'hffff_ffff;
  localparam int unsigned RandomEpisodes = 40;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // dut ports
  logic link_enable;
  logic sw_contain;
  logic [15:0] fence_timeout;
  logic [15:0] resync_timeout;
  logic rx_map_locked;
  logic rx_active_lost;
  logic verdict_valid;
  rx_verdict_t verdict;
  seq_t expected_seq;
  logic fence_done;
  logic buffer_empty;
  credit_t [NumClasses-1:0] resync_grant;
  logic tx_flit_sent;
  flit_hdr_t tx_flit_hdr;
  link_state_e link_state;
  logic viral;
  logic tx_viral;
  seq_t last_clean_seq;
  logic fence_req;
  logic fence_cold;
  logic send_control;
  resync_msg_t resync_msg;
  logic discard;
  logic credit_load;
  credit_t [NumClasses-1:0] credit_grant;
  logic seq_load;
  seq_t seq_load_value;
  logic credit_resync;
  logic cause_valid;
  cause_e cause;
  logic resync_held;
  seq_t resync_next;

  fer_contain u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_enable_i   (link_enable),
      .sw_contain_i    (sw_contain),
      .fence_timeout_i (fence_timeout),
      .resync_timeout_i(resync_timeout),
      .rx_map_locked_i (rx_map_locked),
      .rx_active_lost_i(rx_active_lost),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .expected_seq_i  (expected_seq),
      .fence_done_i    (fence_done),
      .buffer_empty_i  (buffer_empty),
      .resync_grant_i  (resync_grant),
      .tx_flit_sent_i  (tx_flit_sent),
      .tx_flit_hdr_i   (tx_flit_hdr),
      .link_state_o    (link_state),
      .viral_o         (viral),
      .tx_viral_o      (tx_viral),
      .last_clean_seq_o(last_clean_seq),
      .fence_req_o     (fence_req),
      .fence_cold_o    (fence_cold),
      .send_control_o  (send_control),
      .resync_msg_o    (resync_msg),
      .discard_o       (discard),
      .credit_load_o   (credit_load),
      .credit_grant_o  (credit_grant),
      .seq_load_o      (seq_load),
      .seq_load_value_o(seq_load_value),
      .credit_resync_o (credit_resync),
      .cause_valid_o   (cause_valid),
      .cause_o         (cause),
      .resync_held_o   (resync_held),
      .resync_next_o   (resync_next)
  );

  longint cycle;
  bit trace;
  int errors;
  int checks;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic check(input bit condition, input string text);
    checks++;
    if (!condition) fail(text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // flits on the wire, with the fault they meet
  typedef struct {
    flit_type_e ftype;
    seq_t seq;
    logic viral;
    resync_msg_t message;
    logic [NumClasses-1:0][CreditReturnW-1:0] returns;
    logic [NumSlots-1:0] slot_valid;
    verdict_e fault;
    longint arrive;
  } wire_flit_t;

  function automatic wire_flit_t empty_flit();
    wire_flit_t flit;
    flit.ftype = FLIT_NOP;
    flit.seq = '0;
    flit.viral = 1'b0;
    flit.message = '0;
    flit.returns = '0;
    flit.slot_valid = '0;
    flit.fault = VERDICT_CLEAN;
    flit.arrive = 0;
    return flit;
  endfunction

  wire_flit_t to_module[$];
  wire_flit_t to_host[$];

  // faults for the next flits in each direction, and lost acknowledges
  verdict_e module_faults[$];
  verdict_e host_faults[$];
  int drop_module_acks;
  int drop_host_acks;

  // newer by 1 to 127 modulo 256
  function automatic bit newer(input logic [EpisodeW-1:0] theirs, input logic [EpisodeW-1:0] ours);
    logic [EpisodeW-1:0] ahead;
    ahead = theirs - ours;
    return ahead != '0 && !ahead[EpisodeW-1];
  endfunction

  // a cold side with no message held takes the partner's number, whatever it is
  function automatic bit adopts(input logic [EpisodeW-1:0] theirs, input logic [EpisodeW-1:0] ours,
                                input bit cold, input bit held);
    return newer(theirs, ours) || (cold && !held && theirs != ours);
  endfunction

  // host side of the link, written from the protocol chapter
  link_state_e host_state;
  bit host_cold;
  seq_t host_tx_seq;
  seq_t host_expected;
  seq_t host_last_clean;
  logic [EpisodeW-1:0] host_episode;
  bit host_held;
  bit host_ack_sent;
  seq_t host_partner_next;
  credit_t [NumClasses-1:0] host_partner_grant;
  logic [EpisodeW-1:0] host_grant_episode;
  bit host_grant_seen;
  credit_t [NumClasses-1:0] host_limits;
  credit_t [NumClasses-1:0] host_grant;
  int host_credits[NumClasses];
  int host_fence_delay;
  int host_fence_left;
  int host_episodes;
  int host_leaves;
  int host_episode_entries;
  bit host_mute;
  bit host_payload;
  int host_return_max;
  bit host_trigger_request;
  int host_ack_stall;
  bit host_quiet_after_ack;
  longint host_next_send;

  task automatic host_enter_contain(input logic [EpisodeW-1:0] episode);
    if (trace)
      $display("cycle %0d: host contain from %s, episode %0d", cycle, host_state.name(), episode);
    if (host_state == LINK_ACTIVE || host_state == LINK_SYNC)
      host_last_clean = host_expected - 1'b1;
    host_state = LINK_CONTAIN;
    host_episode = episode;
    host_held = 1'b0;
    host_ack_sent = 1'b0;
    host_fence_left = host_fence_delay;
    host_episodes++;
  endtask

  task automatic host_trigger();
    host_enter_contain(host_episode + 1'b1);
  endtask

  task automatic host_leave();
    host_state = LINK_ACTIVE;
    host_cold = 1'b0;
    host_expected = host_partner_next;
    foreach (host_credits[c]) host_credits[c] = int'(host_partner_grant[c]);
    host_held = 1'b0;
    host_ack_sent = 1'b0;
    host_leaves++;
  endtask

  task automatic host_receive(input wire_flit_t flit);
    bit bad = flit.fault inside {VERDICT_UNCORRECTABLE, VERDICT_CRC};
    bit control = flit.ftype == FLIT_CONTROL;
    logic [EpisodeW-1:0] theirs = flit.message.episode;
    case (host_state)
      LINK_ACTIVE: begin
        if (bad || flit.seq != host_expected) host_trigger();
        else if (control) begin
          if (newer(theirs, host_episode)) begin
            host_episode_entries++;
            host_enter_contain(theirs);
          end else host_expected++;
        end else if (flit.viral) host_trigger();
        else host_expected++;
      end
      LINK_SYNC: begin
        if (bad) begin
        end else if (control) begin
          if (adopts(theirs, host_episode, host_cold, host_held)) begin
            host_episode = theirs;
            host_held = 1'b0;
            host_ack_sent = 1'b0;
          end
          if (theirs == host_episode) begin
            // the grant of one episode never changes
            if (host_grant_seen && host_grant_episode == theirs)
              check(flit.message.grant == host_partner_grant, "grant changed within an episode");
            host_grant_seen = 1'b1;
            host_grant_episode = theirs;
            check(flit.message.next_seq == seq_t'(flit.seq + 1'b1),
                  "next sequence not seq plus one");
            host_held = 1'b1;
            host_partner_next = flit.message.next_seq;
            host_partner_grant = flit.message.grant;
            if (flit.message.ack && host_ack_sent) host_leave();
          end
        end else if (host_held && !flit.viral) begin
          if (flit.seq == host_partner_next) begin
            host_leave();
            host_expected++;
          end else begin
            host_expected = host_partner_next;
            host_trigger();
          end
        end
      end
      LINK_CONTAIN: begin
        if (!bad && control && newer(theirs, host_episode)) host_episode = theirs;
      end
      default: ;
    endcase
  endtask

  task automatic host_send();
    wire_flit_t flit;
    flit = empty_flit();
    if (host_faults.size() != 0) flit.fault = host_faults.pop_front();
    if (flit.fault == VERDICT_SEQ) host_tx_seq++;
    flit.seq = host_tx_seq;
    host_tx_seq++;
    flit.viral = host_state != LINK_ACTIVE || flit.fault == VERDICT_VIRAL;
    if (host_state == LINK_SYNC) begin
      flit.ftype = FLIT_CONTROL;
      flit.message.next_seq = flit.seq + 1'b1;
      flit.message.last_clean_seq = host_cold ? '0 : host_last_clean;
      flit.message.cold_start = host_cold;
      flit.message.ack = host_held;
      flit.message.episode = host_episode;
      flit.message.grant = host_grant;
      host_ack_sent |= host_held;
      if (host_held && drop_host_acks != 0) begin
        drop_host_acks--;
        flit.fault = VERDICT_CRC;
      end
    end else begin
      flit.ftype = FLIT_NOP;
      if (host_state == LINK_ACTIVE) begin
        foreach (flit.returns[c]) flit.returns[c] = CreditReturnW'($urandom_range(host_return_max));
        if (host_payload) begin
          for (int c = 0; c < NumClasses; c++) begin
            if (flit.ftype == FLIT_NOP && host_credits[c] != 0) begin
              host_credits[c]--;
              flit.ftype = FLIT_PAYLOAD;
              flit.slot_valid = 3'b001;
            end
          end
        end
      end
    end
    flit.arrive = cycle + WireCycles;
    to_module.push_back(flit);
  endtask

  task automatic host_step();
    while (to_host.size() != 0 && to_host[0].arrive <= cycle) host_receive(to_host.pop_front());
    if (host_trigger_request && host_state == LINK_ACTIVE) host_trigger();
    host_trigger_request = 1'b0;
    if (host_state == LINK_CONTAIN || host_state == LINK_DRAIN) begin
      if (host_fence_left <= 0) begin
        host_state = LINK_SYNC;
        host_grant = host_limits;
      end
      host_fence_left--;
    end
    // a stalled host holds back a flit that would carry its acknowledge
    if (!host_mute && cycle >= host_next_send
        && !(host_quiet_after_ack && host_state == LINK_SYNC && host_ack_sent)) begin
      if (host_state == LINK_SYNC && host_held && host_ack_stall > 0) host_ack_stall--;
      else begin
        host_send();
        host_next_send = cycle + FlitGap;
      end
    end
  endtask

  task automatic host_reset();
    host_state = LINK_DRAIN;
    host_cold = 1'b1;
    host_tx_seq = seq_t'($urandom);
    host_expected = '0;
    host_last_clean = '0;
    host_episode = '0;
    host_held = 1'b0;
    host_ack_sent = 1'b0;
    host_partner_next = '0;
    host_partner_grant = '0;
    host_grant_seen = 1'b0;
    host_grant = '0;
    foreach (host_credits[c]) host_credits[c] = 0;
    host_fence_left = host_fence_delay;
    host_trigger_request = 1'b0;
    to_host.delete();
  endtask

  // module transmit, one flit every FlitGap cycles as the packer would take them
  seq_t module_tx_seq;
  int   module_tx_timer;
  logic tx_slot;
  int   module_ack_stall;

  // a stalled transmitter holds back a flit that would carry the acknowledge
  assign tx_flit_sent = tx_slot && !(module_ack_stall > 0 && send_control && resync_msg.ack);

  always_comb begin
    tx_flit_hdr = '0;
    tx_flit_hdr.seq = module_tx_seq;
    tx_flit_hdr.ftype = send_control ? FLIT_CONTROL : FLIT_NOP;
  end

  task automatic module_send();
    wire_flit_t flit;
    flit = empty_flit();
    flit.ftype = tx_flit_hdr.ftype;
    flit.viral = tx_viral;
    flit.message = resync_msg;
    if (module_faults.size() != 0) flit.fault = module_faults.pop_front();
    if (flit.fault == VERDICT_SEQ) module_tx_seq++;
    flit.seq = module_tx_seq;
    flit.message.next_seq = module_tx_seq + 1'b1;
    if (flit.ftype == FLIT_CONTROL && flit.message.ack && drop_module_acks != 0) begin
      drop_module_acks--;
      flit.fault = VERDICT_CRC;
    end
    flit.arrive = cycle + WireCycles;
    module_tx_seq++;
    to_host.push_back(flit);
  endtask

  // flit check stand-in, verdict one cycle after its second stage
  int check_gap;
  int sync_bad;
  int sync_bad_seen;
  seq_t check_expected;
  int buffer_hold;
  longint last_delivered_seq;

  assign buffer_empty = buffer_hold == 0 && !(verdict_valid && verdict.deliver
      && verdict.hdr.slot_valid != '0);

  task automatic check_step();
    wire_flit_t flit;
    rx_verdict_t next;
    seq_t expected_next;
    expected_next = check_expected;
    verdict_valid <= 1'b0;
    check_gap++;
    if (to_module.size() != 0 && to_module[0].arrive <= cycle && check_gap >= 4) begin
      flit = to_module.pop_front();
      check_gap = 0;
      // bad flits that reach the module in sync are dropped with no new fence
      if (sync_bad != 0 && link_state == LINK_SYNC) begin
        sync_bad--;
        flit.fault = VERDICT_UNCORRECTABLE;
        sync_bad_seen++;
      end
      next = '0;
      next.hdr.ftype = flit.ftype;
      next.hdr.seq = flit.seq;
      next.hdr.viral = flit.viral;
      next.hdr.slot_valid = flit.slot_valid;
      next.link_ctl.credit_return = flit.returns;
      next.resync = flit.message;
      if (flit.fault == VERDICT_UNCORRECTABLE) next.verdict = VERDICT_UNCORRECTABLE;
      else if (flit.fault == VERDICT_CRC) next.verdict = VERDICT_CRC;
      else if (link_state == LINK_ACTIVE && flit.seq != check_expected) next.verdict = VERDICT_SEQ;
      else if (flit.fault == VERDICT_PROTOCOL) next.verdict = VERDICT_PROTOCOL;
      else if (flit.viral && flit.ftype != FLIT_CONTROL) next.verdict = VERDICT_VIRAL;
      else next.verdict = VERDICT_CLEAN;
      next.deliver = next.verdict == VERDICT_CLEAN && flit.ftype != FLIT_CONTROL
          && (link_state == LINK_ACTIVE
              || (link_state == LINK_SYNC && resync_held && flit.seq == resync_next));
      if (!(next.verdict inside {VERDICT_UNCORRECTABLE, VERDICT_CRC, VERDICT_SEQ}))
        expected_next = flit.seq + 1'b1;
      verdict_valid <= 1'b1;
      verdict <= next;
    end
    if (seq_load) expected_next = seq_load_value;
    check_expected = expected_next;
    expected_seq <= expected_next;
    if (verdict_valid && verdict.deliver) last_delivered_seq = verdict.hdr.seq;
    if (buffer_hold != 0) buffer_hold--;
    if (verdict_valid && verdict.deliver && verdict.hdr.slot_valid != '0) buffer_hold = 8;
  endtask

  // cycle model of the module side
  link_state_e model_state;
  bit model_viral;
  logic [EpisodeW-1:0] model_episode;
  bit model_cold;
  bit model_held;
  bit model_ack_sent;
  seq_t model_next;
  credit_t [NumClasses-1:0] model_grant;
  seq_t model_last_clean;
  bit model_settled;
  bit model_from_active;
  logic [15:0] model_wait;
  bit model_cause_valid;
  cause_e model_cause;
  int module_episodes;
  int module_leaves;
  int cause_seen[16];
  int leaves_by_ack;
  int leaves_by_flit;

  task automatic model_reset();
    model_state = LINK_DRAIN;
    model_viral = 1'b0;
    model_episode = '0;
    model_cold = 1'b1;
    model_held = 1'b0;
    model_ack_sent = 1'b0;
    model_next = '0;
    model_grant = '0;
    model_last_clean = '0;
    model_settled = 1'b0;
    model_from_active = 1'b0;
    model_wait = '0;
    model_cause_valid = 1'b0;
    model_cause = CAUSE_NONE;
  endtask

  function automatic cause_e verdict_cause(input verdict_e kind);
    case (kind)
      VERDICT_UNCORRECTABLE: return CAUSE_UNCORRECTABLE;
      VERDICT_CRC: return CAUSE_CRC;
      VERDICT_SEQ: return CAUSE_SEQ;
      VERDICT_VIRAL: return CAUSE_VIRAL;
      default: return CAUSE_PROTOCOL;
    endcase
  endfunction

  // Compares the outputs of the ending cycle with the model, then steps the model.
  task automatic model_step();
    link_state_e state_next;
    bit clean_control;
    bit trigger;
    bit restart;
    bit leave;
    bit leave_by_ack;
    bit adopt;
    bit expire;
    cause_e cause_next;
    logic [EpisodeW-1:0] theirs;
    credit_t [NumClasses-1:0] grant_expected;

    theirs = verdict.resync.episode;
    clean_control = verdict_valid && verdict.verdict == VERDICT_CLEAN
        && verdict.hdr.ftype == FLIT_CONTROL;
    trigger = 1'b0;
    restart = 1'b0;
    leave = 1'b0;
    leave_by_ack = 1'b0;
    adopt = 1'b0;
    cause_next = CAUSE_NONE;
    state_next = model_state;

    case (model_state)
      LINK_ACTIVE: begin
        if (verdict_valid && verdict.verdict != VERDICT_CLEAN) begin
          trigger = 1'b1;
          cause_next = verdict_cause(verdict.verdict);
        end else if (clean_control && newer(theirs, model_episode)) begin
          trigger = 1'b1;
          cause_next = CAUSE_EPISODE;
        end else if (rx_active_lost) begin
          trigger = 1'b1;
          cause_next = CAUSE_LOCK_LOSS;
        end else if (sw_contain) begin
          trigger = 1'b1;
          cause_next = CAUSE_SOFTWARE;
        end
      end
      LINK_SYNC: begin
        if (clean_control) begin
          adopt = adopts(theirs, model_episode, model_cold, model_held);
          leave_by_ack = !adopt && theirs == model_episode && verdict.resync.ack && model_ack_sent;
        end
        leave = leave_by_ack || (verdict_valid && verdict.deliver);
        restart = verdict_valid && verdict.verdict == VERDICT_CLEAN
            && verdict.hdr.ftype != FLIT_CONTROL && !verdict.deliver && model_held;
        if (restart) cause_next = CAUSE_SEQ;
      end
      LINK_CONTAIN: adopt = clean_control && newer(theirs, model_episode);
      default: ;
    endcase

    // combinational outputs of the ending cycle
    check(tx_viral == (model_viral || trigger), "tx_viral_o");
    check(credit_load == leave && seq_load == leave && credit_resync == leave, $sformatf(
          "leave outputs %b%b%b, expected %b", credit_load, seq_load, credit_resync, leave));
    if (leave) begin
      grant_expected = model_grant;
      if (leave_by_ack) grant_expected = verdict.resync.grant;
      else begin
        foreach (grant_expected[c])
        grant_expected[c] = model_grant[c] + credit_t'(verdict.link_ctl.credit_return[c]);
      end
      check(credit_grant == grant_expected, $sformatf(
            "credit grant %p, expected %p", credit_grant, grant_expected));
      check(
          seq_load_value == (leave_by_ack ? verdict.resync.next_seq : seq_t'(verdict.hdr.seq + 1'b1)),
          "sequence load value");
    end

    // registered outputs
    check(link_state == model_state, $sformatf(
          "link state %s, expected %s", link_state.name(), model_state.name()));
    check(viral == model_viral && discard == model_viral, "viral_o or discard_o");
    check(
        fence_req == (model_state == LINK_DRAIN
                        || (model_state == LINK_CONTAIN && !model_from_active)),
        "fence_req_o");
    check(!fence_req || fence_cold == (model_state == LINK_DRAIN), "fence_cold_o");
    check(send_control == (model_state == LINK_SYNC), "send_control_o");
    check(resync_msg.episode == model_episode, $sformatf(
          "episode %0d, expected %0d", resync_msg.episode, model_episode));
    check(resync_msg.ack == model_held && resync_msg.cold_start == model_cold, "ack or cold flag");
    check(model_cold || resync_msg.last_clean_seq == model_last_clean, "message last clean");
    check(resync_msg.grant == resync_grant, "message grant");
    check(last_clean_seq == model_last_clean, $sformatf(
          "last clean %0d, expected %0d", last_clean_seq, model_last_clean));
    check(resync_held == (model_state == LINK_SYNC && model_held), "resync_held_o");
    check(!resync_held || resync_next == model_next, "resync_next_o");
    check(cause_valid == model_cause_valid, "cause_valid_o");
    if (cause_valid && model_cause_valid)
      check(cause == model_cause, $sformatf(
            "cause %s, expected %s", cause.name(), model_cause.name()));

    // next state
    if (verdict_valid && verdict.deliver) model_last_clean = verdict.hdr.seq;
    if (model_state == LINK_ACTIVE && clean_control && !trigger) model_last_clean = verdict.hdr.seq;
    if (model_state == LINK_SYNC && tx_flit_sent && tx_flit_hdr.ftype == FLIT_CONTROL && model_held)
      model_ack_sent = 1'b1;
    if (adopt) begin
      model_episode = theirs;
      model_held = 1'b0;
      model_ack_sent = 1'b0;
    end
    if (model_state == LINK_SYNC && clean_control && theirs == model_episode) begin
      model_held  = 1'b1;
      model_next  = verdict.resync.next_seq;
      model_grant = verdict.resync.grant;
    end

    case (model_state)
      LINK_DRAIN: if (fence_done) state_next = LINK_LOCKING;
      LINK_LOCKING: if (link_enable && rx_map_locked && model_settled) state_next = LINK_SYNC;
      LINK_CONTAIN: if (fence_done) state_next = LINK_SYNC;
      LINK_SYNC: begin
        if (leave) begin
          state_next = LINK_ACTIVE;
          model_cold = 1'b0;
          if (leave_by_ack) model_last_clean = verdict.resync.next_seq - 1'b1;
        end else if (restart) begin
          state_next = LINK_CONTAIN;
          model_last_clean = model_next - 1'b1;
          model_episode++;
        end
      end
      LINK_ACTIVE: begin
        if (trigger) begin
          state_next = LINK_CONTAIN;
          if (cause_next == CAUSE_EPISODE) model_episode = theirs;
          else model_episode++;
        end
      end
      default: ;
    endcase
    if (state_next != model_state) begin
      model_held = 1'b0;
      model_ack_sent = 1'b0;
    end

    // time-outs, counted from the first cycle of the wait
    expire = 1'b0;
    if (state_next == model_state) begin
      if (model_state inside {LINK_DRAIN, LINK_CONTAIN})
        expire = fence_timeout != 0 && model_wait == fence_timeout - 1'b1;
      if (model_state == LINK_SYNC)
        expire = resync_timeout != 0 && model_wait == resync_timeout - 1'b1;
      if (expire)
        cause_next = model_state == LINK_SYNC ? CAUSE_RESYNC_TIMEOUT : CAUSE_FENCE_TIMEOUT;
    end
    if (state_next != model_state) model_wait = '0;
    else if (model_wait != '1) model_wait++;

    if (trigger || restart) module_episodes++;
    if (leave) module_leaves++;
    model_cause_valid = cause_next != CAUSE_NONE;
    model_cause = cause_next;
    if (model_cause_valid) begin
      cause_seen[int'(cause_next)]++;
      if (trace)
        $display("cycle %0d: module cause %s in %s", cycle, cause_next.name(), model_state.name());
    end
    if (trace && state_next != model_state)
      $display("cycle %0d: module %s", cycle, state_next.name());
    if (leave_by_ack) leaves_by_ack++;
    else if (leave) leaves_by_flit++;
    model_settled = model_state == LINK_LOCKING;
    model_from_active = model_state == LINK_ACTIVE;
    model_state = state_next;
    model_viral = state_next != LINK_ACTIVE;
  endtask

  // unpacker stand-in for the fence and the frozen grant
  int module_fence_delay;
  int fence_count;
  bit fence_taken;
  credit_t [NumClasses-1:0] module_limits;
  int fences_cold;
  int fences_warm;
  seq_t fence_seqs[$];

  task automatic fence_step();
    fence_done <= 1'b0;
    if (!fence_req) begin
      fence_taken = 1'b0;
      fence_count = 0;
    end else if (!fence_taken) begin
      if (module_fence_delay != FenceNever && fence_count >= module_fence_delay && buffer_empty
          && link_state != LINK_ACTIVE) begin
        fence_taken = 1'b1;
        fence_done <= 1'b1;
        if (fence_cold) fences_cold++;
        else begin
          fences_warm++;
          check(last_clean_seq == model_last_clean, $sformatf(
                "fence sequence %0d, expected %0d", last_clean_seq, model_last_clean));
          fence_seqs.push_back(last_clean_seq);
        end
      end else begin
        fence_count++;
      end
    end
    if (!(link_state inside {LINK_SYNC, LINK_DRAIN})) resync_grant <= module_limits;
  endtask

  // main clocked process of the testbench
  bit lock_loss_after_reset;
  int relock_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      module_tx_seq   = '0;
      module_tx_timer = 0;
      tx_slot <= 1'b0;
      verdict_valid <= 1'b0;
      expected_seq <= '0;
      check_expected = '0;
      check_gap = 4;
      buffer_hold = 0;
      last_delivered_seq = -1;
      fence_done <= 1'b0;
      fence_taken = 1'b0;
      fence_count = 0;
      resync_grant <= '0;
      to_module.delete();
      if (host_state == LINK_ACTIVE && lock_loss_after_reset) host_trigger();
      host_step();
      to_module.delete();
    end else begin
      fence_step();
      model_step();
      if (tx_flit_sent) module_send();
      if (tx_slot && !tx_flit_sent) begin
        module_ack_stall--;
        tx_slot <= 1'b1;
      end else begin
        tx_slot <= module_tx_timer == 0;
        module_tx_timer = module_tx_timer == FlitGap - 1 ? 0 : module_tx_timer + 1;
      end
      check_step();
      host_step();
      if (relock_left > 0) begin
        relock_left--;
        rx_map_locked <= relock_left == 0;
      end
    end
  end

  // scenario helpers, all driving at the falling edge
  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_module(input int hold_cycles, input int relock_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    rx_map_locked = 1'b0;
    idle(hold_cycles);
    rst_n = 1'b1;
    relock_left = relock_cycles;
  endtask

  function automatic bit both_active();
    return link_state == LINK_ACTIVE && host_state == LINK_ACTIVE;
  endfunction

  task automatic wait_both_active(input string context_text);
    int waited = 0;
    while (!both_active() && waited < SettleBound) begin
      @(negedge clk);
      waited++;
    end
    check(both_active(), $sformatf(
          "%s: link not active on both sides after %0d cycles (module %s, host %s)",
          context_text,
          SettleBound,
          link_state.name(),
          host_state.name()
          ));
    // both sides hold, with flits flowing in both directions
    idle(20 * FlitGap);
    check(both_active(), $sformatf("%s: link left active again", context_text));
  endtask

  // waits for an episode to begin and then for both sides to return to active
  task automatic settle(input string context_text);
    int waited = 0;
    while (both_active() && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    check(!both_active(), $sformatf("%s: no episode began", context_text));
    wait_both_active(context_text);
  endtask

  task automatic pulse_sw_contain();
    sw_contain = 1'b1;
    @(negedge clk);
    sw_contain = 1'b0;
  endtask

  function automatic int cause_count(input cause_e kind);
    return cause_seen[int'(kind)];
  endfunction

  task automatic expect_cause(input cause_e kind, input int earlier, input string context_text);
    check(cause_count(kind) == earlier + 1, $sformatf(
          "%s: cause %s reported %0d times, expected once",
          context_text,
          kind.name(),
          cause_count(
              kind
          ) - earlier
          ));
  endtask

  // bring-up, held in locking until the link is enabled
  task automatic case_bringup();
    int waited = 0;
    link_enable = 1'b0;
    module_fence_delay = 12;
    host_fence_delay = 30;
    host_reset();
    reset_module(3, 60);
    while (link_state != LINK_LOCKING && waited < SettleBound) begin
      @(negedge clk);
      waited++;
    end
    check(fences_cold == 1 && fences_warm == 0, "bring-up: one cold fence expected");
    idle(300);
    check(link_state == LINK_LOCKING, "bring-up: link left locking while disabled");
    link_enable = 1'b1;
    wait_both_active("bring-up");
    check(module_leaves == 1 && host_leaves == 1, "bring-up: one resync on each side expected");
  endtask

  // every trigger from active
  task automatic case_triggers();
    credit_t [NumClasses-1:0] saved_limits;
    verdict_e kinds[5] = '{
        VERDICT_UNCORRECTABLE,
        VERDICT_CRC,
        VERDICT_SEQ,
        VERDICT_PROTOCOL,
        VERDICT_VIRAL
    };
    int earlier;
    module_fence_delay = 5;
    host_fence_delay   = 5;
    foreach (kinds[index]) begin
      earlier = cause_count(verdict_cause(kinds[index]));
      host_faults.push_back(kinds[index]);
      settle(kinds[index].name());
      expect_cause(verdict_cause(kinds[index]), earlier, kinds[index].name());
    end

    earlier = cause_count(CAUSE_LOCK_LOSS);
    rx_active_lost = 1'b1;
    idle(3);
    rx_active_lost = 1'b0;
    settle("lock loss");
    expect_cause(CAUSE_LOCK_LOSS, earlier, "lock loss");

    earlier = cause_count(CAUSE_SOFTWARE);
    pulse_sw_contain();
    settle("software request");
    expect_cause(CAUSE_SOFTWARE, earlier, "software request");

    // the host's fence is accepted at once, so its first flit after the
    // trigger is a control flit of the new episode
    earlier = cause_count(CAUSE_EPISODE);
    host_fence_delay = 0;
    host_trigger_request = 1'b1;
    settle("new episode");
    expect_cause(CAUSE_EPISODE, earlier, "new episode");
    host_fence_delay = 5;

    // the same from the module, triggered just after a flit left so that
    // the next one is already a control flit
    earlier = host_episode_entries;
    module_fence_delay = 0;
    @(negedge clk);
    while (!tx_flit_sent) @(negedge clk);
    @(negedge clk);
    pulse_sw_contain();
    settle("quick fence");
    check(host_episode_entries == earlier + 1, "quick fence: host did not follow the new episode");
    module_fence_delay = 5;

    // limits committed while the module is in sync keep the frozen grant
    saved_limits = module_limits;
    pulse_sw_contain();
    while (link_state != LINK_SYNC) @(negedge clk);
    module_limits = '{credit_t'(11), credit_t'(12), credit_t'(13)};
    settle("limits in sync");
    check(host_partner_grant == saved_limits, "limits in sync: the grant did not stay frozen");
    module_limits = saved_limits;
  endtask

  // A software request in each cycle around the verdict of a delivered flit.
  // The next flit counts when the request comes in or after the cycle of its
  // second check stage, one cycle before its verdict.
  task automatic case_last_clean();
    seq_t delivered_seq;
    host_payload = 1'b1;
    module_fence_delay = 0;
    host_fence_delay = 3;
    for (int offset = -3; offset <= 3; offset++) begin
      fence_seqs.delete();
      @(negedge clk);
      while (!(verdict_valid && verdict.deliver)) @(negedge clk);
      // flits arrive every FlitGap cycles, so the next verdict is predictable
      delivered_seq = verdict.hdr.seq;
      if (offset >= -1) delivered_seq++;
      idle(int'(FlitGap) + offset);
      pulse_sw_contain();
      settle($sformatf("last clean, offset %0d", offset));
      check(fence_seqs.size() == 1 && fence_seqs[0] == delivered_seq, $sformatf(
            "last clean, offset %0d: fence sequence %p, expected %0d",
            offset,
            fence_seqs,
            delivered_seq
            ));
    end
    host_payload = 1'b0;
  endtask

  // fences accepted after different delays
  task automatic case_fence_delays();
    int delays[6] = '{0, 1, 2, 7, 40, 150};
    foreach (delays[index]) begin
      module_fence_delay = delays[index];
      pulse_sw_contain();
      settle($sformatf("fence delay %0d", delays[index]));
    end
    module_fence_delay = 5;
  endtask

  // each side finishing first, with and without host traffic waiting
  task automatic case_resync_order();
    int by_ack;
    int by_flit;
    for (int traffic = 0; traffic < 2; traffic++) begin
      host_payload = traffic != 0;

      // the module enters sync long before the host
      module_fence_delay = 0;
      host_fence_delay = 200;
      pulse_sw_contain();
      settle("module in sync first");

      // the host enters sync long before the module
      module_fence_delay = 200;
      host_fence_delay   = 0;
      pulse_sw_contain();
      settle("host in sync first");

      // The module holds back its acknowledge and the host sends one control
      // flit with its own, then waits. The host leaves first and the module
      // leaves on the host's first flit after resync.
      module_fence_delay = 5;
      host_fence_delay = 5;
      by_flit = leaves_by_flit;
      module_ack_stall = 60;
      host_quiet_after_ack = 1'b1;
      pulse_sw_contain();
      settle("host leaves first");
      check(leaves_by_flit == by_flit + 1, "host leaves first: module did not leave on a flit");
      module_ack_stall = 0;
      host_quiet_after_ack = 1'b0;

      // the host holds back its acknowledge, so the module leaves first
      by_ack = leaves_by_ack;
      host_ack_stall = 40;
      pulse_sw_contain();
      settle("module leaves first");
      check(leaves_by_ack == by_ack + 1,
            "module leaves first: module did not leave on an acknowledge");
      host_ack_stall = 0;
    end
    host_payload = 1'b0;
  endtask

  // every acknowledge of one side lost, so the other side leaves alone
  task automatic case_lost_ack();
    int earlier;
    module_fence_delay = 5;
    host_fence_delay = 5;

    earlier = module_episodes;
    drop_module_acks = 1000;
    pulse_sw_contain();
    while (link_state != LINK_ACTIVE) @(negedge clk);
    drop_module_acks = 0;
    wait_both_active("module acknowledges lost");
    check(module_episodes == earlier + 2, $sformatf(
          "module acknowledges lost: %0d episodes, expected 2", module_episodes - earlier));

    earlier = module_episodes;
    drop_host_acks = 1000;
    pulse_sw_contain();
    while (host_state == LINK_ACTIVE) @(negedge clk);
    while (host_state != LINK_ACTIVE) @(negedge clk);
    drop_host_acks = 0;
    wait_both_active("host acknowledges lost");
    check(module_episodes == earlier + 2, $sformatf(
          "host acknowledges lost: %0d episodes, expected 2", module_episodes - earlier));
  endtask

  // The host goes one episode ahead while the module still waits for its
  // fence. The module takes the newer number from a control flit in contain,
  // holding no message there, and resyncs in that episode.
  task automatic case_newer_in_contain();
    module_fence_delay = 150;
    host_fence_delay   = 5;
    pulse_sw_contain();
    while (host_state != LINK_SYNC) @(negedge clk);
    check(link_state == LINK_CONTAIN, "newer episode in contain: module left contain early");
    host_episode = host_episode + 1'b1;
    while (link_state == LINK_CONTAIN && resync_msg.episode != host_episode) @(negedge clk);
    check(link_state == LINK_CONTAIN && resync_msg.episode == host_episode,
          "newer episode in contain: the module did not take the host's number in contain");
    module_fence_delay = 5;
    wait_both_active("newer episode in contain");
    check(resync_msg.episode == host_episode,
          "newer episode in contain: the sides resynced in different episodes");
  endtask

  // time-outs report once and leave the link where it is
  task automatic case_timeouts();
    int earlier;
    earlier = cause_count(CAUSE_FENCE_TIMEOUT);
    fence_timeout = 16'd50;
    module_fence_delay = FenceNever;
    pulse_sw_contain();
    idle(400);
    check(link_state == LINK_CONTAIN, "fence time-out: link left contain");
    expect_cause(CAUSE_FENCE_TIMEOUT, earlier, "fence time-out");
    module_fence_delay = 5;
    wait_both_active("fence time-out");

    earlier = cause_count(CAUSE_FENCE_TIMEOUT);
    fence_timeout = 16'd0;
    module_fence_delay = FenceNever;
    pulse_sw_contain();
    idle(600);
    check(cause_count(CAUSE_FENCE_TIMEOUT) == earlier, "fence time-out 0 reported");
    module_fence_delay = 5;
    wait_both_active("fence time-out 0");

    earlier = cause_count(CAUSE_RESYNC_TIMEOUT);
    resync_timeout = 16'd80;
    host_mute = 1'b1;
    pulse_sw_contain();
    idle(500);
    check(link_state == LINK_SYNC, "resync time-out: link left sync");
    expect_cause(CAUSE_RESYNC_TIMEOUT, earlier, "resync time-out");
    host_mute = 1'b0;
    wait_both_active("resync time-out");
    fence_timeout  = 16'hffff;
    resync_timeout = 16'hffff;
  endtask

  // module reset in each state of an episode
  task automatic case_reset();
    link_state_e states[3] = '{LINK_CONTAIN, LINK_SYNC, LINK_ACTIVE};
    int cold_before;
    module_fence_delay = 20;
    host_fence_delay = 5;
    lock_loss_after_reset = 1'b1;
    foreach (states[index]) begin
      cold_before = fences_cold;
      if (states[index] != LINK_ACTIVE) begin
        pulse_sw_contain();
        while (link_state != states[index]) @(negedge clk);
        if (states[index] == LINK_SYNC) idle(int'($urandom_range(30)));
      end
      reset_module(2, int'($urandom_range(100, 10)));
      wait_both_active($sformatf("reset in %s", states[index].name()));
      check(fences_cold == cold_before + 1, "reset: no cold fence");
    end

    // The host's episode after its trigger is 128 away from the module's zero,
    // neither newer nor older, so only the cold side's rule ends the episode.
    host_episode = 8'd127;
    reset_module(2, 20);
    wait_both_active("reset with the host 128 episodes away");
    check(host_episode == 8'd128 && resync_msg.episode == 8'd128,
          "reset with the host 128 episodes away: the module did not take the host's number");
  endtask

  // random episodes with faults in both directions
  task automatic case_random();
    int earlier;
    for (int episode = 0; episode < int'(RandomEpisodes); episode++) begin
      module_fence_delay = $urandom_range(40);
      host_fence_delay = $urandom_range(40);
      host_payload = $urandom_range(1);
      host_return_max = $urandom_range(3);
      foreach (module_limits[c]) module_limits[c] = credit_t'($urandom_range(42, 1));
      foreach (host_limits[c]) host_limits[c] = credit_t'($urandom_range(42, 1));
      earlier = module_episodes;
      case ($urandom_range(
          6
      ))
        0: host_faults.push_back(verdict_e'($urandom_range(5, 1)));
        1: module_faults.push_back($urandom_range(1) ? VERDICT_CRC : VERDICT_SEQ);
        2: pulse_sw_contain();
        3: host_trigger_request = 1'b1;
        4: begin
          rx_active_lost = 1'b1;
          idle(2);
          rx_active_lost = 1'b0;
        end
        5: begin
          pulse_sw_contain();
          idle(int'($urandom_range(80, 20)));
          sync_bad = $urandom_range(2, 1);
        end
        default: begin
          pulse_sw_contain();
          idle(int'($urandom_range(60)));
          foreach (module_limits[c]) module_limits[c] = credit_t'($urandom_range(42, 1));
        end
      endcase
      settle($sformatf("random episode %0d", episode));
      check(module_episodes - earlier <= 3, $sformatf(
            "random episode %0d: %0d episodes for one trigger", episode, module_episodes - earlier
            ));
    end
    host_payload = 1'b0;
  endtask

  initial begin
    cycle = 0;
    trace = $test$plusargs("trace");
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    link_enable = 1'b1;
    sw_contain = 1'b0;
    fence_timeout = 16'hffff;
    resync_timeout = 16'hffff;
    rx_map_locked = 1'b0;
    rx_active_lost = 1'b0;
    relock_left = 0;
    lock_loss_after_reset = 1'b0;
    drop_module_acks = 0;
    drop_host_acks = 0;
    module_ack_stall = 0;
    host_ack_stall = 0;
    host_mute = 1'b0;
    host_quiet_after_ack = 1'b0;
    sync_bad = 0;
    host_payload = 1'b0;
    host_return_max = 0;
    host_next_send = 0;
    host_fence_delay = 5;
    module_fence_delay = 5;
    fences_cold = 0;
    fences_warm = 0;
    module_episodes = 0;
    module_leaves = 0;
    host_episodes = 0;
    host_leaves = 0;
    host_episode_entries = 0;
    sync_bad_seen = 0;
    leaves_by_ack = 0;
    leaves_by_flit = 0;
    foreach (cause_seen[index]) cause_seen[index] = 0;
    module_limits = '{credit_t'(40), credit_t'(50), credit_t'(38)};
    host_limits   = '{credit_t'(30), credit_t'(60), credit_t'(20)};
    host_reset();

    case_bringup();
    case_triggers();
    case_last_clean();
    case_fence_delays();
    case_resync_order();
    case_lost_ack();
    case_newer_in_contain();
    case_timeouts();
    case_reset();
    case_random();

    check(leaves_by_ack != 0 && leaves_by_flit != 0, "both ways of leaving sync must occur");
    check(sync_bad_seen != 0, "no bad flit reached the module in sync");
    for (int kind = 1; kind <= 10; kind++) begin
      cause_e named;
      named = cause_e'(kind);
      check(cause_seen[kind] != 0, $sformatf("cause %s never reported", named.name()));
    end
    $display("%0d checks, %0d module episodes, %0d resyncs (%0d on an acknowledge, %0d on a flit)",
             checks, module_episodes, module_leaves, leaves_by_ack, leaves_by_flit);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
