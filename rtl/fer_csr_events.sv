`include "fer_assert.svh"

module fer_csr_events
  import fer_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned ApbAddrW  = 12,
    localparam int unsigned ApbDataW  = 32,
    localparam int unsigned WordAddrW = ApbAddrW - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // register access
    input  logic [WordAddrW-1:0] word_addr_i,
    input  logic [WordAddrW-1:0] write_addr_i,
    input  logic                 write_i,
    input  logic [ ApbDataW-1:0] write_data_i,
    input  logic [ ApbDataW-1:0] byte_mask_i,
    output logic [ ApbDataW-1:0] read_data_o,
    output logic                 read_hit_o,
    output logic                 irq_o,

    // events
    input logic                        tx_flit_sent_i,
    input flit_hdr_t                   tx_flit_hdr_i,
    input logic                        tx_discard_i,
    input logic                        verdict_valid_i,
    input rx_verdict_t                 verdict_i,
    input dec_report_t                 report_i,
    input logic                        cause_valid_i,
    input cause_e                      cause_i,
    input logic                        commit_done_i,
    input logic                        commit_refused_i,
    input logic                        switch_done_i,
    input logic                        recovery_remap_i,
    input logic                        degrade_request_i,
    input logic                        rx_skew_error_i,
    input link_state_e                 link_state_i,
    input logic        [NUM_LANES-1:0] lane_lost_i,
    input logic                        lanes_short_i,
    input logic                        sw_rcfg_dropped_i
);

  localparam int unsigned CountW = 32;
  localparam int unsigned IncW = 4;

  // register offsets, in words
  localparam logic [WordAddrW-1:0] RegEventStatus = WordAddrW'('h090 >> 2);
  localparam logic [WordAddrW-1:0] RegIrqStatus = WordAddrW'('h0c0 >> 2);
  localparam logic [WordAddrW-1:0] RegIrqEnable = WordAddrW'('h0c4 >> 2);
  localparam logic [WordAddrW-1:0] RegEventCountBase = WordAddrW'('h100 >> 2);
  localparam logic [WordAddrW-1:0] RegLaneCountBase = WordAddrW'('h180 >> 2);

  // event counters
  typedef enum int unsigned {
    CNT_TX_FLITS,
    CNT_TX_NOP,
    CNT_TX_CONTROL,
    CNT_TX_SLOTS_REQ,
    CNT_TX_SLOTS_RSP,
    CNT_TX_SLOTS_FLUSH,
    CNT_RX_FLITS,
    CNT_RX_NOP,
    CNT_RX_CONTROL,
    CNT_RX_SLOTS_REQ,
    CNT_RX_SLOTS_RSP,
    CNT_RX_SLOTS_FLUSH,
    CNT_UNCORRECTABLE,
    CNT_CRC,
    CNT_SEQ,
    CNT_VIRAL,
    CNT_PROTOCOL,
    CNT_EPISODES,
    CNT_DISCARDED,
    CNT_SWITCHES,
    CNT_RECOVERY,
    CNT_DEGRADE,
    NUM_EVENT_COUNTERS
  } counter_e;

  localparam int unsigned NumEventCounters = NUM_EVENT_COUNTERS;
  localparam int unsigned NumCounters = NumEventCounters + NUM_LANES;

  // interrupt causes
  typedef enum int unsigned {
    IRQ_ERROR,
    IRQ_CONTAIN,
    IRQ_FENCE_TIMEOUT,
    IRQ_RESYNC_TIMEOUT,
    IRQ_COMMIT_DONE,
    IRQ_COMMIT_REFUSED,
    IRQ_SWITCH_DONE,
    IRQ_DEGRADE,
    IRQ_RECOVERY,
    IRQ_SKEW_ERROR,
    IRQ_LINK_UP,
    IRQ_LANE_LOST,
    IRQ_LANES_SHORT,
    NUM_IRQ_CAUSES
  } irq_cause_e;

  localparam int unsigned NumIrqCauses = NUM_IRQ_CAUSES;

  // register writes
  logic [ApbDataW-1:0] wdata_set;

  assign wdata_set = write_data_i & byte_mask_i;

  function automatic logic write_to(input logic [WordAddrW-1:0] reg_addr);
    return write_i && (write_addr_i == reg_addr);
  endfunction

  // event increments, registered before the counters
  logic verdict_error;
  logic switch_done_q;
  logic recovery_remap_q;
  logic degrade_request_q;
  logic skew_error_q;
  logic link_active_q;
  logic [NUM_LANES-1:0] lane_lost_q;
  logic lanes_short_q;
  logic switch_dropped_event_q;
  logic episode;
  logic [NumCounters-1:0][IncW-1:0] inc_d;
  logic [NumCounters-1:0][IncW-1:0] inc_q;
  logic [NumIrqCauses-1:0] irq_event_d;
  logic [NumIrqCauses-1:0] irq_event_q;

  assign verdict_error = verdict_valid_i && (verdict_i.verdict != VERDICT_CLEAN);
  assign episode = cause_valid_i && !(cause_i inside {CAUSE_NONE, CAUSE_FENCE_TIMEOUT,
                                                      CAUSE_RESYNC_TIMEOUT});

  always_comb begin
    inc_d = '0;
    inc_d[CNT_TX_FLITS] = IncW'(tx_flit_sent_i);
    inc_d[CNT_TX_NOP] = IncW'(tx_flit_sent_i && (tx_flit_hdr_i.ftype == FLIT_NOP));
    inc_d[CNT_TX_CONTROL] = IncW'(tx_flit_sent_i && (tx_flit_hdr_i.ftype == FLIT_CONTROL));
    inc_d[CNT_RX_FLITS] = IncW'(verdict_valid_i);
    inc_d[CNT_RX_NOP] = IncW'(verdict_valid_i && (verdict_i.verdict == VERDICT_CLEAN) &&
                              (verdict_i.hdr.ftype == FLIT_NOP));
    inc_d[CNT_RX_CONTROL] = IncW'(verdict_valid_i && (verdict_i.verdict == VERDICT_CLEAN) &&
                                  (verdict_i.hdr.ftype == FLIT_CONTROL));
    for (int c = 0; c < NumClasses; c++) begin
      for (int k = 0; k < NumSlots; k++) begin
        inc_d[CNT_TX_SLOTS_REQ+c] += IncW'(tx_flit_sent_i && tx_flit_hdr_i.slot_valid[k] &&
                                           (tx_flit_hdr_i.slot_class[k] == ClassW'(c)));
        inc_d[CNT_RX_SLOTS_REQ+c] += IncW'(verdict_valid_i && verdict_i.deliver &&
                                           verdict_i.hdr.slot_valid[k] &&
                                           (verdict_i.hdr.slot_class[k] == ClassW'(c)));
      end
    end
    inc_d[CNT_UNCORRECTABLE] = IncW'(verdict_valid_i &&
                                     (verdict_i.verdict == VERDICT_UNCORRECTABLE));
    inc_d[CNT_CRC] = IncW'(verdict_valid_i && (verdict_i.verdict == VERDICT_CRC));
    inc_d[CNT_SEQ] = IncW'(verdict_valid_i && (verdict_i.verdict == VERDICT_SEQ));
    inc_d[CNT_VIRAL] = IncW'(verdict_valid_i && (verdict_i.verdict == VERDICT_VIRAL));
    inc_d[CNT_PROTOCOL] = IncW'(verdict_valid_i && (verdict_i.verdict == VERDICT_PROTOCOL));
    inc_d[CNT_EPISODES] = IncW'(episode);
    inc_d[CNT_DISCARDED] = IncW'(tx_discard_i);
    inc_d[CNT_SWITCHES] = IncW'(switch_done_i && !switch_done_q);
    inc_d[CNT_RECOVERY] = IncW'(recovery_remap_i && !recovery_remap_q);
    inc_d[CNT_DEGRADE] = IncW'(degrade_request_i && !degrade_request_q);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int cw = 0; cw < NumCodewords; cw++) begin
        inc_d[NumEventCounters+lane] += IncW'(verdict_valid_i &&
                                              (report_i.status[cw] == CW_CORRECTED) &&
                                              (report_i.lane[cw] == LaneIdW'(lane)));
      end
    end
  end

  always_comb begin
    irq_event_d = '0;
    irq_event_d[IRQ_ERROR] = verdict_error;
    irq_event_d[IRQ_CONTAIN] = episode;
    irq_event_d[IRQ_FENCE_TIMEOUT] = cause_valid_i && (cause_i == CAUSE_FENCE_TIMEOUT);
    irq_event_d[IRQ_RESYNC_TIMEOUT] = cause_valid_i && (cause_i == CAUSE_RESYNC_TIMEOUT);
    irq_event_d[IRQ_COMMIT_DONE] = commit_done_i;
    irq_event_d[IRQ_COMMIT_REFUSED] = commit_refused_i;
    irq_event_d[IRQ_SWITCH_DONE] = switch_done_i && !switch_done_q;
    irq_event_d[IRQ_DEGRADE] = degrade_request_i && !degrade_request_q;
    irq_event_d[IRQ_RECOVERY] = recovery_remap_i && !recovery_remap_q;
    irq_event_d[IRQ_SKEW_ERROR] = rx_skew_error_i && !skew_error_q;
    irq_event_d[IRQ_LINK_UP] = (link_state_i == LINK_ACTIVE) && !link_active_q;
    irq_event_d[IRQ_LANE_LOST] = (lane_lost_i & ~lane_lost_q) != '0;
    irq_event_d[IRQ_LANES_SHORT] = lanes_short_i && !lanes_short_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_done_q <= 1'b0;
      recovery_remap_q <= 1'b0;
      degrade_request_q <= 1'b0;
      skew_error_q <= 1'b0;
      link_active_q <= 1'b0;
      lane_lost_q <= '0;
      lanes_short_q <= 1'b0;
      switch_dropped_event_q <= 1'b0;
      inc_q <= '0;
      irq_event_q <= '0;
    end else begin
      switch_done_q <= switch_done_i;
      recovery_remap_q <= recovery_remap_i;
      degrade_request_q <= degrade_request_i;
      skew_error_q <= rx_skew_error_i;
      link_active_q <= link_state_i == LINK_ACTIVE;
      lane_lost_q <= lane_lost_i;
      lanes_short_q <= lanes_short_i;
      switch_dropped_event_q <= sw_rcfg_dropped_i;
      inc_q <= inc_d;
      irq_event_q <= irq_event_d;
    end
  end

  // saturating counters
  // A write clears the bits it sets and drops the increment of that cycle.
  logic [NumCounters-1:0][CountW-1:0] count_q;
  logic [NumCounters-1:0][WordAddrW-1:0] count_addr;

  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      count_addr[i] = (i < NumEventCounters) ? RegEventCountBase + WordAddrW'(i) :
          RegLaneCountBase + WordAddrW'(i - NumEventCounters);
    end
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    logic [CountW-1:0] value_q;
    logic [  CountW:0] sum;

    assign sum = {1'b0, value_q} + (CountW + 1)'(inc_q[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (write_to(count_addr[i])) begin
        value_q <= value_q & ~wdata_set;
      end else if (sum[CountW]) begin
        value_q <= '1;
      end else begin
        value_q <= sum[CountW-1:0];
      end
    end

    assign count_q[i] = value_q;
  end

  // interrupt
  // An event in the cycle of its write-1-to-clear keeps the cause set.
  logic [NumIrqCauses-1:0] irq_status_q;
  logic [NumIrqCauses-1:0] irq_enable_q;
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write_to(RegIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~NumIrqCauses'(wdata_set)) | irq_event_q;
      end else begin
        irq_status_q <= irq_status_q | irq_event_q;
      end
      if (write_to(RegIrqEnable)) begin
        irq_enable_q <= NumIrqCauses'((ApbDataW'(irq_enable_q) & ~byte_mask_i) | wdata_set);
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // sticky events
  // A registered pulse in the cycle of a clear keeps the flag set.
  logic switch_dropped_q;
  logic switch_dropped_clear;

  always_comb switch_dropped_clear = write_to(RegEventStatus) && wdata_set[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_dropped_q <= 1'b0;
    end else if (switch_dropped_clear) begin
      switch_dropped_q <= switch_dropped_event_q;
    end else begin
      switch_dropped_q <= switch_dropped_q || switch_dropped_event_q;
    end
  end

  // read data
  always_comb begin
    read_data_o = '0;
    read_hit_o  = 1'b1;
    case (word_addr_i)
      RegIrqStatus:   read_data_o[NumIrqCauses-1:0] = irq_status_q;
      RegIrqEnable:   read_data_o[NumIrqCauses-1:0] = irq_enable_q;
      RegEventStatus: read_data_o[0] = switch_dropped_q;
      default: begin
        read_hit_o = 1'b0;
        for (int i = 0; i < NumCounters; i++) begin
          if (word_addr_i == count_addr[i]) begin
            read_data_o = count_q[i];
            read_hit_o  = 1'b1;
          end
        end
      end
    endcase
  end

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{verdict_i.link_ctl, verdict_i.resync, verdict_i.hdr.seq,
                           verdict_i.hdr.viral, verdict_i.hdr.reserved, tx_flit_hdr_i.seq,
                           tx_flit_hdr_i.viral, tx_flit_hdr_i.reserved, report_i.position,
                           report_i.syndrome};

  `FER_ASSERT_IMPLY(switch_dropped_kept_a, switch_dropped_event_q, ##1 switch_dropped_q)
  `FER_ASSERT_IMPLY(switch_dropped_cleared_only_by_write_a, $fell(switch_dropped_q),
                    $past(switch_dropped_clear))
  `FER_ASSERT_IMPLY(irq_status_set_by_event_a, irq_event_q != '0,
                    ##1 ((irq_status_q & $past(irq_event_q)) == $past(irq_event_q)))

  `FER_COVER(counter_write_with_event_c, write_i && (inc_q != '0))
  `FER_COVER(switch_dropped_clear_with_event_c, switch_dropped_clear && switch_dropped_event_q)
  `FER_COVER(lane_lost_while_another_lost_c,
             (lane_lost_i & ~lane_lost_q) != '0 && lane_lost_q != '0)

endmodule
