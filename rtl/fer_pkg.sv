package fer_pkg;

  // flit geometry
  localparam int unsigned FlitBytes = 256;
  localparam int unsigned FlitBits = 8 * FlitBytes;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatBits = 8 * BeatBytes;
  localparam int unsigned BeatsPerFlit = FlitBytes / BeatBytes;
  localparam int unsigned BeatIdxW = 2;
  localparam int unsigned LaneWordBytes = 8;
  localparam int unsigned LaneWordBits = 8 * LaneWordBytes;
  localparam int unsigned MaxLanes = 8;
  localparam int unsigned LaneIdW = 3;

  // byte offsets within a flit
  localparam int unsigned HdrByte = 0;
  localparam int unsigned LinkCtlByte = 4;
  localparam int unsigned SlotAreaByte = 12;
  localparam int unsigned CrcByte = 228;
  localparam int unsigned CheckByte = 232;
  localparam int unsigned CrcCoverBytes = CrcByte;

  // slots and classes
  localparam int unsigned NumSlots = 3;
  localparam int unsigned SlotDataBits = 512;
  localparam int unsigned SlotMetaBits = 64;
  localparam int unsigned SlotBits = SlotDataBits + SlotMetaBits;
  localparam int unsigned NumClasses = 3;
  localparam int unsigned ClassW = 2;
  localparam int unsigned SeqW = 12;
  localparam int unsigned CreditReturnW = 8;
  localparam int unsigned CreditW = 9;
  localparam int unsigned EpisodeW = 8;

  // code
  localparam int unsigned NumCodewords = 8;
  localparam int unsigned CwSymbols = 32;
  localparam int unsigned CwDataSymbols = 29;
  localparam int unsigned CwCheckSymbols = 3;
  localparam int unsigned SymPosW = 5;
  localparam int unsigned CrcW = 32;

  // alignment markers
  localparam int unsigned MarkerPeriodFlits = 64;
  localparam int unsigned FlitPosW = 6;
  localparam logic [31:0] MarkerPattern = 32'h4f1d_b7a2;
  localparam logic [LaneWordBits-1:0] IdleWord = 64'h0000_0000_0000_0000;

  // transmit scheduling
  localparam int unsigned DueW = 4;

  typedef logic [MaxLanes-1:0] lane_map_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [CreditW-1:0] credit_t;

  typedef enum logic [1:0] {
    FLIT_NOP     = 2'd0,
    FLIT_PAYLOAD = 2'd1,
    FLIT_CONTROL = 2'd2,
    FLIT_RSVD    = 2'd3
  } flit_type_e;

  typedef enum logic [ClassW-1:0] {
    CLASS_REQ   = 2'd0,
    CLASS_RSP   = 2'd1,
    CLASS_FLUSH = 2'd2,
    CLASS_RSVD  = 2'd3
  } slot_class_e;

  typedef enum logic [3:0] {
    RCFG_NONE    = 4'd0,
    RCFG_REQUEST = 4'd1,
    RCFG_GRANT   = 4'd2,
    RCFG_REJECT  = 4'd3,
    RCFG_SWITCH  = 4'd4
  } rcfg_op_e;

  typedef enum logic [2:0] {
    VERDICT_CLEAN         = 3'd0,
    VERDICT_UNCORRECTABLE = 3'd1,
    VERDICT_CRC           = 3'd2,
    VERDICT_SEQ           = 3'd3,
    VERDICT_VIRAL         = 3'd4,
    VERDICT_PROTOCOL      = 3'd5
  } verdict_e;

  typedef enum logic [2:0] {
    LINK_LOCKING = 3'd0,
    LINK_DRAIN   = 3'd1,
    LINK_SYNC    = 3'd2,
    LINK_ACTIVE  = 3'd3,
    LINK_CONTAIN = 3'd4
  } link_state_e;

  typedef enum logic [3:0] {
    CAUSE_NONE           = 4'd0,
    CAUSE_UNCORRECTABLE  = 4'd1,
    CAUSE_CRC            = 4'd2,
    CAUSE_SEQ            = 4'd3,
    CAUSE_VIRAL          = 4'd4,
    CAUSE_PROTOCOL       = 4'd5,
    CAUSE_LOCK_LOSS      = 4'd6,
    CAUSE_SOFTWARE       = 4'd7,
    CAUSE_EPISODE        = 4'd8,
    CAUSE_FENCE_TIMEOUT  = 4'd9,
    CAUSE_RESYNC_TIMEOUT = 4'd10
  } cause_e;

  typedef enum logic [1:0] {
    CW_CLEAN         = 2'd0,
    CW_CORRECTED     = 2'd1,
    CW_UNCORRECTABLE = 2'd2
  } cw_status_e;

  // header, flit bytes 0 to 3
  typedef struct packed {
    logic [7:0]                      reserved;
    logic [NumSlots-1:0][ClassW-1:0] slot_class;
    logic [NumSlots-1:0]             slot_valid;
    logic                            viral;
    seq_t                            seq;
    flit_type_e                      ftype;
  } flit_hdr_t;

  // link control, flit bytes 4 to 11
  typedef struct packed {
    logic [15:0]                              reserved;
    seq_t                                     switch_seq;
    lane_map_t                                lane_map;
    rcfg_op_e                                 opcode;
    logic [NumClasses-1:0][CreditReturnW-1:0] credit_return;
  } link_ctl_t;

  // slot, 64 data bytes then 8 metadata bytes
  typedef struct packed {
    logic [SlotMetaBits-1:0] meta;
    logic [SlotDataBits-1:0] data;
  } slot_t;

  // resync message in the first eight slot-area bytes of a control flit
  typedef struct packed {
    logic [2:0]               reserved;
    credit_t [NumClasses-1:0] grant;
    logic [EpisodeW-1:0]      episode;
    logic                     ack;
    logic                     cold_start;
    seq_t                     last_clean_seq;
    seq_t                     next_seq;
  } resync_msg_t;

  // alignment marker word
  typedef struct packed {
    logic [31:0]        pattern;
    lane_map_t          lane_map;
    lane_map_t          recovery_map;
    logic               recovery_req;
    logic [LaneIdW-1:0] logical_lane;
    logic [3:0]         reserved;
    logic [7:0]         check;
  } marker_t;

  // decoder findings for one flit
  typedef struct packed {
    logic [NumCodewords-1:0][1:0]         status;
    logic [NumCodewords-1:0][2:0][7:0]    syndrome;
    logic [NumCodewords-1:0][SymPosW-1:0] position;
    logic [NumCodewords-1:0][LaneIdW-1:0] lane;
  } dec_report_t;

  // flit check result
  typedef struct packed {
    verdict_e    verdict;
    logic        deliver;
    flit_hdr_t   hdr;
    link_ctl_t   link_ctl;
    resync_msg_t resync;
  } rx_verdict_t;

  // bit offsets within a flit vector, byte i at bits 8i+7 down to 8i
  localparam int unsigned HdrBit = 8 * HdrByte;
  localparam int unsigned LinkCtlBit = 8 * LinkCtlByte;
  localparam int unsigned SlotAreaBit = 8 * SlotAreaByte;
  localparam int unsigned CrcBit = 8 * CrcByte;
  localparam int unsigned CheckBit = 8 * CheckByte;

  // crc-8, polynomial 0x07, zero start, over the seven upper marker bytes
  function automatic logic [7:0] marker_check(input logic [55:0] body);
    logic [7:0] crc;
    crc = 8'h00;
    for (int bit_index = 55; bit_index >= 0; bit_index--) begin
      if (crc[7] ^ body[bit_index]) begin
        crc = {crc[6:0], 1'b0} ^ 8'h07;
      end else begin
        crc = {crc[6:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic logic [LaneWordBits-1:0] marker_word(
      input lane_map_t lane_map, input lane_map_t recovery_map, input logic recovery_req,
      input logic [LaneIdW-1:0] logical_lane);
    marker_t marker;
    marker.pattern = MarkerPattern;
    marker.lane_map = lane_map;
    marker.recovery_map = recovery_map;
    marker.recovery_req = recovery_req;
    marker.logical_lane = logical_lane;
    marker.reserved = '0;
    marker.check = marker_check(56'(LaneWordBits'(marker) >> 8));
    return LaneWordBits'(marker);
  endfunction

  function automatic logic marker_valid(input logic [LaneWordBits-1:0] word);
    return (word[63:32] == MarkerPattern) && (word[7:0] == marker_check(word[63:8]));
  endfunction

  function automatic logic [3:0] map_width(input lane_map_t lane_map);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < MaxLanes; lane++) count += 4'(lane_map[lane]);
    return count;
  endfunction

endpackage
