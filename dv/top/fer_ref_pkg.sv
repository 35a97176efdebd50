package fer_ref_pkg;

  // flit layout
  localparam int FlitBytes = 256;
  localparam int FlitBits = FlitBytes * 8;
  localparam int HeaderBits = 32;
  localparam int ControlByte = 4;
  localparam int ControlBits = 64;
  localparam int SlotsPerFlit = 3;
  localparam int SlotBase = 12;
  localparam int SlotBytes = 72;
  localparam int SlotDataBits = 512;
  localparam int SlotMetaBits = 64;
  localparam int SeqBits = 12;
  localparam int SeqSpace = 1 << SeqBits;
  localparam int NumClasses = 3;
  localparam int ClassBits = 2;
  localparam int WordBits = 64;
  localparam int WordBytes = WordBits / 8;

  typedef logic [FlitBits-1:0] flit_t;
  typedef logic [SeqBits-1:0] seq_t;
  typedef logic [ClassBits-1:0] class_t;

  typedef enum logic [1:0] {
    FlitNop     = 2'd0,
    FlitPayload = 2'd1,
    FlitControl = 2'd2
  } flit_kind_e;

  typedef enum int {
    PaceAlways,
    PaceRandom,
    PaceBursty,
    PaceNever
  } pace_e;

  localparam class_t ClassRequest = 2'd0;
  localparam class_t ClassResponse = 2'd1;
  localparam class_t ClassFlush = 2'd2;

  typedef struct packed {
    class_t                  cls;
    logic [SlotDataBits-1:0] data;
    logic [SlotMetaBits-1:0] meta;
    seq_t                    seq;
  } slot_t;

  typedef struct packed {
    logic [1:0]                   kind;
    seq_t                         seq;
    logic                         viral;
    logic [SlotsPerFlit-1:0]      slot_valid;
    logic [SlotsPerFlit-1:0][1:0] slot_class;
    logic [NumClasses-1:0][7:0]   credit_return;
    logic [3:0]                   opcode;
    logic [7:0]                   lane_map;
    logic [SeqBits-1:0]           switch_seq;
  } flit_fields_t;

  function automatic flit_fields_t decode_flit(flit_t flit);
    flit_fields_t fields;
    logic [HeaderBits-1:0] header;
    logic [ControlBits-1:0] control;
    header = flit[HeaderBits-1:0];
    control = flit[ControlByte*8+:ControlBits];
    fields.kind = header[1:0];
    fields.seq = header[13:2];
    fields.viral = header[14];
    fields.slot_valid = header[17:15];
    for (int k = 0; k < SlotsPerFlit; k++) fields.slot_class[k] = header[18+2*k+:2];
    for (int c = 0; c < NumClasses; c++) fields.credit_return[c] = control[8*c+:8];
    fields.opcode = control[27:24];
    fields.lane_map = control[35:28];
    fields.switch_seq = control[47:36];
    return fields;
  endfunction

  function automatic slot_t flit_slot(flit_t flit, int index);
    slot_t slot;
    int base;
    base = 8 * (SlotBase + SlotBytes * index);
    slot.cls = flit[18+2*index+:2];
    slot.data = flit[base+:SlotDataBits];
    slot.meta = flit[base+SlotDataBits+:SlotMetaBits];
    slot.seq = flit[13:2];
    return slot;
  endfunction

  // word of a logical lane: lanes carry eight consecutive bytes per word
  function automatic logic [WordBits-1:0] lane_word(flit_t flit, int lane, int word, int width);
    return flit[8*(WordBytes*width*word+WordBytes*lane)+:WordBits];
  endfunction

  function automatic int words_per_lane(int width);
    return FlitBytes / (WordBytes * width);
  endfunction

  // physical lane of a logical lane, lanes of the map in ascending order
  function automatic int physical_lane(logic [7:0] lane_map, int lane);
    int seen;
    seen = 0;
    for (int p = 0; p < 8; p++) begin
      if (lane_map[p]) begin
        if (seen == lane) return p;
        seen++;
      end
    end
    return -1;
  endfunction

  // crc-32 of bytes 0 to 227, reflected, as zlib computes it
  localparam int CrcByte = 228;

  function automatic logic [31:0] flit_crc(flit_t flit);
    logic [31:0] crc;
    crc = '1;
    for (int i = 0; i < CrcByte; i++) begin
      crc ^= 32'(flit[8*i+:8]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic bit crc_good(flit_t flit);
    return flit_crc(flit) == flit[8*CrcByte+:32];
  endfunction

  function automatic int seq_ahead(seq_t from, seq_t to);
    return int'(seq_t'(to - from));
  endfunction

  // registers the tests use
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [31:0] IdValue = 32'h4645_524C;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegCommand = 12'h014;
  localparam logic [11:0] RegRcfgMap = 12'h018;
  localparam logic [11:0] RegLaneEnable = 12'h01C;
  localparam logic [11:0] RegSwitchMargin = 12'h020;
  localparam logic [11:0] RegRecoveryDelay = 12'h024;
  localparam logic [11:0] RegHealthThreshold = 12'h040;
  localparam logic [11:0] RegBucketFlits = 12'h044;
  localparam logic [11:0] RegLimit = 12'h048;
  localparam logic [11:0] RegActiveHealthThreshold = 12'h060;
  localparam logic [11:0] RegActiveLimit = 12'h068;
  localparam logic [11:0] RegLinkStatus = 12'h080;
  localparam logic [11:0] RegMapStatus = 12'h084;
  localparam logic [11:0] RegTxCredit = 12'h088;
  localparam logic [11:0] RegErrorLog = 12'h0A0;
  localparam logic [11:0] RegCauseLog = 12'h0AC;
  localparam logic [11:0] RegCountTxSlots = 12'h10C;
  localparam logic [11:0] RegCountRxSlots = 12'h124;
  localparam logic [11:0] RegCountEpisodes = 12'h144;
  localparam logic [11:0] RegCountDiscarded = 12'h148;
  localparam logic [11:0] RegCountSwitches = 12'h14C;
  localparam logic [11:0] RegCountRecovery = 12'h150;
  localparam logic [11:0] RegCountDegrade = 12'h154;
  localparam logic [11:0] RegCountCorrected = 12'h180;
  localparam int StateSync = 2;
  localparam int StateActive = 3;
  localparam int StateContain = 4;
  localparam int CommandContain = 1;
  localparam int CommandRcfg = 2;
  localparam int CommandCommit = 4;
  localparam int StatusRepartition = 4;
  localparam int StatusSwitch = 5;
  localparam int StatusCommitPending = 6;
  localparam int StatusCommitRefused = 7;
  localparam int CauseLockLoss = 6;
  localparam int CauseEpisode = 8;
  localparam int VerdictUncorrectable = 1;
  localparam int VerdictCrc = 2;
  localparam int VerdictSequence = 3;
  localparam int VerdictProtocol = 5;

  // reset limits: three eighths each for requests and responses, a quarter for flushes
  function automatic int default_limit(int depth, int cls);
    return cls == 2 ? depth / 4 : depth * 3 / 8;
  endfunction

  function automatic string slot_text(slot_t slot);
    return $sformatf("class %0d seq %0d meta %016h data %08h..", slot.cls, slot.seq, slot.meta,
                     slot.data[31:0]);
  endfunction

endpackage
