`include "fer_assert.svh"

module fer_pdc_drain
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH    = 128,
    parameter  int unsigned ADDR_W   = 34,
    parameter  int unsigned READS    = 32,
    localparam int unsigned IndexW   = $clog2(DEPTH),
    localparam int unsigned PtrW     = IndexW + 1,
    localparam int unsigned SlotW    = $clog2(READS),
    localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW,
    localparam int unsigned IdW      = IdIndexW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // media command port
    output logic                    mc_valid_o,
    input  logic                    mc_ready_i,
    output logic                    mc_write_o,
    output logic [         IdW-1:0] mc_id_o,
    output logic [      ADDR_W-1:0] mc_addr_o,
    output logic [LineDataBits-1:0] mc_data_o,
    output logic [LineMetaBits-1:0] mc_meta_o,
    output logic                    mc_poison_o,

    // write acknowledges
    input logic           ma_valid_i,
    input logic [IdW-1:0] ma_id_i,
    input logic           ma_error_i,

    input  logic mc_idle_i,
    output logic idle_seen_o,

    // buffer state
    input logic [  PtrW-1:0]             head_i,
    input logic [  PtrW-1:0]             commit_ptr_i,
    input logic [  PtrW-1:0]             tail_i,
    input logic [ DEPTH-1:0]             newer_valid_i,
    input logic [ DEPTH-1:0][IndexW-1:0] newer_entry_i,
    input logic                          retire_valid_i,
    input logic [IndexW-1:0]             retire_entry_i,

    // data ram read port
    output logic              drain_read_valid_o,
    output logic [IndexW-1:0] drain_read_entry_o,
    input  logic              drain_read_ready_i,
    input  line_t             ram_data_i,
    input  logic [ADDR_W-1:0] ram_addr_i,

    // outcomes
    output logic [ DEPTH-1:0] finished_o,
    output logic [ DEPTH-1:0] lost_o,
    output logic              loss_valid_o,
    output logic [IndexW-1:0] loss_entry_o,
    output logic              loss_pending_o,

    // read misses
    input  logic              miss_valid_i,
    input  logic [ADDR_W-1:0] miss_addr_i,
    input  logic [ SlotW-1:0] miss_slot_i,
    output logic              miss_ready_o,
    input  logic              miss_mark_valid_i,
    input  logic [  PtrW-1:0] miss_mark_i,

    // shutdown record
    input  logic              record_valid_i,
    input  logic [ADDR_W-1:0] record_addr_i,
    input  line_t             record_line_i,
    output logic              record_ready_o,
    output logic              record_ack_o,
    output logic              record_ack_error_o,

    // priority and limits
    input  logic              over_capacity_i,
    input  logic              pf_drain_i,
    input  logic              pf_halt_i,
    input  logic [       7:0] pf_retries_i,
    input  logic [CountW-1:0] drain_high_i,
    input  logic [       3:0] retry_limit_i,
    output logic              drain_priority_o,

    output logic                event_write_error_o,
    output logic                event_retry_o,
    output logic                event_superseded_o,
    output logic [CountW-1:0]   event_writes_lost_o,
    output error_report_t       write_error_o
);

endmodule
