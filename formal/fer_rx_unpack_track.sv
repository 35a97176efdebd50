// One slot, chosen when it arrives, followed through the unpacker. Its
// position counts the slots that arrived before it and have not left, so it
// must leave exactly when that count reaches zero. The stage flags follow the
// design's own pointers and serve only as proof invariants.
module fer_rx_unpack_track
  import fer_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     pick_i,
    input logic      [         1:0] pick_slot_i,
    input logic                     take_i,
    input logic      [NumSlots-1:0] take_mask_i,
    input flit_hdr_t                hdr_i,
    input slot_t     [NumSlots-1:0] slots_i,
    input logic                     delivered_i,

    input logic [$clog2(SLOT_DEPTH)-1:0] write_addr_i,
    input logic [          NumSlots-1:0] write_select_i,
    input logic                          write_valid_i,
    input logic [$clog2(SLOT_DEPTH)-1:0] read_addr_i,
    input logic                          read_enable_i,
    input logic                          stage_advance_i,

    output logic                              tracking_o,
    output logic [$clog2(SLOT_DEPTH + 1)-1:0] ahead_o,
    output logic [$clog2(SLOT_DEPTH + 1)-1:0] outstanding_o,
    output logic [              NumSlots-1:0] slot_o,
    output logic                              in_write_o,
    output logic                              in_ram_o,
    output logic                              in_stage_o,
    output logic                              in_out_o,
    output logic [    $clog2(SLOT_DEPTH)-1:0] addr_o,
    output logic [  SeqW+ClassW+SlotBits-1:0] entry_o
);

  localparam int unsigned AddrW = $clog2(SLOT_DEPTH);
  localparam int unsigned CountW = $clog2(SLOT_DEPTH + 1);

  logic [CountW-1:0] arriving;
  logic [CountW-1:0] arriving_before;
  logic [NumSlots-1:0] pick_onehot;
  logic start;
  logic written;

  always_comb begin
    arriving = '0;
    arriving_before = '0;
    pick_onehot = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      arriving += CountW'(take_mask_i[slot]);
      if (slot < int'(pick_slot_i)) arriving_before += CountW'(take_mask_i[slot]);
      if (slot == int'(pick_slot_i)) pick_onehot[slot] = 1'b1;
    end
  end

  assign start = pick_i && take_i && !tracking_o && (take_mask_i & pick_onehot) != '0;
  assign written = write_valid_i && (write_select_i & (start ? pick_onehot : slot_o)) != '0
      && (start || in_write_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_o <= 1'b0;
      ahead_o <= '0;
      outstanding_o <= '0;
      slot_o <= '0;
      in_write_o <= 1'b0;
      in_ram_o <= 1'b0;
      in_stage_o <= 1'b0;
      in_out_o <= 1'b0;
      addr_o <= '0;
    end else begin
      outstanding_o <= outstanding_o + arriving - CountW'(delivered_i);

      // position
      if (start) begin
        tracking_o <= 1'b1;
        ahead_o <= outstanding_o - CountW'(delivered_i) + arriving_before;
        slot_o <= pick_onehot;
      end else if (tracking_o && delivered_i) begin
        if (ahead_o == '0) tracking_o <= 1'b0;
        else ahead_o <= ahead_o - CountW'(1);
      end

      // stage
      if (written) begin
        in_write_o <= 1'b0;
        in_ram_o <= 1'b1;
        addr_o <= write_addr_i;
      end else if (start) begin
        in_write_o <= 1'b1;
      end
      if (in_ram_o && read_enable_i && read_addr_i == addr_o) begin
        in_ram_o   <= 1'b0;
        in_stage_o <= 1'b1;
      end
      if (in_stage_o && stage_advance_i) begin
        in_stage_o <= 1'b0;
        in_out_o   <= 1'b1;
      end
      if (in_out_o && delivered_i) in_out_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (pick_onehot[slot]) entry_o <= {hdr_i.seq, hdr_i.slot_class[slot], slots_i[slot]};
      end
    end
  end

endmodule
