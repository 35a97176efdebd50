`include "fer_assert.svh"

module fer_contain
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // registers
    input logic        link_enable_i,
    input logic        sw_contain_i,
    input logic [15:0] fence_timeout_i,
    input logic [15:0] resync_timeout_i,

    // receive side
    input logic        rx_map_locked_i,
    input logic        rx_active_lost_i,
    input logic        verdict_valid_i,
    input rx_verdict_t verdict_i,
    input seq_t        expected_seq_i,

    // unpacker
    input logic                     fence_done_i,
    input logic                     buffer_empty_i,
    input credit_t [NumClasses-1:0] resync_grant_i,

    // packer
    input logic      tx_flit_sent_i,
    input flit_hdr_t tx_flit_hdr_i,

    output link_state_e link_state_o,
    output logic        viral_o,
    output logic        tx_viral_o,
    output seq_t        last_clean_seq_o,

    output logic fence_req_o,
    output logic fence_cold_o,

    output logic        send_control_o,
    output resync_msg_t resync_msg_o,
    output logic        discard_o,

    // end of resync
    output logic                     credit_load_o,
    output credit_t [NumClasses-1:0] credit_grant_o,
    output logic                     seq_load_o,
    output seq_t                     seq_load_value_o,
    output logic                     credit_resync_o,

    output logic   cause_valid_o,
    output cause_e cause_o,

    // held message, for the first flit after resync
    output logic resync_held_o,
    output seq_t resync_next_o
);

  localparam int unsigned WaitW = 16;

  typedef logic [EpisodeW-1:0] episode_t;

  link_state_e                  state_q;
  link_state_e                  state_d;
  logic                         viral_q;
  episode_t                     episode_q;
  episode_t                     episode_d;
  logic                         cold_q;
  logic                         held_q;
  logic                         held_d;
  logic                         ack_sent_q;
  logic                         ack_sent_d;
  seq_t                         partner_next_q;
  credit_t     [NumClasses-1:0] partner_grant_q;
  seq_t                         last_clean_q;
  seq_t                         last_clean_d;
  logic                         settled_q;
  logic        [     WaitW-1:0] wait_q;
  logic                         cause_valid_q;
  cause_e                       cause_q;
  cause_e                       cause_d;

  // verdict decode
  logic                         clean;
  logic                         clean_control;
  logic                         clean_flit;
  logic                         delivered;
  episode_t                     their_episode;
  episode_t                     episode_ahead;
  logic                         newer;
  logic                         current;

  assign clean = verdict_valid_i && verdict_i.verdict == VERDICT_CLEAN;
  assign clean_control = clean && verdict_i.hdr.ftype == FLIT_CONTROL;
  assign clean_flit = clean && verdict_i.hdr.ftype != FLIT_CONTROL;
  assign delivered = verdict_valid_i && verdict_i.deliver;
  assign their_episode = verdict_i.resync.episode;
  assign episode_ahead = their_episode - episode_q;
  assign newer = episode_ahead != '0 && !episode_ahead[EpisodeW-1];
  assign current = their_episode == episode_q;

  // triggers in active, the flit first
  logic   trigger;
  cause_e trigger_cause;

  always_comb begin
    trigger = 1'b1;
    trigger_cause = CAUSE_NONE;
    if (verdict_valid_i && verdict_i.verdict != VERDICT_CLEAN) begin
      case (verdict_i.verdict)
        VERDICT_UNCORRECTABLE: trigger_cause = CAUSE_UNCORRECTABLE;
        VERDICT_CRC: trigger_cause = CAUSE_CRC;
        VERDICT_SEQ: trigger_cause = CAUSE_SEQ;
        VERDICT_VIRAL: trigger_cause = CAUSE_VIRAL;
        default: trigger_cause = CAUSE_PROTOCOL;
      endcase
    end else if (clean_control && newer) begin
      trigger_cause = CAUSE_EPISODE;
    end else if (rx_active_lost_i) begin
      trigger_cause = CAUSE_LOCK_LOSS;
    end else if (sw_contain_i) begin
      trigger_cause = CAUSE_SOFTWARE;
    end else begin
      trigger = 1'b0;
    end
    if (state_q != LINK_ACTIVE) begin
      trigger = 1'b0;
    end
  end

  // resync
  // A cold side holding no message takes the partner's number even when it
  // looks older, because its own zero says nothing about the partner.
  logic adopt;
  logic hold;
  logic leave_by_ack;
  logic leave_by_flit;
  logic leave;
  logic restart;

  assign adopt = clean_control && (newer || (cold_q && !held_q && !current))
      && (state_q == LINK_SYNC || (state_q == LINK_CONTAIN && newer));
  assign hold = clean_control && state_q == LINK_SYNC && (current || adopt);
  assign leave_by_ack = hold && !adopt && verdict_i.resync.ack && ack_sent_q;
  assign leave_by_flit = state_q == LINK_SYNC && delivered;
  assign leave = leave_by_ack || leave_by_flit;
  assign restart = state_q == LINK_SYNC && clean_flit && !delivered && held_q;

  // time-outs, counted from the first cycle of each wait
  logic fence_wait;
  logic fence_expired;
  logic resync_expired;

  assign fence_wait = state_q == LINK_DRAIN || state_q == LINK_CONTAIN;
  assign fence_expired = fence_wait && !fence_done_i && fence_timeout_i != '0
      && wait_q == fence_timeout_i - WaitW'(1);
  assign resync_expired = state_q == LINK_SYNC && !leave && !restart && resync_timeout_i != '0
      && wait_q == resync_timeout_i - WaitW'(1);

  // next state
  always_comb begin
    state_d = state_q;
    episode_d = episode_q;
    held_d = held_q;
    ack_sent_d = ack_sent_q;
    last_clean_d = last_clean_q;
    cause_d = CAUSE_NONE;

    // The last clean sequence follows every flit the link takes in, which
    // keeps it at the expected sequence minus one while active, but skips a
    // flit that the check counted and the link dropped.
    if (delivered) begin
      last_clean_d = verdict_i.hdr.seq;
    end else if (state_q == LINK_ACTIVE && clean_control && !newer) begin
      last_clean_d = verdict_i.hdr.seq;
    end

    if (state_q == LINK_SYNC && held_q && tx_flit_sent_i && tx_flit_hdr_i.ftype == FLIT_CONTROL) begin
      ack_sent_d = 1'b1;
    end
    if (adopt) begin
      episode_d  = their_episode;
      held_d     = 1'b0;
      ack_sent_d = 1'b0;
    end
    if (hold) begin
      held_d = 1'b1;
    end

    case (state_q)
      LINK_DRAIN: begin
        if (fence_done_i) begin
          state_d = LINK_LOCKING;
        end
      end
      LINK_LOCKING: begin
        // two cycles at least, so the unpacker has taken the limits into its grant
        if (link_enable_i && rx_map_locked_i && settled_q) begin
          state_d = LINK_SYNC;
        end
      end
      LINK_CONTAIN: begin
        if (fence_done_i) begin
          state_d = LINK_SYNC;
        end
      end
      LINK_SYNC: begin
        if (leave) begin
          state_d = LINK_ACTIVE;
          if (leave_by_ack) begin
            last_clean_d = verdict_i.resync.next_seq - seq_t'(1);
          end
        end else if (restart) begin
          state_d = LINK_CONTAIN;
          episode_d = episode_q + EpisodeW'(1);
          last_clean_d = partner_next_q - seq_t'(1);
          cause_d = CAUSE_SEQ;
        end
      end
      LINK_ACTIVE: begin
        if (trigger) begin
          state_d   = LINK_CONTAIN;
          episode_d = trigger_cause == CAUSE_EPISODE ? their_episode : episode_q + EpisodeW'(1);
          cause_d   = trigger_cause;
        end
      end
      default: begin
        state_d = LINK_DRAIN;
      end
    endcase

    if (state_d != state_q) begin
      held_d = 1'b0;
      ack_sent_d = 1'b0;
    end
    if (fence_expired) begin
      cause_d = CAUSE_FENCE_TIMEOUT;
    end
    if (resync_expired) begin
      cause_d = CAUSE_RESYNC_TIMEOUT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DRAIN;
      viral_q <= 1'b0;
      episode_q <= '0;
      cold_q <= 1'b1;
      held_q <= 1'b0;
      ack_sent_q <= 1'b0;
      partner_next_q <= '0;
      partner_grant_q <= '0;
      last_clean_q <= '0;
      settled_q <= 1'b0;
      wait_q <= '0;
      cause_valid_q <= 1'b0;
      cause_q <= CAUSE_NONE;
    end else begin
      state_q   <= state_d;
      viral_q   <= state_d != LINK_ACTIVE;
      episode_q <= episode_d;
      if (leave) begin
        cold_q <= 1'b0;
      end
      held_q <= held_d;
      ack_sent_q <= ack_sent_d;
      if (hold) begin
        partner_next_q  <= verdict_i.resync.next_seq;
        partner_grant_q <= verdict_i.resync.grant;
      end
      last_clean_q <= last_clean_d;
      settled_q <= state_q == LINK_LOCKING;
      if (state_d != state_q) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + WaitW'(1);
      end
      cause_valid_q <= cause_d != CAUSE_NONE;
      cause_q <= cause_d;
    end
  end

  // outputs
  assign link_state_o = state_q;
  assign viral_o = viral_q;
  assign discard_o = viral_q;
  assign last_clean_seq_o = last_clean_q;

  // a triggering verdict sets viral in the next header without waiting for the state
  assign tx_viral_o = viral_q || trigger;

  // The fence is held back for the first cycle after active, in which a flit
  // checked while active can still be delivered and move the last clean sequence.
  logic from_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_active_q <= 1'b0;
    end else begin
      from_active_q <= state_q == LINK_ACTIVE;
    end
  end

  assign fence_req_o = state_q == LINK_DRAIN || (state_q == LINK_CONTAIN && !from_active_q);
  assign fence_cold_o = state_q == LINK_DRAIN;
  assign send_control_o = state_q == LINK_SYNC;

  always_comb begin
    resync_msg_o = '0;
    resync_msg_o.grant = resync_grant_i;
    resync_msg_o.episode = episode_q;
    resync_msg_o.ack = held_q;
    resync_msg_o.cold_start = cold_q;
    resync_msg_o.last_clean_seq = cold_q ? '0 : last_clean_q;
  end

  // The first flit after resync is taken in, so its credit returns join the
  // grant, which the packer would otherwise load over them. Both values are
  // selected by the flit type alone to keep the episode compare off the path.
  logic leave_message;

  assign leave_message = verdict_i.hdr.ftype == FLIT_CONTROL;

  always_comb begin
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      if (leave_message) begin
        credit_grant_o[class_index] = verdict_i.resync.grant[class_index];
      end else begin
        credit_grant_o[class_index] = partner_grant_q[class_index]
            + credit_t'(verdict_i.link_ctl.credit_return[class_index]);
      end
    end
  end

  assign credit_load_o = leave;
  assign seq_load_o = leave;
  assign seq_load_value_o = leave_message ? verdict_i.resync.next_seq
      : verdict_i.hdr.seq + seq_t'(1);
  assign credit_resync_o = leave;

  assign cause_valid_o = cause_valid_q;
  assign cause_o = cause_q;

  assign resync_held_o = state_q == LINK_SYNC && held_q;
  assign resync_next_o = partner_next_q;

  // states and viral
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  `FER_ASSERT(state_legal_a,
              state_q inside {LINK_LOCKING, LINK_DRAIN, LINK_SYNC, LINK_ACTIVE, LINK_CONTAIN})
  `FER_ASSERT_IMPLY(viral_outside_active_a, started_q, viral_o == (state_q != LINK_ACTIVE))
  `FER_ASSERT_IMPLY(
      viral_with_trigger_a,
      state_q == LINK_ACTIVE && verdict_valid_i && verdict_i.verdict != VERDICT_CLEAN, tx_viral_o)
  `FER_ASSERT_IMPLY(active_from_sync_a, state_q == LINK_ACTIVE, $past(state_q)
                    inside {LINK_SYNC, LINK_ACTIVE})
  `FER_ASSERT_IMPLY(sync_from_fence_a, state_q == LINK_SYNC && $past(state_q) != LINK_SYNC, $past
                    (state_q) == LINK_LOCKING || $past(fence_done_i))

  // deliveries and the last clean sequence
  `FER_ASSERT_IMPLY(deliver_by_rules_a, delivered, $past(state_q) == LINK_ACTIVE || ($past(state_q)
                    == LINK_SYNC && $past(held_q) && verdict_i.hdr.seq == $past(partner_next_q)))
  `FER_ASSERT_IMPLY(last_clean_in_active_a, state_q == LINK_ACTIVE && !verdict_valid_i,
                    last_clean_q == expected_seq_i - seq_t'(1))

  // fence and resync
  `FER_ASSERT_IMPLY(fence_not_active_a, fence_req_o, state_q != LINK_ACTIVE)
  `FER_ASSERT_IMPLY(fence_done_requested_a, fence_done_i, $past(fence_req_o))
  `FER_ASSERT_IMPLY(
      leave_by_rules_a, state_q == LINK_SYNC && state_d == LINK_ACTIVE,
      verdict_valid_i && verdict_i.verdict == VERDICT_CLEAN && (verdict_i.deliver || (verdict_i.hdr.ftype == FLIT_CONTROL && verdict_i.resync.ack && ack_sent_q && verdict_i.resync.episode == episode_q)))
  `FER_ASSERT_IMPLY(resync_with_empty_buffer_a, credit_resync_o, buffer_empty_i || delivered)
  `FER_ASSERT_IMPLY(control_only_in_sync_a, send_control_o, state_q == LINK_SYNC)
  `FER_ASSERT_IMPLY(cause_known_a, cause_valid_o, cause_o != CAUSE_NONE)

  `FER_COVER(leave_by_ack_c, leave_by_ack)
  `FER_COVER(leave_by_flit_c, leave_by_flit)
  `FER_COVER(restart_c, restart)
  `FER_COVER(fence_expired_c, fence_expired)
  `FER_COVER(resync_expired_c, resync_expired)

endmodule
