// Contract: read data appears one cycle after rd_en_i and holds until the next
// read. A read of the address being written in the same cycle returns the old
// entry on both implementations, but callers must not rely on it. The array is
// never reset.
module fer_ram_1r1w #(
    parameter  int unsigned DEPTH     = 128,
    parameter  int unsigned WIDTH     = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    WIDTH-1:0] wr_data_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    WIDTH-1:0] rd_data_o
);

  // arrays above this size go to register-file macros
  localparam int unsigned MacroThresholdBits = 4096;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned TallRows = 128;
  localparam int unsigned ShortRows = 64;
  localparam int unsigned TallRowWidth = $clog2(TallRows);
  localparam int unsigned ShortRowWidth = $clog2(ShortRows);

`ifdef FER_RAM_BEHAVIOURAL
  localparam bit UseMacros = 1'b0;
`else
  localparam bit UseMacros = DEPTH * WIDTH > MacroThresholdBits;
`endif

  if (UseMacros) begin : g_macros
    localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned PaddedRows = (DEPTH + ShortRows - 1) / ShortRows * ShortRows;
    localparam int unsigned TallBanks = PaddedRows / TallRows;
    localparam int unsigned Banks = TallBanks + (PaddedRows % TallRows) / ShortRows;
    localparam int unsigned BankWidth = Banks > 1 ? $clog2(Banks) : 1;
    localparam int unsigned RowWidth = TallBanks > 0 ? TallRowWidth : ShortRowWidth;

    logic [PaddedWidth-1:0] wr_data_padded;
    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] rd_row;
    logic [BankWidth-1:0] wr_bank;
    logic [BankWidth-1:0] rd_bank;
    logic [Banks-1:0][PaddedWidth-1:0] bank_rd_data;

    assign wr_data_padded = PaddedWidth'(wr_data_i);
    assign wr_row = RowWidth'(32'(wr_addr_i));
    assign rd_row = RowWidth'(32'(rd_addr_i));
    assign wr_bank = BankWidth'(32'(wr_addr_i) >> TallRowWidth);
    assign rd_bank = BankWidth'(32'(rd_addr_i) >> TallRowWidth);

    // 128-row banks first, then at most one 64-row bank
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_wr_en;
      logic bank_rd_en;

      assign bank_wr_en = wr_en_i && wr_bank == BankWidth'(bank);
      assign bank_rd_en = rd_en_i && rd_bank == BankWidth'(bank);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (bank < TallBanks) begin : g_tall
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row),
              .rdata_out(bank_rd_data[bank][column*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row),
              .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end else begin : g_short
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row[ShortRowWidth-1:0]),
              .rdata_out(bank_rd_data[bank][column*MacroWidth+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row[ShortRowWidth-1:0]),
              .wdata_in (wr_data_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in ('1)
          );
        end
      end
    end

    // read bank select
    if (Banks > 1) begin : g_bank_mux
      // The select is not reset because it only steers the macros' own
      // unreset output registers.
      logic [BankWidth-1:0] rd_bank_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_bank_q <= rd_bank;
        end
      end

      assign rd_data_o = bank_rd_data[rd_bank_q][WIDTH-1:0];
    end else begin : g_single_bank
      assign rd_data_o = bank_rd_data[0][WIDTH-1:0];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`ifndef FER_NO_ASSERT
  write_address_in_range_a :
  assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < DEPTH);
  read_address_in_range_a :
  assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < DEPTH);
`endif

endmodule
