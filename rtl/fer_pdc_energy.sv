`include "fer_assert.svh"

module fer_pdc_energy
  import fer_pdc_pkg::*;
#(
    parameter int unsigned DEPTH = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input energy_config_t    shadow_i,
    input logic              shadow_commit_i,
    input logic              protect_i,
    input logic [CountW-1:0] usage_i,

    output logic [CountW-1:0] capacity_o,
    output logic              computing_o,
    output logic              protected_o,
    output logic              over_capacity_o,
    output logic [       7:0] pf_retries_o
);

endmodule
