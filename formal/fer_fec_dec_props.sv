module fer_fec_dec_props
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic last_beat,
    input logic decode_q,
    input logic flit_valid_o
);

  logic [1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_q <= '0;
    else last_q <= {last_q[0], last_beat};
  end

  always_comb begin
    if (rst_ni) begin
      // same latency whether or not a symbol was corrected
      flit_two_cycles_after_last_beat : assert (flit_valid_o == last_q[1]);
      decode_one_cycle_after_last_beat : assert (decode_q == last_q[0]);
    end
  end

endmodule

bind fer_fec_dec fer_fec_dec_props u_dec_props (.*);
