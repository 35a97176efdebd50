`include "fer_assert.svh"

module fer_pdc_intake
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned ADDR_W  = 34,
    parameter  int unsigned TAG_W   = 10,
    parameter  int unsigned READS   = 32,
    parameter  int unsigned FLUSHES = 16,
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned PtrW    = IndexW + 1,
    localparam int unsigned SlotW   = $clog2(READS + ResponseSlack)
) (
    input logic clk_i,
    input logic rst_ni,

    // request port
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  op_e                     req_op_i,
    input  logic [       TAG_W-1:0] req_tag_i,
    input  logic [      ADDR_W-1:0] req_addr_i,
    input  logic [LineDataBits-1:0] req_data_i,
    input  logic [LineMetaBits-1:0] req_meta_i,
    input  logic                    req_poison_i,

    // a presented discard holds requests back
    input logic commit_valid_i,
    input logic commit_discard_i,
    input logic pf_stop_i,

    // space
    input logic              entry_free_i,
    input logic [  PtrW-1:0] tail_i,
    input logic              slot_free_i,
    input logic [ SlotW-1:0] slot_index_i,
    input logic              flush_free_i,

    // accept stage
    output logic              alloc_o,
    output line_t             alloc_line_o,
    output logic [ADDR_W-1:0] alloc_addr_o,
    output logic              slot_take_o,
    output logic              flush_push_o,
    output logic [ TAG_W-1:0] flush_tag_o,
    output logic [  PtrW-1:0] flush_barrier_o,

    // lookup stage
    output logic              lookup_valid_o,
    output logic              lookup_write_o,
    output logic [ADDR_W-1:0] lookup_addr_o,
    output logic [IndexW-1:0] lookup_entry_o,
    output logic [ TAG_W-1:0] lookup_tag_o,
    output logic [ SlotW-1:0] lookup_slot_o,
    output logic [  PtrW-1:0] lookup_mark_o,

    output logic event_write_o,
    output logic event_read_o,
    output logic event_flush_o
);

  logic   active_q;
  logic   space;
  logic   accept;
  logic   is_write;
  logic   is_read;
  logic   is_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // decode
  assign is_write = req_op_i == OP_WRITE;
  assign is_read  = req_op_i == OP_READ;
  assign is_flush = req_op_i == OP_FLUSH;

  // admission by space only, never by energy
  always_comb begin
    case (req_op_i)
      OP_WRITE: space = entry_free_i;
      OP_READ:  space = slot_free_i;
      OP_FLUSH: space = flush_free_i;
      default:  space = 1'b0;
    endcase
  end

  // A presented discard closes the port so that the discard finds no write
  // between accept and lookup.
  assign req_ready_o = active_q && !pf_stop_i && !(commit_valid_i && commit_discard_i) && space;
  assign accept = req_valid_i && req_ready_o;

  // accept stage
  assign alloc_o         = accept && is_write;
  assign alloc_line_o    = '{poison: req_poison_i, meta: req_meta_i, data: req_data_i};
  assign alloc_addr_o    = req_addr_i;
  assign slot_take_o     = accept && is_read;
  assign flush_push_o    = accept && is_flush;
  assign flush_tag_o     = req_tag_i;
  assign flush_barrier_o = tail_i;

  // lookup stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_o <= 1'b0;
      lookup_write_o <= 1'b0;
    end else begin
      lookup_valid_o <= accept && !is_flush;
      lookup_write_o <= accept && is_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !is_flush) begin
      lookup_addr_o  <= req_addr_i;
      lookup_entry_o <= tail_i[IndexW-1:0];
      lookup_tag_o   <= req_tag_i;
      lookup_slot_o  <= slot_index_i;
      lookup_mark_o  <= tail_i;
    end
  end

  assign event_write_o = alloc_o;
  assign event_read_o  = slot_take_o;
  assign event_flush_o = flush_push_o;

  `FER_ASSERT_IMPLY(op_known_a, req_valid_i, req_op_i != OP_RSVD)
  `FER_ASSERT_HOLD(request_hold_a, req_valid_i, req_ready_o, {req_op_i, req_tag_i, req_addr_i})
  `FER_ASSERT_IMPLY(write_has_entry_a, alloc_o, entry_free_i)
  `FER_ASSERT_IMPLY(read_has_slot_a, slot_take_o, slot_free_i)
  `FER_ASSERT_IMPLY(flush_has_slot_a, flush_push_o, flush_free_i)
  `FER_ASSERT_IMPLY(closed_when_stopped_a, pf_stop_i, !req_ready_o)
  `FER_ASSERT_IMPLY(closed_for_discard_a, commit_valid_i && commit_discard_i, !accept)
  `FER_ASSERT(one_request_a, $onehot0({alloc_o, slot_take_o, flush_push_o}))
  `FER_ASSERT_KNOWN(ready_known_a, req_ready_o)

endmodule
