// One accepted slot, chosen when it is accepted, followed to the flit that
// carries it. Its slot position in that flit is the number of slots staged
// before it.
module fer_tx_packer_track
  import fer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               pick_i,
    input logic               slot_accept_i,
    input logic               flit_payload_i,
    input logic               discard_i,
    input logic  [       1:0] staged_count_i,
    input logic  [ClassW-1:0] class_i,
    input slot_t              slot_i,

    output logic               tracking_o,
    output logic               leaving_o,
    output logic  [       1:0] index_o,
    output logic  [ClassW-1:0] class_o,
    output slot_t              slot_o,
    output logic  [       1:0] leave_index_o,
    output logic  [ClassW-1:0] leave_class_o,
    output slot_t              leave_slot_o
);

  logic start;

  // a slot accepted in the boundary cycle leaves at once
  assign leave_index_o = tracking_o ? index_o : staged_count_i;
  assign leave_class_o = tracking_o ? class_o : class_i;
  assign leave_slot_o = tracking_o ? slot_o : slot_i;

  assign start = pick_i && slot_accept_i && !tracking_o;
  assign leaving_o = (tracking_o || start) && flit_payload_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_o <= 1'b0;
      index_o <= '0;
    end else if (leaving_o || discard_i) begin
      tracking_o <= 1'b0;
    end else if (start) begin
      tracking_o <= 1'b1;
      index_o <= staged_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      class_o <= class_i;
      slot_o  <= slot_i;
    end
  end

endmodule
