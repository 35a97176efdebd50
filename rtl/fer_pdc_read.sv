`include "fer_assert.svh"

module fer_pdc_read
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH    = 128,
    parameter  int unsigned ADDR_W   = 34,
    parameter  int unsigned TAG_W    = 10,
    parameter  int unsigned READS    = 32,
    localparam int unsigned IndexW   = $clog2(DEPTH),
    localparam int unsigned PtrW     = IndexW + 1,
    localparam int unsigned SlotW    = $clog2(READS),
    localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW,
    localparam int unsigned IdW      = IdIndexW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // response slot reservation at accept
    output logic             slot_free_o,
    output logic [SlotW-1:0] slot_index_o,
    input  logic             slot_take_i,

    // lookup result
    input logic              result_valid_i,
    input logic              result_hit_i,
    input logic [IndexW-1:0] result_entry_i,
    input logic [ADDR_W-1:0] result_addr_i,
    input logic [ TAG_W-1:0] result_tag_i,
    input logic [ SlotW-1:0] result_slot_i,
    input logic [  PtrW-1:0] result_mark_i,

    // hit data from the buffer ram
    output logic              hit_read_valid_o,
    output logic [IndexW-1:0] hit_read_entry_o,
    input  logic              hit_read_ready_i,
    input  line_t             ram_data_i,

    // misses to the media port
    output logic              miss_valid_o,
    output logic [ADDR_W-1:0] miss_addr_o,
    output logic [ SlotW-1:0] miss_slot_o,
    input  logic              miss_ready_i,
    output logic              miss_mark_valid_o,
    output logic [  PtrW-1:0] miss_mark_o,

    // media read data
    input logic                    md_valid_i,
    input logic [         IdW-1:0] md_id_i,
    input logic [LineDataBits-1:0] md_data_i,
    input logic [LineMetaBits-1:0] md_meta_i,
    input logic                    md_poison_i,
    input logic                    md_error_i,
    input logic                    idle_seen_i,

    // flush completions
    input  logic             flush_rsp_valid_i,
    output logic             flush_rsp_ready_o,
    input  logic [TAG_W-1:0] flush_rsp_tag_i,
    input  status_e          flush_rsp_status_i,

    // response port
    output logic                    rsp_valid_o,
    input  logic                    rsp_ready_i,
    output rsp_op_e                 rsp_op_o,
    output logic [       TAG_W-1:0] rsp_tag_o,
    output logic [LineDataBits-1:0] rsp_data_o,
    output logic [LineMetaBits-1:0] rsp_meta_o,
    output logic                    rsp_poison_o,
    output status_e                 rsp_status_o,

    output logic          event_read_hit_o,
    output logic          event_read_error_o,
    output error_report_t read_error_o
);

endmodule
