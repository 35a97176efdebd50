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
    localparam int unsigned SlotW   = $clog2(READS)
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

endmodule
