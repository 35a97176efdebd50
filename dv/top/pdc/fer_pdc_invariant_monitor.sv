module fer_pdc_invariant_monitor
  import fer_pdc_tb_pkg::*;
#(
    parameter int ADDR_W = 34,
    parameter int TAG_W = 10,
    parameter int ID_W = 9,
    parameter int MaxErrors = 20
) (
    input logic clk,
    input logic rst_n,

    input logic                req_valid,
    input logic                req_ready,
    input logic [         1:0] req_op,
    input logic [   TAG_W-1:0] req_tag,
    input logic [  ADDR_W-1:0] req_addr,
    input logic [DataBits-1:0] req_data,
    input logic [MetaBits-1:0] req_meta,
    input logic                req_poison,

    input logic commit_valid,
    input logic commit_ready,
    input logic commit_discard,

    input logic                rsp_valid,
    input logic                rsp_ready,
    input logic                rsp_op,
    input logic [   TAG_W-1:0] rsp_tag,
    input logic [DataBits-1:0] rsp_data,
    input logic [MetaBits-1:0] rsp_meta,
    input logic                rsp_poison,
    input logic [         1:0] rsp_status,

    input logic                mc_valid,
    input logic                mc_ready,
    input logic                mc_write,
    input logic [    ID_W-1:0] mc_id,
    input logic [  ADDR_W-1:0] mc_addr,
    input logic [DataBits-1:0] mc_data,
    input logic [MetaBits-1:0] mc_meta,
    input logic                mc_poison,

    input logic            ma_valid,
    input logic [ID_W-1:0] ma_id,
    input logic            ma_error,

    input logic mc_idle,
    input logic holdup_low,
    input logic pf_active,
    input logic pf_done,

    // protection as the model computes it from the registers
    input logic block_protected,
    input logic auto_release,
    input logic [63:0] record_addr,

    // registers in effect, and the model's last deciding acknowledge at the record
    input int deadline_cycles,
    input int pf_filter,
    input longint record_anchor,
    input bit reserve_loss,
    input bit writes_open
);

  typedef struct {
    logic [ADDR_W-1:0] addr;
    bit                released;
    bit                discarded;
    bit                durable;
    longint            failed_at;
  } write_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    bit                miss;
    bit                issued;
    int                after;
  } read_t;

  typedef struct {
    int     barrier;
    bit     protected_seen;
    longint accept_cycle;
  } flush_t;

  int errors;
  longint cycle;

  write_t writes[$];
  int epoch_start;
  int released_to;
  int unreleased_from;
  int writes_by_line[logic [191:0]][$];
  int last_issued[logic [ADDR_W-1:0]];
  int write_of_id[logic [ID_W-1:0]];
  read_t reads[int];
  int reads_of[logic [ADDR_W-1:0]][$];
  flush_t flushes[int];
  bit idle_seen;
  bit auto_release_before;
  int pf_cycles;
  longint pf_start;
  int pf_commits;
  int record_status;

  // power-fail timing: first drain cycle, abort, first offer and take of the record
  longint drain_start;
  longint abort_at;
  string abort_kind;
  longint record_offer;
  longint record_taken;
  bit port_busy[longint];
  // cycles holdup_low_i was sampled high in a row, up to cycles c - 1, c - 2 and c - 3
  int holdup_runs[3];

  // previous cycle of the ports that must hold while stalled
  bit mc_stalled;
  // offered in this cycle and not held from the one before
  bit mc_first;
  logic [ID_W+ADDR_W+DataBits+MetaBits+1:0] mc_held;
  bit rsp_stalled;
  logic [TAG_W+DataBits+MetaBits+3:0] rsp_held;

  // what was checked
  int unreleased_checks;
  int order_checks;
  int miss_checks;
  int flush_checks;
  int done_checks;
  int stall_checks;
  int latency_checks;
  int latency_skips[string];
  int abort_checks;
  int abort_offers;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxErrors) $error("invariant: cycle %0d: %s", cycle, text);
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    epoch_start = 0;
    released_to = 0;
    unreleased_from = 0;
    idle_seen = 1'b0;
    auto_release_before = 1'b0;
    pf_cycles = 0;
    pf_commits = 0;
    record_status = -1;
    mc_stalled = 1'b0;
    rsp_stalled = 1'b0;
    unreleased_checks = 0;
    order_checks = 0;
    miss_checks = 0;
    flush_checks = 0;
    done_checks = 0;
    stall_checks = 0;
    latency_checks = 0;
    abort_checks = 0;
    abort_offers = 0;
    clear_power_fail();
  end

  function automatic void clear_power_fail();
    drain_start = -1;
    abort_at = -1;
    abort_kind = "";
    record_offer = -1;
    record_taken = -1;
    port_busy.delete();
    holdup_runs = '{0, 0, 0};
  endfunction

  // a write is found again on the media by its address and a fold of its line
  function automatic logic [191:0] line_key(logic [ADDR_W-1:0] addr, logic [DataBits-1:0] data,
                                            logic [MetaBits-1:0] meta, logic poison);
    logic [63:0] fold;
    fold = meta ^ 64'(poison);
    for (int w = 0; w < DataBits / 64; w++) fold ^= {data[64*w+:64]} << (w % 7);
    return {64'(addr), fold, data[63:0]};
  endfunction

  function automatic bit durable_line(int serial);
    if (writes[serial].durable) return 1'b1;
    for (int i = serial + 1; i < writes.size(); i++)
    if (writes[i].addr == writes[serial].addr && writes[i].released && writes[i].durable) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void take_request();
    int tag;
    tag = int'(req_tag);
    if (pf_cycles > 0) fail("request accepted with pf_active_o high");
    case (req_op)
      OpWrite: begin
        writes.push_back('{req_addr, auto_release, 1'b0, 1'b0, -1});
        writes_by_line[line_key(req_addr, req_data, req_meta, req_poison)].push_back(
            writes.size() - 1);
      end
      OpRead: begin
        bit earlier;
        earlier = 1'b0;
        for (int i = epoch_start; i < writes.size(); i++)
        if (writes[i].addr == req_addr && !writes[i].discarded) earlier = 1'b1;
        reads[tag] = '{req_addr, !earlier, 1'b0, writes.size()};
        reads_of[req_addr].push_back(tag);
      end
      default: flushes[tag] = '{writes.size(), 1'b0, cycle};
    endcase
  endfunction

  function automatic void take_write_command();
    logic [191:0] key;
    int serial;
    key = line_key(mc_addr, mc_data, mc_meta, mc_poison);
    serial = -1;
    if (writes_by_line.exists(key))
      for (int i = 0; i < writes_by_line[key].size(); i++) if (writes_by_line[key][i] >= epoch_start)
        serial = writes_by_line[key][i];
    if (serial < 0) return;
    unreleased_checks++;
    if (!writes[serial].released && auto_release) writes[serial].released = 1'b1;
    if (!writes[serial].released)
      fail($sformatf("write %0d to %0h reached the media unreleased", serial, mc_addr));
    order_checks++;
    if (last_issued.exists(mc_addr) && last_issued[mc_addr] > serial)
      fail($sformatf("write %0d to %0h reached the media after the younger write %0d", serial,
                     mc_addr, last_issued[mc_addr]));
    else last_issued[mc_addr] = serial;
    write_of_id[mc_id] = serial;

    // a miss to this line accepted before this write must be at the media by now
    if (reads_of.exists(mc_addr))
      for (int i = 0; i < reads_of[mc_addr].size(); i++) begin
        int tag;
        tag = reads_of[mc_addr][i];
        if (reads[tag].miss && reads[tag].after <= serial) begin
          miss_checks++;
          if (!reads[tag].issued)
            fail($sformatf("write %0d to %0h reached the media ahead of the read %0h accepted before it",
                           serial, mc_addr, tag));
        end
      end
  endfunction

  function automatic void take_read_command();
    if (!reads_of.exists(mc_addr)) return;
    for (int i = 0; i < reads_of[mc_addr].size(); i++) begin
      int tag;
      tag = reads_of[mc_addr][i];
      if (reads[tag].miss && !reads[tag].issued) begin
        reads[tag].issued = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void take_response();
    int tag;
    tag = int'(rsp_tag);
    if (rsp_op == RspRead && reads.exists(tag)) begin
      for (int i = 0; i < reads_of[reads[tag].addr].size(); i++) if (reads_of[reads[tag].addr][i] == tag) begin
        reads_of[reads[tag].addr].delete(i);
        break;
      end
      reads.delete(tag);
    end
    if (rsp_op == RspFlush && flushes.exists(tag)) begin
      if (rsp_status == StatusOk) begin
        bit all_durable;
        flush_checks++;
        all_durable = 1'b1;
        for (int i = epoch_start; i < flushes[tag].barrier; i++) begin
          if (!writes[i].discarded && !writes[i].released)
            fail($sformatf("flush %0h completed OK with the write %0d before it unreleased", tag, i));
          // a write that failed before the flush was accepted may have been lost already
          if (!writes[i].discarded && !durable_line(i)
              && !(writes[i].failed_at >= 0 && writes[i].failed_at < flushes[tag].accept_cycle))
            all_durable = 1'b0;
        end
        if (!all_durable && !flushes[tag].protected_seen)
          fail($sformatf("flush %0h completed OK unprotected before every write before it was durable",
                         tag));
      end
      flushes.delete(tag);
    end
  endfunction

  // a write that failed before the sequence may have been lost before it
  function automatic void clean_done();
    done_checks++;
    for (int i = epoch_start; i < writes.size(); i++)
    if (writes[i].released && !writes[i].discarded && !durable_line(i)
        && !(writes[i].failed_at >= 0 && writes[i].failed_at < pf_start))
      fail($sformatf("clean pf_done_o with the released write %0d to %0h not durable", i,
                     writes[i].addr));
  endfunction

  function automatic string latency_skip_text();
    string text;
    text = "";
    foreach (latency_skips[reason])
    text = {text, $sformatf(", %0d %s", latency_skips[reason], reason)};
    return text;
  endfunction

  // With the command port free, the record is first offered at most 4 cycles
  // after the acknowledge that decided the last outcome, one before the drain
  // step counting as its first cycle. An abort before the drain has ended by
  // itself (every write decided, two cycles after that acknowledge, and not
  // before the third drain cycle) leaves the limit out, and so does a loss
  // to the retry reserve, which is decided without an acknowledge.
  function automatic void check_record_latency();
    longint anchor;
    longint limit;
    anchor = record_anchor > drain_start ? record_anchor : drain_start;
    limit  = anchor + 4;
    if (abort_at >= 0 && (writes_open || drain_start < 0 || abort_at < drain_start + 2
                          || abort_at < record_anchor + 2))
      latency_skips["aborted"]++;
    else if (record_anchor < 0) latency_skips["with no acknowledge"]++;
    else if (reserve_loss) latency_skips["with a loss to the retry reserve"]++;
    else if (drain_start < 0) fail("shutdown record offered with no drain step seen");
    else if (record_offer <= limit) latency_checks++;
    else if (port_busy.exists(limit - 1) && port_busy[limit-1])
      latency_skips["behind a command not taken"]++;
    else
      fail($sformatf(
           "shutdown record first offered in cycle %0d, %0d cycles after cycle %0d (last deciding acknowledge in cycle %0d, drain step from cycle %0d), at most 4 with the command port free",
           record_offer, record_offer - anchor, anchor, record_anchor, drain_start));
  endfunction

  // Once the deadline or hold-up low aborts the drain in cycle A, a write
  // loaded in A is offered in A + 1 and no write but the record is first
  // offered after it. The filtered hold-up level is high in cycle c once the
  // input was sampled high at the PF_FILTER edges closing cycle c - 3 and
  // before, behind the two synchronizer flops.
  function automatic void watch_power_fail();
    bit holdup_filtered;
    bit is_record;
    holdup_filtered = holdup_runs[2] >= (pf_filter < 1 ? 1 : pf_filter);
    holdup_runs[2]  = holdup_runs[1];
    holdup_runs[1]  = holdup_runs[0];
    holdup_runs[0]  = holdup_low === 1'b1 ? holdup_runs[1] + 1 : 0;
    if (!pf_active) return;

    is_record = mc_write === 1'b1 && 64'(mc_addr) == record_addr;
    if (drain_start < 0 && cycle > pf_start && commit_ready === 1'b0) drain_start = cycle;
    // the stop and drain steps have ended once the record is offered
    if (abort_at < 0 && record_offer < 0) begin
      if (holdup_filtered) abort_kind = "hold-up low";
      else if (cycle - pf_start >= deadline_cycles) abort_kind = "deadline";
      if (holdup_filtered || cycle - pf_start >= deadline_cycles) abort_at = cycle;
    end
    if (record_offer < 0)
      port_busy[cycle] = !idle_seen || mc_valid === 1'b1 && !mc_ready && !is_record;

    if (mc_first && mc_write === 1'b1) begin
      if (abort_at >= 0 && cycle > abort_at + 1) begin
        abort_offers++;
        if (!is_record)
          fail($sformatf(
               "write to %0h, id %0h, first offered in cycle %0d after the %s abort in cycle %0d, none may be after cycle %0d",
               mc_addr, mc_id, cycle, abort_kind, abort_at, abort_at + 1));
      end
      if (is_record && record_offer < 0) begin
        record_offer = cycle;
        if (abort_at >= 0) abort_checks++;
      end
    end

    if (record_taken >= 0 && cycle == record_taken + 1) check_record_latency();
    if (is_record && mc_valid === 1'b1 && mc_ready && record_taken < 0) record_taken = cycle;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      if (mc_valid === 1'b1) fail("mc_valid_o high in reset");
      epoch_start = writes.size();
      released_to = epoch_start;
      unreleased_from = epoch_start;
      last_issued.delete();
      write_of_id.delete();
      reads.delete();
      reads_of.delete();
      flushes.delete();
      idle_seen = 1'b0;
      pf_cycles = 0;
      pf_commits = 0;
      record_status = -1;
      mc_stalled = 1'b0;
      rsp_stalled = 1'b0;
      clear_power_fail();
    end else begin
      // held while stalled
      if (mc_stalled) begin
        stall_checks++;
        if (mc_valid !== 1'b1 || {mc_id, mc_addr, mc_data, mc_meta, mc_poison, mc_write} !== mc_held)
          fail("media command changed or dropped while mc_ready_i was low");
      end
      if (rsp_stalled) begin
        stall_checks++;
        if (rsp_valid !== 1'b1
            || {rsp_tag, rsp_data, rsp_meta, rsp_poison, rsp_status, rsp_op} !== rsp_held)
          fail("response changed or dropped while rsp_ready_i was low");
      end
      mc_first = mc_valid === 1'b1 && !mc_stalled;
      mc_stalled = mc_valid === 1'b1 && !mc_ready;
      mc_held = {mc_id, mc_addr, mc_data, mc_meta, mc_poison, mc_write};
      rsp_stalled = rsp_valid === 1'b1 && !rsp_ready;
      rsp_held = {rsp_tag, rsp_data, rsp_meta, rsp_poison, rsp_status, rsp_op};

      if (!idle_seen && mc_valid === 1'b1)
        fail("media command issued after reset before mc_idle_i was seen high");
      if (mc_idle) idle_seen = 1'b1;

      if (pf_active && pf_cycles == 0) pf_start = cycle;
      if (pf_active) pf_cycles++;
      watch_power_fail();
      if (commit_valid && commit_ready) begin
        if (pf_active) begin
          pf_commits++;
          if (pf_commits > 1) fail("commit accepted after the stop step had ended");
        end
        for (int i = released_to; i < writes.size(); i++)
        if (commit_discard) begin
          if (!writes[i].released) writes[i].discarded = 1'b1;
        end else writes[i].released = 1'b1;
        released_to = writes.size();
      end
      // setting AUTO_COMMIT releases every write still unreleased, as a commit
      if (auto_release && !auto_release_before) begin
        for (int i = released_to; i < writes.size(); i++)
        if (!writes[i].discarded) writes[i].released = 1'b1;
        released_to = writes.size();
      end
      auto_release_before = auto_release;
      if (req_valid && req_ready) take_request();

      if (mc_valid === 1'b1 && mc_ready) begin
        if (mc_write && pf_active && 64'(mc_addr) == record_addr) record_status = int'(mc_data[55:48]);
        else if (mc_write) take_write_command();
        else take_read_command();
      end
      if (ma_valid && write_of_id.exists(ma_id)) begin
        if (!ma_error) writes[write_of_id[ma_id]].durable = 1'b1;
        else writes[write_of_id[ma_id]].failed_at = cycle;
        write_of_id.delete(ma_id);
      end
      if (rsp_valid && rsp_ready) take_response();

      while (unreleased_from < writes.size()
             && (writes[unreleased_from].released || writes[unreleased_from].discarded))
        unreleased_from++;
      foreach (flushes[tag])
      if (block_protected && unreleased_from >= flushes[tag].barrier)
        flushes[tag].protected_seen = 1'b1;
      if (pf_done && record_status == RecordClean) begin
        clean_done();
        record_status = -1;
      end
    end
  end

endmodule
