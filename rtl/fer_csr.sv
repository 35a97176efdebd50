`include "fer_assert.svh"

module fer_csr
  import fer_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    parameter  int unsigned SLOT_DEPTH = 128,
    localparam int unsigned ApbAddrW   = 12,
    localparam int unsigned ApbDataW   = 32
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic                  irq_o,

    // control
    output logic                       link_enable_o,
    output logic                       sw_contain_o,
    output logic      [ NUM_LANES-1:0] lane_enable_o,
    output logic      [  FlitPosW-1:0] switch_margin_o,
    output logic      [          15:0] recovery_delay_o,
    output logic      [          15:0] fence_timeout_o,
    output logic      [          15:0] resync_timeout_o,
    output logic                       sw_rcfg_req_o,
    output lane_map_t                  sw_rcfg_map_o,
    output logic      [           7:0] health_threshold_o,
    output logic      [          15:0] bucket_flits_o,
    output credit_t   [NumClasses-1:0] class_limit_o,
    output logic                       limit_apply_o,

    // status
    input link_state_e                  link_state_i,
    input logic                         viral_i,
    input seq_t                         last_clean_seq_i,
    input lane_map_t                    tx_map_i,
    input lane_map_t                    rx_map_i,
    input logic        [ NUM_LANES-1:0] rx_lane_locked_i,
    input logic                         rx_skew_error_i,
    input credit_t     [NumClasses-1:0] tx_credit_i,
    input logic                         repartition_busy_i,
    input logic                         switch_busy_i,

    // events
    input logic        tx_flit_sent_i,
    input flit_hdr_t   tx_flit_hdr_i,
    input logic        tx_discard_i,
    input logic        verdict_valid_i,
    input rx_verdict_t verdict_i,
    input dec_report_t report_i,
    input logic        cause_valid_i,
    input cause_e      cause_i,
    input logic        switch_done_i,
    input logic        recovery_remap_i,
    input logic        degrade_request_i,

    // lane faults and dropped requests
    input logic [NUM_LANES-1:0] lane_lost_i,
    input logic                 lanes_short_i,
    input logic                 sw_rcfg_dropped_i
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned LogCountW = 16;
  localparam int unsigned LimitSumW = CreditW + 2;

  // register offsets, in words
  localparam logic [WordAddrW-1:0] RegId = WordAddrW'('h000 >> 2);
  localparam logic [WordAddrW-1:0] RegBuild = WordAddrW'('h004 >> 2);
  localparam logic [WordAddrW-1:0] RegCtrl = WordAddrW'('h010 >> 2);
  localparam logic [WordAddrW-1:0] RegCommand = WordAddrW'('h014 >> 2);
  localparam logic [WordAddrW-1:0] RegRcfgMap = WordAddrW'('h018 >> 2);
  localparam logic [WordAddrW-1:0] RegLaneEnable = WordAddrW'('h01c >> 2);
  localparam logic [WordAddrW-1:0] RegSwitchMargin = WordAddrW'('h020 >> 2);
  localparam logic [WordAddrW-1:0] RegRecoveryDelay = WordAddrW'('h024 >> 2);
  localparam logic [WordAddrW-1:0] RegFenceTimeout = WordAddrW'('h028 >> 2);
  localparam logic [WordAddrW-1:0] RegResyncTimeout = WordAddrW'('h02c >> 2);
  localparam logic [WordAddrW-1:0] RegHealthThreshold = WordAddrW'('h040 >> 2);
  localparam logic [WordAddrW-1:0] RegBucketFlits = WordAddrW'('h044 >> 2);
  localparam logic [WordAddrW-1:0] RegLimitBase = WordAddrW'('h048 >> 2);
  localparam logic [WordAddrW-1:0] RegActiveThreshold = WordAddrW'('h060 >> 2);
  localparam logic [WordAddrW-1:0] RegActiveBucket = WordAddrW'('h064 >> 2);
  localparam logic [WordAddrW-1:0] RegActiveLimitBase = WordAddrW'('h068 >> 2);
  localparam logic [WordAddrW-1:0] RegLinkStatus = WordAddrW'('h080 >> 2);
  localparam logic [WordAddrW-1:0] RegMapStatus = WordAddrW'('h084 >> 2);
  localparam logic [WordAddrW-1:0] RegTxCredit = WordAddrW'('h088 >> 2);
  localparam logic [WordAddrW-1:0] RegLaneStatus = WordAddrW'('h08c >> 2);
  localparam logic [WordAddrW-1:0] RegErrLog = WordAddrW'('h0a0 >> 2);
  localparam logic [WordAddrW-1:0] RegErrSyndrome = WordAddrW'('h0a4 >> 2);
  localparam logic [WordAddrW-1:0] RegErrCount = WordAddrW'('h0a8 >> 2);
  localparam logic [WordAddrW-1:0] RegCauseLog = WordAddrW'('h0ac >> 2);

  localparam logic [ApbDataW-1:0] IdValue = 32'h4645_524c;

  // reset values
  localparam logic [FlitPosW-1:0] SwitchMarginReset = FlitPosW'(8);
  localparam logic [FlitPosW-1:0] SwitchMarginMin = FlitPosW'(4);
  localparam logic [15:0] RecoveryDelayReset = 16'd512;
  localparam logic [15:0] TimeoutReset = 16'hffff;
  localparam logic [7:0] ThresholdReset = 8'd16;
  localparam logic [15:0] BucketReset = 16'd1024;
  localparam credit_t LimitWideReset = credit_t'(SLOT_DEPTH * 3 / 8);
  localparam credit_t LimitFlushReset = credit_t'(SLOT_DEPTH / 4);

  // running flag, keeps pready low in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // apb phases
  // Read data and the error response are registered in the setup phase, so
  // every apb output leaves a flop and the access phase needs no wait state.
  // They are sampled again in every cycle of a stalled access phase, which
  // only happens in the first cycle after reset. Writes decode the address
  // registered there too, which keeps paddr_i off the register write enables.
  logic [WordAddrW-1:0] word_addr;
  logic access;
  logic write_ok;
  logic [ApbDataW-1:0] byte_mask;
  logic [ApbDataW-1:0] read_data;
  logic mapped;
  logic writable;
  logic [ApbDataW-1:0] rdata_q;
  logic pslverr_q;
  logic [WordAddrW-1:0] write_addr_q;

  assign word_addr = paddr_i[ApbAddrW-1:2];
  assign pready_o  = running_q;
  assign access    = psel_i && penable_i && pready_o;
  assign write_ok  = access && pwrite_i && !pslverr_q;
  assign prdata_o  = rdata_q;
  assign pslverr_o = pslverr_q;

  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) byte_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q      <= '0;
      pslverr_q    <= 1'b0;
      write_addr_q <= '0;
    end else if (psel_i && !access) begin
      rdata_q      <= pwrite_i ? '0 : read_data;
      pslverr_q    <= !mapped || (pwrite_i && !writable);
      write_addr_q <= word_addr;
    end
  end

  function automatic logic [ApbDataW-1:0] merge(input logic [ApbDataW-1:0] old_value,
                                                input logic [ApbDataW-1:0] new_value,
                                                input logic [ApbDataW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic write_to(input logic [WordAddrW-1:0] reg_addr);
    return write_ok && (write_addr_q == reg_addr);
  endfunction

  logic [2:0] wdata_set;
  assign wdata_set = pwdata_i[2:0] & byte_mask[2:0];

  // control registers
  logic link_enable_q;
  lane_map_t rcfg_map_q;
  logic [NUM_LANES-1:0] lane_enable_q;
  logic [FlitPosW-1:0] switch_margin_q;
  logic [15:0] recovery_delay_q;
  logic [15:0] fence_timeout_q;
  logic [15:0] resync_timeout_q;
  logic sw_contain_q;
  logic sw_rcfg_q;
  logic [FlitPosW-1:0] margin_written;

  assign margin_written = FlitPosW'(merge(ApbDataW'(switch_margin_q), pwdata_i, byte_mask));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_enable_q <= 1'b1;
      rcfg_map_q <= '0;
      lane_enable_q <= '1;
      switch_margin_q <= SwitchMarginReset;
      recovery_delay_q <= RecoveryDelayReset;
      fence_timeout_q <= TimeoutReset;
      resync_timeout_q <= TimeoutReset;
      sw_contain_q <= 1'b0;
      sw_rcfg_q <= 1'b0;
    end else begin
      sw_contain_q <= write_to(RegCommand) && wdata_set[0];
      sw_rcfg_q <= write_to(RegCommand) && wdata_set[1];
      if (write_to(RegCtrl) && pstrb_i[0]) begin
        link_enable_q <= pwdata_i[0];
      end
      if (write_to(RegRcfgMap)) begin
        rcfg_map_q <= lane_map_t'(merge(ApbDataW'(rcfg_map_q), pwdata_i, byte_mask));
      end
      if (write_to(RegLaneEnable)) begin
        lane_enable_q <= NUM_LANES'(merge(ApbDataW'(lane_enable_q), pwdata_i, byte_mask));
      end
      if (write_to(RegSwitchMargin)) begin
        switch_margin_q <= (margin_written < SwitchMarginMin) ? SwitchMarginMin : margin_written;
      end
      if (write_to(RegRecoveryDelay)) begin
        recovery_delay_q <= 16'(merge(ApbDataW'(recovery_delay_q), pwdata_i, byte_mask));
      end
      if (write_to(RegFenceTimeout)) begin
        fence_timeout_q <= 16'(merge(ApbDataW'(fence_timeout_q), pwdata_i, byte_mask));
      end
      if (write_to(RegResyncTimeout)) begin
        resync_timeout_q <= 16'(merge(ApbDataW'(resync_timeout_q), pwdata_i, byte_mask));
      end
    end
  end

  assign link_enable_o = link_enable_q;
  assign sw_contain_o = sw_contain_q;
  assign sw_rcfg_req_o = sw_rcfg_q;
  assign sw_rcfg_map_o = rcfg_map_q;
  assign lane_enable_o = lane_enable_q;
  assign switch_margin_o = switch_margin_q;
  assign recovery_delay_o = recovery_delay_q;
  assign fence_timeout_o = fence_timeout_q;
  assign resync_timeout_o = resync_timeout_q;

  // shadow registers and commit
  logic [7:0] threshold_shadow_q;
  logic [15:0] bucket_shadow_q;
  credit_t [NumClasses-1:0] limit_shadow_q;
  logic [7:0] threshold_q;
  logic [15:0] bucket_q;
  credit_t [NumClasses-1:0] limit_q;
  logic commit_pending_q;
  logic commit_refused_q;
  logic limit_apply_q;
  logic [15:0] bucket_written;
  logic commit_write;
  logic commit_due;
  logic commit_ok;
  logic [LimitSumW-1:0] limit_sum;

  assign bucket_written = 16'(merge(ApbDataW'(bucket_shadow_q), pwdata_i, byte_mask));

  always_comb commit_write = write_to(RegCommand) && wdata_set[2];

  // A commit waits for the next received flit while one can arrive, and
  // applies at once otherwise.
  assign commit_due = commit_pending_q && (verdict_valid_i || (link_state_i != LINK_ACTIVE));

  always_comb begin
    limit_sum = '0;
    for (int c = 0; c < NumClasses; c++) limit_sum += LimitSumW'(limit_shadow_q[c]);
  end

  assign commit_ok = limit_sum <= LimitSumW'(SLOT_DEPTH);

  logic [LimitSumW-1:0] active_sum;

  always_comb begin
    active_sum = '0;
    for (int c = 0; c < NumClasses; c++) active_sum += LimitSumW'(limit_q[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_shadow_q <= ThresholdReset;
      bucket_shadow_q <= BucketReset;
      limit_shadow_q[CLASS_REQ] <= LimitWideReset;
      limit_shadow_q[CLASS_RSP] <= LimitWideReset;
      limit_shadow_q[CLASS_FLUSH] <= LimitFlushReset;
      threshold_q <= ThresholdReset;
      bucket_q <= BucketReset;
      limit_q[CLASS_REQ] <= LimitWideReset;
      limit_q[CLASS_RSP] <= LimitWideReset;
      limit_q[CLASS_FLUSH] <= LimitFlushReset;
      commit_pending_q <= 1'b0;
      commit_refused_q <= 1'b0;
      limit_apply_q <= 1'b0;
    end else begin
      if (write_to(RegHealthThreshold)) begin
        threshold_shadow_q <= 8'(merge(ApbDataW'(threshold_shadow_q), pwdata_i, byte_mask));
      end
      if (write_to(RegBucketFlits)) begin
        bucket_shadow_q <= (bucket_written == '0) ? 16'd1 : bucket_written;
      end
      for (int c = 0; c < NumClasses; c++) begin
        if (write_to(RegLimitBase + WordAddrW'(c))) begin
          limit_shadow_q[c] <= credit_t'(merge(ApbDataW'(limit_shadow_q[c]), pwdata_i, byte_mask));
        end
      end

      limit_apply_q <= commit_due && commit_ok;
      commit_pending_q <= (commit_pending_q && !commit_due) || commit_write;
      if (commit_due) begin
        commit_refused_q <= !commit_ok;
        if (commit_ok) begin
          threshold_q <= threshold_shadow_q;
          bucket_q <= bucket_shadow_q;
          limit_q <= limit_shadow_q;
        end
      end
    end
  end

  assign health_threshold_o = threshold_q;
  assign bucket_flits_o = bucket_q;
  assign class_limit_o = limit_q;
  assign limit_apply_o = limit_apply_q;

  // lanes never locked since reset
  logic [NUM_LANES-1:0] never_locked_q;
  logic [NUM_LANES-1:0] never_locked;

  assign never_locked = never_locked_q & ~rx_lane_locked_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_locked_q <= '1;
    end else begin
      never_locked_q <= never_locked;
    end
  end

  // error and cause log
  logic err_clear;
  logic cause_clear;
  logic err_valid;
  verdict_e err_verdict;
  seq_t err_seq;
  logic err_cw_valid;
  logic [2:0] err_cw;
  logic [1:0] err_cw_status;
  logic err_lane_valid;
  logic [LaneIdW-1:0] err_lane;
  logic [2:0][7:0] err_syndrome;
  logic [LogCountW-1:0] err_count;
  logic cause_log_valid;
  cause_e cause_log;
  logic [LogCountW-1:0] cause_count;

  always_comb begin
    err_clear   = write_to(RegErrLog) && wdata_set[0];
    cause_clear = write_to(RegCauseLog) && wdata_set[0];
  end

  fer_csr_log #(
      .COUNT_W(LogCountW)
  ) u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .verdict_valid_i (verdict_valid_i),
      .verdict_i       (verdict_i),
      .report_i        (report_i),
      .cause_valid_i   (cause_valid_i),
      .cause_i         (cause_i),
      .err_clear_i     (err_clear),
      .cause_clear_i   (cause_clear),
      .err_valid_o     (err_valid),
      .err_verdict_o   (err_verdict),
      .err_seq_o       (err_seq),
      .err_cw_valid_o  (err_cw_valid),
      .err_cw_o        (err_cw),
      .err_cw_status_o (err_cw_status),
      .err_lane_valid_o(err_lane_valid),
      .err_lane_o      (err_lane),
      .err_syndrome_o  (err_syndrome),
      .err_count_o     (err_count),
      .cause_valid_o   (cause_log_valid),
      .cause_o         (cause_log),
      .cause_count_o   (cause_count)
  );

  // counters and interrupt causes
  logic [ApbDataW-1:0] event_read_data;
  logic                event_hit;

  fer_csr_events #(
      .NUM_LANES(NUM_LANES)
  ) u_events (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .word_addr_i      (word_addr),
      .write_addr_i     (write_addr_q),
      .write_i          (write_ok),
      .write_data_i     (pwdata_i),
      .byte_mask_i      (byte_mask),
      .read_data_o      (event_read_data),
      .read_hit_o       (event_hit),
      .irq_o            (irq_o),
      .tx_flit_sent_i   (tx_flit_sent_i),
      .tx_flit_hdr_i    (tx_flit_hdr_i),
      .tx_discard_i     (tx_discard_i),
      .verdict_valid_i  (verdict_valid_i),
      .verdict_i        (verdict_i),
      .report_i         (report_i),
      .cause_valid_i    (cause_valid_i),
      .cause_i          (cause_i),
      .commit_done_i    (commit_due && commit_ok),
      .commit_refused_i (commit_due && !commit_ok),
      .switch_done_i    (switch_done_i),
      .recovery_remap_i (recovery_remap_i),
      .degrade_request_i(degrade_request_i),
      .rx_skew_error_i  (rx_skew_error_i),
      .link_state_i     (link_state_i),
      .lane_lost_i      (lane_lost_i),
      .lanes_short_i    (lanes_short_i),
      .sw_rcfg_dropped_i(sw_rcfg_dropped_i)
  );

  // read mux and decode
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b0;
    case (word_addr)
      RegId: read_data = IdValue;
      RegBuild: begin
        read_data[3:0]   = 4'(NUM_LANES);
        read_data[24:16] = 9'(SLOT_DEPTH);
      end
      RegCtrl: begin
        read_data[0] = link_enable_q;
        writable = 1'b1;
      end
      RegCommand: writable = 1'b1;
      RegRcfgMap: begin
        read_data[MaxLanes-1:0] = rcfg_map_q;
        writable = 1'b1;
      end
      RegLaneEnable: begin
        read_data[NUM_LANES-1:0] = lane_enable_q;
        writable = 1'b1;
      end
      RegSwitchMargin: begin
        read_data[FlitPosW-1:0] = switch_margin_q;
        writable = 1'b1;
      end
      RegRecoveryDelay: begin
        read_data[15:0] = recovery_delay_q;
        writable = 1'b1;
      end
      RegFenceTimeout: begin
        read_data[15:0] = fence_timeout_q;
        writable = 1'b1;
      end
      RegResyncTimeout: begin
        read_data[15:0] = resync_timeout_q;
        writable = 1'b1;
      end
      RegHealthThreshold: begin
        read_data[7:0] = threshold_shadow_q;
        writable = 1'b1;
      end
      RegBucketFlits: begin
        read_data[15:0] = bucket_shadow_q;
        writable = 1'b1;
      end
      RegLimitBase: begin
        read_data[CreditW-1:0] = limit_shadow_q[CLASS_REQ];
        writable = 1'b1;
      end
      RegLimitBase + WordAddrW'(1): begin
        read_data[CreditW-1:0] = limit_shadow_q[CLASS_RSP];
        writable = 1'b1;
      end
      RegLimitBase + WordAddrW'(2): begin
        read_data[CreditW-1:0] = limit_shadow_q[CLASS_FLUSH];
        writable = 1'b1;
      end
      RegActiveThreshold: read_data[7:0] = threshold_q;
      RegActiveBucket: read_data[15:0] = bucket_q;
      RegActiveLimitBase: read_data[CreditW-1:0] = limit_q[CLASS_REQ];
      RegActiveLimitBase + WordAddrW'(1): read_data[CreditW-1:0] = limit_q[CLASS_RSP];
      RegActiveLimitBase + WordAddrW'(2): read_data[CreditW-1:0] = limit_q[CLASS_FLUSH];
      RegLinkStatus: begin
        read_data[2:0] = link_state_i;
        read_data[3] = viral_i;
        read_data[4] = repartition_busy_i;
        read_data[5] = switch_busy_i;
        read_data[6] = commit_pending_q;
        read_data[7] = commit_refused_q;
        read_data[8] = rx_skew_error_i;
        read_data[27:16] = last_clean_seq_i;
      end
      RegMapStatus: begin
        read_data[7:0] = tx_map_i;
        read_data[15:8] = rx_map_i;
        read_data[16+:NUM_LANES] = rx_lane_locked_i;
      end
      RegTxCredit: begin
        read_data[0+:CreditW]  = tx_credit_i[CLASS_REQ];
        read_data[10+:CreditW] = tx_credit_i[CLASS_RSP];
        read_data[20+:CreditW] = tx_credit_i[CLASS_FLUSH];
      end
      RegLaneStatus: begin
        read_data[0+:NUM_LANES] = never_locked;
        read_data[8+:NUM_LANES] = lane_lost_i;
        read_data[16] = lanes_short_i;
      end
      RegErrLog: begin
        writable = 1'b1;
        if (err_valid) begin
          read_data[0] = 1'b1;
          read_data[3:1] = err_verdict;
          read_data[15:4] = err_seq;
          read_data[16] = err_cw_valid;
          read_data[19:17] = err_cw;
          read_data[21:20] = err_cw_status;
          read_data[22] = err_lane_valid;
          read_data[25:23] = err_lane;
        end
      end
      RegErrSyndrome: begin
        if (err_valid) read_data[23:0] = err_syndrome;
      end
      RegErrCount: read_data[LogCountW-1:0] = err_count;
      RegCauseLog: begin
        writable = 1'b1;
        read_data[0] = cause_log_valid;
        if (cause_log_valid) read_data[7:4] = cause_log;
        read_data[31:16] = cause_count;
      end
      default: begin
        read_data = event_read_data;
        mapped = event_hit;
        writable = event_hit;
      end
    endcase
  end

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // apb
  `FER_ASSERT_IMPLY(apb_enable_after_select_a, psel_i && !penable_i, ##1 psel_i && penable_i)
  `FER_ASSERT_HOLD(apb_access_hold_a, psel_i && penable_i, pready_o, {paddr_i, pwrite_i, pwdata_i,
                                                                      pstrb_i})
  `FER_ASSERT_IMPLY(write_addr_held_a, access, write_addr_q == word_addr)
  `FER_ASSERT_KNOWN(apb_outputs_known_a, {pready_o, pslverr_o, irq_o})

  // invariants
  `FER_ASSERT(limits_within_depth_a, active_sum <= LimitSumW'(SLOT_DEPTH))
  `FER_ASSERT(margin_at_least_min_a, switch_margin_q >= SwitchMarginMin)
  `FER_ASSERT(bucket_nonzero_a, bucket_shadow_q != '0)
  `FER_ASSERT_IMPLY(commit_waits_for_flit_a, limit_apply_q && $past(link_state_i == LINK_ACTIVE),
                    $past(verdict_valid_i))

  `FER_ASSERT(never_locked_only_clears_a, (never_locked_q & ~$past(never_locked_q)) == '0)
  `FER_ASSERT(locked_lane_not_never_locked_a, (never_locked & rx_lane_locked_i) == '0)

  `FER_COVER(commit_refused_c, commit_due && !commit_ok)
  `FER_COVER(lane_locked_first_c, never_locked_q != never_locked)
endmodule
