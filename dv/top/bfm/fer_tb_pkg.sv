package fer_tb_pkg;

  // flit geometry
  localparam int FlitBytes = 256;
  localparam int FlitBits = 8 * FlitBytes;
  localparam int CrcByte = 228;
  localparam int CheckByte = 232;
  localparam int SlotByte = 12;
  localparam int SlotStride = 72;
  localparam int SlotsPerFlit = 3;
  localparam int SlotDataBits = 512;
  localparam int SlotMetaBits = 64;
  localparam int NumClasses = 3;
  localparam int SeqBits = 12;
  localparam int SeqModulus = 1 << SeqBits;
  localparam int Codewords = 8;
  localparam int CodeLength = 32;
  localparam int CodeData = 29;
  localparam int FlitsPerMarker = 64;
  localparam bit [31:0] MarkerPattern = 32'h4f1d_b7a2;

  typedef bit [FlitBits-1:0] flit_t;
  typedef bit [SeqBits-1:0] seq_t;

  typedef enum bit [1:0] {
    KIND_NOP     = 2'd0,
    KIND_PAYLOAD = 2'd1,
    KIND_CONTROL = 2'd2,
    KIND_INVALID = 2'd3
  } flit_kind_e;

  typedef enum bit [3:0] {
    OP_NONE    = 4'd0,
    OP_REQUEST = 4'd1,
    OP_GRANT   = 4'd2,
    OP_REJECT  = 4'd3,
    OP_SWITCH  = 4'd4
  } opcode_e;

  typedef enum bit [1:0] {
    CLASS_REQUEST  = 2'd0,
    CLASS_RESPONSE = 2'd1,
    CLASS_FLUSH    = 2'd2
  } class_e;

  // bytes 0 to 3
  typedef struct packed {
    bit [7:0] reserved;
    bit [5:0] slot_class;
    bit [2:0] slot_valid;
    bit       viral;
    seq_t     seq;
    bit [1:0] kind;
  } header_t;

  // bytes 4 to 11
  typedef struct packed {
    bit [15:0] reserved;
    seq_t      switch_seq;
    bit [7:0]  lane_map;
    bit [3:0]  opcode;
    bit [7:0]  credit_flush;
    bit [7:0]  credit_response;
    bit [7:0]  credit_request;
  } link_control_t;

  // bytes 12 to 19 of a control flit
  typedef struct packed {
    bit [2:0] reserved;
    bit [8:0] grant_flush;
    bit [8:0] grant_response;
    bit [8:0] grant_request;
    bit [7:0] episode;
    bit       ack;
    bit       cold_start;
    seq_t     last_clean_seq;
    seq_t     next_seq;
  } resync_t;

  typedef struct packed {
    bit [31:0] pattern;
    bit [7:0]  lane_map;
    bit [7:0]  recovery_map;
    bit        recovery_req;
    bit [2:0]  logical_lane;
    bit [3:0]  reserved;
    bit [7:0]  check;
  } marker_t;

  typedef enum int {
    LINK_LOCKING,
    LINK_DRAIN,
    LINK_SYNC,
    LINK_ACTIVE,
    LINK_CONTAIN
  } link_state_e;

  typedef enum int {
    SWITCH_IDLE,
    SWITCH_REQUESTED,
    SWITCH_GRANTING,
    SWITCH_ANNOUNCING
  } switch_state_e;

  typedef enum int {
    VERDICT_CLEAN,
    VERDICT_UNCORRECTABLE,
    VERDICT_CRC,
    VERDICT_SEQUENCE,
    VERDICT_PROTOCOL,
    VERDICT_VIRAL
  } verdict_e;

  typedef struct packed {
    bit [1:0]              cls;
    bit [SlotDataBits-1:0] data;
    bit [SlotMetaBits-1:0] meta;
    seq_t                  seq;
  } slot_t;

  // first_word counts words taken on every lane since reset, so it also
  // indexes the words that each lane of the channel delivers
  typedef struct {
    flit_t           flit;
    seq_t            seq;
    longint unsigned cycle;
    longint unsigned first_word;
    longint unsigned first_cycle;
    bit [7:0]        map;
    int              position;
  } sent_flit_t;

  // verdict is taken against the receiver's state at arrival, accepted tells
  // whether its slots and credit returns were taken, and map and position are
  // those it was framed with
  typedef struct {
    flit_t           flit;
    verdict_e        verdict;
    int              corrected;
    bit [7:0]        corrected_lanes;
    bit              accepted;
    longint unsigned cycle;
    bit [7:0]        map;
    int              position;
  } recv_flit_t;

  typedef struct packed {
    int    episode;
    slot_t slot;
  } poisoned_t;

  // field access

  function automatic header_t get_header(flit_t flit);
    return header_t'(flit[31:0]);
  endfunction

  function automatic link_control_t get_link_control(flit_t flit);
    return link_control_t'(flit[95:32]);
  endfunction

  function automatic resync_t get_resync(flit_t flit);
    return resync_t'(flit[159:96]);
  endfunction

  function automatic int slot_offset(int slot);
    return 8 * (SlotByte + SlotStride * slot);
  endfunction

  function automatic bit [SlotDataBits-1:0] get_slot_data(flit_t flit, int slot);
    return flit[slot_offset(slot)+:SlotDataBits];
  endfunction

  function automatic bit [SlotMetaBits-1:0] get_slot_meta(flit_t flit, int slot);
    return flit[slot_offset(slot)+SlotDataBits+:SlotMetaBits];
  endfunction

  function automatic bit [7:0] get_byte(flit_t flit, int index);
    return flit[8*index+:8];
  endfunction

  function automatic seq_t seq_distance(seq_t origin, seq_t target);
    return target - origin;
  endfunction

  function automatic int lane_count(bit [7:0] map);
    return $countones(map);
  endfunction

  // physical lane of logical lane k: the k-th set bit of the map
  function automatic int physical_lane(bit [7:0] map, int logical);
    int rank = 0;
    for (int lane = 0; lane < 8; lane++) begin
      if (map[lane]) begin
        if (rank == logical) return lane;
        rank++;
      end
    end
    return -1;
  endfunction

  function automatic int logical_lane(bit [7:0] map, int lane);
    int rank = 0;
    if (!map[lane]) return -1;
    for (int other = 0; other < lane; other++) rank += int'(map[other]);
    return rank;
  endfunction

  // data words per lane between two markers
  function automatic int marker_period(bit [7:0] map);
    return FlitsPerMarker * FlitBytes / (8 * lane_count(map));
  endfunction

  // crc-32 as zlib computes it, over bytes 0 to 227

  function automatic bit [31:0] crc32(flit_t flit);
    bit [31:0] crc = 32'hffff_ffff;
    for (int index = 0; index < CrcByte; index++) begin
      crc ^= {24'd0, flit[8*index+:8]};
      for (int bit_index = 0; bit_index < 8; bit_index++)
      crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // marker check: crc-8, polynomial 0x07, zero start, msb first over bits 63 to 8
  function automatic bit [7:0] crc8(bit [63:0] word);
    bit [7:0] crc = 8'd0;
    for (int bit_index = 63; bit_index >= 8; bit_index--) begin
      bit feedback = crc[7] ^ word[bit_index];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  function automatic bit [63:0] make_marker(bit [7:0] lane_map, bit [7:0] recovery_map,
                                            bit recovery_req, bit [2:0] logical);
    marker_t marker;
    marker.pattern = MarkerPattern;
    marker.lane_map = lane_map;
    marker.recovery_map = recovery_map;
    marker.recovery_req = recovery_req;
    marker.logical_lane = logical;
    marker.reserved = '0;
    marker.check = '0;
    marker.check = crc8(64'(marker));
    return 64'(marker);
  endfunction

  function automatic bit is_marker(bit [63:0] word);
    marker_t marker = marker_t'(word);
    return marker.pattern == MarkerPattern && marker.check == crc8(word);
  endfunction

  // GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1, alpha = x

  function automatic bit [7:0] gf_times_alpha(bit [7:0] value);
    return value[7] ? ({value[6:0], 1'b0} ^ 8'h1d) : {value[6:0], 1'b0};
  endfunction

  function automatic bit [7:0] gf_mul(bit [7:0] left, bit [7:0] right);
    bit [7:0] product = 8'd0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (right[bit_index]) product ^= left;
      left = gf_times_alpha(left);
    end
    return product;
  endfunction

  function automatic bit [7:0] gf_inverse(bit [7:0] value);
    for (int candidate = 1; candidate < 256; candidate++)
    if (gf_mul(value, 8'(candidate)) == 8'd1) return 8'(candidate);
    return 8'd0;
  endfunction

  // exponent k with alpha^k == value, or -1 for zero
  function automatic int gf_log(bit [7:0] value);
    bit [7:0] power = 8'd1;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (power == value) return exponent;
      power = gf_times_alpha(power);
    end
    return -1;
  endfunction

  // generator (x + 1)(x + alpha)(x + alpha^2), monic, low coefficients
  function automatic bit [2:0][7:0] generator();
    bit [3:0][7:0] poly = '0;
    bit [7:0] root = 8'd1;
    poly[0] = 8'd1;
    for (int factor = 0; factor < 3; factor++) begin
      for (int degree = 3; degree > 0; degree--)
      poly[degree] = poly[degree-1] ^ gf_mul(poly[degree], root);
      poly[0] = gf_mul(poly[0], root);
      root = gf_times_alpha(root);
    end
    return poly[2:0];
  endfunction

  // Byte i is symbol i div 8 of codeword i mod 8, and position p is the
  // coefficient of x^(31-p), so the first byte on the wire is the highest term.
  function automatic int symbol_byte(int codeword, int position);
    return 8 * position + codeword;
  endfunction

  // check bytes over bytes 0 to 231 as they stand
  function automatic flit_t add_parity(flit_t flit);
    bit [2:0][7:0] poly = generator();
    for (int codeword = 0; codeword < Codewords; codeword++) begin
      bit [2:0][7:0] remainder = '0;
      for (int position = 0; position < CodeData; position++) begin
        bit [7:0] feedback = flit[8*symbol_byte(codeword, position)+:8] ^ remainder[2];
        remainder[2] = remainder[1] ^ gf_mul(feedback, poly[2]);
        remainder[1] = remainder[0] ^ gf_mul(feedback, poly[1]);
        remainder[0] = gf_mul(feedback, poly[0]);
      end
      for (int check = 0; check < 3; check++)
      flit[8*symbol_byte(codeword, CodeData+check)+:8] = remainder[2-check];
    end
    return flit;
  endfunction

  function automatic flit_t encode(flit_t flit);
    flit[8*CrcByte+:32] = crc32(flit);
    return add_parity(flit);
  endfunction

  typedef struct {
    flit_t    flit;
    bit       uncorrectable;
    int       corrected;
    bit [7:0] corrected_lanes;
  } decode_t;

  // single-symbol correction per codeword, lanes given as logical lanes
  function automatic decode_t decode(flit_t flit, int lanes);
    decode_t result;
    result.flit = flit;
    result.uncorrectable = 1'b0;
    result.corrected = 0;
    result.corrected_lanes = '0;
    for (int codeword = 0; codeword < Codewords; codeword++) begin
      bit [7:0] syndrome0 = 8'd0;
      bit [7:0] syndrome1 = 8'd0;
      bit [7:0] syndrome2 = 8'd0;
      for (int position = 0; position < CodeLength; position++) begin
        bit [7:0] symbol = flit[8*symbol_byte(codeword, position)+:8];
        syndrome0 = syndrome0 ^ symbol;
        syndrome1 = gf_times_alpha(syndrome1) ^ symbol;
        syndrome2 = gf_times_alpha(gf_times_alpha(syndrome2)) ^ symbol;
      end
      if (syndrome0 == 0 && syndrome1 == 0 && syndrome2 == 0) continue;
      if (syndrome0 == 0 || syndrome1 == 0 || syndrome2 == 0 || gf_mul(
              syndrome1, syndrome1
          ) != gf_mul(
              syndrome0, syndrome2
          )) begin
        result.uncorrectable = 1'b1;
        continue;
      end
      begin
        int exponent = gf_log(gf_mul(syndrome1, gf_inverse(syndrome0)));
        int index;
        if (exponent < 0 || exponent >= CodeLength) begin
          result.uncorrectable = 1'b1;
          continue;
        end
        index = symbol_byte(codeword, CodeLength - 1 - exponent);
        result.flit[8*index+:8] ^= syndrome0;
        result.corrected++;
        result.corrected_lanes[(index/8)%lanes] = 1'b1;
      end
    end
    return result;
  endfunction

endpackage
