`include "fer_assert.svh"

module fer_pdc_csr
  import fer_pdc_pkg::*;
#(
    parameter int unsigned DEPTH   = 128,
    parameter int unsigned ADDR_W  = 34,
    parameter int unsigned TAG_W   = 10,
    parameter int unsigned READS   = 32,
    parameter int unsigned FLUSHES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // apb4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // controls
    output config_t        config_o,
    output energy_config_t energy_shadow_o,
    output logic           shadow_commit_o,
    output logic           sw_pf_start_o,

    // status
    input pf_step_e          step_i,
    input logic              protected_i,
    input logic              computing_i,
    input logic              idle_seen_i,
    input logic [CountW-1:0] capacity_i,
    input logic [CountW-1:0] usage_i,
    input logic              over_capacity_i,
    input logic              pf_active_i,
    input logic              pf_done_i,

    // counters, error log, interrupt
    input  events_t       events_i,
    input  error_report_t write_error_i,
    input  error_report_t read_error_i,
    input  error_report_t record_error_i,
    output logic          irq_o
);

endmodule
