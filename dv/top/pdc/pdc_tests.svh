string test_name;
longint watchdog_cycles;
int reset_cycles;
int write_serial;
int tag_next;
bit tag_busy[int];
int idle_limit;

// checks a test depends on, each of which must have run by its end
localparam int NeedReads = 1;
localparam int NeedFlushes = 2;
localparam int NeedWrites = 4;
localparam int NeedRecord = 8;
localparam int NeedMissOrder = 16;
localparam int NeedFailed = 32;
localparam int NeedErrors = 64;
localparam int NeedMeasure = 128;
localparam int NeedRecordLatency = 256;
localparam int NeedAbortOffers = 512;
int needs;
int measures;

localparam logic [ADDR_W-1:0] LineBase = ADDR_W'(64'h1_0000);
localparam logic [ADDR_W-1:0] RecordLine = ADDR_W'(64'h3F_FF00);

function automatic void fail(string text);
  errors++;
  $error("tb: cycle %0d: %s", cycle, text);
endfunction

function automatic void check(bit condition, string text);
  if (!condition) fail(text);
endfunction

// a figure against the specification's target, where a smaller value is better
// unless at_least is set
function automatic void measure(string name, real value, real target, bit at_least = 1'b0);
  measures++;
  $display("MEASURE %s %0.3f target %s %0.3f %s", name, value, at_least ? ">=" : "<=", target,
           (at_least ? value >= target : value <= target) ? "met" : "MISSED");
  if (at_least ? value < target : value > target)
    fail($sformatf("%s is %0.3f, the specification's target is %s %0.3f", name, value,
                   at_least ? "at least" : "at most", target));
endfunction

function automatic int test_seed();
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 0;
  return seed;
endfunction

task automatic tick();
  @(negedge clk);
endtask

task automatic cycles(int count);
  repeat (count) tick();
endtask

task automatic apb_write(logic [11:0] addr, logic [31:0] data);
  u_apb.write(addr, data);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
  u_apb.read(addr, data);
endtask

task automatic apb_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
  u_apb.read_check(addr, expected, mask);
endtask

// traffic

function automatic line_t new_line(logic [ADDR_W-1:0] addr);
  line_t line;
  for (int w = 0; w < DataBits / 32; w++) line.data[32*w+:32] = $urandom();
  line.data[63:0] = {16'hDA7A, 16'(test_seed()), 32'(write_serial)};
  line.data[127:64] = 64'(addr);
  line.meta = {32'hBEEF_0000 | 32'($urandom_range(16'hffff)), 32'(write_serial)};
  line.poison = $urandom_range(15) == 0;
  write_serial++;
  return line;
endfunction

function automatic int next_tag();
  for (int i = 0; i < (1 << TAG_W); i++) begin
    tag_next = (tag_next + 1) % (1 << TAG_W);
    if (!tag_busy.exists(tag_next)) begin
      tag_busy[tag_next] = 1'b1;
      return tag_next;
    end
  end
  fail("every tag is in use");
  return 0;
endfunction

always @(posedge clk) begin
  if (rsp_valid === 1'b1 && rsp_ready) tag_busy.delete(int'(rsp_tag));
end

function automatic void write(logic [ADDR_W-1:0] addr, int gap = 0);
  u_req.push(OpWrite, '0, addr, new_line(addr), gap);
endfunction

function automatic void read(logic [ADDR_W-1:0] addr, int gap = 0);
  u_req.push(OpRead, TAG_W'(next_tag()), addr, '{1'b0, '0, '0}, gap);
endfunction

function automatic void flush(int gap = 0);
  u_req.push(OpFlush, TAG_W'(next_tag()), '0, '{1'b0, '0, '0}, gap);
endfunction

function automatic void commit(int gap = 0);
  u_req.push_commit(1'b0, gap);
endfunction

function automatic void discard(int gap = 0);
  u_req.push_commit(1'b1, gap);
endfunction

function automatic logic [ADDR_W-1:0] line_at(int index);
  return LineBase + ADDR_W'(index);
endfunction

function automatic bit settled();
  return u_req.idle() && u_model.quiet() && u_media.pending() == 0 && !rsp_valid;
endfunction

task automatic wait_settled(string what, int limit = 0);
  int waited;
  waited = 0;
  if (limit == 0) limit = idle_limit;
  while (!settled()) begin
    tick();
    waited++;
    if (waited > limit) begin
      fail($sformatf(
           "%s: not settled after %0d cycles (%0d requests queued, %0d reads and flushes owed, usage %0d, %0d retries owed, %0d writes and %0d media commands in flight)",
           what, limit, u_req.request_q.size() + u_req.commit_q.size(), u_model.pending_requests(),
           u_model.usage, u_model.retry_q.size(), u_model.write_of_id.num(), u_media.pending()));
      return;
    end
  end
endtask

task automatic wait_requests(string what, int limit = 0);
  int waited;
  waited = 0;
  if (limit == 0) limit = idle_limit;
  while (!u_req.idle()) begin
    tick();
    waited++;
    if (waited > limit) begin
      fail($sformatf("%s: %0d requests and %0d commits still queued after %0d cycles", what,
                     u_req.request_q.size(), u_req.commit_q.size(), limit));
      return;
    end
  end
endtask

// registers

task automatic set_energy(longint budget, longint cost_line, longint cost_fixed, int retries);
  apb_write(RegBudget, 32'(budget));
  apb_write(RegCostLine, 32'(cost_line));
  apb_write(RegCostFixed, 32'(cost_fixed));
  apb_write(RegPfRetries, 32'(retries));
  apb_write(RegCommand, CommandShadowCommit);
  cycles(20);
  apb_check(RegCapacity, 32'(u_model.capacity));
  apb_check(RegStatus, 0, StatusComputing);
endtask

// a budget for a capacity of the given number of lines, with no fixed cost
task automatic set_capacity(int lines);
  set_energy(longint'(lines) * 10 + 5, 10, 0, 0);
endtask

task automatic set_ctrl(bit protect, bit auto_commit);
  apb_write(RegCtrl, {30'b0, auto_commit, protect});
endtask

task automatic reset_block(int length = 4);
  rst_n <= 1'b0;
  cycles(length);
  u_req.clear();
  tag_busy.delete();
  @(posedge clk);
  rst_n <= 1'b1;
  tick();
endtask

// the reset falls after time zero, so that its edge reaches every flop
task automatic start_block();
  cycles(reset_cycles);
  @(posedge clk);
  rst_n <= 1'b1;
  tick();
  apb_write(RegRecordAddrLo, 32'(64'(RecordLine)));
  apb_write(RegRecordAddrHi, 32'(64'(RecordLine) >> 32));
endtask

// power failure

// Cycle at which the filtered level rises for an input that rose in cycle
// `from`: two synchronizer flops, then PF_FILTER whole cycles, by default the
// value the model holds now.
function automatic longint filtered_at(longint from, int filter = -1);
  if (filter < 0) filter = u_model.pf_filter;
  return from + 2 + (filter < 1 ? 1 : filter);
endfunction

task automatic power_fail();
  u_supply.set_pf(1'b1);
endtask

task automatic wait_done(string what, int limit = 0);
  int waited;
  waited = 0;
  if (limit == 0) limit = idle_limit;
  while (pf_done !== 1'b1) begin
    tick();
    waited++;
    if (waited > limit) begin
      fail($sformatf("%s: pf_done_o not high after %0d cycles", what, limit));
      return;
    end
  end
endtask

// end of a run

function automatic void report_checks();
  $display("checks: %0d reads (%0d with an error), %0d flushes (%0d failed), %0d media writes, %0d acknowledges, %0d ignored after reset",
           u_model.reads_checked, u_model.reads_error, u_model.flushes_checked,
           u_model.flushes_failed, u_model.writes_checked, u_model.acks_checked,
           u_model.acks_ignored);
  $display("checks: %0d retries, %0d superseded, %0d lost, %0d durable, %0d discarded, %0d records, %0d commits, %0d discards",
           u_model.retries_seen, u_model.superseded_seen, u_model.lost_seen, u_model.durable_seen,
           u_model.discarded_seen, u_model.records_checked, u_model.commits_seen,
           u_model.discards_seen);
  $display("checks: invariant %0d unreleased, %0d order, %0d miss order, %0d flush, %0d clean done, %0d stall",
           u_invariant.unreleased_checks, u_invariant.order_checks, u_invariant.miss_checks,
           u_invariant.flush_checks, u_invariant.done_checks, u_invariant.stall_checks);
  $display("checks: power fail %0d records within 4 cycles of the last acknowledge%s, %0d aborts watched to the record, %0d writes first offered after an abort",
           u_invariant.latency_checks, u_invariant.latency_skip_text(), u_invariant.abort_checks,
           u_invariant.abort_offers);
  $display("checks: media %0d writes, %0d reads, %0d write errors, %0d read errors, most in flight %0d",
           u_media.writes, u_media.reads, u_media.write_errors, u_media.read_errors,
           u_media.max_in_flight);
  $display("checks: %0d requests accepted, %0d commits, %0d discards, %0d measurements",
           u_req.accepted, u_req.commits, u_req.discards, measures);
  if (needs & NeedReads) check(u_model.reads_checked > 0, "no read response was compared");
  if (needs & NeedFlushes) check(u_model.flushes_checked > 0, "no flush response was compared");
  if (needs & NeedWrites)
    check(u_model.writes_checked > 0 && u_invariant.unreleased_checks > 0,
          "no media write was compared");
  if (needs & NeedRecord) check(u_model.records_checked > 0, "no shutdown record was compared");
  if (needs & NeedMissOrder)
    check(u_invariant.miss_checks > 0, "no read miss was checked against a later write");
  if (needs & NeedFailed) check(u_model.flushes_failed > 0, "no failed flush was compared");
  if (needs & NeedErrors) check(u_media.write_errors > 0, "no write error was injected");
  if (needs & NeedMeasure) check(measures > 0, "nothing was measured");
  if (needs & NeedRecordLatency)
    check(u_invariant.latency_checks > 0, "no record was checked against the last acknowledge");
  if (needs & NeedAbortOffers)
    check(u_invariant.abort_checks > 0, "no abort was watched up to the record");
endfunction

task automatic finish_test();
  if (!pf_active) wait_settled("end of test");
  cycles(20);
  report_checks();
  if (errors == 0 && u_model.errors == 0 && u_apb.errors == 0 && u_invariant.errors == 0
      && u_media.errors == 0)
    $display("TEST PASSED");
  else
    $error("test %s failed: %0d testbench, %0d model, %0d apb, %0d invariant, %0d media errors",
           test_name, errors, u_model.errors, u_apb.errors, u_invariant.errors, u_media.errors);
  $finish;
endtask

`include "pdc_tests_directed.svh"
`include "pdc_tests_power.svh"
`include "pdc_tests_budget.svh"
`include "pdc_tests_random.svh"
`include "pdc_tests_cex.svh"
`include "pdc_tests_edges.svh"

// test selection and watchdog

initial begin
  rst_n = 1'b1;
  #1 rst_n = 1'b0;
  errors = 0;
  write_serial = 0;
  tag_next = 0;
  idle_limit = 20000;
  needs = NeedWrites;
  measures = 0;
  if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no test named, give +test=<name>");
  if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = DefaultWatchdog;
  if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
  $display("test %s, depth %0d, reads %0d, flushes %0d, seed %0d", test_name, DEPTH, READS,
           FLUSHES, test_seed());
  start_block();

  case (test_name)
    "smoke": test_smoke();
    "p1_unreleased_burst": test_p1_unreleased_burst();
    "p2_miss_order": test_p2_miss_order();
    "p3_supersede_ok": test_p3_supersede(1'b0);
    "p3_supersede_lost": test_p3_supersede(1'b1);
    "p4_retry_reserve": test_p4_retry_reserve();
    "p5_reset_inflight": test_p5_reset_inflight();
    "p6_flush_fail_all": test_p6_flush_fail_all();
    "p7_read_after_loss": test_p7_read_after_loss();
    "p8_discard_lookup": test_p8_discard_lookup();
    "p9_hit_reuse": test_p9_hit_reuse();
    "p10_commit_lookup": test_p10_commit_lookup();
    "p11_miss_discard": test_cex_discard_clamps_marks();
    "p12_read_lost_inflight": test_p12_read_lost_inflight();
    "p13_retry_offered": test_p13_retry_offered();
    "p14_pf_at_reset": test_p14_pf_at_reset();
    "p15_budget_short": test_p15_budget_short();
    "same_line": test_same_line();
    "registers": test_registers();
    "counter_clear": test_counter_clear();
    "irq_clear": test_irq_clear();
    "budget_exact": test_budget_exact();
    "pf_abort_stop": test_pf_abort_stop();
    "pf_holdup_timing": test_pf_holdup_timing();
    "pf_during": test_pf_during();
    "pf_abort": test_pf_abort();
    "pf_fall": test_pf_fall();
    "budget_change": test_budget_change();
    "mode_live": test_mode_live();
    "budget_write_rate": test_budget_write_rate();
    "budget_read_rate": test_budget_read_rate();
    "budget_hit_latency": test_budget_hit_latency();
    "budget_miss_latency": test_budget_miss_latency();
    "budget_commit_latency": test_budget_commit_latency();
    "budget_flush_latency": test_budget_flush_latency();
    "budget_pf_stop": test_budget_pf_stop();
    "budget_pf_drain_rate": test_budget_pf_drain_rate();
    "budget_record_latency": test_budget_record_latency();
    "energy_ledger": test_energy_ledger();
    "random": test_random();
    "cex_released_only": test_cex_released_only();
    "cex_supersede_when_younger_issued": test_cex_supersede_when_younger_issued();
    "cex_supersede_only_if_issued": test_cex_supersede_only_if_issued();
    "cex_fail_all_waiting": test_cex_fail_all_waiting();
    "cex_discard_fails_flushes": test_cex_discard_fails_flushes();
    "cex_discard_clamps_marks": test_cex_discard_clamps_marks();
    "cex_protect_within_capacity": test_cex_protect_within_capacity();
    "cex_pf_retry_cap": test_cex_pf_retry_cap();
    "cex_unprotected_in_power_fail": test_cex_unprotected_in_power_fail();
    "cex_pf_over_capacity_waits": test_cex_pf_over_capacity_waits();
    "cex_miss_mark": test_cex_miss_mark();
    "cex_discard_quiet": test_cex_discard_quiet();
    "cex_commit_copies_updated": test_cex_commit_copies_updated();
    "cex_hit_hold": test_cex_hit_hold();
    "cex_clamp_intake_marks": test_cex_clamp_intake_marks();
    "retry_before_held_write": test_retry_before_held_write();
    "flush_outstanding_limit": test_flush_outstanding_limit();
    "flush_free_any_entry": test_flush_free_any_entry();
    "log_first_by_decision": test_log_first_by_decision();
    "log_clear_by_decision": test_log_clear_by_decision();
    "media_errors_record": test_media_errors_record();
    "retries_counted_at_issue": test_retries_counted_at_issue();
    "drain_past_waiting_miss": test_drain_past_waiting_miss();
    "retry_limit_write": test_retry_limit_write();
    "pf_retry_waiting": test_pf_retry_waiting();
    "pf_record_after_loss": test_pf_record_after_loss();
    "pf_abort_after_drain": test_pf_abort_after_drain();
    "pf_counters_record": test_pf_counters_record();
    "pf_commit_wait": test_pf_commit_wait();
    "pf_capacity_count": test_pf_capacity_count();
    "pf_retry_offered": test_pf_retry_offered();
    "pf_record_ack": test_pf_record_ack();
    "pf_abort_held": test_pf_abort_held();
    "pf_abort_waiting_retry": test_pf_abort_waiting_retry();
    "pf_record_before_waiting_miss": test_pf_record_before_waiting_miss();
    "pf_record_after_spent_reserve": test_pf_record_after_spent_reserve();
    "reset_known": test_reset_known();
    "pf_filter_raised": test_pf_filter_raised();
    "pf_record_addr_write": test_pf_record_addr_write();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  finish_test();
end

initial begin
  wait (watchdog_cycles > 0);
  repeat (watchdog_cycles) @(posedge clk);
  $fatal(1, "watchdog: test %s did not end within %0d cycles", test_name, watchdog_cycles);
end

// These tests' processes come last, so that the random streams of the
// processes above, and with them every seed of the random test, stay as they
// were.
`include "pdc_tests_ports.svh"
`include "pdc_tests_sequence.svh"
`include "pdc_tests_reset.svh"
`include "pdc_tests_settings.svh"
`include "pdc_tests_retry_limit.svh"
