`include "fer_assert.svh"

module fer_pdc_energy
  import fer_pdc_pkg::*;
#(
    parameter int unsigned DEPTH = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input energy_config_t shadow_i,
    input logic           shadow_commit_i,
    input logic           protect_i,
    input logic           pf_active_i,

    // released entries not yet retired, and the outcomes of entries
    input logic [CountW-1:0] released_i,
    input logic [ DEPTH-1:0] durable_i,
    input logic [ DEPTH-1:0] lost_i,
    input logic              retire_valid_i,

    output logic [CountW-1:0] usage_o,
    output logic [CountW-1:0] durable_count_o,
    output logic [CountW-1:0] lost_count_o,
    output logic [CountW-1:0] capacity_o,
    output logic              computing_o,
    output logic              protected_o,
    output logic              over_capacity_o,
    output logic [       7:0] pf_retries_o
);

  // The quotient is only needed up to DEPTH plus the largest reserve, so the
  // divider develops ten bits and saturates above them.
  localparam int unsigned QuotientW = 10;
  localparam int unsigned StepW = $clog2(QuotientW + 1);
  localparam int unsigned RemainderW = 32;

  typedef enum logic [2:0] {
    IDLE    = 3'd0,
    PREPARE = 3'd1,
    CHECK   = 3'd2,
    DIVIDE  = 3'd3,
    FINISH  = 3'd4
  } state_e;

  energy_config_t                  active_q;
  state_e                          state_q;
  logic           [     StepW-1:0] step_q;
  logic           [RemainderW-1:0] remainder_q;
  logic           [RemainderW-1:0] divisor_q;
  logic           [ QuotientW-1:0] quotient_q;
  logic           [    CountW-1:0] capacity_q;
  logic                            feasible_q;

  // usage
  // Entries with an outcome that have not yet retired still count in the
  // released entries, so they are counted here and taken off. A loss counts
  // from its decision, a cycle ahead of its loss event and its retirement.
  logic           [     DEPTH-1:0] outcome_seen_q;
  logic           [    CountW-1:0] durable_count;
  logic           [    CountW-1:0] lost_count;
  logic           [    CountW-1:0] waiting_q;
  logic           [    CountW-1:0] usage;

  // One seen flag serves both counts, because an entry never holds both
  // outcomes.
  always_comb begin
    durable_count = '0;
    lost_count    = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      durable_count += CountW'(durable_i[entry] && !outcome_seen_q[entry]);
      lost_count += CountW'(lost_i[entry] && !outcome_seen_q[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_seen_q <= '0;
      waiting_q      <= '0;
    end else begin
      outcome_seen_q <= durable_i | lost_i;
      waiting_q      <= waiting_q + durable_count + lost_count - CountW'(retire_valid_i);
    end
  end

  assign usage = (released_i > waiting_q) ? released_i - waiting_q : '0;
  assign usage_o = usage;
  assign durable_count_o = durable_count;
  assign lost_count_o = lost_count;

  // divider step, the divisor shifted right by one each step
  logic                 divisor_fits;
  logic [QuotientW-1:0] lines;
  logic [   CountW-1:0] capacity_next;

  assign divisor_fits = remainder_q >= divisor_q;

  // Lines after the retry reserve, at most DEPTH. Where even no line fits
  // beside the reserve the block is never protected.
  always_comb begin
    if (quotient_q <= QuotientW'(active_q.pf_retries)) begin
      lines = '0;
    end else begin
      lines = quotient_q - QuotientW'(active_q.pf_retries);
    end

    if (lines >= QuotientW'(DEPTH)) begin
      capacity_next = CountW'(DEPTH);
    end else begin
      capacity_next = CountW'(lines);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      state_q     <= IDLE;
      step_q      <= '0;
      remainder_q <= '0;
      divisor_q   <= '0;
      quotient_q  <= '0;
      capacity_q  <= '0;
      feasible_q  <= 1'b0;
    end else if (shadow_commit_i) begin
      active_q <= shadow_i;
      state_q  <= PREPARE;
    end else begin
      case (state_q)
        IDLE: begin
        end

        // energy left for lines once the fixed cost is paid
        PREPARE: begin
          quotient_q  <= '0;
          remainder_q <= active_q.budget - active_q.cost_fixed;
          divisor_q   <= RemainderW'(active_q.cost_line) << (QuotientW - 1);
          step_q      <= StepW'(QuotientW);
          state_q     <= (active_q.cost_fixed > active_q.budget) ? FINISH : CHECK;
        end

        // free lines, or a quotient past the ten bits, saturate at once
        CHECK: begin
          if (active_q.cost_line == '0 || (remainder_q >> QuotientW) >= RemainderW'(active_q.cost_line)) begin
            quotient_q <= '1;
            state_q    <= FINISH;
          end else begin
            state_q <= DIVIDE;
          end
        end

        DIVIDE: begin
          if (step_q == '0) begin
            state_q <= FINISH;
          end else begin
            if (divisor_fits) begin
              remainder_q <= remainder_q - divisor_q;
            end
            quotient_q <= {quotient_q[QuotientW-2:0], divisor_fits};
            divisor_q  <= divisor_q >> 1;
            step_q     <= step_q - 1'b1;
          end
        end

        FINISH: begin
          capacity_q <= capacity_next;
          feasible_q <= quotient_q >= QuotientW'(active_q.pf_retries)
              && active_q.cost_fixed <= active_q.budget;
          state_q <= IDLE;
        end

        default: state_q <= IDLE;
      endcase
    end
  end

  assign capacity_o = capacity_q;
  assign computing_o = state_q != IDLE || shadow_commit_i;
  // From the start of a power failure flushes wait for the media.
  assign protected_o = protect_i && !pf_active_i && !computing_o && feasible_q && usage <= capacity_q;
  assign over_capacity_o = usage > capacity_q;
  assign pf_retries_o = active_q.pf_retries;

  `FER_ASSERT(capacity_bounded_a, capacity_q <= CountW'(DEPTH))
  `FER_ASSERT(state_legal_a, state_q inside {IDLE, PREPARE, CHECK, DIVIDE, FINISH})
  `FER_ASSERT(step_bounded_a, step_q <= StepW'(QuotientW))
  `FER_ASSERT(waiting_within_released_a, waiting_q <= released_i)
  `FER_ASSERT(usage_within_depth_a, usage <= CountW'(DEPTH))
  `FER_ASSERT(outcome_exclusive_a, (durable_i & lost_i) == '0)

  // The energy rule, checked with a multiply that only simulation evaluates.
`ifndef FER_NO_ASSERT
  logic [47:0] promised_energy;

  assign promised_energy = 48'(active_q.cost_fixed)
      + (48'(usage) + 48'(active_q.pf_retries)) * 48'(active_q.cost_line);

  `FER_ASSERT_IMPLY(energy_rule_a, protected_o, promised_energy <= 48'(active_q.budget))
`endif

endmodule
