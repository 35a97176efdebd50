module fer_ram_1r1w_check #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned Words = (WIDTH + 31) / 32;

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;

  fer_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [Words*32-1:0] value;
    for (int i = 0; i < Words; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  // reference array and pending read
  logic [WIDTH-1:0] expected_mem[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected_rd_data;
  bit expected_valid;
  logic [WIDTH-1:0] held_rd_data;
  bit held_valid;

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    checks_o = 0;
    wr_en    = 1'b0;
    rd_en    = 1'b0;
    wr_addr  = '0;
    rd_addr  = '0;
    wr_data  = '0;
    expected_valid = 1'b0;
    held_valid = 1'b0;
    wait (start_i);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // drive this cycle
      @(negedge clk_i);
      wr_en   = ($urandom_range(3) != 0);
      wr_addr = AddrWidth'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en   = ($urandom_range(2) != 0);
      // a quarter of the reads hit the address being written
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : AddrWidth'($urandom_range(DEPTH - 1));

      // sample at the edge
      @(posedge clk_i);
      if (rd_en) begin
        held_valid = 1'b0;
        expected_valid = written[rd_addr];
        expected_rd_data = expected_mem[rd_addr];
      end
      if (wr_en) begin
        expected_mem[wr_addr] = wr_data;
        written[wr_addr] = 1'b1;
      end

      // compare one cycle after the read
      #1;
      if (expected_valid) begin
        checks_o++;
        if (rd_data !== expected_rd_data) begin
          errors_o++;
          $error("%0dx%0d: read data mismatch at cycle %0d", DEPTH, WIDTH, cycle);
        end
        held_rd_data = rd_data;
        held_valid = 1'b1;
        expected_valid = 1'b0;
      end else if (held_valid) begin
        checks_o++;
        if (rd_data !== held_rd_data) begin
          errors_o++;
          $error("%0dx%0d: read data changed without a read at cycle %0d", DEPTH, WIDTH, cycle);
        end
      end
    end

    @(negedge clk_i);
    wr_en  = 1'b0;
    rd_en  = 1'b0;
    done_o = 1'b1;
  end

endmodule
