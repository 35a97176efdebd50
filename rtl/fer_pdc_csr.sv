`include "fer_assert.svh"

module fer_pdc_csr
  import fer_pdc_pkg::*;
#(
    parameter int unsigned DEPTH   = 128,
    parameter int unsigned ADDR_W  = 34,
    parameter int unsigned TAG_W   = 10,
    parameter int unsigned READS   = 32,
    parameter int unsigned FLUSHES = 16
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

    // controls
    output config_t        config_o,
    output energy_config_t energy_shadow_o,
    output logic           shadow_commit_o,
    output logic           sw_pf_start_o,

    // status
    input pf_step_e              step_i,
    input logic                  protected_i,
    input logic                  computing_i,
    input logic                  idle_seen_i,
    input logic     [CountW-1:0] capacity_i,
    input logic     [CountW-1:0] usage_i,
    input logic                  over_capacity_i,
    input logic                  pf_active_i,
    input logic                  pf_done_i,

    // counters, error log, interrupt
    input  events_t       events_i,
    input  error_report_t write_error_i,
    input  error_report_t read_error_i,
    input  error_report_t record_error_i,
    output logic          irq_o
);

  localparam int unsigned WordAddrW = ApbAddrW - 2;
  localparam int unsigned CounterW = 32;
  localparam int unsigned Counters = 11;
  localparam int unsigned Causes = 6;
  localparam int unsigned HighAddrW = MaxAddrW - 32;

  // register offsets, in words
  localparam logic [WordAddrW-1:0] RegId = WordAddrW'('h000 >> 2);
  localparam logic [WordAddrW-1:0] RegBuild = WordAddrW'('h004 >> 2);
  localparam logic [WordAddrW-1:0] RegBuildWidth = WordAddrW'('h008 >> 2);
  localparam logic [WordAddrW-1:0] RegCtrl = WordAddrW'('h010 >> 2);
  localparam logic [WordAddrW-1:0] RegCommand = WordAddrW'('h014 >> 2);
  localparam logic [WordAddrW-1:0] RegBudget = WordAddrW'('h020 >> 2);
  localparam logic [WordAddrW-1:0] RegCostLine = WordAddrW'('h024 >> 2);
  localparam logic [WordAddrW-1:0] RegCostFixed = WordAddrW'('h028 >> 2);
  localparam logic [WordAddrW-1:0] RegPfRetries = WordAddrW'('h02c >> 2);
  localparam logic [WordAddrW-1:0] RegPfFilter = WordAddrW'('h030 >> 2);
  localparam logic [WordAddrW-1:0] RegCommitWait = WordAddrW'('h034 >> 2);
  localparam logic [WordAddrW-1:0] RegPfDeadline = WordAddrW'('h038 >> 2);
  localparam logic [WordAddrW-1:0] RegRecordReserve = WordAddrW'('h03c >> 2);
  localparam logic [WordAddrW-1:0] RegRecordWait = WordAddrW'('h040 >> 2);
  localparam logic [WordAddrW-1:0] RegRecordAddrLo = WordAddrW'('h044 >> 2);
  localparam logic [WordAddrW-1:0] RegRecordAddrHi = WordAddrW'('h048 >> 2);
  localparam logic [WordAddrW-1:0] RegRetryLimit = WordAddrW'('h04c >> 2);
  localparam logic [WordAddrW-1:0] RegDrainHigh = WordAddrW'('h050 >> 2);
  localparam logic [WordAddrW-1:0] RegStatus = WordAddrW'('h060 >> 2);
  localparam logic [WordAddrW-1:0] RegCapacity = WordAddrW'('h064 >> 2);
  localparam logic [WordAddrW-1:0] RegUsage = WordAddrW'('h068 >> 2);
  localparam logic [WordAddrW-1:0] RegCounterBase = WordAddrW'('h080 >> 2);
  localparam logic [WordAddrW-1:0] RegErrLog = WordAddrW'('h0c0 >> 2);
  localparam logic [WordAddrW-1:0] RegErrAddrLo = WordAddrW'('h0c4 >> 2);
  localparam logic [WordAddrW-1:0] RegErrAddrHi = WordAddrW'('h0c8 >> 2);
  localparam logic [WordAddrW-1:0] RegIrqStatus = WordAddrW'('h0d0 >> 2);
  localparam logic [WordAddrW-1:0] RegIrqMask = WordAddrW'('h0d4 >> 2);

  localparam logic [ApbDataW-1:0] IdValue = 32'h4650_4443;

  // address bits at or above ADDR_W are not stored
  localparam logic [MaxAddrW-1:0] AddrMask = MaxAddrW'((41'(1) << ADDR_W) - 41'(1));

  // reset values
  localparam logic [15:0] CostLineReset = 16'd1;
  localparam logic [7:0] PfFilterReset = 8'd4;
  localparam logic [15:0] CommitWaitReset = 16'd64;
  localparam logic [23:0] PfDeadlineReset = 24'd100000;
  localparam logic [15:0] RecordReserveReset = 16'd256;
  localparam logic [15:0] RecordWaitReset = 16'd1024;
  localparam logic [3:0] RetryLimitReset = 4'd3;
  localparam logic [CountW-1:0] DrainHighReset = CountW'(DEPTH / 2);

  // interrupt causes
  localparam int unsigned CauseWriteLost = 0;
  localparam int unsigned CauseReadError = 1;
  localparam int unsigned CauseFlushFailed = 2;
  localparam int unsigned CausePfActive = 3;
  localparam int unsigned CausePfDone = 4;
  localparam int unsigned CauseOverCapacity = 5;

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
  // As in the link's register block, read data and the error response are
  // registered in the setup phase and writes decode the address registered
  // there, so the access phase needs no wait state.
  logic [WordAddrW-1:0] word_addr;
  logic                 access;
  logic                 write_ok;
  logic [ ApbDataW-1:0] byte_mask;
  logic [ ApbDataW-1:0] read_data;
  logic                 mapped;
  logic                 writable;
  logic [ ApbDataW-1:0] rdata_q;
  logic                 pslverr_q;
  logic [WordAddrW-1:0] write_addr_q;
  logic [ ApbDataW-1:0] write_bits;

  assign word_addr = paddr_i[ApbAddrW-1:2];
  assign pready_o = running_q;
  assign access = psel_i && penable_i && pready_o;
  assign write_ok = access && pwrite_i && !pslverr_q;
  assign prdata_o = rdata_q;
  assign pslverr_o = pslverr_q;
  assign write_bits = pwdata_i & byte_mask;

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

  // live controls
  config_t config_q;
  logic    shadow_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q.protect        <= 1'b1;
      config_q.auto_commit    <= 1'b0;
      config_q.pf_filter      <= PfFilterReset;
      config_q.commit_wait    <= CommitWaitReset;
      config_q.pf_deadline    <= PfDeadlineReset;
      config_q.record_reserve <= RecordReserveReset;
      config_q.record_wait    <= RecordWaitReset;
      config_q.record_addr    <= '0;
      config_q.retry_limit    <= RetryLimitReset;
      config_q.drain_high     <= DrainHighReset;
      shadow_commit_q         <= 1'b0;
    end else begin
      shadow_commit_q <= write_ok && write_addr_q == RegCommand && write_bits[0]
          && (step_i == STEP_IDLE);
      if (write_ok && write_addr_q == RegCtrl && pstrb_i[0]) begin
        config_q.protect     <= pwdata_i[0];
        config_q.auto_commit <= pwdata_i[1];
      end
      if (write_ok && write_addr_q == RegPfFilter) begin
        config_q.pf_filter <= 8'(merge(ApbDataW'(config_q.pf_filter), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegCommitWait) begin
        config_q.commit_wait <= 16'(merge(ApbDataW'(config_q.commit_wait), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegPfDeadline) begin
        config_q.pf_deadline <= 24'(merge(ApbDataW'(config_q.pf_deadline), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegRecordReserve) begin
        config_q.record_reserve <=
            16'(merge(ApbDataW'(config_q.record_reserve), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegRecordWait) begin
        config_q.record_wait <= 16'(merge(ApbDataW'(config_q.record_wait), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegRecordAddrLo) begin
        config_q.record_addr[31:0] <= merge(config_q.record_addr[31:0], pwdata_i, byte_mask) &
            AddrMask[31:0];
      end
      if (write_ok && write_addr_q == RegRecordAddrHi) begin
        config_q.record_addr[MaxAddrW-1:32] <=
            HighAddrW'(merge(ApbDataW'(config_q.record_addr[MaxAddrW-1:32]), pwdata_i, byte_mask)) &
            AddrMask[MaxAddrW-1:32];
      end
      if (write_ok && write_addr_q == RegRetryLimit) begin
        config_q.retry_limit <= 4'(merge(ApbDataW'(config_q.retry_limit), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegDrainHigh) begin
        config_q.drain_high <= CountW'(merge(ApbDataW'(config_q.drain_high), pwdata_i, byte_mask));
      end
    end
  end

  assign config_o = config_q;
  assign shadow_commit_o = shadow_commit_q;
  // the sequence starts in the cycle after the access phase
  assign sw_pf_start_o = write_ok && write_addr_q == RegCommand && write_bits[1];

  // shadowed energy settings
  energy_config_t shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.budget     <= '0;
      shadow_q.cost_line  <= CostLineReset;
      shadow_q.cost_fixed <= '0;
      shadow_q.pf_retries <= '0;
    end else begin
      if (write_ok && write_addr_q == RegBudget) begin
        shadow_q.budget <= merge(shadow_q.budget, pwdata_i, byte_mask);
      end
      if (write_ok && write_addr_q == RegCostLine) begin
        shadow_q.cost_line <= 16'(merge(ApbDataW'(shadow_q.cost_line), pwdata_i, byte_mask));
      end
      if (write_ok && write_addr_q == RegCostFixed) begin
        shadow_q.cost_fixed <= merge(shadow_q.cost_fixed, pwdata_i, byte_mask);
      end
      if (write_ok && write_addr_q == RegPfRetries) begin
        shadow_q.pf_retries <= 8'(merge(ApbDataW'(shadow_q.pf_retries), pwdata_i, byte_mask));
      end
    end
  end

  assign energy_shadow_o = shadow_q;

  // saturating counters
  // The events are registered first, so a counter counts an event one cycle
  // after it. A write clears the bits it sets and drops the increment of
  // that cycle.
  logic [Counters-1:0][CounterW-1:0] counter_q;
  logic [Counters-1:0][CountW-1:0] increment;
  logic [Counters-1:0] counter_write;
  events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  always_comb begin
    increment     = '0;
    increment[0]  = CountW'(events_q.write);
    increment[1]  = CountW'(events_q.read);
    increment[2]  = CountW'(events_q.read_hit);
    increment[3]  = CountW'(events_q.flush);
    increment[4]  = CountW'(events_q.flushes_failed);
    increment[5]  = CountW'(events_q.media_errors);
    increment[6]  = CountW'(events_q.retry);
    increment[7]  = CountW'(events_q.superseded);
    increment[8]  = events_q.writes_lost;
    increment[9]  = events_q.pf_drained;
    increment[10] = events_q.pf_dropped;
  end

  for (genvar c = 0; c < Counters; c++) begin : g_counter_write
    assign counter_write[c] = write_ok && write_addr_q == RegCounterBase + WordAddrW'(c);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int c = 0; c < Counters; c++) begin
        if (counter_write[c]) begin
          counter_q[c] <= counter_q[c] & ~write_bits;
        end else if (counter_q[c] > '1 - CounterW'(increment[c])) begin
          counter_q[c] <= '1;
        end else begin
          counter_q[c] <= counter_q[c] + CounterW'(increment[c]);
        end
      end
    end
  end

  // error alignment
  // A write loss arrives 4 cycles after the cycle that decides it, a read
  // error 1 cycle after its read data and a failed record in the cycle that
  // decides it. The read and record reports are delayed to the loss's
  // latency, so that the log orders every error by its deciding cycle.
  localparam int unsigned LossLatency = 4;
  localparam int unsigned ReadErrorDelay = LossLatency - 1;
  localparam int unsigned RecordErrorDelay = LossLatency;

  error_report_t [  ReadErrorDelay-1:0] read_error_q;
  error_report_t [RecordErrorDelay-1:0] record_error_q;
  error_report_t                        read_error;
  error_report_t                        record_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_q   <= '0;
      record_error_q <= '0;
    end else begin
      read_error_q   <= {read_error_q[ReadErrorDelay-2:0], read_error_i};
      record_error_q <= {record_error_q[RecordErrorDelay-2:0], record_error_i};
    end
  end

  assign read_error   = read_error_q[ReadErrorDelay-1];
  assign record_error = record_error_q[RecordErrorDelay-1];

  // first-error log
  error_report_t log_q;
  error_report_t first_error;
  logic          log_clear;

  always_comb begin
    if (write_error_i.valid) begin
      first_error = write_error_i;
    end else if (read_error.valid) begin
      first_error = read_error;
    end else begin
      first_error = record_error;
    end
  end

  assign log_clear = write_ok && write_addr_q == RegErrLog && write_bits[0];

  // An error arrives LossLatency cycles after the cycle that decides it, so
  // one decided at or before a clear can arrive after it. Such an error is
  // dropped, as it would have been logged and then cleared.
  logic [LossLatency-1:0] clear_recent_q;
  logic                   cleared_since;

  assign cleared_since = |clear_recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_recent_q <= '0;
      log_q          <= '0;
    end else begin
      clear_recent_q <= {clear_recent_q[LossLatency-2:0], log_clear};
      if (log_clear) begin
        log_q.valid <= 1'b0;
      end else if (!log_q.valid && first_error.valid && !cleared_since) begin
        log_q <= first_error;
      end
    end
  end

  // interrupt
  // A cause raised in the cycle of its write-1-to-clear stays set.
  logic [Causes-1:0] cause;
  logic [Causes-1:0] irq_status_q;
  logic [Causes-1:0] irq_mask_q;
  logic [Causes-1:0] irq_clear;
  logic              pf_active_q;
  logic              pf_done_q;
  logic              exposed_q;

  always_comb begin
    cause                    = '0;
    cause[CauseWriteLost]    = write_error_i.valid;
    cause[CauseReadError]    = read_error_i.valid;
    cause[CauseFlushFailed]  = events_i.flushes_failed != '0;
    cause[CausePfActive]     = pf_active_i && !pf_active_q;
    cause[CausePfDone]       = pf_done_i && !pf_done_q;
    cause[CauseOverCapacity] = config_q.protect && over_capacity_i && !exposed_q;
  end

  assign irq_clear = (write_ok && write_addr_q == RegIrqStatus) ? write_bits[Causes-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_mask_q   <= '0;
      pf_active_q  <= 1'b0;
      pf_done_q    <= 1'b0;
      exposed_q    <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | cause;
      pf_active_q  <= pf_active_i;
      pf_done_q    <= pf_done_i;
      exposed_q    <= config_q.protect && over_capacity_i;
      if (write_ok && write_addr_q == RegIrqMask) begin
        irq_mask_q <= Causes'(merge(ApbDataW'(irq_mask_q), pwdata_i, byte_mask));
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_mask_q) && running_q;

  // read mux and decode
  logic [WordAddrW-1:0] counter_offset;

  assign counter_offset = word_addr - RegCounterBase;

  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    writable  = 1'b0;
    case (word_addr)
      RegId:        read_data = IdValue;
      RegBuild: begin
        read_data[8:0]   = 9'(DEPTH);
        read_data[22:16] = 7'(READS);
        read_data[29:24] = 6'(FLUSHES);
      end
      RegBuildWidth: begin
        read_data[5:0]  = 6'(ADDR_W);
        read_data[11:8] = 4'(TAG_W);
      end
      RegCtrl: begin
        read_data[0] = config_q.protect;
        read_data[1] = config_q.auto_commit;
        writable     = 1'b1;
      end
      RegCommand:   writable = 1'b1;
      RegBudget: begin
        read_data = shadow_q.budget;
        writable  = 1'b1;
      end
      RegCostLine: begin
        read_data[15:0] = shadow_q.cost_line;
        writable        = 1'b1;
      end
      RegCostFixed: begin
        read_data = shadow_q.cost_fixed;
        writable  = 1'b1;
      end
      RegPfRetries: begin
        read_data[7:0] = shadow_q.pf_retries;
        writable       = 1'b1;
      end
      RegPfFilter: begin
        read_data[7:0] = config_q.pf_filter;
        writable       = 1'b1;
      end
      RegCommitWait: begin
        read_data[15:0] = config_q.commit_wait;
        writable        = 1'b1;
      end
      RegPfDeadline: begin
        read_data[23:0] = config_q.pf_deadline;
        writable        = 1'b1;
      end
      RegRecordReserve: begin
        read_data[15:0] = config_q.record_reserve;
        writable        = 1'b1;
      end
      RegRecordWait: begin
        read_data[15:0] = config_q.record_wait;
        writable        = 1'b1;
      end
      RegRecordAddrLo: begin
        read_data = config_q.record_addr[31:0];
        writable  = 1'b1;
      end
      RegRecordAddrHi: begin
        read_data[HighAddrW-1:0] = config_q.record_addr[MaxAddrW-1:32];
        writable                 = 1'b1;
      end
      RegRetryLimit: begin
        read_data[3:0] = config_q.retry_limit;
        writable       = 1'b1;
      end
      RegDrainHigh: begin
        read_data[CountW-1:0] = config_q.drain_high;
        writable              = 1'b1;
      end
      RegStatus: begin
        read_data[2:0] = step_i;
        read_data[4]   = protected_i;
        read_data[5]   = computing_i;
        read_data[6]   = idle_seen_i;
      end
      RegCapacity:  read_data[CountW-1:0] = capacity_i;
      RegUsage:     read_data[CountW-1:0] = usage_i;
      RegErrLog: begin
        read_data[0]   = log_q.valid;
        read_data[2:1] = log_q.valid ? log_q.kind : '0;
        writable       = 1'b1;
      end
      RegErrAddrLo: read_data = log_q.valid ? log_q.addr[31:0] : '0;
      RegErrAddrHi: read_data[HighAddrW-1:0] = log_q.valid ? log_q.addr[MaxAddrW-1:32] : '0;
      RegIrqStatus: begin
        read_data[Causes-1:0] = irq_status_q;
        writable              = 1'b1;
      end
      RegIrqMask: begin
        read_data[Causes-1:0] = irq_mask_q;
        writable              = 1'b1;
      end
      default: begin
        // an address below the base wraps to a large offset
        if (counter_offset < WordAddrW'(Counters)) begin
          read_data = counter_q[counter_offset[$clog2(Counters)-1:0]];
          writable  = 1'b1;
        end else begin
          mapped = 1'b0;
        end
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
  `FER_ASSERT_IMPLY(log_holds_first_a, $past(log_q.valid) && !$past(log_clear), $stable(log_q))
  `FER_ASSERT_IMPLY(loss_logged_first_a,
                    write_error_i.valid && !log_q.valid && !log_clear && !cleared_since,
                    ##1 log_q.valid && log_q.kind == ERROR_WRITE_LOST)
  `FER_ASSERT_IMPLY(read_error_delay_a, read_error.valid, read_error == $past(read_error_i,
                                                                              ReadErrorDelay))
  `FER_ASSERT_IMPLY(record_error_delay_a, record_error.valid, record_error == $past
                    (record_error_i, RecordErrorDelay))
  // Outside a power-fail sequence every loss is decided by a failing
  // acknowledge, counted as a media error in the cycle after it. A spent
  // retry reserve decides losses with no acknowledge, in a sequence only.
  `FER_ASSERT_IMPLY(loss_latency_a, write_error_i.valid && !pf_active_i,
                    $past(events_i.media_errors != '0, LossLatency - 1))
  `FER_ASSERT_IMPLY(loss_counted_a, write_error_i.valid, $past(events_i.writes_lost != '0))
`ifndef FER_NO_ASSERT
  // The write is kept in a register rather than taken by $past, because a
  // $past of this signal, which follows the APB inputs, missed a clear in
  // the cycle before when the testbench ran in Verilator.
  for (genvar c = 0; c < Counters; c++) begin : g_counter_checks
    logic counter_written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_written_q <= 1'b0;
      end else begin
        counter_written_q <= counter_write[c];
      end
    end

    `FER_ASSERT_IMPLY(counter_never_falls_a, !counter_written_q, counter_q[c] >= $past(counter_q[c]
                      ))
  end
`endif

  `FER_COVER(log_cleared_c, log_clear && log_q.valid)
  `FER_COVER(irq_raised_c, irq_o)

endmodule
