`include "fer_assert.svh"

module fer_reconfig
  import fer_pkg::*;
  import fer_reconfig_pkg::*;
  import fer_lane_pkg::LockBound;
  import fer_lane_pkg::LockWaitW;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // received flits
    input logic        verdict_valid_i,
    input rx_verdict_t verdict_i,
    input dec_report_t report_i,

    // receive framer
    input lane_map_t                 rx_map_i,
    input logic      [NUM_LANES-1:0] rx_lane_locked_i,
    input logic                      rx_active_lost_i,
    input logic      [NUM_LANES-1:0] rx_missing_i,
    input logic                      rx_recovery_req_i,
    input lane_map_t                 rx_recovery_map_i,

    // transmit framer and packer
    input lane_map_t                tx_map_i,
    input logic                     tx_marker_i,
    input logic      [FlitPosW-1:0] tx_flit_pos_i,
    input logic                     tx_flit_sent_i,
    input seq_t                     tx_seq_i,

    input link_state_e link_state_i,

    // control
    input logic      [NUM_LANES-1:0] lane_enable_i,
    input logic      [          7:0] health_threshold_i,
    input logic      [         15:0] bucket_flits_i,
    input logic      [ FlitPosW-1:0] switch_margin_i,
    input logic      [         15:0] recovery_delay_i,
    input logic                      sw_rcfg_req_i,
    input lane_map_t                 sw_rcfg_map_i,

    // link-control field of every flit sent
    output rcfg_op_e  rcfg_op_o,
    output lane_map_t rcfg_map_o,
    output seq_t      rcfg_seq_o,

    // marker content
    output lane_map_t tx_next_map_o,
    output logic      tx_recovery_req_o,
    output lane_map_t tx_recovery_map_o,

    // status
    output logic switch_busy_o,
    output logic switch_done_o,
    output logic recovery_remap_o,
    output logic degrade_request_o,

    // lane faults and dropped requests
    output logic [NUM_LANES-1:0] lane_lost_o,
    output logic                 lanes_short_o,
    output logic                 sw_rcfg_dropped_o
);

  localparam int unsigned DelayW = 16;

  // unused verdict fields
  logic unused_verdict;
  assign unused_verdict = ^{verdict_i.deliver, verdict_i.hdr.seq, verdict_i.hdr.viral,
                            verdict_i.hdr.slot_valid, verdict_i.hdr.slot_class,
                            verdict_i.hdr.reserved, verdict_i.resync.reserved,
                            verdict_i.resync.grant, verdict_i.resync.episode, verdict_i.resync.ack,
                            verdict_i.resync.last_clean_seq, verdict_i.resync.next_seq,
                            verdict_i.link_ctl.credit_return, verdict_i.link_ctl.reserved};

  // lanes this side can use
  lane_map_t enabled_lanes;
  lane_map_t usable_lanes;

  always_comb begin
    enabled_lanes = '0;
    usable_lanes = '0;
    enabled_lanes[NUM_LANES-1:0] = lane_enable_i;
    usable_lanes[NUM_LANES-1:0] = rx_lane_locked_i & lane_enable_i;
  end

  // lane health
  logic      health_degrade;
  lane_map_t health_map;

  fer_reconfig_health #(
      .NUM_LANES(NUM_LANES)
  ) u_health (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .verdict_valid_i   (verdict_valid_i),
      .report_i          (report_i),
      .rx_map_i          (rx_map_i),
      .rx_lane_locked_i  (rx_lane_locked_i),
      .lane_enable_i     (lane_enable_i),
      .health_threshold_i(health_threshold_i),
      .bucket_flits_i    (bucket_flits_i),
      .degrade_o         (health_degrade),
      .degrade_map_o     (health_map)
  );

  // partner message, read from every flit that passed the crc
  logic      partner_valid;
  rcfg_op_e  partner_op;
  lane_map_t partner_map;
  seq_t      partner_seq;

  assign partner_valid = verdict_valid_i && (verdict_i.verdict != VERDICT_UNCORRECTABLE)
      && (verdict_i.verdict != VERDICT_CRC);
  assign partner_op = verdict_i.link_ctl.opcode;
  assign partner_map = verdict_i.link_ctl.lane_map;
  assign partner_seq = verdict_i.link_ctl.switch_seq;

  logic partner_request;
  logic partner_grant;
  logic partner_reject;
  logic partner_announce;

  assign partner_request  = partner_valid && (partner_op == RCFG_REQUEST);
  assign partner_grant    = partner_valid && (partner_op == RCFG_GRANT);
  assign partner_reject   = partner_valid && (partner_op == RCFG_REJECT);
  assign partner_announce = partner_valid && (partner_op == RCFG_SWITCH);

  // A partner that was reset sends the cold-start flag and has dropped any
  // switch, so the receive map would never follow a switch in progress.
  logic partner_cold;

  assign partner_cold = partner_valid && (verdict_i.hdr.ftype == FLIT_CONTROL)
      && verdict_i.resync.cold_start;

  // switch state
  switch_state_e state_q;
  switch_state_e state_d;
  lane_map_t     target_q;
  lane_map_t     target_d;
  logic          number_valid_q;
  seq_t          number_q;
  logic          rejected_valid_q;
  seq_t          rejected_q;
  logic          reply_q;
  lane_map_t     reply_map_q;
  seq_t          reply_seq_q;
  logic          holdoff_q;
  lane_map_t     grant_rx_map_q;
  logic          heard;
  logic          plan;
  logic          reject_now;
  logic          done;
  logic          abandon;
  logic          active;
  logic          sched_switched;
  seq_t          plan_seq;
  logic          sched_armed;
  logic          recovery_switch;
  logic          answer_q;
  lane_map_t     answer_map_q;
  logic          answer_start;
  logic          answer_done;
  logic          recovery_req_q;

  assign active = link_state_i == LINK_ACTIVE;

  // A receive map that already was the granted one says nothing, so only a
  // change to it counts as the requester's marker.
  assign heard = (partner_announce && (partner_map == target_q))
      || ((rx_map_i == target_q) && (rx_map_i != grant_rx_map_q));

  // local requests
  // After a reject, lane health waits for the next marker before it asks
  // again, so that a refusing partner is not asked in every flit.
  logic      sw_start;
  logic      health_start;
  lane_map_t local_map;

  assign sw_start = sw_rcfg_req_i && map_usable(
      sw_rcfg_map_i, usable_lanes, NUM_LANES
  ) && ((sw_rcfg_map_i != tx_map_i) || (sw_rcfg_map_i != rx_map_i));
  assign health_start = health_degrade && !holdoff_q && (health_map != '0) && map_usable(
      health_map, usable_lanes, NUM_LANES
  );
  assign local_map = sw_start ? sw_rcfg_map_i : health_map;

  // partner requests
  // A number rejected once is rejected for good, so that a late copy of a
  // refused request can never be granted.
  logic rejected_before;
  logic partner_ok;
  logic can_grant;

  assign rejected_before = rejected_valid_q && (partner_seq == rejected_q);
  assign partner_ok = active && !rejected_before && map_usable(
      partner_map, usable_lanes, NUM_LANES
  ) && !((partner_map == tx_map_i) && (partner_map == rx_map_i));
  assign can_grant = !sched_armed && !answer_start && !recovery_req_q;

  always_comb begin
    state_d = state_q;
    target_d = target_q;
    plan = 1'b0;
    reject_now = 1'b0;
    done = 1'b0;
    case (state_q)
      // a partner request meeting this side's own request wins
      SWITCH_IDLE, SWITCH_REQUEST: begin
        if (partner_request) begin
          if (partner_ok && can_grant) begin
            state_d  = SWITCH_GRANT;
            target_d = partner_map;
            plan     = 1'b1;
          end else begin
            reject_now = 1'b1;
          end
        end else if (state_q == SWITCH_IDLE) begin
          if ((sw_start || health_start) && active && !recovery_switch && !recovery_req_q
              && !sched_armed) begin
            state_d  = SWITCH_REQUEST;
            target_d = local_map;
          end
        end else if (partner_grant && (partner_map == target_q)) begin
          state_d = SWITCH_ANNOUNCE;
          plan    = 1'b1;
        end else if (partner_reject && number_valid_q && (partner_seq == number_q)) begin
          state_d = SWITCH_IDLE;
        end
      end

      // The grant repeats until the requester's announcement, or the map in
      // its markers, shows that it was heard, even past this side's switch,
      // because every flit that carried it may have been lost.
      SWITCH_GRANT: begin
        if (partner_request && (rejected_before || (partner_map != target_q))) reject_now = 1'b1;
        if (heard) state_d = SWITCH_SETTLE;
      end
      SWITCH_ANNOUNCE: begin
        if (partner_request && (rejected_before || (partner_map != target_q))) reject_now = 1'b1;
        if (sched_switched) state_d = SWITCH_SETTLE;
      end
      SWITCH_SETTLE: begin
        if (partner_request && (rejected_before || (partner_map != target_q))) reject_now = 1'b1;
        if ((tx_map_i == target_q) && (rx_map_i == target_q) && !sched_armed) begin
          state_d = SWITCH_IDLE;
          done = 1'b1;
        end
      end
      default: state_d = SWITCH_IDLE;
    endcase
    if (abandon) state_d = SWITCH_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SWITCH_IDLE;
      target_q <= '0;
      number_valid_q <= 1'b0;
      number_q <= '0;
      rejected_valid_q <= 1'b0;
      rejected_q <= '0;
      reply_q <= 1'b0;
      reply_map_q <= '0;
      reply_seq_q <= '0;
      holdoff_q <= 1'b0;
      grant_rx_map_q <= '0;
    end else begin
      state_q  <= state_d;
      target_q <= target_d;
      if (state_d == SWITCH_GRANT && state_q != SWITCH_GRANT) grant_rx_map_q <= rx_map_i;

      // request number, the sequence of the first flit that carries it
      if (state_q != SWITCH_REQUEST) begin
        number_valid_q <= 1'b0;
      end else if (tx_flit_sent_i && (rcfg_op_o == RCFG_REQUEST)) begin
        number_valid_q <= 1'b1;
        if (!number_valid_q) number_q <= tx_seq_i;
      end

      // a reject goes out in the next flit, ahead of any other message
      if (reject_now) begin
        reply_q <= 1'b1;
        reply_map_q <= partner_map;
        reply_seq_q <= partner_seq;
        rejected_valid_q <= 1'b1;
        rejected_q <= partner_seq;
      end else if (tx_flit_sent_i) begin
        reply_q <= 1'b0;
      end

      if (state_q == SWITCH_REQUEST && state_d == SWITCH_IDLE && !abandon) begin
        holdoff_q <= 1'b1;
      end else if (tx_marker_i) begin
        holdoff_q <= 1'b0;
      end
    end
  end

  // link-control field
  always_comb begin
    rcfg_op_o  = RCFG_NONE;
    rcfg_map_o = '0;
    rcfg_seq_o = '0;
    if (reply_q) begin
      rcfg_op_o  = RCFG_REJECT;
      rcfg_map_o = reply_map_q;
      rcfg_seq_o = reply_seq_q;
    end else begin
      case (state_q)
        SWITCH_REQUEST: begin
          rcfg_op_o  = RCFG_REQUEST;
          rcfg_map_o = target_q;
          rcfg_seq_o = number_valid_q ? number_q : tx_seq_i;
        end
        SWITCH_GRANT: begin
          rcfg_op_o  = RCFG_GRANT;
          rcfg_map_o = target_q;
          rcfg_seq_o = plan_seq;
        end
        SWITCH_ANNOUNCE: begin
          rcfg_op_o  = RCFG_SWITCH;
          rcfg_map_o = target_q;
          rcfg_seq_o = plan_seq;
        end
        default: ;
      endcase
    end
  end

  // recovery, this side's receive direction
  // A lane of the receive map lost past the delay leaves nothing to decode,
  // so the request goes out in the markers, which the partner reads lane by
  // lane. A delay of zero turns recovery off.
  // The delay is counted from the first loss and runs on while the lane
  // relocks, because a lane that drops its lock again before every boundary
  // would restart it for good. Only a flit received with no lane lost, which
  // shows that the map is read again, clears it.
  logic      [DelayW-1:0] lost_cycles_q;
  logic                   past_delay;
  logic                   overdue;
  lane_map_t              recovery_map_q;
  logic                   own_recovered;

  assign past_delay = rx_active_lost_i && (lost_cycles_q >= recovery_delay_i);
  assign overdue = past_delay && (recovery_delay_i != '0);

  // Before the first adoption no lane is active, so a lane that the locked
  // lanes name and that never locks is counted against the lock bound instead.
  // The count runs on when the missing lanes lock, because a lane that locks
  // and drops again before every boundary would restart it for good. Only the
  // adoption and a cycle with no lane locked, as at a partner reset, clear it.
  logic [LockWaitW-1:0] lock_wait_q;
  logic                 unadopted;
  logic                 lock_late;

  assign unadopted = rx_map_i == '0;
  assign lock_late = unadopted && (rx_missing_i != '0) && (lock_wait_q == LockWaitW'(LockBound));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_wait_q <= '0;
    end else if (!unadopted || (rx_lane_locked_i == '0)) begin
      lock_wait_q <= '0;
    end else if (((rx_missing_i != '0) || (lock_wait_q != '0))
                 && (lock_wait_q != LockWaitW'(LockBound))) begin
      lock_wait_q <= lock_wait_q + LockWaitW'(1);
    end
  end
  assign own_recovered = recovery_req_q && (rx_map_i == recovery_map_q) && !rx_active_lost_i;

  // A lane of the requested map that loses lock before the partner has taken
  // the map would keep the link down, so the map is chosen again.
  logic recovery_lane_lost;

  assign recovery_lane_lost = (recovery_map_q & ~usable_lanes) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_cycles_q  <= '0;
      recovery_req_q <= 1'b0;
      recovery_map_q <= '0;
    end else begin
      if (verdict_valid_i && !rx_active_lost_i) begin
        lost_cycles_q <= '0;
      end else if ((rx_active_lost_i || (lost_cycles_q != '0)) && (lost_cycles_q != '1)) begin
        lost_cycles_q <= lost_cycles_q + DelayW'(1);
      end
      if (own_recovered) begin
        recovery_req_q <= 1'b0;
      end else if (!recovery_req_q && (overdue || (lock_late && (recovery_delay_i != '0)))
                   && (health_map != '0) && (NUM_LANES == 8)) begin
        recovery_req_q <= 1'b1;
        recovery_map_q <= health_map;
      end else if (recovery_req_q && recovery_lane_lost && (health_map != '0)) begin
        recovery_map_q <= health_map;
      end
    end
  end

  assign tx_recovery_req_o = recovery_req_q;
  assign tx_recovery_map_o = recovery_map_q;

  // recovery, the partner's receive direction
  // A request is answered once. The partner's markers show it until the
  // first marker after it was met, and a switch granted in between must not
  // be undone by answering it again.
  logic answered_q;

  assign answer_start = rx_recovery_req_i && map_usable(
      rx_recovery_map_i, enabled_lanes, NUM_LANES
  ) && (rx_recovery_map_i != tx_map_i) &&
      !((answer_q || answered_q) && (answer_map_q == rx_recovery_map_i));
  assign answer_done = answer_q && sched_switched;
  assign recovery_switch = answer_start || answer_q;

  // A met recovery request also ends a granted switch, because the partner
  // gave it up when it took the recovery map and rx_map_i would never reach
  // the target. A request still waiting for its answer goes on.
  assign abandon = ((answer_start || partner_cold) && (state_q != SWITCH_IDLE))
      || (own_recovered && (state_q inside {SWITCH_GRANT, SWITCH_ANNOUNCE, SWITCH_SETTLE}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= 1'b0;
      answer_map_q <= '0;
      answered_q <= 1'b0;
    end else begin
      if (answer_start) begin
        answer_q <= 1'b1;
        answer_map_q <= rx_recovery_map_i;
      end else if (answer_done) begin
        answer_q <= 1'b0;
      end
      if (answer_start) begin
        answered_q <= 1'b1;
      end else if (!rx_recovery_req_i) begin
        answered_q <= 1'b0;
      end
    end
  end

  // transmit map schedule
  fer_reconfig_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tx_map_i       (tx_map_i),
      .tx_marker_i    (tx_marker_i),
      .tx_flit_pos_i  (tx_flit_pos_i),
      .tx_flit_sent_i (tx_flit_sent_i),
      .tx_seq_i       (tx_seq_i),
      .switch_margin_i(switch_margin_i),
      .plan_i         (plan && !answer_start),
      .now_i          (answer_start),
      .map_i          (answer_start ? rx_recovery_map_i : target_d),
      .plan_seq_o     (plan_seq),
      .armed_o        (sched_armed),
      .switched_o     (sched_switched),
      .tx_next_map_o  (tx_next_map_o)
  );

  // status
  logic done_q;
  logic remap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      remap_q <= 1'b0;
    end else begin
      done_q  <= done;
      remap_q <= own_recovered || answer_done;
    end
  end

  assign switch_busy_o = state_q != SWITCH_IDLE;
  assign switch_done_o = done_q;
  assign recovery_remap_o = remap_q;

  // lane status
  logic [NUM_LANES-1:0] lane_lost_q;
  logic                 few_q;
  logic [LockWaitW-1:0] short_wait_q;
  logic                 lanes_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_lost_q <= '0;
      few_q <= 1'b0;
      short_wait_q <= '0;
      lanes_short_q <= 1'b0;
    end else begin
      lane_lost_q <= (lock_late || (!unadopted && past_delay)) ? rx_missing_i : '0;
      few_q <= map_width(usable_lanes) < 4'd4;
      if (!few_q) begin
        short_wait_q <= '0;
      end else if (short_wait_q != LockWaitW'(LockBound)) begin
        short_wait_q <= short_wait_q + LockWaitW'(1);
      end
      lanes_short_q <= few_q && (short_wait_q == LockWaitW'(LockBound));
    end
  end

  assign lane_lost_o   = lane_lost_q;
  assign lanes_short_o = lanes_short_q;

  // software request dropped by a switch in progress
  // Only a request that would have started on an idle link counts, so a map
  // that is not usable or a link that is not active gives no pulse.
  logic sw_taken;
  logic sw_dropped_q;

  assign sw_taken = (state_q == SWITCH_IDLE) && !partner_request && !recovery_switch
      && !recovery_req_q && !sched_armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_dropped_q <= 1'b0;
    end else begin
      sw_dropped_q <= sw_start && active && !sw_taken;
    end
  end

  assign sw_rcfg_dropped_o = sw_dropped_q;
  assign degrade_request_o = health_degrade;

  // assertions
  `FER_ASSERT_IMPLY(switch_planned_a, state_q inside {SWITCH_GRANT, SWITCH_ANNOUNCE, SWITCH_SETTLE},
                    sched_armed || (tx_map_i == target_q))
  `FER_ASSERT_IMPLY(switch_target_usable_a, switch_busy_o, map_width(target_q) inside {4'd4, 4'd8})
  if (NUM_LANES == 4) begin : g_narrow_assert
    `FER_ASSERT(no_switch_in_narrow_build_a, !switch_busy_o && !tx_recovery_req_o)
  end
  `FER_ASSERT_IMPLY(recovery_map_four_a, tx_recovery_req_o, map_width(tx_recovery_map_o) == 4'd4)
  `FER_ASSERT(done_pulse_a, switch_done_o |=> !switch_done_o)
  `FER_ASSERT_KNOWN(control_known_a, {rcfg_op_o, switch_busy_o, tx_next_map_o, tx_recovery_req_o})
  `FER_COVER(both_request_c, state_q == SWITCH_REQUEST && partner_request)
  `FER_COVER(grant_in_containment_c, state_q == SWITCH_GRANT && link_state_i == LINK_CONTAIN)
  `FER_COVER(grant_past_switch_c, state_q == SWITCH_GRANT && !sched_armed)
  `FER_COVER(reject_again_c, partner_request && rejected_before)
  `FER_COVER(recovery_answered_c, answer_done)
  `FER_ASSERT(lost_was_missing_a, (lane_lost_o & ~$past(rx_missing_i)) == '0)
  `FER_COVER(lock_late_c, lock_late)
  `FER_COVER(lanes_short_c, lanes_short_o)
  `FER_COVER(sw_request_dropped_c, sw_rcfg_dropped_o)
  `FER_ASSERT_IMPLY(
      sw_dropped_not_started_a, sw_rcfg_dropped_o,
      $past(sw_rcfg_req_i && !((state_q == SWITCH_IDLE) && (state_d == SWITCH_REQUEST))))

  // lock bound and short lanes, counted apart from the design
`ifndef FER_NO_ASSERT
  logic                      bound_open_q;
  logic                      relocked_q;
  logic      [LockWaitW-1:0] missing_run_q;
  logic      [LockWaitW-1:0] short_run_q;
  logic                      lost_checked_q;
  logic      [NUM_LANES-1:0] lost_expected_q;
  logic                      bound_restart;
  logic                      bound_open;
  logic                      bound_reached;
  logic                      request_due;
  logic                      few_lanes;
  logic                      short_due;
  lane_map_t                 locked_lanes;
  logic                      locking_few;
  logic                      answer_due;
  logic                      loss_open_q;
  logic                      loss_relocked_q;
  logic      [     DelayW:0] loss_run_q;
  logic      [NUM_LANES-1:0] delay_expected_q;
  logic                      loss_open;
  logic                      delay_reached;
  logic                      delay_due;

  assign bound_restart = (rx_map_i != '0) || (rx_lane_locked_i == '0);
  assign bound_open = bound_open_q || (rx_missing_i != '0);
  assign bound_reached = (rx_map_i == '0) && (rx_missing_i != '0)
      && (missing_run_q == LockWaitW'(LockBound));
  assign request_due = bound_reached && (recovery_delay_i != '0) && (health_map != '0)
      && (NUM_LANES == 8);
  assign few_lanes = map_width(usable_lanes) < 4'd4;
  assign short_due = few_lanes && (short_run_q == LockWaitW'(LockBound));

  always_comb begin
    locked_lanes = '0;
    locked_lanes[NUM_LANES-1:0] = rx_lane_locked_i;
  end

  assign locking_few = (link_state_i == LINK_LOCKING) && (map_width(locked_lanes) < 4'd4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_open_q <= 1'b0;
      relocked_q <= 1'b0;
      missing_run_q <= '0;
      short_run_q <= '0;
      lost_checked_q <= 1'b0;
      lost_expected_q <= '0;
    end else begin
      if (bound_restart) begin
        bound_open_q  <= 1'b0;
        relocked_q    <= 1'b0;
        missing_run_q <= '0;
      end else if (bound_open) begin
        bound_open_q <= 1'b1;
        if (rx_missing_i == '0) relocked_q <= 1'b1;
        if (missing_run_q != LockWaitW'(LockBound)) missing_run_q <= missing_run_q + LockWaitW'(1);
      end
      if (!few_lanes) begin
        short_run_q <= '0;
      end else if (short_run_q != LockWaitW'(LockBound)) begin
        short_run_q <= short_run_q + LockWaitW'(1);
      end
      lost_checked_q  <= rx_map_i == '0;
      lost_expected_q <= bound_reached ? rx_missing_i : '0;
    end
  end

  // recovery delay, from the first loss to a flit received with no lane lost
  assign loss_open = loss_open_q || rx_active_lost_i;
  assign delay_reached = rx_active_lost_i && (rx_map_i != '0)
      && (loss_run_q >= {1'b0, recovery_delay_i});
  assign delay_due = delay_reached && (recovery_delay_i != '0) && (health_map != '0)
      && (NUM_LANES == 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_open_q <= 1'b0;
      loss_relocked_q <= 1'b0;
      loss_run_q <= '0;
      delay_expected_q <= '0;
    end else begin
      if (verdict_valid_i && !rx_active_lost_i) begin
        loss_open_q <= 1'b0;
        loss_relocked_q <= 1'b0;
        loss_run_q <= '0;
      end else if (loss_open) begin
        loss_open_q <= 1'b1;
        if (!rx_active_lost_i) loss_relocked_q <= 1'b1;
        if (!loss_run_q[DelayW]) loss_run_q <= loss_run_q + (DelayW + 1)'(1);
      end
      delay_expected_q <= delay_reached ? rx_missing_i : '0;
    end
  end

  // the partner's recovery request, in any link state
  assign answer_due = rx_recovery_req_i && map_usable(
      rx_recovery_map_i, enabled_lanes, NUM_LANES
  ) && (rx_recovery_map_i != tx_map_i) &&
      (!(answer_q || answered_q) || (answer_map_q != rx_recovery_map_i));
`endif

  `FER_ASSERT_IMPLY(lock_bound_lost_a, lost_checked_q, lane_lost_o == lost_expected_q)
  `FER_ASSERT_IMPLY(lock_bound_requests_a, request_due, ##1 tx_recovery_req_o)
  `FER_ASSERT_IMPLY(lock_bound_not_early_a, !tx_recovery_req_o && (rx_map_i == '0),
                    ##1 (!tx_recovery_req_o || $past(bound_reached)))
  `FER_ASSERT(lanes_short_bound_a, lanes_short_o == $past(short_due, 2))
  `FER_ASSERT_IMPLY(short_stays_locking_a, locking_few, ##1 (link_state_i == LINK_LOCKING))
  `FER_ASSERT_IMPLY(recovery_answer_any_state_a, answer_due,
                    ##1 (answer_q && (answer_map_q == $past(rx_recovery_map_i))))
  `FER_ASSERT_IMPLY(recovery_answer_marker_a, answer_q, tx_next_map_o == answer_map_q)
  `FER_ASSERT_IMPLY(recovery_answer_lands_a, answer_q && tx_marker_i && !answer_start,
                    ##1 !answer_q)
  `FER_COVER(lock_bound_after_relock_c, bound_reached && relocked_q)
  `FER_ASSERT_IMPLY(recovery_delay_lost_a, $past(rx_map_i) != '0, lane_lost_o == delay_expected_q)
  `FER_ASSERT_IMPLY(recovery_delay_requests_a, delay_due, ##1 tx_recovery_req_o)
  `FER_ASSERT_IMPLY(recovery_delay_not_early_a, !tx_recovery_req_o && (rx_map_i != '0),
                    ##1 (!tx_recovery_req_o || $past(delay_reached)))
  `FER_COVER(recovery_delay_after_relock_c, delay_due && loss_relocked_q)
  `FER_COVER(answer_unadopted_c, answer_start && (rx_map_i == '0))
  `FER_COVER(answer_in_sync_c, answer_start && (link_state_i == LINK_SYNC))
  `FER_COVER(answer_in_contain_c, answer_start && (link_state_i == LINK_CONTAIN))

endmodule
