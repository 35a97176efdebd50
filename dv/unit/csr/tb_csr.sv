module tb_csr;
  import fer_pkg::*;

  parameter int unsigned NUM_LANES = 8;
  parameter int unsigned SLOT_DEPTH = 128;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned NumEventCounters = 22;
  localparam int unsigned NumCounters = NumEventCounters + NUM_LANES;
  localparam int unsigned NumIrqCauses = 13;
  localparam int unsigned MaxWaits = 4;

  // registers as specified, byte offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h010;
  localparam logic [11:0] AddrCommand = 12'h014;
  localparam logic [11:0] AddrRcfgMap = 12'h018;
  localparam logic [11:0] AddrLaneEnable = 12'h01c;
  localparam logic [11:0] AddrSwitchMargin = 12'h020;
  localparam logic [11:0] AddrRecoveryDelay = 12'h024;
  localparam logic [11:0] AddrFenceTimeout = 12'h028;
  localparam logic [11:0] AddrResyncTimeout = 12'h02c;
  localparam logic [11:0] AddrThreshold = 12'h040;
  localparam logic [11:0] AddrBucket = 12'h044;
  localparam logic [11:0] AddrLimit = 12'h048;
  localparam logic [11:0] AddrActiveThreshold = 12'h060;
  localparam logic [11:0] AddrActiveBucket = 12'h064;
  localparam logic [11:0] AddrActiveLimit = 12'h068;
  localparam logic [11:0] AddrLinkStatus = 12'h080;
  localparam logic [11:0] AddrMapStatus = 12'h084;
  localparam logic [11:0] AddrTxCredit = 12'h088;
  localparam logic [11:0] AddrLaneStatus = 12'h08c;
  localparam logic [11:0] AddrEventStatus = 12'h090;
  localparam logic [11:0] AddrErrLog = 12'h0a0;
  localparam logic [11:0] AddrErrSyndrome = 12'h0a4;
  localparam logic [11:0] AddrErrCount = 12'h0a8;
  localparam logic [11:0] AddrCauseLog = 12'h0ac;
  localparam logic [11:0] AddrIrqStatus = 12'h0c0;
  localparam logic [11:0] AddrIrqEnable = 12'h0c4;
  localparam logic [11:0] AddrEventCount = 12'h100;
  localparam logic [11:0] AddrLaneCount = 12'h180;

  // counter indices
  localparam int CntTxFlits = 0;
  localparam int CntTxNop = 1;
  localparam int CntTxControl = 2;
  localparam int CntTxSlots = 3;
  localparam int CntRxFlits = 6;
  localparam int CntRxNop = 7;
  localparam int CntRxControl = 8;
  localparam int CntRxSlots = 9;
  localparam int CntUncorrectable = 12;
  localparam int CntEpisodes = 17;
  localparam int CntDiscarded = 18;
  localparam int CntSwitches = 19;
  localparam int CntRecovery = 20;
  localparam int CntDegrade = 21;

  // interrupt causes
  localparam int IrqError = 0;
  localparam int IrqContain = 1;
  localparam int IrqFenceTimeout = 2;
  localparam int IrqResyncTimeout = 3;
  localparam int IrqCommitDone = 4;
  localparam int IrqCommitRefused = 5;
  localparam int IrqSwitchDone = 6;
  localparam int IrqDegrade = 7;
  localparam int IrqRecovery = 8;
  localparam int IrqSkewError = 9;
  localparam int IrqLinkUp = 10;
  localparam int IrqLaneLost = 11;
  localparam int IrqLanesShort = 12;

  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1P,
    ACCESS_W1C
  } access_e;

  typedef struct {
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_spec_t;

  import "DPI-C" function int fer_regs_load(
    input int lanes,
    input int depth
  );
  import "DPI-C" function string fer_regs_name(input int index);
  import "DPI-C" function int fer_regs_offset(input int index);
  import "DPI-C" function int fer_regs_reset(input int index);
  import "DPI-C" function int fer_regs_rw_mask(input int index);
  import "DPI-C" function int fer_regs_w1c_mask(input int index);
  import "DPI-C" function int fer_regs_irq_mask(input int cause);
  import "DPI-C" function int fer_regs_lane_status_mask(
    input int lanes,
    input int field
  );

  // clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // dut ports
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic link_enable;
  logic sw_contain;
  logic [NUM_LANES-1:0] lane_enable;
  logic [FlitPosW-1:0] switch_margin;
  logic [15:0] recovery_delay;
  logic [15:0] fence_timeout;
  logic [15:0] resync_timeout;
  logic sw_rcfg_req;
  lane_map_t sw_rcfg_map;
  logic [7:0] health_threshold;
  logic [15:0] bucket_flits;
  credit_t [NumClasses-1:0] class_limit;
  logic limit_apply;
  link_state_e link_state;
  logic viral;
  seq_t last_clean_seq;
  lane_map_t tx_map;
  lane_map_t rx_map;
  logic [NUM_LANES-1:0] rx_lane_locked;
  logic rx_skew_error;
  credit_t [NumClasses-1:0] tx_credit;
  logic repartition_busy;
  logic switch_busy;
  logic tx_flit_sent;
  flit_hdr_t tx_flit_hdr;
  logic tx_discard;
  logic verdict_valid;
  rx_verdict_t verdict;
  dec_report_t report;
  logic cause_valid;
  cause_e cause;
  logic switch_done;
  logic recovery_remap;
  logic degrade_request;
  logic [NUM_LANES-1:0] lane_lost;
  logic lanes_short;
  logic sw_rcfg_dropped;

  fer_csr #(
      .NUM_LANES (NUM_LANES),
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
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
      .viral_i           (viral),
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
      .tx_discard_i      (tx_discard),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .report_i          (report),
      .cause_valid_i     (cause_valid),
      .cause_i           (cause),
      .switch_done_i     (switch_done),
      .recovery_remap_i  (recovery_remap),
      .degrade_request_i (degrade_request),
      .lane_lost_i       (lane_lost),
      .lanes_short_i     (lanes_short),
      .sw_rcfg_dropped_i (sw_rcfg_dropped)
  );

  // bookkeeping
  int errors;
  int checks;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_value(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s is %08h, expected %08h", what, got, want));
  endtask

  task automatic step(input int cycles);
    repeat (cycles) @(posedge clk);
    #0.5;
  endtask

  // register model
  function automatic logic [31:0] lane_bits();
    return 32'((64'd1 << NUM_LANES) - 1);
  endfunction

  function automatic logic [11:0] counter_addr(input int index);
    return (index < NumEventCounters) ? AddrEventCount + 12'(4 * index) :
        AddrLaneCount + 12'(4 * (index - NumEventCounters));
  endfunction

  function automatic reg_spec_t spec_of(input logic [11:0] addr);
    reg_spec_t spec;
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    spec.access = ACCESS_NONE;
    spec.reset = '0;
    spec.mask = '0;
    case (word)
      AddrId: spec = '{ACCESS_RO, 32'h4645_524c, '0};
      AddrBuild: spec = '{ACCESS_RO, (32'(SLOT_DEPTH) << 16) | 32'(NUM_LANES), '0};
      AddrCtrl: spec = '{ACCESS_RW, 32'h1, 32'h1};
      AddrCommand: spec = '{ACCESS_W1P, '0, 32'h7};
      AddrRcfgMap: spec = '{ACCESS_RW, '0, 32'hff};
      AddrLaneEnable: spec = '{ACCESS_RW, lane_bits(), lane_bits()};
      AddrSwitchMargin: spec = '{ACCESS_RW, 32'd8, 32'h3f};
      AddrRecoveryDelay: spec = '{ACCESS_RW, 32'd512, 32'hffff};
      AddrFenceTimeout: spec = '{ACCESS_RW, 32'hffff, 32'hffff};
      AddrResyncTimeout: spec = '{ACCESS_RW, 32'hffff, 32'hffff};
      AddrThreshold: spec = '{ACCESS_RW, 32'd16, 32'hff};
      AddrBucket: spec = '{ACCESS_RW, 32'd1024, 32'hffff};
      AddrLimit: spec = '{ACCESS_RW, 32'(SLOT_DEPTH * 3 / 8), 32'h1ff};
      AddrLimit + 12'h4: spec = '{ACCESS_RW, 32'(SLOT_DEPTH * 3 / 8), 32'h1ff};
      AddrLimit + 12'h8: spec = '{ACCESS_RW, 32'(SLOT_DEPTH / 4), 32'h1ff};
      AddrActiveThreshold: spec = '{ACCESS_RO, 32'd16, '0};
      AddrActiveBucket: spec = '{ACCESS_RO, 32'd1024, '0};
      AddrActiveLimit: spec = '{ACCESS_RO, 32'(SLOT_DEPTH * 3 / 8), '0};
      AddrActiveLimit + 12'h4: spec = '{ACCESS_RO, 32'(SLOT_DEPTH * 3 / 8), '0};
      AddrActiveLimit + 12'h8: spec = '{ACCESS_RO, 32'(SLOT_DEPTH / 4), '0};
      AddrLinkStatus, AddrMapStatus, AddrTxCredit: spec = '{ACCESS_RO, '0, '0};
      AddrLaneStatus: spec = '{ACCESS_RO, lane_bits(), '0};
      AddrEventStatus: spec = '{ACCESS_W1C, '0, 32'h1};
      AddrErrLog: spec = '{ACCESS_W1C, '0, 32'h1};
      AddrErrSyndrome, AddrErrCount: spec = '{ACCESS_RO, '0, '0};
      AddrCauseLog: spec = '{ACCESS_W1C, '0, 32'h1};
      AddrIrqStatus: spec = '{ACCESS_W1C, '0, 32'h1fff};
      AddrIrqEnable: spec = '{ACCESS_RW, '0, 32'h1fff};
      default: begin
        for (int i = 0; i < NumCounters; i++) begin
          if (word == counter_addr(i)) spec = '{ACCESS_W1C, '0, '1};
        end
      end
    endcase
    return spec;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // apb bfm, called just after a rising edge, returns just after the edge
  // that ends the access
  int access_cycle;
  int wait_total;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                            output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    step(1);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > MaxWaits) $fatal(1, "cycle %0d: pready stuck low", cycle);
    end
    access_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    step(1);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = 12'($urandom);
    pwdata = $urandom;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf, input logic err_expected = 1'b0);
    logic [31:0] rdata;
    logic err;
    int waits;
    apb_access(1'b1, addr, data, strb, rdata, err, waits);
    checks++;
    if (waits != 0) fail($sformatf("write to %03h took %0d wait states", addr, waits));
    if (err !== err_expected) fail($sformatf("write to %03h: pslverr %b", addr, err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic err_expected = 1'b0);
    logic err;
    int   waits;
    apb_access(1'b0, addr, '0, 4'h0, data, err, waits);
    checks++;
    if (waits != 0) fail($sformatf("read of %03h took %0d wait states", addr, waits));
    if (err !== err_expected) fail($sformatf("read of %03h: pslverr %b", addr, err));
  endtask

  task automatic check_read(input string what, input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    apb_read(addr, data);
    expect_value(what, data, want);
  endtask

  // event driver and its model
  typedef struct {
    bit                 tx_sent;
    flit_hdr_t          tx_hdr;
    bit                 discard;
    bit                 verdict_valid;
    rx_verdict_t        verdict;
    dec_report_t        report;
    bit                 cause_valid;
    cause_e             cause;
    bit                 switch_done;
    bit                 recovery;
    bit                 degrade;
    bit                 skew;
    bit [NUM_LANES-1:0] lane_lost;
    bit                 lanes_short;
    bit                 dropped;
  } event_t;

  event_t event_queue[$];
  bit random_events;
  bit [NUM_LANES-1:0] level_lane_lost;
  bit level_lanes_short;
  link_state_e link_state_next;
  event_t last_event;
  link_state_e last_state;

  longint unsigned model_count[NumCounters];
  bit [NumIrqCauses-1:0] model_irq;
  bit model_switch_dropped;
  bit [NUM_LANES-1:0] model_never_locked;
  bit model_err_valid;
  logic [31:0] model_err_log;
  logic [31:0] model_err_syndrome;
  int model_err_count;
  bit model_cause_valid;
  cause_e model_cause;
  int model_cause_count;
  int verdict_cycles[$];

  function automatic event_t idle_event();
    event_t item;
    item.tx_sent = 0;
    item.tx_hdr = '0;
    item.discard = 0;
    item.verdict_valid = 0;
    item.verdict = '0;
    item.report = '0;
    item.cause_valid = 0;
    item.cause = CAUSE_NONE;
    item.switch_done = 0;
    item.recovery = 0;
    item.degrade = 0;
    item.skew = 0;
    item.lane_lost = level_lane_lost;
    item.lanes_short = level_lanes_short;
    item.dropped = 0;
    return item;
  endfunction

  function automatic dec_report_t random_report();
    dec_report_t value;
    value = '0;
    for (int cw = 0; cw < NumCodewords; cw++) begin
      int draw;
      draw = $urandom_range(99);
      value.status[cw] = (draw < 70) ? 2'd0 : (draw < 95) ? 2'd1 : 2'd2;
      value.syndrome[cw] = 24'($urandom);
      value.position[cw] = 5'($urandom);
      value.lane[cw] = 3'($urandom_range(NUM_LANES - 1));
    end
    return value;
  endfunction

  function automatic event_t random_event();
    event_t item;
    item = idle_event();
    if ($urandom_range(3) == 0) begin
      item.tx_sent = 1;
      item.tx_hdr = flit_hdr_t'($urandom);
      item.tx_hdr.ftype = flit_type_e'($urandom_range(2));
    end
    item.discard = $urandom_range(7) == 0;
    if ($urandom_range(3) == 0) begin
      item.verdict_valid = 1;
      item.verdict = rx_verdict_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      item.verdict.verdict = ($urandom_range(3) == 0) ? verdict_e'($urandom_range(1, 5)) :
          VERDICT_CLEAN;
      item.verdict.hdr.ftype = flit_type_e'($urandom_range(2));
      item.report = random_report();
    end
    if ($urandom_range(15) == 0) begin
      item.cause_valid = 1;
      item.cause = cause_e'($urandom_range(1, 10));
    end
    item.switch_done = $urandom_range(5) == 0;
    item.recovery = $urandom_range(5) == 0;
    item.degrade = $urandom_range(5) == 0;
    item.skew = $urandom_range(5) == 0;
    item.lane_lost = ($urandom_range(15) == 0) ? NUM_LANES'($urandom) : last_event.lane_lost;
    item.lanes_short = ($urandom_range(15) == 0) ? !last_event.lanes_short : last_event.lanes_short;
    item.dropped = $urandom_range(7) == 0;
    return item;
  endfunction

  function automatic void count_event(input int index, input int amount);
    model_count[index] += amount;
    if (model_count[index] > 64'hffff_ffff) model_count[index] = 64'hffff_ffff;
  endfunction

  // the model of one cycle of events, from the specification
  function automatic void model_event(input event_t item);
    if (item.tx_sent) begin
      count_event(CntTxFlits, 1);
      if (item.tx_hdr.ftype == FLIT_NOP) count_event(CntTxNop, 1);
      if (item.tx_hdr.ftype == FLIT_CONTROL) count_event(CntTxControl, 1);
      for (int k = 0; k < NumSlots; k++) begin
        if (item.tx_hdr.slot_valid[k] && item.tx_hdr.slot_class[k] < 3) begin
          count_event(CntTxSlots + item.tx_hdr.slot_class[k], 1);
        end
      end
    end
    if (item.discard) count_event(CntDiscarded, 1);
    if (item.verdict_valid) begin
      count_event(CntRxFlits, 1);
      if (item.verdict.verdict == VERDICT_CLEAN) begin
        if (item.verdict.hdr.ftype == FLIT_NOP) count_event(CntRxNop, 1);
        if (item.verdict.hdr.ftype == FLIT_CONTROL) count_event(CntRxControl, 1);
      end else begin
        count_event(CntUncorrectable + item.verdict.verdict - 1, 1);
        model_irq[IrqError] = 1;
        if (model_err_valid) begin
          if (model_err_count < 16'hffff) model_err_count++;
        end else begin
          int first_cw;
          int first_lane;
          first_cw   = -1;
          first_lane = -1;
          for (int cw = 0; cw < NumCodewords; cw++) begin
            if (first_cw < 0 && item.report.status[cw] != 0) first_cw = cw;
            if (first_lane < 0 && item.report.status[cw] == 1) first_lane = cw;
          end
          model_err_valid = 1;
          model_err_log = 32'h1 | (32'(item.verdict.verdict) << 1) |
              (32'(item.verdict.hdr.seq) << 4);
          model_err_syndrome = '0;
          if (first_cw >= 0) begin
            model_err_log |= (32'h1 << 16) | (32'(first_cw) << 17) |
                (32'(item.report.status[first_cw]) << 20);
            model_err_syndrome = 32'(item.report.syndrome[first_cw]);
          end else begin
            model_err_syndrome = 32'(item.report.syndrome[0]);
          end
          if (first_lane >= 0) begin
            model_err_log |= (32'h1 << 22) | (32'(item.report.lane[first_lane]) << 23);
          end
        end
      end
      if (item.verdict.deliver) begin
        for (int k = 0; k < NumSlots; k++) begin
          if (item.verdict.hdr.slot_valid[k] && item.verdict.hdr.slot_class[k] < 3) begin
            count_event(CntRxSlots + item.verdict.hdr.slot_class[k], 1);
          end
        end
      end
      for (int cw = 0; cw < NumCodewords; cw++) begin
        if (item.report.status[cw] == 1) count_event(NumEventCounters + item.report.lane[cw], 1);
      end
    end
    if (item.cause_valid) begin
      if (item.cause == CAUSE_FENCE_TIMEOUT) begin
        model_irq[IrqFenceTimeout] = 1;
      end else if (item.cause == CAUSE_RESYNC_TIMEOUT) begin
        model_irq[IrqResyncTimeout] = 1;
      end else begin
        count_event(CntEpisodes, 1);
        model_irq[IrqContain] = 1;
      end
      if (model_cause_valid) begin
        if (model_cause_count < 16'hffff) model_cause_count++;
      end else begin
        model_cause_valid = 1;
        model_cause = item.cause;
      end
    end
    if (item.switch_done && !last_event.switch_done) begin
      count_event(CntSwitches, 1);
      model_irq[IrqSwitchDone] = 1;
    end
    if (item.recovery && !last_event.recovery) begin
      count_event(CntRecovery, 1);
      model_irq[IrqRecovery] = 1;
    end
    if (item.degrade && !last_event.degrade) begin
      count_event(CntDegrade, 1);
      model_irq[IrqDegrade] = 1;
    end
    if (item.skew && !last_event.skew) model_irq[IrqSkewError] = 1;
    if ((item.lane_lost & ~last_event.lane_lost) != 0) model_irq[IrqLaneLost] = 1;
    if (item.lanes_short && !last_event.lanes_short) model_irq[IrqLanesShort] = 1;
    if (item.dropped) model_switch_dropped = 1;
  endfunction

  task automatic drive_event(input event_t item);
    tx_flit_sent = item.tx_sent;
    tx_flit_hdr = item.tx_hdr;
    tx_discard = item.discard;
    verdict_valid = item.verdict_valid;
    verdict = item.verdict;
    report = item.report;
    cause_valid = item.cause_valid;
    cause = item.cause;
    switch_done = item.switch_done;
    recovery_remap = item.recovery;
    degrade_request = item.degrade;
    rx_skew_error = item.skew;
    lane_lost = item.lane_lost;
    lanes_short = item.lanes_short;
    sw_rcfg_dropped = item.dropped;
  endtask

  // one writer of every event input, just after each rising edge
  initial begin
    forever begin
      event_t item;
      @(posedge clk);
      #0.2;
      if (!rst_n) begin
        item = idle_event();
      end else if (event_queue.size() != 0) begin
        item = event_queue.pop_front();
      end else if (random_events) begin
        item = random_event();
      end else begin
        item = idle_event();
      end
      drive_event(item);
      link_state = link_state_next;
      if (rst_n) begin
        model_event(item);
        if (link_state == LINK_ACTIVE && last_state != LINK_ACTIVE) model_irq[IrqLinkUp] = 1;
        if (item.verdict_valid) verdict_cycles.push_back(cycle);
      end
      last_event = item;
      last_state = link_state;

      // the edge detectors hold zero in reset
      if (!rst_n) begin
        last_event.lane_lost   = '0;
        last_event.lanes_short = 0;
      end
    end
  end

  // lanes never locked since reset, sampled as the block samples them
  always @(posedge clk) begin
    if (!rst_n) model_never_locked = '1;
    else model_never_locked &= ~rx_lane_locked;
  end

  function automatic logic [31:0] lane_status_model();
    return 32'(model_never_locked) | (32'(lane_lost) << 8) | (32'(lanes_short) << 16);
  endfunction

  function automatic bit live_status(input logic [11:0] addr);
    return addr inside {AddrLinkStatus, AddrMapStatus, AddrTxCredit, AddrLaneStatus};
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NumCounters; i++) model_count[i] = 0;
    model_irq = '0;
    model_switch_dropped = 0;
    model_err_valid = 0;
    model_err_count = 0;
    model_cause_valid = 0;
    model_cause_count = 0;
    last_event = idle_event();
    last_event.lane_lost = '0;
    last_event.lanes_short = 0;
    last_state = LINK_LOCKING;
  endtask

  task automatic quiesce();
    random_events = 0;
    wait (event_queue.size() == 0);
    step(4);
  endtask

  // pulse monitors
  int contain_pulses;
  int rcfg_pulses;
  int apply_cycles[$];

  always @(negedge clk) begin
    if (rst_n) begin
      contain_pulses += int'(sw_contain);
      rcfg_pulses += int'(sw_rcfg_req);
      if (limit_apply) apply_cycles.push_back(cycle);
    end
  end

  // reset, checking that no port takes a transfer
  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    model_reset();
    repeat (length) begin
      @(negedge clk);
      checks++;
      if (pready !== 1'b0 || irq !== 1'b0 || sw_contain !== 1'b0 || limit_apply !== 1'b0) begin
        fail("pready, irq or a pulse high in reset");
      end
    end
    @(posedge clk);
    #0.5;
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_first_cycle_after_reset();
    logic [31:0] data;
    logic err;
    int waits;

    // setup phase in the first cycle after reset
    apply_reset(4);
    apb_access(1'b0, AddrId, '0, '0, data, err, waits);
    expect_value("ID read in the first cycle after reset", data, 32'h4645_524c);
    expect_value("its wait states", 32'(waits), 0);
    expect_value("its pslverr", 32'(err), 0);

    // a write started there completes too
    apply_reset(4);
    apb_write(AddrRecoveryDelay, 32'h1234);
    check_read("recovery delay written first", AddrRecoveryDelay, 32'h1234);

    // access phase already running as reset ends waits one cycle
    rst_n = 1'b0;
    model_reset();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = AddrBuild;
    step(1);
    penable = 1'b1;
    step(2);
    rst_n = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > MaxWaits) $fatal(1, "pready stuck low after reset");
    end
    expect_value("access held over reset, data", prdata, (32'(SLOT_DEPTH) << 16) | 32'(NUM_LANES));
    expect_value("access held over reset, wait states", 32'(waits), 1);
    step(1);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_header();
    int entries;
    logic [31:0] data;
    entries = fer_regs_load(NUM_LANES, SLOT_DEPTH);
    expect_value("header register count", 32'(entries), 32'(28 + NumEventCounters + NUM_LANES));
    for (int i = 0; i < entries; i++) begin
      reg_spec_t spec;
      spec = spec_of(12'(fer_regs_offset(i)));
      checks++;
      if (spec.access == ACCESS_NONE)
        fail($sformatf("%s not in the register map", fer_regs_name(i)));
      apb_read(12'(fer_regs_offset(i)), data);
      expect_value($sformatf("%s after reset against the header", fer_regs_name(i)), data,
                   fer_regs_reset(i));
      expect_value($sformatf("%s reset in the header against the model", fer_regs_name(i)),
                   fer_regs_reset(i), spec.reset);
      expect_value($sformatf("%s write-1-to-clear bits in the header", fer_regs_name(i)),
                   fer_regs_w1c_mask(i), (spec.access == ACCESS_W1C) ? spec.mask : '0);
    end
    for (int cause_bit = 0; cause_bit < NumIrqCauses; cause_bit++) begin
      expect_value($sformatf("header mask of interrupt cause %0d", cause_bit), fer_regs_irq_mask(
                   cause_bit), 32'h1 << cause_bit);
    end
    expect_value("header mask of all interrupt causes", fer_regs_irq_mask(-1),
                 32'((64'd1 << NumIrqCauses) - 1));
    expect_value("header NEVER_LOCKED mask", fer_regs_lane_status_mask(NUM_LANES, 0), lane_bits());
    expect_value("header LOST mask", fer_regs_lane_status_mask(NUM_LANES, 1), lane_bits() << 8);
    expect_value("header SHORT mask", fer_regs_lane_status_mask(NUM_LANES, 2), 32'h1 << 16);
    for (int i = 0; i < entries; i++) begin
      if (fer_regs_rw_mask(i) != 0) begin
        apb_write(12'(fer_regs_offset(i)), '1);
        apb_read(12'(fer_regs_offset(i)), data);
        expect_value($sformatf("%s written with ones against the header mask", fer_regs_name(i)),
                     data, fer_regs_rw_mask(i));
      end
    end
  endtask

  task automatic test_reset_values_and_decode();
    logic [31:0] data;
    reg_spec_t spec;
    for (int word = 0; word < 1024; word++) begin
      spec = spec_of(12'(4 * word));
      apb_read(12'(4 * word), data, spec.access == ACCESS_NONE);
      if (spec.access != ACCESS_NONE && !live_status(12'(4 * word))) begin
        expect_value($sformatf("reset value at %03h", 4 * word), data, spec.reset);
      end
      if (12'(4 * word) == AddrLaneStatus) begin
        expect_value("lane status after reset", data, lane_status_model());
        expect_value("its model after reset", lane_status_model(), spec.reset);
      end
      if (spec.access == ACCESS_NONE) begin
        apb_write(12'(4 * word), $urandom, 4'hf, 1'b1);
      end
    end

    // low address bits are ignored
    for (int offset = 1; offset < 4; offset++)
      check_read("ID at an unaligned address", AddrId + 12'(offset), 32'h4645_524c);
  endtask

  task automatic test_read_only();
    logic [31:0] prior;
    logic [31:0] later;
    reg_spec_t spec;
    for (int word = 0; word < 1024; word++) begin
      spec = spec_of(12'(4 * word));
      if (spec.access == ACCESS_RO) begin
        apb_read(12'(4 * word), prior);
        apb_write(12'(4 * word), ~prior, 4'hf, 1'b1);
        apb_read(12'(4 * word), later);
        expect_value($sformatf("read-only %03h after a refused write", 4 * word), later, prior);
      end
    end
  endtask

  task automatic check_ports(input logic [11:0] addr, input logic [31:0] value);
    case (addr)
      AddrCtrl: expect_value("link_enable_o", 32'(link_enable), value);
      AddrRcfgMap: expect_value("sw_rcfg_map_o", 32'(sw_rcfg_map), value);
      AddrLaneEnable: expect_value("lane_enable_o", 32'(lane_enable), value);
      AddrSwitchMargin: expect_value("switch_margin_o", 32'(switch_margin), value);
      AddrRecoveryDelay: expect_value("recovery_delay_o", 32'(recovery_delay), value);
      AddrFenceTimeout: expect_value("fence_timeout_o", 32'(fence_timeout), value);
      AddrResyncTimeout: expect_value("resync_timeout_o", 32'(resync_timeout), value);
      default: ;
    endcase
  endtask

  task automatic test_read_write();
    logic [11:0] rw_regs[] = '{
        AddrCtrl,
        AddrRcfgMap,
        AddrLaneEnable,
        AddrSwitchMargin,
        AddrRecoveryDelay,
        AddrFenceTimeout,
        AddrResyncTimeout,
        AddrThreshold,
        AddrBucket,
        AddrLimit,
        AddrLimit + 12'h4,
        AddrLimit + 12'h8,
        AddrIrqEnable
    };
    logic [31:0] model;
    logic [31:0] data;
    logic [3:0] strb;
    reg_spec_t spec;
    foreach (rw_regs[r]) begin
      spec = spec_of(rw_regs[r]);
      apb_read(rw_regs[r], model);
      for (int n = 0; n < 24; n++) begin
        data = $urandom;
        if (n == 0) data = '0;
        strb  = (n < 2) ? 4'hf : 4'($urandom);
        model = ((model & ~strobe_mask(strb)) | (data & strobe_mask(strb))) & spec.mask;
        if (rw_regs[r] == AddrSwitchMargin && model < 4) model = 4;
        if (rw_regs[r] == AddrBucket && model == 0) model = 1;
        apb_write(rw_regs[r], data, strb);
        check_ports(rw_regs[r], model);
        check_read($sformatf("register %03h after a write with strobe %h", rw_regs[r], strb),
                   rw_regs[r], model);
      end
    end
    apb_write(AddrIrqEnable, '0);
    apb_write(AddrCtrl, 32'h1);
  endtask

  task automatic test_commands();
    int contain_before;
    int rcfg_before;
    apb_write(AddrRcfgMap, 32'h3c);
    contain_before = contain_pulses;
    rcfg_before = rcfg_pulses;
    apb_write(AddrCommand, 32'h1);
    step(2);
    expect_value("containment request pulses", 32'(contain_pulses - contain_before), 1);
    expect_value("reconfiguration pulses", 32'(rcfg_pulses - rcfg_before), 0);
    apb_write(AddrCommand, 32'h2);
    step(2);
    expect_value("reconfiguration request pulses", 32'(rcfg_pulses - rcfg_before), 1);
    expect_value("its map", 32'(sw_rcfg_map), 32'h3c);
    apb_write(AddrCommand, 32'h3, 4'he);
    step(2);
    expect_value("commands without their strobe",
                 32'(contain_pulses - contain_before + rcfg_pulses - rcfg_before), 2);
    check_read("command reads zero", AddrCommand, '0);
  endtask

  // shadow commit
  task automatic write_shadows(input logic [7:0] threshold, input logic [15:0] bucket,
                               input int req, input int rsp, input int flush);
    apb_write(AddrThreshold, 32'(threshold));
    apb_write(AddrBucket, 32'(bucket));
    apb_write(AddrLimit, 32'(req));
    apb_write(AddrLimit + 12'h4, 32'(rsp));
    apb_write(AddrLimit + 12'h8, 32'(flush));
  endtask

  task automatic check_active(input string what, input logic [7:0] threshold,
                              input logic [15:0] bucket, input int req, input int rsp,
                              input int flush);
    expect_value({what, ", threshold port"}, 32'(health_threshold), 32'(threshold));
    expect_value({what, ", bucket port"}, 32'(bucket_flits), 32'(bucket));
    expect_value({what, ", request limit port"}, 32'(class_limit[0]), 32'(req));
    expect_value({what, ", response limit port"}, 32'(class_limit[1]), 32'(rsp));
    expect_value({what, ", flush limit port"}, 32'(class_limit[2]), 32'(flush));
    check_read({what, ", active threshold"}, AddrActiveThreshold, 32'(threshold));
    check_read({what, ", active bucket"}, AddrActiveBucket, 32'(bucket));
    check_read({what, ", active request limit"}, AddrActiveLimit, 32'(req));
    check_read({what, ", active response limit"}, AddrActiveLimit + 12'h4, 32'(rsp));
    check_read({what, ", active flush limit"}, AddrActiveLimit + 12'h8, 32'(flush));
  endtask

  task automatic pulse_verdict();
    event_t item;
    item = idle_event();
    item.verdict_valid = 1;
    item.verdict.verdict = VERDICT_CLEAN;
    event_queue.push_back(item);
    wait (event_queue.size() == 0);
    step(1);
  endtask

  task automatic test_commit();
    int depth;
    int commit_cycle;
    logic [31:0] status;
    depth = SLOT_DEPTH;

    // active link: the commit waits for the next received flit
    link_state_next = LINK_ACTIVE;
    quiesce();
    write_shadows(8'd40, 16'd300, depth / 2, depth / 4, depth / 4);
    apply_cycles.delete();
    verdict_cycles.delete();
    apb_write(AddrCommand, 32'h4);
    step(20);
    expect_value("applies before a flit", 32'(apply_cycles.size()), 0);
    check_active("before the flit", 8'd16, 16'd1024, depth * 3 / 8, depth * 3 / 8, depth / 4);
    apb_read(AddrLinkStatus, status);
    expect_value("commit pending", 32'(status[6]), 1);
    pulse_verdict();
    step(2);
    expect_value("applies at the flit", 32'(apply_cycles.size()), 1);
    if (apply_cycles.size() == 1 && verdict_cycles.size() == 1) begin
      expect_value("apply cycle after the verdict", 32'(apply_cycles[0] - verdict_cycles[0]), 1);
    end
    check_active("after the flit", 8'd40, 16'd300, depth / 2, depth / 4, depth / 4);
    apb_read(AddrLinkStatus, status);
    expect_value("commit no longer pending", 32'(status[7:6]), 0);

    // a verdict in the cycle of the commit write does not apply it
    write_shadows(8'd41, 16'd301, depth / 4, depth / 4, depth / 4);
    apply_cycles.delete();
    begin
      event_t item;
      item = idle_event();
      item.verdict_valid = 1;
      event_queue.push_back(item);
    end
    apb_write(AddrCommand, 32'h4);
    step(10);
    expect_value("verdict of the commit cycle ignored", 32'(apply_cycles.size()), 0);
    pulse_verdict();
    step(2);
    expect_value("applied at the following verdict", 32'(apply_cycles.size()), 1);

    // link not active: at once
    link_state_next = LINK_CONTAIN;
    step(2);
    write_shadows(8'd7, 16'd9, depth / 8, depth / 8, depth * 3 / 4);
    apply_cycles.delete();
    apb_write(AddrCommand, 32'h4);
    commit_cycle = access_cycle;
    step(3);
    expect_value("applies with the link down", 32'(apply_cycles.size()), 1);
    if (apply_cycles.size() == 1) begin
      expect_value("apply cycle after the write", 32'(apply_cycles[0] - commit_cycle), 2);
    end
    check_active("link down", 8'd7, 16'd9, depth / 8, depth / 8, depth * 3 / 4);

    // limits above the depth are refused
    write_shadows(8'd99, 16'd99, depth / 2, depth / 2, 1);
    apply_cycles.delete();
    apb_write(AddrIrqStatus, '1);
    apb_write(AddrCommand, 32'h4);
    step(4);
    expect_value("refused commit applies nothing", 32'(apply_cycles.size()), 0);
    check_active("refused", 8'd7, 16'd9, depth / 8, depth / 8, depth * 3 / 4);
    apb_read(AddrLinkStatus, status);
    expect_value("refused status", 32'(status[7:6]), 32'b10);
    check_read("refused interrupt cause", AddrIrqStatus, 32'h1 << IrqCommitRefused);

    // a good commit clears the refusal
    apb_write(AddrLimit, 32'(depth / 2 - 1));
    apb_write(AddrCommand, 32'h4);
    step(4);
    apb_read(AddrLinkStatus, status);
    expect_value("refusal cleared", 32'(status[7:6]), 0);
    check_active("after the refusal", 8'd99, 16'd99, depth / 2 - 1, depth / 2, 1);
    check_read("done interrupt cause", AddrIrqStatus,
               (32'h1 << IrqCommitRefused) | (32'h1 << IrqCommitDone));
    apb_write(AddrIrqStatus, '1);
    link_state_next = LINK_ACTIVE;
    step(2);
    model_irq = '0;
    apb_write(AddrIrqStatus, '1);
  endtask

  task automatic check_counters(input string what);
    logic [31:0] data;
    for (int i = 0; i < NumCounters; i++) begin
      apb_read(counter_addr(i), data);
      expect_value($sformatf("%s, counter %03h", what, counter_addr(i)), data, 32'(model_count[i]));
    end
  endtask

  task automatic check_logs(input string what);
    logic [31:0] data;
    apb_read(AddrErrLog, data);
    expect_value({what, ", error log"}, data, model_err_valid ? model_err_log : '0);
    apb_read(AddrErrSyndrome, data);
    expect_value({what, ", syndromes"}, data, model_err_valid ? model_err_syndrome : '0);
    check_read({what, ", error count"}, AddrErrCount, 32'(model_err_count));
    check_read({what, ", cause log"}, AddrCauseLog,
               model_cause_valid ?
               (32'h1 | (32'(model_cause) << 4) | (32'(model_cause_count) << 16)) : 32'(0));
  endtask

  task automatic test_events();
    logic [31:0] mask;
    logic [ 3:0] strb;
    for (int round = 0; round < 6; round++) begin
      random_events = 1;
      step(200 + $urandom_range(400));
      quiesce();
      check_counters($sformatf("round %0d", round));
      check_logs($sformatf("round %0d", round));
      check_read($sformatf("round %0d, interrupt status", round), AddrIrqStatus, 32'(model_irq));
      check_read($sformatf("round %0d, event status", round), AddrEventStatus,
                 32'(model_switch_dropped));

      // clear a random part of every counter, the logs and the causes
      apb_write(AddrErrLog, 32'h1);
      apb_write(AddrCauseLog, 32'h1);
      for (int i = 0; i < NumCounters; i++) begin
        mask = $urandom;
        strb = 4'($urandom);
        apb_write(counter_addr(i), mask, strb);
        model_count[i] = 32'(model_count[i]) & ~(mask & strobe_mask(strb));
      end
      model_err_valid   = 0;
      model_err_count   = 0;
      model_cause_valid = 0;
      model_cause_count = 0;
      check_logs($sformatf("round %0d cleared", round));
      check_counters($sformatf("round %0d cleared", round));
      mask = $urandom;
      apb_write(AddrIrqStatus, mask);
      model_irq &= ~NumIrqCauses'(mask);
      check_read("interrupt status after a partial clear", AddrIrqStatus, 32'(model_irq));
      mask = $urandom;
      strb = 4'($urandom);
      apb_write(AddrEventStatus, mask, strb);
      if (mask[0] && strb[0]) model_switch_dropped = 0;
      check_read("event status after a write", AddrEventStatus, 32'(model_switch_dropped));
    end
  endtask

  // a counter update in the access cycle of a clearing write is lost
  task automatic test_write_wins();
    event_t item;
    quiesce();
    apb_write(counter_addr(CntTxFlits), '1);
    model_count[CntTxFlits] = 0;
    item = idle_event();
    item.tx_sent = 1;
    event_queue.push_back(item);
    step(1);
    apb_write(counter_addr(CntTxFlits), '1);
    step(3);
    check_read("counter cleared in its update cycle", counter_addr(CntTxFlits), 0);
    model_count = '{default: 0};
    for (int i = 0; i < NumCounters; i++) apb_write(counter_addr(i), '1);
  endtask

  task automatic test_error_log_clear_race();
    event_t item;
    logic [31:0] data;
    quiesce();
    apb_write(AddrErrLog, 32'h1);
    item = idle_event();
    item.verdict_valid = 1;
    item.verdict.verdict = VERDICT_CRC;
    item.report = random_report();

    // the verdict is driven in the access cycle of the clear
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AddrErrLog;
    pwdata = 32'h1;
    pstrb = 4'hf;
    event_queue.push_back(item);
    step(1);
    penable = 1'b1;
    step(1);
    psel = 1'b0;
    penable = 1'b0;
    step(3);
    apb_read(AddrErrLog, data);
    expect_value("error in the cycle of its clear", data, '0);
    model_count = '{default: 0};
    for (int i = 0; i < NumCounters; i++) apb_write(counter_addr(i), '1);
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
  endtask

  task automatic test_saturation();
    logic [31:0] data;
    event_t item;
    quiesce();

    // the test presets one counter close to its limit
    force u_dut.u_events.g_counter[CntDiscarded].value_q = 32'hffff_fffd;
    step(1);
    release u_dut.u_events.g_counter[CntDiscarded].value_q;
    model_count[CntDiscarded] = 32'hffff_fffd;
    item = idle_event();
    item.discard = 1;
    repeat (6) event_queue.push_back(item);
    quiesce();
    check_read("saturated counter", counter_addr(CntDiscarded), 32'hffff_ffff);
    apb_write(counter_addr(CntDiscarded), '1);

    // the log counts saturate at 16 bits
    item = idle_event();
    item.verdict_valid = 1;
    item.verdict.verdict = VERDICT_SEQ;
    item.cause_valid = 1;
    item.cause = CAUSE_SEQ;
    repeat (65540) event_queue.push_back(item);
    quiesce();
    check_read("saturated error count", AddrErrCount, 32'hffff);
    apb_read(AddrCauseLog, data);
    expect_value("saturated cause count", data >> 16, 32'hffff);
    check_read("sequence errors", AddrEventCount + 12'h38, 32'(model_count[14]));
    model_count = '{default: 0};
    for (int i = 0; i < NumCounters; i++) apb_write(counter_addr(i), '1);
    apb_write(AddrErrLog, 32'h1);
    apb_write(AddrCauseLog, 32'h1);
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
    model_err_valid = 0;
    model_err_count = 0;
    model_cause_valid = 0;
    model_cause_count = 0;
  endtask

  task automatic test_interrupts();
    event_t item;
    quiesce();
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
    for (int cause_bit = 0; cause_bit < NumIrqCauses; cause_bit++) begin
      apb_write(AddrIrqEnable, 32'h1 << cause_bit);
      step(3);
      expect_value("irq before its cause", 32'(irq), 0);

      item = idle_event();
      case (cause_bit)
        IrqError: begin
          item.verdict_valid   = 1;
          item.verdict.verdict = VERDICT_UNCORRECTABLE;
        end
        IrqContain: begin
          item.cause_valid = 1;
          item.cause = CAUSE_SOFTWARE;
        end
        IrqFenceTimeout: begin
          item.cause_valid = 1;
          item.cause = CAUSE_FENCE_TIMEOUT;
        end
        IrqResyncTimeout: begin
          item.cause_valid = 1;
          item.cause = CAUSE_RESYNC_TIMEOUT;
        end
        IrqSwitchDone: item.switch_done = 1;
        IrqDegrade: item.degrade = 1;
        IrqRecovery: item.recovery = 1;
        IrqSkewError: item.skew = 1;
        IrqLaneLost: item.lane_lost = NUM_LANES'(1) << $urandom_range(NUM_LANES - 1);
        IrqLanesShort: item.lanes_short = 1;
        default: ;
      endcase
      if (cause_bit == IrqCommitDone) begin
        link_state_next = LINK_CONTAIN;
        apb_write(AddrCommand, 32'h4);
        model_irq[IrqCommitDone] = 1;
      end else if (cause_bit == IrqCommitRefused) begin
        link_state_next = LINK_CONTAIN;
        apb_write(AddrLimit, 32'(SLOT_DEPTH));
        apb_write(AddrCommand, 32'h4);
        model_irq[IrqCommitRefused] = 1;
        apb_write(AddrLimit, 32'(SLOT_DEPTH / 4));
      end else if (cause_bit == IrqLinkUp) begin
        link_state_next = LINK_SYNC;
        step(3);
        link_state_next = LINK_ACTIVE;
      end else begin
        event_queue.push_back(item);
      end
      quiesce();
      link_state_next = LINK_ACTIVE;
      step(4);
      checks++;
      if (irq !== 1'b1) fail($sformatf("irq low with cause %0d enabled and set", cause_bit));
      check_read($sformatf("cause %0d status", cause_bit), AddrIrqStatus, 32'(model_irq));
      apb_write(AddrIrqEnable, ~(32'h1 << cause_bit));
      step(2);
      if (model_irq == (1 << cause_bit)) expect_value("irq masked", 32'(irq), 0);
      apb_write(AddrIrqEnable, '1);
      apb_write(AddrIrqStatus, 32'(model_irq));
      model_irq = '0;
      step(2);
      expect_value("irq after clearing", 32'(irq), 0);
    end
    apb_write(AddrIrqEnable, '0);
    model_count = '{default: 0};
    for (int i = 0; i < NumCounters; i++) apb_write(counter_addr(i), '1);
    apb_write(AddrErrLog, 32'h1);
    apb_write(AddrCauseLog, 32'h1);
    model_err_valid   = 0;
    model_err_count   = 0;
    model_cause_valid = 0;
    model_cause_count = 0;
  endtask

  // an event in the cycle of its write-1-to-clear keeps the cause
  task automatic test_irq_set_wins();
    event_t item;
    quiesce();
    apb_write(AddrIrqStatus, '1);
    item = idle_event();
    item.degrade = 1;
    event_queue.push_back(item);
    step(1);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AddrIrqStatus;
    pwdata = '1;
    pstrb = 4'hf;
    step(1);
    penable = 1'b1;
    step(1);
    psel = 1'b0;
    penable = 1'b0;
    step(3);
    check_read("cause raised in the cycle of its clear", AddrIrqStatus, 32'h1 << IrqDegrade);
    apb_write(AddrIrqStatus, '1);
    model_irq   = '0;
    model_count = '{default: 0};
    for (int i = 0; i < NumCounters; i++) apb_write(counter_addr(i), '1);
  endtask

  task automatic test_status();
    logic [31:0] want;
    for (int n = 0; n < 20; n++) begin
      link_state_next = link_state_e'($urandom_range(4));
      viral = 1'($urandom);
      last_clean_seq = seq_t'($urandom);
      tx_map = lane_map_t'($urandom);
      rx_map = lane_map_t'($urandom);
      rx_lane_locked = NUM_LANES'($urandom);
      repartition_busy = 1'($urandom);
      switch_busy = 1'($urandom);
      for (int c = 0; c < NumClasses; c++) tx_credit[c] = credit_t'($urandom_range(256));
      level_lane_lost   = NUM_LANES'($urandom);
      level_lanes_short = 1'($urandom);
      step(2);
      want = 32'(link_state_next) | (32'(viral) << 3) | (32'(repartition_busy) << 4) |
          (32'(switch_busy) << 5) | (32'(last_clean_seq) << 16);
      check_read("link status", AddrLinkStatus, want);
      check_read("map status", AddrMapStatus,
                 32'(tx_map) | (32'(rx_map) << 8) | (32'(rx_lane_locked) << 16));
      check_read("transmit credits", AddrTxCredit,
                 32'(tx_credit[0]) | (32'(tx_credit[1]) << 10) | (32'(tx_credit[2]) << 20));
      check_read("lane status", AddrLaneStatus, lane_status_model());
    end
    link_state_next   = LINK_ACTIVE;
    level_lane_lost   = '0;
    level_lanes_short = 0;
    step(4);
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
  endtask

  task automatic test_lane_status();
    logic [31:0] data;
    int lane;
    int other;

    // every lane of the build reports until it first locks, disabled or not
    quiesce();
    rx_lane_locked = '0;
    apply_reset(3);
    check_read("no lane locked since reset", AddrLaneStatus, lane_bits());
    apb_write(AddrLaneEnable, '0);

    // a lock rising in the access phase is not seen by that read
    lane = $urandom_range(NUM_LANES - 1);
    fork
      begin
        step(1);
        rx_lane_locked[lane] = 1'b1;
      end
      apb_read(AddrLaneStatus, data);
    join
    expect_value("lock rising in the access phase", data, lane_bits());
    check_read("lock seen by the next read", AddrLaneStatus, lane_bits() & ~(32'h1 << lane));

    // one rising in the setup phase is
    other = (lane + 1 + $urandom_range(NUM_LANES - 2)) % NUM_LANES;
    rx_lane_locked[other] = 1'b1;
    apb_read(AddrLaneStatus, data);
    expect_value("lock rising in the setup phase", data,
                 lane_bits() & ~(32'h1 << lane) & ~(32'h1 << other));

    // a lost lock or a one-cycle lock leaves the bit clear
    rx_lane_locked = '0;
    check_read("locks lost again", AddrLaneStatus,
               lane_bits() & ~(32'h1 << lane) & ~(32'h1 << other));
    lane = $urandom_range(NUM_LANES - 1);
    rx_lane_locked[lane] = 1'b1;
    step(1);
    rx_lane_locked = '0;
    check_read("one-cycle lock", AddrLaneStatus, lane_status_model());
    expect_value("one-cycle lock in the model", 32'(model_never_locked[lane]), 0);

    // random locks against the model
    for (int n = 0; n < 40; n++) begin
      rx_lane_locked = ($urandom_range(3) == 0) ? NUM_LANES'($urandom) : '0;
      level_lane_lost = NUM_LANES'($urandom);
      level_lanes_short = 1'($urandom);
      step($urandom_range(1, 3));
      check_read($sformatf("lane status, step %0d", n), AddrLaneStatus, lane_status_model());
    end
    rx_lane_locked = '0;
    apb_write(AddrLaneEnable, lane_bits());

    // a newly lost lane raises LANE_LOST even while another is lost
    level_lane_lost   = '0;
    level_lanes_short = 0;
    step(4);
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
    lane = $urandom_range(NUM_LANES - 1);
    other = (lane + 1 + $urandom_range(NUM_LANES - 2)) % NUM_LANES;
    level_lane_lost[lane] = 1'b1;
    step(4);
    expect_value("first lost lane in the model", 32'(model_irq), 32'h1 << IrqLaneLost);
    check_read("first lost lane", AddrIrqStatus, 32'(model_irq));
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
    step(4);
    check_read("the same lane still lost", AddrIrqStatus, 0);
    level_lane_lost[other] = 1'b1;
    step(4);
    check_read("second lost lane", AddrIrqStatus, 32'(model_irq));
    expect_value("second lost lane in the model", 32'(model_irq), 32'h1 << IrqLaneLost);
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
    level_lane_lost[lane] = 1'b0;
    step(4);
    check_read("a lane no longer lost", AddrIrqStatus, 32'(model_irq));
    expect_value("a lane no longer lost in the model", 32'(model_irq), 0);
    check_read("lost lanes", AddrLaneStatus, lane_status_model());

    // LANES_SHORT on the rising edge alone
    level_lanes_short = 1;
    step(4);
    check_read("short link", AddrIrqStatus, 32'(model_irq));
    expect_value("short link in the model", 32'(model_irq), 32'h1 << IrqLanesShort);
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
    step(4);
    check_read("short link held", AddrIrqStatus, 0);
    level_lanes_short = 0;
    level_lane_lost   = '0;
    step(4);
    check_read("short link ended", AddrIrqStatus, 32'(model_irq));
    check_read("lanes back", AddrLaneStatus, lane_status_model());
    apb_write(AddrIrqStatus, '1);
    model_irq = '0;
  endtask

  // SWITCH_DROPPED is sticky and cleared by a written 1
  task automatic push_dropped();
    event_t item;
    item = idle_event();
    item.dropped = 1;
    event_queue.push_back(item);
  endtask

  task automatic clear_with_pulse(input bit pulse_in_access);
    if (!pulse_in_access) begin
      push_dropped();
      step(1);
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = AddrEventStatus;
    pwdata = 32'h1;
    pstrb = 4'hf;
    if (pulse_in_access) push_dropped();
    step(1);
    penable = 1'b1;
    step(1);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_switch_dropped();
    logic [31:0] data;
    quiesce();
    apb_write(AddrEventStatus, '1);
    model_switch_dropped = 0;
    check_read("no request dropped", AddrEventStatus, 0);

    // set in the second cycle after the pulse
    push_dropped();
    step(2);
    apb_read(AddrEventStatus, data);
    expect_value("read in the cycle after the pulse", data, 0);
    check_read("dropped request", AddrEventStatus, 32'(model_switch_dropped));
    expect_value("dropped request in the model", 32'(model_switch_dropped), 1);
    apb_write(AddrEventStatus, 32'h1);
    model_switch_dropped = 0;
    check_read("cleared", AddrEventStatus, 0);
    push_dropped();
    step(3);
    check_read("read in the second cycle after the pulse", AddrEventStatus, 1);

    // sticky until a written 1 with its strobe
    step(20);
    check_read("held", AddrEventStatus, 1);
    apb_write(AddrEventStatus, 32'h0);
    check_read("written 0", AddrEventStatus, 1);
    apb_write(AddrEventStatus, 32'h1, 4'he);
    check_read("written 1 without its strobe", AddrEventStatus, 1);
    apb_write(AddrEventStatus, 32'hffff_fffe);
    check_read("written 1 to other bits", AddrEventStatus, 1);
    apb_write(AddrEventStatus, 32'h1);
    check_read("written 1", AddrEventStatus, 0);

    // no pulse is lost to a clear
    push_dropped();
    quiesce();
    clear_with_pulse(1'b0);
    apb_read(AddrEventStatus, data);
    expect_value("pulse in the cycle before the access phase, first read", data, 1);
    check_read("pulse in the cycle before the access phase", AddrEventStatus, 1);
    clear_with_pulse(1'b1);
    apb_read(AddrEventStatus, data);
    expect_value("pulse in the access phase, first read", data, 0);
    check_read("pulse in the access phase", AddrEventStatus, 1);
    expect_value("model after both", 32'(model_switch_dropped), 1);
    apb_write(AddrEventStatus, 32'h1);
    model_switch_dropped = 0;
    check_read("cleared at the end", AddrEventStatus, 0);

    // no interrupt cause
    check_read("no cause from a dropped request", AddrIrqStatus, 0);
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] data;
    link_state_next = LINK_LOCKING;
    rx_lane_locked  = '1;
    random_events   = 1;
    apb_write(AddrRecoveryDelay, 32'h55);
    apb_write(AddrIrqEnable, '1);
    step(100);
    fork
      begin
        step(1);
        rst_n = 1'b0;
      end
      apb_read(AddrId, data, 1'b0);
    join_any
    disable fork;
    random_events = 0;
    psel = 1'b0;
    penable = 1'b0;
    rx_lane_locked = '0;
    apply_reset(3);
    for (int word = 0; word < 1024; word++) begin
      reg_spec_t spec;
      spec = spec_of(12'(4 * word));
      if (spec.access != ACCESS_NONE && !live_status(12'(4 * word))) begin
        check_read($sformatf("reset value at %03h after a reset in traffic", 4 * word),
                   12'(4 * word), spec.reset);
      end
    end
    expect_value("irq after reset", 32'(irq), 0);
    check_read("lane status after a reset in traffic", AddrLaneStatus, lane_status_model());
    expect_value("no lane locked since the reset", lane_status_model(), lane_bits());
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checks = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    random_events = 0;
    link_state_next = LINK_LOCKING;
    viral = 1'b0;
    last_clean_seq = '0;
    tx_map = '0;
    rx_map = '0;
    rx_lane_locked = '0;
    tx_credit = '0;
    repartition_busy = 1'b0;
    switch_busy = 1'b0;
    lane_lost = '0;
    lanes_short = 1'b0;
    sw_rcfg_dropped = 1'b0;
    drive_event(idle_event());

    test_first_cycle_after_reset();
    apply_reset(3);
    test_header();
    apply_reset(3);
    test_reset_values_and_decode();
    test_read_only();
    test_read_write();
    test_commands();
    test_commit();
    test_status();
    test_events();
    test_write_wins();
    test_error_log_clear_race();
    test_interrupts();
    test_irq_set_wins();
    test_lane_status();
    test_switch_dropped();
    test_saturation();
    test_reset_in_traffic();

    if (errors == 0) begin
      $display("%0d checks in %0d cycles", checks, cycle);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
