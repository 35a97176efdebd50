`include "fer_assert.svh"

module fer_csr_log
  import fer_pkg::*;
#(
    parameter int unsigned COUNT_W = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // sources
    input logic        verdict_valid_i,
    input rx_verdict_t verdict_i,
    input dec_report_t report_i,
    input logic        cause_valid_i,
    input cause_e      cause_i,

    // write-1-to-clear
    input logic err_clear_i,
    input logic cause_clear_i,

    // first error
    output logic                        err_valid_o,
    output verdict_e                    err_verdict_o,
    output seq_t                        err_seq_o,
    output logic                        err_cw_valid_o,
    output logic     [        2:0]      err_cw_o,
    output logic     [        1:0]      err_cw_status_o,
    output logic                        err_lane_valid_o,
    output logic     [LaneIdW-1:0]      err_lane_o,
    output logic     [        2:0][7:0] err_syndrome_o,
    output logic     [COUNT_W-1:0]      err_count_o,

    // first containment cause
    output logic                 cause_valid_o,
    output cause_e               cause_o,
    output logic   [COUNT_W-1:0] cause_count_o
);

  // first flagged codeword and first corrected lane
  logic verdict_error;
  logic first_cw_found;
  logic [2:0] first_cw;
  logic first_lane_found;
  logic [LaneIdW-1:0] first_lane;

  assign verdict_error = verdict_valid_i && (verdict_i.verdict != VERDICT_CLEAN);

  always_comb begin
    first_cw_found = 1'b0;
    first_cw = '0;
    first_lane_found = 1'b0;
    first_lane = '0;
    for (int cw = NumCodewords - 1; cw >= 0; cw--) begin
      if (report_i.status[cw] != CW_CLEAN) begin
        first_cw_found = 1'b1;
        first_cw = 3'(cw);
      end
      if (report_i.status[cw] == CW_CORRECTED) begin
        first_lane_found = 1'b1;
        first_lane = report_i.lane[cw];
      end
    end
  end

  // error log
  // A clear in the cycle of an error wins, and that error is not logged.
  logic err_valid_q;
  logic [COUNT_W-1:0] err_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_count_q <= '0;
    end else if (err_clear_i) begin
      err_valid_q <= 1'b0;
      err_count_q <= '0;
    end else if (verdict_error) begin
      err_valid_q <= 1'b1;
      if (err_valid_q && (err_count_q != '1)) err_count_q <= err_count_q + 1'b1;
    end
  end

  // fields qualified by err_valid_q
  always_ff @(posedge clk_i) begin
    if (verdict_error && !err_valid_q && !err_clear_i) begin
      err_verdict_o <= verdict_i.verdict;
      err_seq_o <= verdict_i.hdr.seq;
      err_cw_valid_o <= first_cw_found;
      err_cw_o <= first_cw;
      err_cw_status_o <= report_i.status[first_cw];
      err_syndrome_o <= report_i.syndrome[first_cw];
      err_lane_valid_o <= first_lane_found;
      err_lane_o <= first_lane;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_count_o = err_count_q;

  // cause log
  logic cause_valid_q;
  logic [COUNT_W-1:0] cause_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_valid_q <= 1'b0;
      cause_o <= CAUSE_NONE;
      cause_count_q <= '0;
    end else if (cause_clear_i) begin
      cause_valid_q <= 1'b0;
      cause_count_q <= '0;
    end else if (cause_valid_i) begin
      cause_valid_q <= 1'b1;
      if (!cause_valid_q) cause_o <= cause_i;
      if (cause_valid_q && (cause_count_q != '1)) cause_count_q <= cause_count_q + 1'b1;
    end
  end

  assign cause_valid_o = cause_valid_q;
  assign cause_count_o = cause_count_q;

  // unused report fields
  logic unused_report;
  assign unused_report = ^{report_i.position, verdict_i.deliver, verdict_i.hdr.ftype,
                           verdict_i.hdr.slot_valid, verdict_i.hdr.slot_class, verdict_i.hdr.viral,
                           verdict_i.hdr.reserved, verdict_i.link_ctl, verdict_i.resync};

  `FER_ASSERT_IMPLY(count_only_while_logged_a, err_count_q != '0, err_valid_q)
  `FER_ASSERT_IMPLY(cause_count_only_while_logged_a, cause_count_q != '0, cause_valid_q)
  `FER_ASSERT_IMPLY(log_held_while_valid_a, err_valid_q && !err_clear_i,
                    ##1 $stable({err_verdict_o, err_seq_o, err_cw_o, err_syndrome_o}))

endmodule
