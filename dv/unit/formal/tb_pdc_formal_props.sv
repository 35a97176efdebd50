module tb_pdc_formal_props;
  import fer_pdc_pkg::*;

  localparam int unsigned Depth = 64;
  localparam int unsigned AddrW = 28;
  localparam int unsigned TagW = 6;
  localparam int unsigned Reads = 8;
  localparam int unsigned Flushes = 4;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned SlotW = $clog2(Reads);
  localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW;
  localparam int unsigned IdW = IdIndexW + 2;

  localparam int unsigned ResetCycle = 12000;
  localparam int unsigned PowerFailCycle = 26000;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned Lines = 12;
  localparam int unsigned MinFlushes = 50;
  localparam int unsigned MinFirstSends = 500;
  localparam int unsigned MinWriteMatches = 200;

  // apb offsets of the settings the run programs
  localparam logic [11:0] RegCommand = 12'h014;
  localparam logic [11:0] RegBudget = 12'h020;
  localparam logic [11:0] RegCostLine = 12'h024;
  localparam logic [11:0] RegCostFixed = 12'h028;
  localparam logic [11:0] RegPfRetries = 12'h02c;

  logic clk;
  logic rst_ni;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  logic                       req_valid;
  logic                       req_ready;
  op_e                        req_op;
  logic    [        TagW-1:0] req_tag;
  logic    [       AddrW-1:0] req_addr;
  logic    [LineDataBits-1:0] req_data;
  logic                       commit_valid;
  logic                       commit_ready;
  logic                       commit_discard;
  logic                       rsp_valid;
  logic                       rsp_ready;
  rsp_op_e                    rsp_op;
  logic    [        TagW-1:0] rsp_tag;
  logic    [LineDataBits-1:0] rsp_data;
  logic    [LineMetaBits-1:0] rsp_meta;
  logic                       rsp_poison;
  status_e                    rsp_status;
  logic                       mc_valid;
  logic                       mc_ready;
  logic                       mc_write;
  logic    [         IdW-1:0] mc_id;
  logic    [       AddrW-1:0] mc_addr;
  logic    [LineDataBits-1:0] mc_data;
  logic    [LineMetaBits-1:0] mc_meta;
  logic                       mc_poison;
  logic                       ma_valid;
  logic    [         IdW-1:0] ma_id;
  logic                       ma_error;
  logic                       md_valid;
  logic    [         IdW-1:0] md_id;
  logic    [LineDataBits-1:0] md_data;
  logic                       md_error;
  logic                       mc_idle;
  logic                       pf;
  logic                       pf_active;
  logic                       pf_done;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic    [            11:0] paddr;
  logic    [            31:0] pwdata;
  logic    [            31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;

  fer_pdc #(
      .DEPTH  (Depth),
      .ADDR_W (AddrW),
      .TAG_W  (TagW),
      .READS  (Reads),
      .FLUSHES(Flushes)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_op_i        (req_op),
      .req_tag_i       (req_tag),
      .req_addr_i      (req_addr),
      .req_data_i      (req_data),
      .req_meta_i      ('0),
      .req_poison_i    (1'b0),
      .commit_valid_i  (commit_valid),
      .commit_ready_o  (commit_ready),
      .commit_discard_i(commit_discard),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_op_o        (rsp_op),
      .rsp_tag_o       (rsp_tag),
      .rsp_data_o      (rsp_data),
      .rsp_meta_o      (rsp_meta),
      .rsp_poison_o    (rsp_poison),
      .rsp_status_o    (rsp_status),
      .mc_valid_o      (mc_valid),
      .mc_ready_i      (mc_ready),
      .mc_write_o      (mc_write),
      .mc_id_o         (mc_id),
      .mc_addr_o       (mc_addr),
      .mc_data_o       (mc_data),
      .mc_meta_o       (mc_meta),
      .mc_poison_o     (mc_poison),
      .ma_valid_i      (ma_valid),
      .ma_id_i         (ma_id),
      .ma_error_i      (ma_error),
      .md_valid_i      (md_valid),
      .md_id_i         (md_id),
      .md_data_i       (md_data),
      .md_meta_i       ('0),
      .md_poison_i     (1'b0),
      .md_error_i      (md_error),
      .mc_idle_i       (mc_idle),
      .pf_i            (pf),
      .holdup_low_i    (1'b0),
      .pf_active_o     (pf_active),
      .pf_done_o       (pf_done),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (4'hf),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq)
  );

  // Requests go to a few lines, so that writes and reads meet. An offered
  // request is held until taken, even after a power failure closes the port.
  always @(posedge clk) begin
    if (!rst_ni) begin
      req_valid <= 1'b0;
    end else if (!req_valid || req_ready) begin
      int unsigned pick;
      pick = $urandom_range(99);
      req_valid <= !pf && $urandom_range(3) != 0;
      req_op <= pick < 55 ? OP_WRITE : pick < 85 ? OP_READ : OP_FLUSH;
      req_tag <= TagW'($urandom);
      req_addr <= AddrW'($urandom_range(Lines - 1));
      req_data <= {16{$urandom}};
    end
  end

  // commits often, discards now and then
  always @(posedge clk) begin
    if (!rst_ni) begin
      commit_valid   <= 1'b0;
      commit_discard <= 1'b0;
    end else if (!commit_valid || commit_ready) begin
      commit_valid   <= $urandom_range(5) == 0;
      commit_discard <= $urandom_range(19) == 0;
    end
  end

  always @(posedge clk) rsp_ready <= $urandom_range(4) != 0;

  // media: each command is answered once, after a few cycles, sometimes with an error
  typedef struct {
    int unsigned    due;
    logic [IdW-1:0] id;
    logic           error;
  } answer_t;

  answer_t acks [$];
  answer_t reads[$];

  always @(posedge clk) begin
    mc_ready <= $urandom_range(3) != 0;
    ma_valid <= 1'b0;
    md_valid <= 1'b0;
    if (!rst_ni) begin
      acks.delete();
      reads.delete();
    end else begin
      if (mc_valid && mc_ready) begin
        answer_t answer;
        answer.due = cycle + $urandom_range(2, 24);
        answer.id = mc_id;
        answer.error = mc_id[IdW-1-:2] == ID_WRITE && $urandom_range(11) == 0;
        if (mc_write) acks.push_back(answer);
        else begin
          answer.error = $urandom_range(15) == 0;
          reads.push_back(answer);
        end
      end
      // one acknowledge and one read beat a cycle, the oldest due first
      for (int i = 0; i < acks.size(); i++) begin
        if (acks[i].due <= cycle) begin
          ma_valid <= 1'b1;
          ma_id <= acks[i].id;
          ma_error <= acks[i].error;
          acks.delete(i);
          break;
        end
      end
      for (int i = 0; i < reads.size(); i++) begin
        if (reads[i].due <= cycle) begin
          md_valid <= 1'b1;
          md_id <= reads[i].id;
          md_error <= reads[i].error;
          md_data <= {16{$urandom}};
          reads.delete(i);
          break;
        end
      end
    end
  end

  task automatic apb_write(logic [11:0] address, logic [31:0] data);
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= address;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    if (pslverr) $error("apb write of 0x%03x refused", address);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Eight lines of capacity, so that the usage crosses it and flushes
  // complete by both rules.
  task automatic start();
    rst_ni <= 1'b0;
    mc_idle <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk);
    apb_write(RegBudget, 2000);
    apb_write(RegCostLine, 100);
    apb_write(RegCostFixed, 1000);
    apb_write(RegPfRetries, 2);
    apb_write(RegCommand, 1);
    repeat (10) @(posedge clk);
    mc_idle <= 1'b1;
  endtask

  initial begin
    int unsigned failures;
    int unsigned flushes;
    int unsigned first_sends;
    int unsigned write_matches;
    // the reset falls after time zero, so that its edge reaches every flop
    pf = 1'b0;
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    start();
    while (cycle < ResetCycle) @(posedge clk);
    start();
    while (cycle < PowerFailCycle) @(posedge clk);
    pf <= 1'b1;
    while (!pf_done) @(posedge clk);
    repeat (100) @(posedge clk);

    failures = dut.u_buffer.u_buffer_sva.failures + dut.u_flush.u_flush_sva.failures
        + dut.u_drain.u_drain_sva.failures;
    flushes = dut.u_flush.u_flush_sva.followed;
    first_sends = dut.u_drain.u_drain_sva.first_sends;
    write_matches = dut.u_buffer.u_buffer_sva.write_matches;
    $display("followed %0d flushes, %0d first sends, %0d writes over a newer line, %0d failures",
             flushes, first_sends, write_matches, failures);
    if (flushes < MinFlushes) begin
      $error("too few flushes followed to their response");
    end else if (first_sends < MinFirstSends) begin
      $error("too few writes sent to the media");
    end else if (write_matches < MinWriteMatches) begin
      $error("too few writes met an older write of their line");
    end else if (failures == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
