`include "fer_assert.svh"

module fer_pdc_pfail
  import fer_pdc_pkg::*;
#(
    parameter int unsigned ADDR_W = 34
) (
    input logic clk_i,
    input logic rst_ni,

    // power supervisor and software
    input logic    pf_i,
    input logic    holdup_low_i,
    input logic    sw_start_i,
    input config_t config_i,

    // buffer progress
    input logic              commit_fire_i,
    input logic              buffer_empty_i,
    input logic [CountW-1:0] usage_i,
    input logic              retire_valid_i,
    input logic              retire_lost_i,
    input logic              drop_valid_i,
    input logic [CountW-1:0] drop_count_i,

    // shutdown record
    output logic              record_valid_o,
    output logic [ADDR_W-1:0] record_addr_o,
    output line_t             record_line_o,
    input  logic              record_ready_i,
    input  logic              record_ack_i,
    input  logic              record_ack_error_i,

    // sequence
    output logic     pf_active_o,
    output logic     pf_done_o,
    output logic     pf_stop_o,
    output logic     pf_commit_close_o,
    output logic     pf_drop_o,
    output logic     pf_drain_o,
    output logic     pf_halt_o,
    output pf_step_e step_o,

    output logic              event_drained_o,
    output logic [CountW-1:0] event_dropped_o,
    output error_report_t     record_error_o
);

endmodule
