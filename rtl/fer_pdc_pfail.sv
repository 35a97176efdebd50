`include "fer_assert.svh"

module fer_pdc_pfail
  import fer_pdc_pkg::*;
#(
    parameter int unsigned ADDR_W = 34
) (
    input logic clk_i,
    input logic rst_ni,

    // power supervisor and software
    input logic    pf_i,
    input logic    holdup_low_i,
    input logic    sw_start_i,
    input config_t config_i,

    // buffer progress
    input logic              commit_fire_i,
    input logic [CountW-1:0] usage_i,
    input logic [CountW-1:0] durable_count_i,
    input logic [CountW-1:0] lost_count_i,
    input logic              drop_valid_i,
    input logic [CountW-1:0] drop_count_i,

    // shutdown record
    output logic               record_valid_o,
    output logic  [ADDR_W-1:0] record_addr_o,
    output line_t              record_line_o,
    input  logic               record_ready_i,
    input  logic               record_ack_i,
    input  logic               record_ack_error_i,

    // sequence
    output logic     pf_active_o,
    output logic     pf_done_o,
    output logic     pf_stop_o,
    output logic     pf_commit_close_o,
    output logic     pf_drop_o,
    output logic     pf_drain_o,
    output logic     pf_halt_o,
    output pf_step_e step_o,

    output logic          [CountW-1:0] event_drained_o,
    output logic          [CountW-1:0] event_dropped_o,
    output error_report_t              record_error_o
);

  localparam int unsigned FilterW = 8;
  localparam int unsigned DeadlineW = 24;
  localparam int unsigned WaitW = 16;
  localparam int unsigned LineCountW = 32;
  localparam int unsigned RecordBodyBytes = RecordCrcByte;

  // synchronizer and filters
  logic               pf_sync;
  logic               holdup_sync;
  logic [FilterW-1:0] pf_run_q;
  logic [FilterW-1:0] holdup_run_q;
  logic [FilterW-1:0] filter_length;
  logic [FilterW-1:0] pf_low_run_q;
  logic               pf_filtered;
  logic               pf_armed;
  logic               pf_armed_q;
  logic               holdup_filtered;

  // The power-fail input reads high until it has been sampled, so that a
  // level already high at reset never looks like a rise.
  fer_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({holdup_low_i, pf_i}),
      .data_o({holdup_sync, pf_sync})
  );

  // a level counts once it has been held for the filter length
  assign filter_length = (config_i.pf_filter == '0) ? FilterW'(1) : config_i.pf_filter;
  assign pf_filtered = pf_run_q >= filter_length;
  assign holdup_filtered = holdup_run_q >= filter_length;

  // A rise counts only once the input has been low for the filter length
  // after reset. The armed state is kept, so that a filter length raised
  // later above the low run cannot hold back a failure.
  assign pf_armed = pf_armed_q || (pf_low_run_q >= filter_length);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_run_q     <= '0;
      pf_low_run_q <= '0;
      pf_armed_q   <= 1'b0;
      holdup_run_q <= '0;
    end else begin
      pf_armed_q <= pf_armed;

      if (!pf_sync) begin
        pf_run_q <= '0;
      end else if (pf_run_q != '1) begin
        pf_run_q <= pf_run_q + 1'b1;
      end

      if (pf_sync) begin
        if (!pf_armed) begin
          pf_low_run_q <= '0;
        end
      end else if (pf_low_run_q != '1) begin
        pf_low_run_q <= pf_low_run_q + 1'b1;
      end

      if (!holdup_sync) begin
        holdup_run_q <= '0;
      end else if (holdup_run_q != '1) begin
        holdup_run_q <= holdup_run_q + 1'b1;
      end
    end
  end

  // sequence
  logic           [          1:0] drop_age_q;
  logic                           record_formed_q;
  pf_step_e                       step_q;
  logic                           dropped_q;
  logic                           aborted_q;
  record_status_e                 abort_status_q;
  logic           [DeadlineW-1:0] deadline_q;
  logic           [    WaitW-1:0] wait_q;
  logic                           record_sent_q;
  logic           [   CountW-1:0] written_q;
  logic           [   CountW-1:0] failed_q;
  logic           [   CountW-1:0] dropped_lines_q;
  line_t                          record_line_q;
  logic                           record_failed;

  logic                           start;
  logic                           drained;
  logic           [   CountW-1:0] outcomes;
  logic                           deadline_reached;
  logic           [DeadlineW-1:0] deadline_limit;
  logic                           abort;
  logic                           sequence_on;

  assign start = (step_q == STEP_IDLE) && ((pf_armed && pf_filtered) || sw_start_i);
  assign sequence_on = step_q != STEP_IDLE;

  // Every released write is durable or lost. The outcomes of this cycle are
  // taken with the usage, so that the drain ends in the cycle its last
  // outcome shows and wins over an abort there. The step ends no earlier
  // than its third cycle, so that the record step starts with the drop
  // counted and offers the record at once.
  assign outcomes = durable_count_i + lost_count_i;
  assign drained = (drop_age_q != 2'd0) && (usage_i == outcomes);

  // the record keeps its reserve at the end of the deadline
  assign deadline_limit = (DeadlineW'(config_i.record_reserve) >= config_i.pf_deadline)
      ? '0 : config_i.pf_deadline - DeadlineW'(config_i.record_reserve);
  assign deadline_reached = deadline_q >= deadline_limit;
  assign abort = (step_q inside {STEP_STOP, STEP_DRAIN}) && (deadline_reached || holdup_filtered);

  // both waits count from the first cycle of their step, and 0 acts as 1
  logic [WaitW-1:0] commit_wait;
  logic             commit_wait_over;
  logic [WaitW-1:0] record_wait;
  logic             record_wait_over;

  assign commit_wait = (config_i.commit_wait == '0) ? WaitW'(1) : config_i.commit_wait;
  assign commit_wait_over = wait_q >= commit_wait - 1'b1;
  assign record_wait = (config_i.record_wait == '0) ? WaitW'(1) : config_i.record_wait;
  assign record_wait_over = wait_q >= record_wait - 1'b1;
  assign record_failed = (step_q == STEP_RECORD)
      && (record_ack_i ? record_ack_error_i : record_wait_over);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q         <= STEP_IDLE;
      dropped_q      <= 1'b0;
      aborted_q      <= 1'b0;
      abort_status_q <= RECORD_CLEAN;
      deadline_q     <= '0;
      wait_q         <= '0;
      record_sent_q  <= 1'b0;
    end else begin
      if (sequence_on && !deadline_reached) begin
        deadline_q <= deadline_q + 1'b1;
      end

      case (step_q)
        STEP_IDLE: begin
          if (start) begin
            step_q <= STEP_STOP;
          end
        end

        STEP_STOP: begin
          wait_q <= wait_q + 1'b1;
          if (abort) begin
            step_q         <= STEP_RECORD;
            aborted_q      <= 1'b1;
            abort_status_q <= holdup_filtered ? RECORD_HOLDUP_LOW : RECORD_DEADLINE;
            wait_q         <= '0;
          end else if (commit_fire_i || commit_wait_over) begin
            step_q <= STEP_DRAIN;
            wait_q <= '0;
          end
        end

        STEP_DRAIN: begin
          if (drained) begin
            step_q <= STEP_RECORD;
          end else if (abort) begin
            step_q         <= STEP_RECORD;
            aborted_q      <= 1'b1;
            abort_status_q <= holdup_filtered ? RECORD_HOLDUP_LOW : RECORD_DEADLINE;
          end
        end

        STEP_RECORD: begin
          if (record_valid_o && record_ready_i) begin
            record_sent_q <= 1'b1;
          end
          if (!record_wait_over) begin
            wait_q <= wait_q + 1'b1;
          end
          if ((record_sent_q && record_ack_i) || record_wait_over) begin
            step_q <= STEP_DONE;
          end
        end

        STEP_DONE: begin
          if (record_valid_o && record_ready_i) begin
            record_sent_q <= 1'b1;
          end
        end

        default: step_q <= STEP_IDLE;
      endcase

      if (pf_drop_o) begin
        dropped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_age_q <= '0;
    end else if (dropped_q && drop_age_q != 2'd2) begin
      drop_age_q <= drop_age_q + 1'b1;
    end
  end

  // The unreleased writes are dropped once, as the drain starts or, after
  // an abort in the stop step, as the record starts.
  assign pf_drop_o = !dropped_q && (step_q inside {STEP_DRAIN, STEP_RECORD});

  assign pf_active_o = sequence_on;
  assign pf_stop_o = sequence_on;
  assign pf_commit_close_o = step_q inside {STEP_DRAIN, STEP_RECORD, STEP_DONE};
  assign pf_drain_o = sequence_on;
  assign pf_halt_o = aborted_q || (step_q inside {STEP_RECORD, STEP_DONE});
  assign pf_done_o = step_q == STEP_DONE;
  assign step_o = step_q;

  // record counts
  // A drop is counted from a register, because its count comes from the
  // commit port in the same cycle. The record is offered from the third
  // cycle after the sequence's own drop, which covers it.
  logic              drop_seen_q;
  logic [CountW-1:0] drop_seen_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_seen_q       <= 1'b0;
      drop_seen_count_q <= '0;
    end else begin
      drop_seen_q       <= sequence_on && drop_valid_i;
      drop_seen_count_q <= drop_count_i;
    end
  end

  // The drain reports a write durable or lost two cycles after the
  // acknowledge that decides it, so the counts start two cycles into the
  // sequence and take only acknowledges from its first cycle on. A spent
  // retry reserve loses its writes from the second cycle on, which the drain
  // reports a cycle later, so those losses are counted too. The counts stop
  // in the cycle the record is first offered, because the record is formed
  // from the registered counts of that cycle, and the counters of the
  // register block take the same increments. The record of an abort in the
  // stop step waits for the drop count, but an acknowledge after the abort
  // cycle must not reach its written or failed lines, so outcomes shown
  // after the abort stay among the lines left unwritten.
  localparam int unsigned OutcomeLatency = 2;

  logic              counting;
  logic              counting_outcomes;
  logic [       1:0] sequence_age_q;
  logic [CountW-1:0] written_add;
  logic [CountW-1:0] failed_add;
  logic [CountW-1:0] unwritten_add;
  logic [CountW-1:0] unwritten_late_q;
  logic [CountW-1:0] dropped_add;
  logic [CountW-1:0] event_drained_q;
  logic [CountW-1:0] event_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_age_q <= '0;
    end else if (sequence_on && sequence_age_q != 2'(OutcomeLatency)) begin
      sequence_age_q <= sequence_age_q + 1'b1;
    end
  end

  // record address
  // The address in use in the first cycle of the sequence is kept, so that a
  // later write of RECORD_ADDR moves neither the record nor its error log.
  logic              sequence_first;
  logic [ADDR_W-1:0] record_addr_q;

  assign sequence_first = sequence_on && (sequence_age_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_addr_q <= '0;
    end else if (sequence_first) begin
      record_addr_q <= config_i.record_addr[ADDR_W-1:0];
    end
  end

  assign counting = sequence_on && !record_formed_q && !record_valid_o;
  assign counting_outcomes = counting && sequence_age_q >= 2'(OutcomeLatency);

  assign written_add = (counting_outcomes && !aborted_q) ? durable_count_i : '0;
  assign failed_add = (counting_outcomes && !aborted_q) ? lost_count_i : '0;
  assign unwritten_add = (counting_outcomes && aborted_q) ? outcomes : '0;
  assign dropped_add = (counting && drop_seen_q) ? drop_seen_count_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q        <= '0;
      failed_q         <= '0;
      dropped_lines_q  <= '0;
      unwritten_late_q <= '0;
      event_drained_q  <= '0;
      event_dropped_q  <= '0;
    end else begin
      written_q        <= written_q + written_add;
      failed_q         <= failed_q + failed_add;
      dropped_lines_q  <= dropped_lines_q + dropped_add;
      unwritten_late_q <= unwritten_late_q + unwritten_add;
      event_drained_q  <= written_add;
      event_dropped_q  <= dropped_add;
    end
  end

  function automatic logic [31:0] crc32_bytes(input logic [RecordBodyBytes*8-1:0] bytes);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    for (int index = 0; index < RecordBodyBytes; index++) begin
      crc = crc ^ 32'(bytes[index*8+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // The CRC is affine in the record body, so the record's CRC is the CRC of
  // its constant fields with one column added for each set bit of the
  // counted fields. The columns are constants, which keeps the check to a
  // tree of exclusive-ors.
  localparam int unsigned BodyBits = RecordBodyBytes * 8;
  localparam int unsigned FieldLow = 48;
  localparam int unsigned FieldBits = 144;

  typedef logic [FieldBits-1:0][31:0] crc_columns_t;

  function automatic crc_columns_t crc_columns();
    crc_columns_t                columns;
    logic         [BodyBits-1:0] body;
    logic         [        31:0] base;
    base = crc32_bytes('0);
    for (int column = 0; column < FieldBits; column++) begin
      body                  = '0;
      body[FieldLow+column] = 1'b1;
      columns[column]       = crc32_bytes(body) ^ base;
    end
    return columns;
  endfunction

  localparam crc_columns_t CrcColumns = crc_columns();
  localparam logic [31:0] CrcConstant = crc32_bytes(BodyBits'({RecordVersion, RecordSignature}));

  function automatic logic [31:0] record_crc(input logic [BodyBits-1:0] body);
    logic [31:0] crc;
    crc = CrcConstant;
    for (int column = 0; column < FieldBits; column++) begin
      if (body[FieldLow+column]) begin
        crc = crc ^ CrcColumns[column];
      end
    end
    return crc;
  endfunction

  logic           [BodyBits-1:0] record_body;
  record_status_e                record_status;
  line_t                         record_now;

  // The line is formed from the counts of the cycle in which it is first
  // offered, and holds from then on.
  always_comb begin
    if (aborted_q) begin
      record_status = abort_status_q;
    end else if (failed_q != '0) begin
      record_status = RECORD_MEDIA_ERROR;
    end else begin
      record_status = RECORD_CLEAN;
    end

    record_body          = '0;
    record_body[31:0]    = RecordSignature;
    record_body[47:32]   = RecordVersion;
    record_body[55:48]   = record_status;
    record_body[95:64]   = LineCountW'(written_q);
    record_body[127:96]  = LineCountW'(failed_q);
    record_body[159:128] = LineCountW'(dropped_lines_q);
    record_body[191:160] = LineCountW'(usage_i + unwritten_late_q);

    record_now           = '0;
    record_now.data      = {record_crc(record_body), record_body};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_formed_q <= 1'b0;
      record_line_q   <= '0;
    end else if (record_valid_o && !record_formed_q) begin
      record_formed_q <= 1'b1;
      record_line_q   <= record_now;
    end
  end

  // The record goes out from the first cycle of its step. After an abort in
  // the stop step or in the first two cycles of the drain step it waits for
  // the count of the unreleased writes dropped. A record not taken by the
  // end of its step stays offered.
  assign record_valid_o = !record_sent_q && (drop_age_q == 2'd2)
      && (step_q inside {STEP_RECORD, STEP_DONE});
  assign record_addr_o = record_addr_q;
  assign record_line_o = record_formed_q ? record_line_q : record_now;

  assign event_drained_o = event_drained_q;
  assign event_dropped_o = event_dropped_q;

  always_comb begin
    record_error_o                  = '0;
    record_error_o.valid            = record_failed;
    record_error_o.kind             = ERROR_RECORD_FAILED;
    record_error_o.addr[ADDR_W-1:0] = record_addr_o;
  end

  `FER_ASSERT(step_legal_a,
              step_q inside {STEP_IDLE, STEP_STOP, STEP_DRAIN, STEP_RECORD, STEP_DONE})
  `FER_ASSERT_IMPLY(armed_stays_a, pf_armed, ##1 pf_armed)
  `FER_ASSERT_HOLD(record_hold_a, record_valid_o, record_ready_i, record_addr_o)
  `FER_ASSERT_IMPLY(record_after_address_a, record_valid_o || record_failed, !sequence_first)
  `FER_ASSERT_IMPLY(record_address_kept_a, !sequence_first, ##1 $stable(record_addr_q))
  `FER_ASSERT_IMPLY(done_stays_a, step_q == STEP_DONE, ##1 step_q == STEP_DONE)
  `FER_ASSERT_IMPLY(sequence_never_leaves_a, sequence_on, ##1 step_q != STEP_IDLE)
  `FER_ASSERT_IMPLY(drop_once_a, pf_drop_o, ##1 !pf_drop_o)
  `FER_ASSERT_IMPLY(record_after_drop_a, record_valid_o, dropped_q)
  `FER_ASSERT_HOLD(record_line_hold_a, record_valid_o, record_ready_i, record_line_o)
  `FER_ASSERT(
      outcomes_within_usage_a,
      (CountW + 1)'(durable_count_i) + (CountW + 1)'(lost_count_i) <= (CountW + 1)'(usage_i))
  `FER_ASSERT_IMPLY(record_at_drain_end_a, step_q == STEP_DRAIN && drained, ##1 record_valid_o)
  `FER_ASSERT_IMPLY(clean_record_drained_a, record_valid_o && !record_formed_q && !aborted_q,
                    usage_i == '0)
  `FER_ASSERT_IMPLY(stop_ends_at_wait_a, step_q == STEP_STOP && commit_wait_over,
                    ##1 step_q != STEP_STOP)
  `FER_ASSERT_IMPLY(stop_ends_at_commit_a, step_q == STEP_STOP && commit_fire_i,
                    ##1 step_q != STEP_STOP)

  // every line is counted at most once, so the sum stays within the buffer
`ifndef FER_NO_ASSERT
  logic [CountW+1:0] counted_lines;

  assign counted_lines = (CountW + 2)'(written_q) + (CountW + 2)'(failed_q)
      + (CountW + 2)'(dropped_lines_q);

  `FER_ASSERT(counts_no_wrap_a, counted_lines < (CountW + 2)'(1 << CountW))
`endif

endmodule
