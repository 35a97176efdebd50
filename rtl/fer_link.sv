`include "fer_assert.svh"

module fer_link
  import fer_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    parameter  int unsigned SLOT_DEPTH = 128,
    localparam int unsigned ApbAddrW   = 12,
    localparam int unsigned ApbDataW   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // phy receive
    input logic [NUM_LANES-1:0][LaneWordBits-1:0] phy_rx_data_i,
    input logic [NUM_LANES-1:0]                   phy_rx_valid_i,
    input logic [NUM_LANES-1:0]                   phy_rx_block_lock_i,
    input logic [NUM_LANES-1:0]                   phy_rx_elec_idle_i,

    // phy transmit
    output logic [NUM_LANES-1:0][LaneWordBits-1:0] phy_tx_data_o,
    output logic [NUM_LANES-1:0]                   phy_tx_elec_idle_o,
    input  logic                                   phy_tx_ready_i,

    // media request stream, received slots
    output logic                    media_req_valid_o,
    input  logic                    media_req_ready_i,
    output logic [      ClassW-1:0] media_req_class_o,
    output logic [SlotDataBits-1:0] media_req_data_o,
    output logic [SlotMetaBits-1:0] media_req_meta_o,
    output logic [        SeqW-1:0] media_req_seq_o,

    // media response stream, slots to send
    input  logic                    media_rsp_valid_i,
    output logic                    media_rsp_ready_o,
    input  logic [      ClassW-1:0] media_rsp_class_i,
    input  logic [SlotDataBits-1:0] media_rsp_data_i,
    input  logic [SlotMetaBits-1:0] media_rsp_meta_i,

    // commit port
    output logic            commit_valid_o,
    input  logic            commit_ready_i,
    output logic [SeqW-1:0] commit_seq_o,
    output logic            commit_fence_o,
    output logic            commit_cold_o,

    // containment
    output logic viral_o,

    // apb4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o
);

  // control and status
  logic                                            link_enable;
  logic                                            sw_contain;
  logic        [ NUM_LANES-1:0]                    lane_enable;
  logic        [  FlitPosW-1:0]                    switch_margin;
  logic        [          15:0]                    recovery_delay;
  logic        [          15:0]                    fence_timeout;
  logic        [          15:0]                    resync_timeout;
  logic                                            sw_rcfg_req;
  lane_map_t                                       sw_rcfg_map;
  logic        [           7:0]                    health_threshold;
  logic        [          15:0]                    bucket_flits;
  credit_t     [NumClasses-1:0]                    class_limit;
  logic                                            limit_apply;

  // transmit path
  logic                                            tx_flit_valid;
  logic                                            tx_flit_ready;
  logic        [  FlitBits-1:0]                    tx_flit_data;
  logic                                            tx_beat_valid;
  logic                                            tx_beat_ready;
  logic        [  BeatBits-1:0]                    tx_beat_data;
  logic        [  BeatIdxW-1:0]                    tx_beat_idx;
  logic        [      DueW-1:0]                    tx_flit_due;
  seq_t                                            tx_seq;
  logic                                            tx_flit_sent;
  flit_hdr_t                                       tx_flit_hdr;
  logic                                            tx_discard;
  logic                                            tx_discard_event;
  credit_t     [NumClasses-1:0]                    tx_credit;
  lane_map_t                                       tx_map;
  lane_map_t                                       tx_next_map;
  logic                                            tx_marker;
  logic        [  FlitPosW-1:0]                    tx_flit_pos;
  logic                                            tx_recovery_req;
  lane_map_t                                       tx_recovery_map;
  logic                                            tx_viral;

  // receive path
  logic                                            rx_beat_valid;
  logic        [  BeatBits-1:0]                    rx_beat_data;
  logic        [  BeatIdxW-1:0]                    rx_beat_idx;
  lane_map_t                                       rx_beat_map;
  lane_map_t                                       rx_map;
  logic        [ NUM_LANES-1:0]                    rx_lane_locked;
  logic                                            rx_map_locked;
  logic                                            rx_active_lost;
  logic        [ NUM_LANES-1:0]                    rx_missing;
  logic                                            rx_recovery_req;
  lane_map_t                                       rx_recovery_map;
  logic                                            rx_skew_error;
  logic                                            dec_flit_valid;
  logic        [  FlitBits-1:0]                    dec_flit_data;
  logic                                            dec_uncorrectable;
  dec_report_t                                     dec_report;
  logic                                            verdict_valid;
  rx_verdict_t                                     verdict;
  slot_t       [  NumSlots-1:0]                    verdict_slots;
  dec_report_t                                     verdict_report;
  seq_t                                            expected_seq;
  logic                                            credit_return_valid;
  logic        [NumClasses-1:0][CreditReturnW-1:0] credit_return;

  // credits
  credit_t     [NumClasses-1:0]                    class_room;
  credit_t     [NumClasses-1:0]                    return_pending;
  logic                                            return_take;
  logic        [NumClasses-1:0][CreditReturnW-1:0] return_count;
  credit_t     [NumClasses-1:0]                    resync_grant;
  logic                                            credit_resync;
  logic                                            repartition_busy;
  logic                                            buffer_empty;

  // containment
  link_state_e                                     link_state;
  seq_t                                            last_clean_seq;
  logic                                            fence_req;
  logic                                            fence_cold;
  logic                                            fence_done;
  logic                                            send_control;
  resync_msg_t                                     resync_msg;
  logic                                            tx_credit_load;
  credit_t     [NumClasses-1:0]                    tx_credit_grant;
  logic                                            seq_load;
  seq_t                                            seq_load_value;
  logic                                            cause_valid;
  cause_e                                          cause;
  logic                                            resync_held;
  seq_t                                            resync_next;

  // reconfiguration
  rcfg_op_e                                        rcfg_op;
  lane_map_t                                       rcfg_map;
  seq_t                                            rcfg_seq;
  logic                                            switch_busy;
  logic                                            switch_done;
  logic                                            recovery_remap;
  logic                                            degrade_request;
  logic        [ NUM_LANES-1:0]                    lane_lost;
  logic                                            lanes_short;
  logic                                            sw_rcfg_dropped;

  fer_tx_packer u_tx_packer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .media_rsp_valid_i    (media_rsp_valid_i),
      .media_rsp_ready_o    (media_rsp_ready_o),
      .media_rsp_class_i    (media_rsp_class_i),
      .media_rsp_data_i     (media_rsp_data_i),
      .media_rsp_meta_i     (media_rsp_meta_i),
      .flit_valid_o         (tx_flit_valid),
      .flit_ready_i         (tx_flit_ready),
      .flit_data_o          (tx_flit_data),
      .flit_due_i           (tx_flit_due),
      .link_state_i         (link_state),
      .send_control_i       (send_control),
      .resync_msg_i         (resync_msg),
      .discard_i            (tx_discard),
      .credit_load_i        (tx_credit_load),
      .credit_grant_i       (tx_credit_grant),
      .credit_return_valid_i(credit_return_valid),
      .credit_return_i      (credit_return),
      .return_pending_i     (return_pending),
      .return_take_o        (return_take),
      .return_count_o       (return_count),
      .rcfg_op_i            (rcfg_op),
      .rcfg_map_i           (rcfg_map),
      .rcfg_seq_i           (rcfg_seq),
      .tx_seq_o             (tx_seq),
      .flit_sent_o          (tx_flit_sent),
      .flit_sent_hdr_o      (tx_flit_hdr),
      .discarded_o          (tx_discard_event),
      .tx_credit_o          (tx_credit)
  );

  fer_fec_enc u_fec_enc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flit_valid_i(tx_flit_valid),
      .flit_ready_o(tx_flit_ready),
      .flit_data_i (tx_flit_data),
      .beat_valid_o(tx_beat_valid),
      .beat_ready_i(tx_beat_ready),
      .beat_data_o (tx_beat_data),
      .beat_idx_o  (tx_beat_idx)
  );

  fer_lane_tx #(
      .NUM_LANES(NUM_LANES)
  ) u_lane_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .beat_valid_i      (tx_beat_valid),
      .beat_ready_o      (tx_beat_ready),
      .beat_data_i       (tx_beat_data),
      .beat_idx_i        (tx_beat_idx),
      .flit_due_o        (tx_flit_due),
      .viral_i           (tx_viral),
      .next_map_i        (tx_next_map),
      .recovery_req_i    (tx_recovery_req),
      .recovery_map_i    (tx_recovery_map),
      .lane_enable_i     (lane_enable),
      .phy_tx_data_o     (phy_tx_data_o),
      .phy_tx_elec_idle_o(phy_tx_elec_idle_o),
      .phy_tx_ready_i    (phy_tx_ready_i),
      .map_o             (tx_map),
      .marker_o          (tx_marker),
      .flit_pos_o        (tx_flit_pos)
  );

  fer_lane_rx #(
      .NUM_LANES(NUM_LANES)
  ) u_lane_rx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phy_rx_data_i      (phy_rx_data_i),
      .phy_rx_valid_i     (phy_rx_valid_i),
      .phy_rx_block_lock_i(phy_rx_block_lock_i),
      .phy_rx_elec_idle_i (phy_rx_elec_idle_i),
      .lane_enable_i      (lane_enable),
      .beat_valid_o       (rx_beat_valid),
      .beat_data_o        (rx_beat_data),
      .beat_idx_o         (rx_beat_idx),
      .beat_map_o         (rx_beat_map),
      .map_o              (rx_map),
      .lane_locked_o      (rx_lane_locked),
      .map_locked_o       (rx_map_locked),
      .active_lost_o      (rx_active_lost),
      .missing_o          (rx_missing),
      .recovery_req_o     (rx_recovery_req),
      .recovery_map_o     (rx_recovery_map),
      .skew_error_o       (rx_skew_error)
  );

  fer_fec_dec u_fec_dec (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .beat_valid_i        (rx_beat_valid),
      .beat_data_i         (rx_beat_data),
      .beat_idx_i          (rx_beat_idx),
      .beat_map_i          (rx_beat_map),
      .flit_valid_o        (dec_flit_valid),
      .flit_data_o         (dec_flit_data),
      .flit_uncorrectable_o(dec_uncorrectable),
      .report_o            (dec_report)
  );

  fer_rx_check u_rx_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .flit_valid_i         (dec_flit_valid),
      .flit_data_i          (dec_flit_data),
      .flit_uncorrectable_i (dec_uncorrectable),
      .report_i             (dec_report),
      .link_state_i         (link_state),
      .seq_load_i           (seq_load),
      .seq_load_value_i     (seq_load_value),
      .resync_held_i        (resync_held),
      .resync_next_i        (resync_next),
      .class_room_i         (class_room),
      .verdict_valid_o      (verdict_valid),
      .verdict_o            (verdict),
      .slots_o              (verdict_slots),
      .report_o             (verdict_report),
      .expected_seq_o       (expected_seq),
      .credit_return_valid_o(credit_return_valid),
      .credit_return_o      (credit_return)
  );

  fer_rx_unpack #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_rx_unpack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .slots_i           (verdict_slots),
      .media_req_valid_o (media_req_valid_o),
      .media_req_ready_i (media_req_ready_i),
      .media_req_class_o (media_req_class_o),
      .media_req_data_o  (media_req_data_o),
      .media_req_meta_o  (media_req_meta_o),
      .media_req_seq_o   (media_req_seq_o),
      .commit_valid_o    (commit_valid_o),
      .commit_ready_i    (commit_ready_i),
      .commit_seq_o      (commit_seq_o),
      .commit_fence_o    (commit_fence_o),
      .commit_cold_o     (commit_cold_o),
      .fence_req_i       (fence_req),
      .fence_cold_i      (fence_cold),
      .fence_seq_i       (last_clean_seq),
      .fence_done_o      (fence_done),
      .buffer_empty_o    (buffer_empty),
      .class_limit_i     (class_limit),
      .limit_apply_i     (limit_apply),
      .class_room_o      (class_room),
      .return_pending_o  (return_pending),
      .return_take_i     (return_take),
      .return_count_i    (return_count),
      .credit_resync_i   (credit_resync),
      .resync_grant_o    (resync_grant),
      .repartition_busy_o(repartition_busy)
  );

  fer_contain u_contain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .viral_o         (viral_o),
      .tx_viral_o      (tx_viral),
      .last_clean_seq_o(last_clean_seq),
      .fence_req_o     (fence_req),
      .fence_cold_o    (fence_cold),
      .send_control_o  (send_control),
      .resync_msg_o    (resync_msg),
      .discard_o       (tx_discard),
      .credit_load_o   (tx_credit_load),
      .credit_grant_o  (tx_credit_grant),
      .seq_load_o      (seq_load),
      .seq_load_value_o(seq_load_value),
      .credit_resync_o (credit_resync),
      .cause_valid_o   (cause_valid),
      .cause_o         (cause),
      .resync_held_o   (resync_held),
      .resync_next_o   (resync_next)
  );

  fer_reconfig #(
      .NUM_LANES(NUM_LANES)
  ) u_reconfig (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .report_i          (verdict_report),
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

  fer_csr #(
      .NUM_LANES (NUM_LANES),
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .link_enable_o     (link_enable),
      .sw_contain_o      (sw_contain),
      .lane_enable_o     (lane_enable),
      .switch_margin_o   (switch_margin),
      .recovery_delay_o  (recovery_delay),
      .fence_timeout_o   (fence_timeout),
      .resync_timeout_o  (resync_timeout),
      .sw_rcfg_req_o     (sw_rcfg_req),
      .sw_rcfg_map_o     (sw_rcfg_map),
      .health_threshold_o(health_threshold),
      .bucket_flits_o    (bucket_flits),
      .class_limit_o     (class_limit),
      .limit_apply_o     (limit_apply),
      .link_state_i      (link_state),
      .viral_i           (viral_o),
      .last_clean_seq_i  (last_clean_seq),
      .tx_map_i          (tx_map),
      .rx_map_i          (rx_map),
      .rx_lane_locked_i  (rx_lane_locked),
      .rx_skew_error_i   (rx_skew_error),
      .tx_credit_i       (tx_credit),
      .repartition_busy_i(repartition_busy),
      .switch_busy_i     (switch_busy),
      .tx_flit_sent_i    (tx_flit_sent),
      .tx_flit_hdr_i     (tx_flit_hdr),
      .tx_discard_i      (tx_discard_event),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .report_i          (verdict_report),
      .cause_valid_i     (cause_valid),
      .cause_i           (cause),
      .switch_done_i     (switch_done),
      .recovery_remap_i  (recovery_remap),
      .degrade_request_i (degrade_request),
      .lane_lost_i       (lane_lost),
      .lanes_short_i     (lanes_short),
      .sw_rcfg_dropped_i (sw_rcfg_dropped)
  );

  // A control flit is asked for only while the packer discards, which empties
  // its staging, so an accepted slot never waits behind a control flit.
  `FER_ASSERT_IMPLY(control_flit_while_discarding_a, send_control, tx_discard)

endmodule
