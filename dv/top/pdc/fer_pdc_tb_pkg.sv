package fer_pdc_tb_pkg;

  localparam int DataBits = 512;
  localparam int MetaBits = 64;
  localparam int LineBytes = DataBits / 8;

  typedef struct packed {
    logic                poison;
    logic [MetaBits-1:0] meta;
    logic [DataBits-1:0] data;
  } line_t;

  // a line of the media, as it reads back
  typedef struct {
    line_t line;
    bit    error;
  } cell_t;

  typedef enum int {
    PaceAlways,
    PaceRandom,
    PaceBursty,
    PaceNever
  } pace_e;

  typedef struct {
    pace_e mode;
    int    percent;
    int    run_max;
    bit    on;
    int    run_left;
  } pacer_t;

  // request and response codes
  localparam logic [1:0] OpWrite = 2'd0;
  localparam logic [1:0] OpRead = 2'd1;
  localparam logic [1:0] OpFlush = 2'd2;
  localparam logic RspRead = 1'b0;
  localparam logic RspFlush = 1'b1;
  localparam logic [1:0] StatusOk = 2'd0;
  localparam logic [1:0] StatusFailed = 2'd1;
  localparam logic [1:0] StatusError = 2'd2;

  // register offsets and fields of the register header
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegBuildWidth = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegCommand = 12'h014;
  localparam logic [11:0] RegBudget = 12'h020;
  localparam logic [11:0] RegCostLine = 12'h024;
  localparam logic [11:0] RegCostFixed = 12'h028;
  localparam logic [11:0] RegPfRetries = 12'h02c;
  localparam logic [11:0] RegPfFilter = 12'h030;
  localparam logic [11:0] RegCommitWait = 12'h034;
  localparam logic [11:0] RegPfDeadline = 12'h038;
  localparam logic [11:0] RegRecordReserve = 12'h03c;
  localparam logic [11:0] RegRecordWait = 12'h040;
  localparam logic [11:0] RegRecordAddrLo = 12'h044;
  localparam logic [11:0] RegRecordAddrHi = 12'h048;
  localparam logic [11:0] RegRetryLimit = 12'h04c;
  localparam logic [11:0] RegDrainHigh = 12'h050;
  localparam logic [11:0] RegStatus = 12'h060;
  localparam logic [11:0] RegCapacity = 12'h064;
  localparam logic [11:0] RegUsage = 12'h068;
  localparam logic [11:0] RegCntWrites = 12'h080;
  localparam logic [11:0] RegCntReads = 12'h084;
  localparam logic [11:0] RegCntReadHits = 12'h088;
  localparam logic [11:0] RegCntFlushes = 12'h08c;
  localparam logic [11:0] RegCntFlushesFailed = 12'h090;
  localparam logic [11:0] RegCntMediaErrors = 12'h094;
  localparam logic [11:0] RegCntRetries = 12'h098;
  localparam logic [11:0] RegCntSuperseded = 12'h09c;
  localparam logic [11:0] RegCntWritesLost = 12'h0a0;
  localparam logic [11:0] RegCntPfDrained = 12'h0a4;
  localparam logic [11:0] RegCntPfDropped = 12'h0a8;
  localparam logic [11:0] RegErrLog = 12'h0c0;
  localparam logic [11:0] RegErrAddrLo = 12'h0c4;
  localparam logic [11:0] RegErrAddrHi = 12'h0c8;
  localparam logic [11:0] RegIrqStatus = 12'h0d0;
  localparam logic [11:0] RegIrqMask = 12'h0d4;

  localparam logic [31:0] IdValue = 32'h4650_4443;
  localparam logic [31:0] CtrlProtect = 32'h1;
  localparam logic [31:0] CtrlAutoCommit = 32'h2;
  localparam logic [31:0] CommandShadowCommit = 32'h1;
  localparam logic [31:0] CommandPfStart = 32'h2;
  localparam int StatusStepMask = 32'h7;
  localparam int StatusProtected = 32'h10;
  localparam int StatusComputing = 32'h20;
  localparam int StatusMediaIdleSeen = 32'h40;
  localparam int StepIdle = 0;
  localparam int StepStop = 1;
  localparam int StepDrain = 2;
  localparam int StepRecord = 3;
  localparam int StepDone = 4;
  localparam logic [31:0] IrqWriteLost = 32'h01;
  localparam logic [31:0] IrqReadError = 32'h02;
  localparam logic [31:0] IrqFlushFailed = 32'h04;
  localparam logic [31:0] IrqPfActive = 32'h08;
  localparam logic [31:0] IrqPfDone = 32'h10;
  localparam logic [31:0] IrqOverCapacity = 32'h20;
  localparam int ErrKindWriteLost = 0;
  localparam int ErrKindReadError = 1;
  localparam int ErrKindRecordFailed = 2;

  // shutdown record
  localparam logic [31:0] RecordSignature = 32'h5244_5046;
  localparam logic [15:0] RecordVersion = 16'h0001;
  localparam int RecordClean = 0;
  localparam int RecordDeadline = 1;
  localparam int RecordHoldupLow = 2;
  localparam int RecordMediaError = 3;
  localparam int RecordCrcSpan = 60;

  typedef struct {
    int status;
    int written;
    int failed;
    int dropped;
    int unwritten;
  } record_t;

  // CRC-32 of IEEE 802.3, reflected, as zlib computes it
  function automatic logic [31:0] crc32(logic [DataBits-1:0] line, int bytes);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < bytes; i++) begin
      crc ^= 32'(line[8*i+:8]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic logic [DataBits-1:0] record_line(record_t record);
    logic [DataBits-1:0] line;
    line = '0;
    line[31:0] = RecordSignature;
    line[47:32] = RecordVersion;
    line[55:48] = 8'(record.status);
    line[95:64] = 32'(record.written);
    line[127:96] = 32'(record.failed);
    line[159:128] = 32'(record.dropped);
    line[191:160] = 32'(record.unwritten);
    line[8*RecordCrcSpan+:32] = crc32(line, RecordCrcSpan);
    return line;
  endfunction

  function automatic string record_text(record_t record);
    return $sformatf("status %0d, written %0d, failed %0d, dropped %0d, unwritten %0d",
                     record.status, record.written, record.failed, record.dropped,
                     record.unwritten);
  endfunction

  // Content of a line the media never wrote. Any fixed function of the
  // address will do, because the model predicts it from the same function.
  function automatic line_t initial_line(logic [63:0] addr);
    line_t line;
    logic [63:0] mix;
    mix = addr ^ 64'h9E37_79B9_7F4A_7C15;
    for (int w = 0; w < DataBits / 64; w++) begin
      mix = mix * 64'h5851_F42D_4C95_7F2D + 64'h1405_7B7E_F767_814F;
      line.data[64*w+:64] = mix;
    end
    line.meta = addr ^ 64'hC0DE_0000_0000_0000;
    line.poison = 1'b0;
    return line;
  endfunction

  // capacity in lines for a budget, as the energy rule defines it
  function automatic int capacity_of(longint budget, longint cost_line, longint cost_fixed,
                                     longint retries, int depth);
    longint lines;
    if (cost_fixed > budget) return 0;
    if (cost_line == 0) return depth;
    lines = (budget - cost_fixed) / cost_line - retries;
    if (lines < 0) return 0;
    if (lines > depth) return depth;
    return int'(lines);
  endfunction

  function automatic bit pace(ref pacer_t pacer);
    case (pacer.mode)
      PaceAlways: return 1'b1;
      PaceNever:  return 1'b0;
      PaceRandom: return ($urandom_range(99) < pacer.percent);
      default: begin
        if (pacer.run_left == 0) begin
          pacer.on = !pacer.on;
          pacer.run_left = $urandom_range(pacer.run_max, 1);
        end
        pacer.run_left--;
        return pacer.on;
      end
    endcase
  endfunction

endpackage
