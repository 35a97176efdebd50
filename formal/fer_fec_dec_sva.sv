module fer_fec_dec_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic last_beat,
    input logic flit_valid_o
);

  int unsigned failures;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // same latency whether or not a symbol was corrected
  flit_two_cycles_after_last_beat :
  assert property (last_beat |-> ##2 flit_valid_o)
  else begin
    failures++;
    $error("%m");
  end
  no_flit_without_last_beat :
  assert property (flit_valid_o |-> $past(last_beat, 2))
  else begin
    failures++;
    $error("%m");
  end

endmodule

bind fer_fec_dec fer_fec_dec_sva u_dec_sva (.*);
