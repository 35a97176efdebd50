package fer_pdc_pkg;

  // line geometry
  localparam int unsigned LineDataBits = 512;
  localparam int unsigned LineMetaBits = 64;
  localparam int unsigned MaxAddrW = 40;

  // registers
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // Response slots beyond the media reads in flight, which cover a read's own
  // path around the media latency, so a slot is free again in time for one
  // read per cycle.
  localparam int unsigned ResponseSlack = 20;

  // entry and line counts up to the largest build
  localparam int unsigned CountW = 9;
  localparam int unsigned FlushCountW = 6;

  // shutdown record
  localparam logic [31:0] RecordSignature = 32'h5244_5046;
  localparam logic [15:0] RecordVersion = 16'h0001;
  localparam int unsigned RecordCrcByte = 60;

  typedef struct packed {
    logic                    poison;
    logic [LineMetaBits-1:0] meta;
    logic [LineDataBits-1:0] data;
  } line_t;

  localparam int unsigned LineBits = $bits(line_t);

  typedef enum logic [1:0] {
    OP_WRITE = 2'd0,
    OP_READ  = 2'd1,
    OP_FLUSH = 2'd2,
    OP_RSVD  = 2'd3
  } op_e;

  typedef enum logic {
    RSP_READ  = 1'b0,
    RSP_FLUSH = 1'b1
  } rsp_op_e;

  typedef enum logic [1:0] {
    STATUS_OK     = 2'd0,
    STATUS_FAILED = 2'd1,
    STATUS_ERROR  = 2'd2,
    STATUS_RSVD   = 2'd3
  } status_e;

  // top bits of a media id
  typedef enum logic [1:0] {
    ID_WRITE  = 2'd0,
    ID_READ   = 2'd1,
    ID_RECORD = 2'd2,
    ID_RSVD   = 2'd3
  } id_kind_e;

  typedef enum logic [2:0] {
    STEP_IDLE   = 3'd0,
    STEP_STOP   = 3'd1,
    STEP_DRAIN  = 3'd2,
    STEP_RECORD = 3'd3,
    STEP_DONE   = 3'd4
  } pf_step_e;

  typedef enum logic [7:0] {
    RECORD_CLEAN       = 8'd0,
    RECORD_DEADLINE    = 8'd1,
    RECORD_HOLDUP_LOW  = 8'd2,
    RECORD_MEDIA_ERROR = 8'd3
  } record_status_e;

  typedef enum logic [1:0] {
    ERROR_WRITE_LOST    = 2'd0,
    ERROR_READ          = 2'd1,
    ERROR_RECORD_FAILED = 2'd2,
    ERROR_RSVD          = 2'd3
  } error_kind_e;

  // live controls from the registers
  typedef struct packed {
    logic                protect;
    logic                auto_commit;
    logic [7:0]          pf_filter;
    logic [15:0]         commit_wait;
    logic [23:0]         pf_deadline;
    logic [15:0]         record_reserve;
    logic [15:0]         record_wait;
    logic [MaxAddrW-1:0] record_addr;
    logic [3:0]          retry_limit;
    logic [CountW-1:0]   drain_high;
  } config_t;

  // shadowed energy settings, applied at a shadow commit
  typedef struct packed {
    logic [31:0] budget;
    logic [15:0] cost_line;
    logic [31:0] cost_fixed;
    logic [7:0]  pf_retries;
  } energy_config_t;

  // counter increments of one cycle
  typedef struct packed {
    logic                   write;
    logic                   read;
    logic                   read_hit;
    logic                   flush;
    logic [FlushCountW-1:0] flushes_failed;
    logic [1:0]             media_errors;
    logic                   retry;
    logic                   superseded;
    logic [CountW-1:0]      writes_lost;
    logic [CountW-1:0]      pf_drained;
    logic [CountW-1:0]      pf_dropped;
  } events_t;

  typedef struct packed {
    logic                valid;
    error_kind_e         kind;
    logic [MaxAddrW-1:0] addr;
  } error_report_t;

endpackage
