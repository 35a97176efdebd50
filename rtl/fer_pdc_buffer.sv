`include "fer_assert.svh"

module fer_pdc_buffer
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned ADDR_W = 34,
    parameter  int unsigned TAG_W  = 10,
    parameter  int unsigned READS  = 32,
    localparam int unsigned IndexW = $clog2(DEPTH),
    localparam int unsigned PtrW   = IndexW + 1,
    localparam int unsigned SlotW  = $clog2(READS)
) (
    input logic clk_i,
    input logic rst_ni,

    // commit port
    input  logic commit_valid_i,
    input  logic commit_discard_i,
    output logic commit_ready_o,
    input  logic auto_commit_i,
    input  logic pf_commit_close_i,
    input  logic pf_drop_i,

    // allocation at accept
    input logic              alloc_i,
    input line_t             alloc_line_i,
    input logic [ADDR_W-1:0] alloc_addr_i,

    // lookup stage
    input logic              lookup_valid_i,
    input logic              lookup_write_i,
    input logic [ADDR_W-1:0] lookup_addr_i,
    input logic [IndexW-1:0] lookup_entry_i,
    input logic [ TAG_W-1:0] lookup_tag_i,
    input logic [ SlotW-1:0] lookup_slot_i,
    input logic [  PtrW-1:0] lookup_mark_i,

    // pointers and occupancy
    output logic              entry_free_o,
    output logic [  PtrW-1:0] head_o,
    output logic [  PtrW-1:0] commit_ptr_o,
    output logic [  PtrW-1:0] tail_o,
    output logic [CountW-1:0] usage_o,
    output logic              empty_o,
    output logic              commit_fire_o,
    output logic              drop_valid_o,
    output logic [CountW-1:0] drop_count_o,

    // read lookup result
    output logic              result_valid_o,
    output logic              result_hit_o,
    output logic [IndexW-1:0] result_entry_o,
    output logic [ADDR_W-1:0] result_addr_o,
    output logic [ TAG_W-1:0] result_tag_o,
    output logic [ SlotW-1:0] result_slot_o,
    output logic [  PtrW-1:0] result_mark_o,

    // data ram read port
    input  logic              hit_read_valid_i,
    input  logic [IndexW-1:0] hit_read_entry_i,
    output logic              hit_read_ready_o,
    input  logic              drain_read_valid_i,
    input  logic [IndexW-1:0] drain_read_entry_i,
    output logic              drain_read_ready_o,
    input  logic              drain_priority_i,
    output line_t             ram_data_o,
    output logic [ADDR_W-1:0] ram_addr_o,

    // links and retirement
    output logic [DEPTH-1:0]             newer_valid_o,
    output logic [DEPTH-1:0][IndexW-1:0] newer_entry_o,
    input  logic [DEPTH-1:0]             finished_i,
    input  logic [DEPTH-1:0]             lost_i,
    output logic                         retire_valid_o,
    output logic [IndexW-1:0]            retire_entry_o,
    output logic                         retire_lost_o
);

endmodule
