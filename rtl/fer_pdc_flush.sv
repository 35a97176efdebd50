`include "fer_assert.svh"

module fer_pdc_flush
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned TAG_W   = 10,
    parameter  int unsigned FLUSHES = 16,
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned PtrW    = IndexW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic             flush_free_o,
    input  logic             flush_push_i,
    input  logic [TAG_W-1:0] flush_tag_i,
    input  logic [ PtrW-1:0] flush_barrier_i,

    input logic [PtrW-1:0] head_i,
    input logic [PtrW-1:0] commit_ptr_i,
    input logic            protected_i,

    // discards and losses
    input logic              drop_valid_i,
    input logic              loss_valid_i,
    input logic [IndexW-1:0] loss_entry_i,
    input logic              loss_pending_i,

    // completions
    output logic             flush_rsp_valid_o,
    input  logic             flush_rsp_ready_i,
    output logic [TAG_W-1:0] flush_rsp_tag_o,
    output status_e          flush_rsp_status_o,

    output logic [FlushCountW-1:0] event_flushes_failed_o
);

endmodule
