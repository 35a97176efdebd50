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

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
    if (rd_en_i) rd_data_o <= mem_q[rd_addr_i];
  end

endmodule
