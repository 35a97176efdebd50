package fer_gf_pkg;

  import fer_pkg::*;

  // field
  localparam logic [8:0] GfPoly = 9'h11d;
  localparam int unsigned GfOrder = 255;

  // code
  localparam int unsigned CheckBits = 8 * CwCheckSymbols;
  localparam int unsigned CwDataBits = 8 * CwDataSymbols;
  localparam int unsigned SyndromeBits = 8 * CwCheckSymbols;
  localparam int unsigned BeatSymbols = BeatBytes / NumCodewords;
  localparam int unsigned BeatCwBits = 8 * BeatSymbols;

  // crc-32 over the covered bytes
  localparam int unsigned CrcCoverBits = 8 * CrcCoverBytes;
  localparam int unsigned CrcBitW = $clog2(CrcW);
  localparam logic [CrcW-1:0] CrcPolyReflected = 32'hedb8_8320;

  // header viral bit in the flit vector
  localparam int unsigned ViralBit = HdrBit + 14;

  typedef logic [7:0] gf_t;
  typedef gf_t [GfOrder:0] gf_table_t;

  // multiply by alpha, one shift of the field polynomial
  function automatic gf_t gf_mul_alpha(input gf_t a);
    return a[7] ? (gf_t'({a[6:0], 1'b0}) ^ GfPoly[7:0]) : gf_t'({a[6:0], 1'b0});
  endfunction

  // general multiply, usable on signals
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t shifted;
    gf_t product;
    shifted = a;
    product = '0;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= shifted;
      shifted = gf_mul_alpha(shifted);
    end
    return product;
  endfunction

  // alpha^i at index i, with alpha^255 = 1 at index 255
  function automatic gf_table_t gf_exp_table();
    gf_table_t table_out;
    gf_t power;
    power = 8'h01;
    for (int i = 0; i <= GfOrder; i++) begin
      table_out[i] = power;
      power = gf_mul_alpha(power);
    end
    return table_out;
  endfunction

  // discrete log, log(0) reads as 0 and must be masked by the caller
  function automatic gf_table_t gf_log_table();
    gf_table_t table_out;
    gf_t power;
    table_out = '0;
    power = 8'h01;
    for (int i = 0; i < GfOrder; i++) begin
      table_out[power] = gf_t'(i);
      power = gf_mul_alpha(power);
    end
    return table_out;
  endfunction

  // inverse, inv(0) reads as 0
  function automatic gf_table_t gf_inv_table();
    gf_table_t table_out;
    gf_t power;
    gf_t inverse;
    table_out = '0;
    power = 8'h01;
    inverse = 8'h01;
    for (int i = 0; i < GfOrder; i++) begin
      table_out[power] = inverse;
      power = gf_mul_alpha(power);
      inverse = gf_mul(inverse, 8'h8e);
    end
    return table_out;
  endfunction

  function automatic gf_t gf_pow_alpha(input int unsigned exponent);
    gf_t power;
    power = 8'h01;
    for (int i = 0; i < int'(exponent % GfOrder); i++) power = gf_mul_alpha(power);
    return power;
  endfunction

  function automatic gf_t gf_inv(input gf_t a);
    gf_table_t inverse;
    inverse = gf_inv_table();
    return inverse[a];
  endfunction

  // g(x) = (x + 1)(x + alpha)(x + alpha^2), coefficient of x^i at index i
  function automatic logic [CwCheckSymbols:0][7:0] rs_generator();
    logic [CwCheckSymbols:0][7:0] g;
    g = '0;
    g[0] = 8'h01;
    for (int root = 0; root < int'(CwCheckSymbols); root++) begin
      for (int i = CwCheckSymbols; i > 0; i--) begin
        g[i] = g[i-1] ^ gf_mul(g[i], gf_pow_alpha(root));
      end
      g[0] = gf_mul(g[0], gf_pow_alpha(root));
    end
    return g;
  endfunction

  // x^degree mod g(x), coefficient of x^i at index i
  function automatic logic [CwCheckSymbols-1:0][7:0] rs_remainder(input int unsigned degree);
    logic [CwCheckSymbols:0][7:0] g;
    logic [CwCheckSymbols-1:0][7:0] rem;
    gf_t top;
    g = rs_generator();
    rem = '0;
    rem[0] = 8'h01;
    for (int step = 0; step < int'(degree); step++) begin
      top = rem[CwCheckSymbols-1];
      for (int i = CwCheckSymbols - 1; i > 0; i--) rem[i] = rem[i-1] ^ gf_mul(top, g[i]);
      rem[0] = gf_mul(top, g[0]);
    end
    return rem;
  endfunction

  // Check bits of one codeword as XOR masks over its data bits. Data symbol p
  // sits at bits 8p+7:8p and check symbol 29+q comes out at bits 8q+7:8q.
  function automatic logic [CheckBits-1:0][CwDataBits-1:0] rs_parity_masks();
    logic [CheckBits-1:0][CwDataBits-1:0] masks;
    logic [CwCheckSymbols-1:0][7:0] rem;
    gf_t term;
    masks = '0;
    for (int p = 0; p < int'(CwDataSymbols); p++) begin
      rem = rs_remainder(CwSymbols - 1 - p);
      for (int q = 0; q < int'(CwCheckSymbols); q++) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          term = gf_mul(rem[CwCheckSymbols-1-q], gf_t'(1 << bit_index));
          for (int out_bit = 0; out_bit < 8; out_bit++) begin
            masks[8*q+out_bit][8*p+bit_index] = term[out_bit];
          end
        end
      end
    end
    return masks;
  endfunction

  // Syndrome contribution of one codeword's eight symbols in a beat, for
  // Horner accumulation. Symbol q of the beat sits at bits 8q+7:8q and S_k
  // comes out at bits 8k+7:8k.
  function automatic logic [SyndromeBits-1:0][BeatCwBits-1:0] syndrome_beat_masks();
    logic [SyndromeBits-1:0][BeatCwBits-1:0] masks;
    gf_t term;
    masks = '0;
    for (int k = 0; k < int'(CwCheckSymbols); k++) begin
      for (int q = 0; q < int'(BeatSymbols); q++) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          term = gf_mul(gf_pow_alpha(k * (BeatSymbols - 1 - q)), gf_t'(1 << bit_index));
          for (int out_bit = 0; out_bit < 8; out_bit++) begin
            masks[8*k+out_bit][8*q+bit_index] = term[out_bit];
          end
        end
      end
    end
    return masks;
  endfunction

  // one reflected crc step over a byte
  function automatic logic [CrcW-1:0] crc32_byte(input logic [CrcW-1:0] crc, input gf_t data);
    logic [CrcW-1:0] state;
    state = crc ^ CrcW'(data);
    for (int i = 0; i < 8; i++) state = state[0] ? ((state >> 1) ^ CrcPolyReflected) : (state >> 1);
    return state;
  endfunction

  // Linear part of one flit CRC bit as an XOR mask over bytes 0 to 227. The
  // constant part comes from crc32_constant().
  function automatic logic [CrcCoverBits-1:0] crc32_mask_row(input logic [CrcBitW-1:0] out_bit);
    logic [CrcCoverBits-1:0] row;
    logic [CrcW-1:0] column;
    column = CrcPolyReflected;
    for (int byte_index = CrcCoverBytes - 1; byte_index >= 0; byte_index--) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        row[8*byte_index+bit_index] = column[out_bit];
        column = column[0] ? ((column >> 1) ^ CrcPolyReflected) : (column >> 1);
      end
    end
    return row;
  endfunction

  // Built row by row, because bit-wise writes into one wide value make
  // constant evaluation slow in some simulators.
  function automatic logic [CrcW-1:0][CrcCoverBits-1:0] crc32_masks();
    logic [CrcW-1:0][CrcCoverBits-1:0] masks;
    for (int out_bit = 0; out_bit < int'(CrcW); out_bit++) begin
      masks[out_bit] = crc32_mask_row(CrcBitW'(out_bit));
    end
    return masks;
  endfunction

  // flit CRC of all-zero data, start value and final inversion included
  function automatic logic [CrcW-1:0] crc32_constant();
    logic [CrcW-1:0] crc;
    crc = '1;
    for (int byte_index = 0; byte_index < int'(CrcCoverBytes); byte_index++) begin
      crc = crc32_byte(crc, 8'h00);
    end
    return ~crc;
  endfunction

  // CRC of the covered bytes of a flit, for testbenches and constants
  function automatic logic [CrcW-1:0] crc32_flit(input logic [FlitBits-1:0] flit);
    logic [CrcW-1:0] crc;
    crc = '1;
    for (int byte_index = 0; byte_index < int'(CrcCoverBytes); byte_index++) begin
      crc = crc32_byte(crc, flit[8*byte_index+:8]);
    end
    return ~crc;
  endfunction

  // The 24 check bytes of a flit whose bytes 0 to 231 are final, for
  // testbenches and constants.
  function automatic logic [NumCodewords*CheckBits-1:0] rs_check_flit(
      input logic [FlitBits-1:0] flit);
    logic [CheckBits-1:0][CwDataBits-1:0] masks;
    logic [CwDataBits-1:0] data;
    logic [NumCodewords*CheckBits-1:0] check;
    masks = rs_parity_masks();
    for (int cw = 0; cw < int'(NumCodewords); cw++) begin
      for (int p = 0; p < int'(CwDataSymbols); p++) data[8*p+:8] = flit[8*(NumCodewords*p+cw)+:8];
      for (int q = 0; q < int'(CwCheckSymbols); q++) begin
        for (int out_bit = 0; out_bit < 8; out_bit++) begin
          check[8*(NumCodewords*q+cw)+out_bit] = ^(data & masks[8*q+out_bit]);
        end
      end
    end
    return check;
  endfunction

  // Pattern that sets the header's viral bit and keeps the CRC and the check
  // bytes valid. Both codes are linear, so XOR with it maps a valid flit with
  // viral clear to the valid flit with viral set.
  function automatic logic [FlitBits-1:0] viral_flip_mask();
    logic [FlitBits-1:0] mask;
    mask = '0;
    mask[ViralBit] = 1'b1;
    mask[CrcBit+:CrcW] = crc32_flit(mask) ^ crc32_constant();
    mask[CheckBit+:NumCodewords*CheckBits] = rs_check_flit(mask);
    return mask;
  endfunction

endpackage
