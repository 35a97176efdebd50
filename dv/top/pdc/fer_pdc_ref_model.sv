module fer_pdc_ref_model
  import fer_pdc_tb_pkg::*;
#(
    parameter int DEPTH = 128,
    parameter int ADDR_W = 34,
    parameter int TAG_W = 10,
    parameter int ID_W = 9,
    parameter int MaxErrors = 20,
    // cycles around a change of AUTO_COMMIT in which a write may be released either way
    parameter int ModeWindow = 3,
    // most cycles of the capacity computation
    parameter int ComputeCycles = 16,
    // lines the drain can have selected ahead of a stalled command port
    parameter int SelectAhead = 2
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

    input logic            md_valid,
    input logic [ID_W-1:0] md_id,

    input logic mc_idle,

    input logic pf_active,
    input logic pf_done,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr
);

  typedef enum int {
    WriteUnreleased,
    WriteReleased,
    WriteDurable,
    WriteLost,
    WriteDiscarded,
    WriteDropped,
    WriteReset
  } write_state_e;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    line_t             line;
    write_state_e      state;
    longint            accept_cycle;
    longint            release_cycle;
    longint            final_cycle;
    bit                issued;
    bit                offered;
    bit                retry_wait;
    bit                superseded;
    int                successor;
    int                retries;
    int                held_limit;
    bit                either_mode;
    longint            loss_cycle;
    bit                out_of_usage;
    longint            first_offer;
    bit                stall_before_offer;
    longint            fail_cycle;
    longint            retry_offer;
    bit                reserve_lost;
  } write_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int                write;
    longint            accept_cycle;
  } read_t;

  typedef struct {
    int     barrier;
    longint accept_cycle;
    longint ok_cycle;
    longint bad_cycle;
  } flush_t;

  longint cycle;
  int errors;
  bit trace;
  longint trace_from;
  longint trace_to;

  // writes by acceptance order, and by address
  write_t writes[$];
  int writes_of[logic [ADDR_W-1:0]][$];
  int unreleased_from;
  int pending_from;
  int issue_next;
  int epoch_start;
  int usage;
  int usage_history[16];
  int retry_q[$];
  int loss_q[$];
  int superseded_q[$];
  // superseded writes whose loss was also allowed
  int either_loss_q[$];
  // command port stalled in the last three cycles, newest in bit 0
  bit [2:0] stall_recent;
  int write_of_id[logic [ID_W-1:0]];
  bit record_id_valid;
  logic [ID_W-1:0] record_id;

  read_t reads[int];
  flush_t flushes[int];

  // the media as the model last took it over, after a reset of the block
  cell_t image[logic [63:0]];
  bit sync_wanted;
  bit media_wait;
  int read_errors_owed[logic [ADDR_W-1:0]];

  // registers as written over APB
  bit protect;
  bit auto_commit;
  longint mode_change_cycle;
  int retry_limit;
  longint shadow_budget;
  longint shadow_cost_line;
  longint shadow_cost_fixed;
  longint shadow_pf_retries;
  longint budget;
  longint cost_line;
  longint cost_fixed;
  int pf_retries;
  int capacity;
  bit capacity_met;
  int capacity_before;
  longint capacity_cycle;
  int pf_filter;
  int commit_wait;
  longint pf_deadline;
  longint record_reserve;
  longint record_wait;
  logic [63:0] record_addr;
  // RECORD_ADDR before this cycle's write, and as in use from the first cycle of a sequence
  logic [63:0] record_addr_before;
  logic [63:0] pf_record_addr;

  // power failure
  bit in_pf;
  longint pf_start_cycle;
  longint stop_end_cycle;
  longint holdup_cycle;
  int pf_retries_used;
  // retries waiting at the start of the sequence beyond the reserve, still to be lost
  int pf_retry_excess;
  int pf_new_issued;
  int dirty_status;
  bit record_seen;
  bit record_acked;
  bit record_error;
  longint record_cycle;
  longint record_ack_cycle;
  record_t record_expected;
  record_t last_prediction;
  record_t prediction_before;
  // records also allowed where the drain ended in the trigger cycle or the one before
  record_t either_records[$];
  bit drain_running;
  longint drain_end_cycle;
  // the prediction in the abort cycle, for its drop and status
  record_t abort_prediction;
  // the counts one cycle after the abort, named in a failure only
  record_t late_record;
  bit aborted;
  longint abort_cycle;
  bit done_seen;
  // last acknowledge that decided a write's outcome, taken with the record
  longint record_anchor;
  bit record_reserve_loss;
  bit record_open;

  // what was compared, reported at the end of a run
  int reads_checked;
  int reads_error;
  int flushes_checked;
  int flushes_failed;
  int writes_checked;
  int retries_seen;
  int superseded_seen;
  int lost_seen;
  int durable_seen;
  int discarded_seen;
  int records_checked;
  int acks_checked;
  int acks_ignored;
  int commits_seen;
  int discards_seen;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxErrors) $error("model: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void set_defaults();
    protect = 1'b1;
    auto_commit = 1'b0;
    mode_change_cycle = -100;
    retry_limit = 3;
    shadow_budget = 0;
    shadow_cost_line = 1;
    shadow_cost_fixed = 0;
    shadow_pf_retries = 0;
    budget = 0;
    cost_line = 1;
    cost_fixed = 0;
    pf_retries = 0;
    capacity = 0;
    capacity_met = 1'b0;
    capacity_before = 0;
    capacity_cycle = -100;
    pf_filter = 4;
    commit_wait = 64;
    pf_deadline = 100000;
    record_reserve = 256;
    record_wait = 1024;
    record_addr = '0;
    pf_record_addr = '0;
    in_pf = 1'b0;
    pf_start_cycle = -1;
    stop_end_cycle = -1;
    holdup_cycle = -1;
    pf_retries_used = 0;
    pf_retry_excess = 0;
    either_records.delete();
    drain_running = 1'b0;
    drain_end_cycle = -1;
    pf_new_issued = 0;
    dirty_status = -1;
    record_seen = 1'b0;
    record_acked = 1'b0;
    record_error = 1'b0;
    record_cycle = -1;
    record_ack_cycle = -1;
    done_seen = 1'b0;
    record_id_valid = 1'b0;
    aborted = 1'b0;
    record_anchor = -1;
    record_reserve_loss = 1'b0;
    record_open = 1'b0;
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    trace = $test$plusargs("model_trace");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = -1;
    unreleased_from = 0;
    pending_from = 0;
    issue_next = 0;
    epoch_start = 0;
    usage = 0;
    sync_wanted = 1'b0;
    media_wait = 1'b1;
    stall_recent = '0;
    reads_checked = 0;
    reads_error = 0;
    flushes_checked = 0;
    flushes_failed = 0;
    writes_checked = 0;
    retries_seen = 0;
    superseded_seen = 0;
    lost_seen = 0;
    durable_seen = 0;
    discarded_seen = 0;
    records_checked = 0;
    acks_checked = 0;
    acks_ignored = 0;
    commits_seen = 0;
    discards_seen = 0;
    set_defaults();
  end

  // line as it must read back, for a line with no write since the last reset
  function automatic cell_t image_of(logic [ADDR_W-1:0] addr);
    if (image.exists(64'(addr))) return image[64'(addr)];
    return '{initial_line(64'(addr)), 1'b0};
  endfunction

  function automatic bit is_final(write_state_e state);
    return state != WriteUnreleased && state != WriteReleased;
  endfunction

  // The computation may end in any cycle up to ComputeCycles after the shadow
  // commit, and only the media rule applies until it does, so the new
  // capacity bounds what the block may do from the cycle after the access.
  function automatic int effective_capacity();
    if (cycle == capacity_cycle) return capacity < capacity_before ? capacity : capacity_before;
    return capacity;
  endfunction

  // a power failure during a computation may drain by the old capacity or the new one
  function automatic int pf_capacity();
    if (pf_start_cycle <= capacity_cycle + ComputeCycles)
      return capacity > capacity_before ? capacity : capacity_before;
    return capacity;
  endfunction

  function automatic bit protected_now();
    return protect && capacity_met && !in_pf && usage <= effective_capacity();
  endfunction

  function automatic bit retry_pending();
    return retry_q.size() > 0;
  endfunction

  // outcomes

  function automatic void flushes_hit(int serial, longint at = -1);
    if (at < 0) at = cycle;
    foreach (flushes[tag])
    if (flushes[tag].barrier > serial && flushes[tag].bad_cycle < 0
        && flushes[tag].accept_cycle <= at)
      flushes[tag].bad_cycle = at;
  endfunction

  function automatic void finish(int serial, write_state_e state, longint at = -1);
    if (at < 0) at = cycle;
    if (is_final(writes[serial].state)) return;
    if (writes[serial].state == WriteReleased && !writes[serial].out_of_usage) usage--;
    writes[serial].state = state;
    writes[serial].final_cycle = at;
    writes[serial].retry_wait = 1'b0;
    if (state == WriteLost) begin
      lost_seen++;
      flushes_hit(serial, at);
    end else begin
      durable_seen++;
    end
  endfunction

  // Superseded writes take the outcome of the end of their chain, decided by
  // the later of their own failing acknowledge and the successor's outcome,
  // not by the cycle in which the model settles it.
  function automatic void resolve_superseded();
    bit changed;
    do begin
      changed = 1'b0;
      for (int i = superseded_q.size() - 1; i >= 0; i--) begin
        int serial;
        int next;
        longint decided;
        serial = superseded_q[i];
        next = writes[serial].successor;
        if (writes[next].superseded && !is_final(writes[next].state)) begin
          writes[serial].successor = writes[next].successor;
          changed = 1'b1;
        end else if (writes[next].state == WriteDurable || writes[next].state == WriteLost) begin
          decided = writes[next].final_cycle;
          if (writes[serial].fail_cycle > decided) decided = writes[serial].fail_cycle;
          finish(serial, writes[next].state, decided);
          superseded_q.delete(i);
          changed = 1'b1;
        end else if (writes[next].state == WriteReset) begin
          superseded_q.delete(i);
        end
      end
    end while (changed);
  endfunction

  // The successor of a failed write is the next younger write to its line,
  // once that write has been issued. The drain issues in acceptance order, so
  // no later write to the line is issued before it.
  function automatic int youngest_issued(int serial);
    for (int i = 0; i < writes_of[writes[serial].addr].size(); i++) begin
      int other;
      other = writes_of[writes[serial].addr][i];
      if (other > serial && writes[other].state != WriteDiscarded
          && writes[other].state != WriteDropped && writes[other].state != WriteReset)
        return writes[other].issued || writes[other].offered ? other : -1;
    end
    return -1;
  endfunction

  function automatic void supersede(int serial, int successor);
    writes[serial].superseded = 1'b1;
    writes[serial].retry_wait = 1'b0;
    writes[serial].successor = successor;
    superseded_q.push_back(serial);
    superseded_seen++;
    foreach (retry_q[i]) if (retry_q[i] == serial) begin
      retry_q.delete(i);
      break;
    end
  endfunction

  // A retry first offered before the sequence cannot be withdrawn. It counts
  // against the reserve and is never lost to it.
  function automatic bit offered_before_pf(int serial);
    return writes[serial].retry_offer >= 0 && writes[serial].retry_offer < pf_start_cycle;
  endfunction

  // waiting retries that count against the reserve
  function automatic int counted_retries();
    return retry_q.size();
  endfunction

  // Retries that waited past the reserve at the start of the sequence are lost
  // in its second cycle. Which ones is the block's choice, so the model marks
  // them once the retries the reserve covers have been taken on the port, or
  // the last of them is offered. The retry on the port is never lost, and the
  // cycle that decided the loss is kept for an abort.
  function automatic void lose_excess_retries();
    for (int i = retry_q.size() - 1; i >= 0; i--) begin
      int serial;
      serial = retry_q[i];
      if (writes[serial].retry_offer >= 0) continue;
      retry_q.delete(i);
      writes[serial].reserve_lost = 1'b1;
      writes[serial].loss_cycle = cycle > pf_start_cycle ? cycle : pf_start_cycle + 1;
      if (trace) $display("model: cycle %0d write %0d lost by the retry reserve", cycle, serial);
      finish(serial, WriteLost, pf_start_cycle + 1);
    end
    pf_retry_excess = 0;
  endfunction

  // every retry waiting at the start of the sequence counts against the reserve
  function automatic void claim_waiting_retries();
    int waiting;
    waiting = counted_retries();
    pf_retry_excess = waiting > pf_retries ? waiting - pf_retries : 0;
    if (pf_retry_excess > 0 && pf_retries_used >= pf_retries) lose_excess_retries();
  endfunction

  function automatic bit may_retry(int serial);
    if (writes[serial].retries >= retry_limit) return 1'b0;
    if (in_pf && pf_retries_used + counted_retries() - pf_retry_excess >= pf_retries) return 1'b0;
    if (dirty_status >= 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void write_failed(int serial);
    int younger;
    writes[serial].fail_cycle = cycle;
    writes[serial].held_limit = retry_limit;
    younger = youngest_issued(serial);
    if (younger >= 0) supersede(serial, younger);
    else if (may_retry(serial)) begin
      writes[serial].retry_wait = 1'b1;
      retry_q.push_back(serial);
    end else begin
      // the usage follows the likelier loss, which the block decides at once
      writes[serial].loss_cycle = cycle;
      writes[serial].out_of_usage = 1'b1;
      usage--;
      loss_q.push_back(serial);
    end
  endfunction

  // cycle of a loss still being settled that fails a flush, or -1
  function automatic longint pending_loss(int barrier, longint accept_cycle);
    foreach (loss_q[i])
    if (loss_q[i] < barrier && accept_cycle <= writes[loss_q[i]].loss_cycle)
      return writes[loss_q[i]].loss_cycle;
    foreach (either_loss_q[i])
    if (either_loss_q[i] < barrier && accept_cycle <= writes[either_loss_q[i]].loss_cycle)
      return writes[either_loss_q[i]].loss_cycle;
    return -1;
  endfunction

  // A younger write first offered within two cycles of the failing
  // acknowledge, or behind a stall of the command port in the three cycles
  // before its offer, may have been selected by then.
  function automatic bit may_supersede(int younger, longint failed_at);
    return writes[younger].first_offer <= failed_at + 2 || writes[younger].stall_before_offer;
  endfunction

  function automatic bit port_stalled();
    return mc_valid === 1'b1 && mc_ready !== 1'b1;
  endfunction

  // the next younger write to the line that a discard, a drop or a reset left, or -1
  function automatic int next_younger(int serial);
    foreach (writes_of[writes[serial].addr][i]) begin
      int other;
      other = writes_of[writes[serial].addr][i];
      if (other > serial && writes[other].state != WriteDiscarded
          && writes[other].state != WriteDropped && writes[other].state != WriteReset)
        return other;
    end
    return -1;
  endfunction

  // a younger live write to the line that has not been offered yet
  function automatic bit younger_waiting(int serial);
    for (int i = 0; i < writes_of[writes[serial].addr].size(); i++) begin
      int other;
      other = writes_of[writes[serial].addr][i];
      if (other > serial && (writes[other].state == WriteUnreleased
                             || writes[other].state == WriteReleased))
        return !(writes[other].issued || writes[other].offered);
    end
    return 1'b0;
  endfunction

  // a younger write to the line that is not yet durable, lost or dropped
  function automatic bit younger_live(int serial);
    foreach (writes_of[writes[serial].addr][i]) begin
      int other;
      other = writes_of[writes[serial].addr][i];
      if (other > serial && (writes[other].state == WriteUnreleased
                             || writes[other].state == WriteReleased))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void settle_losses(bit now = 1'b0);
    for (int i = loss_q.size() - 1; i >= 0; i--) begin
      int serial;
      int younger;
      serial = loss_q[i];
      younger = youngest_issued(serial);
      if (younger >= 0 && may_supersede(younger, writes[serial].loss_cycle)) begin
        loss_q.delete(i);
        writes[serial].out_of_usage = 1'b0;
        usage++;
        supersede(serial, younger);
        either_loss_q.push_back(serial);
      end else if (now || younger >= 0 || in_pf && !younger_live(serial)
                   || cycle > writes[serial].loss_cycle + 2
                   && !((port_stalled() || stall_recent[1:0] != '0) && younger_waiting(serial))) begin
        loss_q.delete(i);
        finish(serial, WriteLost, writes[serial].loss_cycle);
      end
    end
  endfunction

  // requests and commits

  function automatic void release_before(int count, bit either);
    for (int i = unreleased_from; i < count; i++) begin
      if (writes[i].state == WriteUnreleased) begin
        writes[i].state = WriteReleased;
        writes[i].release_cycle = cycle;
        writes[i].either_mode = writes[i].either_mode || either;
        usage++;
      end
    end
  endfunction

  function automatic void discard_unreleased();
    for (int i = unreleased_from; i < writes.size(); i++) begin
      if (writes[i].state == WriteUnreleased) begin
        writes[i].state = in_pf ? WriteDropped : WriteDiscarded;
        writes[i].final_cycle = cycle;
        discarded_seen++;
        flushes_hit(i);
      end
    end
  endfunction

  function automatic void take_request();
    case (req_op)
      OpWrite: begin
        write_t write;
        write.addr = req_addr;
        write.line = '{req_poison, req_meta, req_data};
        write.state = WriteUnreleased;
        write.accept_cycle = cycle;
        write.release_cycle = -1;
        write.final_cycle = -1;
        write.issued = 1'b0;
        write.offered = 1'b0;
        write.retry_wait = 1'b0;
        write.superseded = 1'b0;
        write.successor = -1;
        write.retries = 0;
        write.held_limit = 0;
        write.loss_cycle = -1;
        write.out_of_usage = 1'b0;
        write.first_offer = -1;
        write.stall_before_offer = 1'b0;
        write.fail_cycle = -1;
        write.retry_offer = -1;
        write.reserve_lost = 1'b0;
        write.either_mode = cycle <= mode_change_cycle + ModeWindow;
        writes.push_back(write);
        writes_of[req_addr].push_back(writes.size() - 1);
        if (auto_commit) release_before(writes.size(), 1'b0);
      end
      OpRead: begin
        read_t read;
        if (reads.exists(int'(req_tag)) || flushes.exists(int'(req_tag)))
          fail($sformatf("testbench reused tag %0h while outstanding", req_tag));
        read.addr = req_addr;
        read.write = -1;
        read.accept_cycle = cycle;
        if (writes_of.exists(req_addr))
          for (int i = 0; i < writes_of[req_addr].size(); i++) begin
            int serial;
            serial = writes_of[req_addr][i];
            if (serial >= epoch_start && writes[serial].state != WriteDiscarded
                && writes[serial].state != WriteDropped && writes[serial].state != WriteReset)
              read.write = serial;
          end
        reads[int'(req_tag)] = read;
        if (trace)
          $display("model: cycle %0d read %0h of %0h, write %0d", cycle, req_tag, req_addr, read.write);
      end
      OpFlush: begin
        if (reads.exists(int'(req_tag)) || flushes.exists(int'(req_tag)))
          fail($sformatf("testbench reused tag %0h while outstanding", req_tag));
        flushes[int'(req_tag)] = '{writes.size(), cycle, -1, -1};
      end
      default: fail($sformatf("request op %0d accepted", req_op));
    endcase
  endfunction

  // media commands and completions

  function automatic bit same_line(int serial);
    return writes[serial].addr == mc_addr && writes[serial].line == line_t'{mc_poison, mc_meta, mc_data};
  endfunction

  function automatic void take_command();
    int serial;
    if (!mc_write) return;
    if (in_pf && mc_addr == pf_record_addr[ADDR_W-1:0] && !record_seen) begin
      take_record();
      return;
    end
    if (record_seen) fail($sformatf("write to %0h issued after the shutdown record", mc_addr));

    // a retry, or the next released write in acceptance order
    serial = -1;
    foreach (retry_q[i]) if (same_line(retry_q[i])) begin
      serial = retry_q[i];
      retry_q.delete(i);
      break;
    end
    if (serial < 0 && in_pf)
      for (int i = epoch_start; i < writes.size(); i++)
      if (writes[i].reserve_lost && same_line(i)) begin
        fail($sformatf(
             "retry of write %0d issued in the power-fail sequence, which had to lose it at its start (PF_RETRIES %0d, %0d retries of the sequence issued before)",
             i, pf_retries, pf_retries_used));
        writes_checked++;
        write_of_id[mc_id] = -1;
        return;
      end
    if (serial >= 0) begin
      int younger;
      younger = youngest_issued(serial);
      if (younger >= 0)
        fail($sformatf("retry of write %0d to %0h issued after the younger write %0d", serial,
                       mc_addr, younger));
      writes[serial].retries++;
      writes[serial].retry_wait = 1'b0;
      retries_seen++;
      if (in_pf) pf_retries_used++;
      // with a reserve of 0 a retry offered before the sequence still goes out
      if (in_pf && pf_retries_used > pf_retries && !(offered_before_pf(serial)
          && pf_retries_used == 1))
        fail($sformatf("retry %0d of the power-fail sequence issued for write %0d, past PF_RETRIES %0d",
                       pf_retries_used, serial, pf_retries));
      writes[serial].retry_offer = -1;
      if (pf_retry_excess > 0 && pf_retries_used >= pf_retries) lose_excess_retries();
      // a retry is judged by the limit its failing acknowledge was held to
      if (writes[serial].retries > writes[serial].held_limit)
        fail($sformatf("write %0d retried %0d times, limit %0d", serial, writes[serial].retries,
                       writes[serial].held_limit));
    end else begin
      while (issue_next < writes.size() && writes[issue_next].state != WriteUnreleased
             && writes[issue_next].state != WriteReleased)
        issue_next++;
      if (issue_next < writes.size() && same_line(issue_next)) begin
        serial = issue_next;
        issue_next++;
        if (writes[serial].state == WriteUnreleased) begin
          if (writes[serial].either_mode || auto_commit && cycle <= mode_change_cycle + ModeWindow)
            release_before(serial + 1, 1'b1);
          else fail($sformatf("unreleased write %0d to %0h reached the media", serial, mc_addr));
        end
        writes[serial].issued = 1'b1;
        if (writes[serial].first_offer < 0) begin
          writes[serial].first_offer = cycle;
          writes[serial].stall_before_offer = stall_recent != '0;
          check_pf_line(serial);
        end

        // A younger write the drain may have selected by the failure
        // supersedes it. One offered later on a free port must follow its retry.
        for (int i = 0; i < writes_of[mc_addr].size(); i++) begin
          int older;
          older = writes_of[mc_addr][i];
          if (older < serial && writes[older].retry_wait) begin
            if (!may_supersede(serial, writes[older].fail_cycle))
              fail($sformatf(
                   "write %0d to %0h first offered at cycle %0d with no stall of the port in the three cycles before, ahead of the retry of write %0d, which failed at cycle %0d",
                   serial, mc_addr, writes[serial].first_offer, older, writes[older].fail_cycle));
            supersede(older, serial);
          end
        end
      end else begin
        for (int i = writes.size() - 1; i >= epoch_start; i--)
        if (same_line(i)) begin
          serial = i;
          break;
        end
        if (serial >= 0)
          fail($sformatf("write %0d to %0h issued out of order, %0d expected next (%s)", serial,
                         mc_addr, issue_next, writes[serial].state.name()));
        else fail($sformatf("media write to %0h matches no accepted write", mc_addr));
        return;
      end
    end
    writes_checked++;
    if (trace) $display("model: cycle %0d command of write %0d to %0h, id %0h", cycle, serial, mc_addr, mc_id);
    if (write_of_id.exists(mc_id)) fail($sformatf("write id %0h reused in flight", mc_id));
    write_of_id[mc_id] = serial;
  endfunction

  // Past the capacity a power failure drains one line at a time. The lines
  // are counted from their first offer, and up to SelectAhead of them may
  // have been selected before the sequence behind a stalled port. A failed
  // write whose next younger write is this line or one behind it cannot be
  // superseded, so its open loss is settled before the check.
  function automatic void check_pf_line(int serial);
    if (!in_pf || writes[serial].first_offer < pf_start_cycle) return;
    pf_new_issued++;
    if (pf_new_issued <= pf_capacity() + SelectAhead) return;
    for (int i = loss_q.size() - 1; i >= 0; i--) begin
      int lost;
      int younger;
      lost = loss_q[i];
      younger = next_younger(lost);
      if (lost < serial && writes[lost].loss_cycle < cycle && (younger < 0 || younger >= serial)) begin
        loss_q.delete(i);
        finish(lost, WriteLost, writes[lost].loss_cycle);
        if (trace) $display("model: cycle %0d loss of write %0d settled by the first offer of write %0d", cycle, lost, serial);
      end
    end
    while (pending_from < writes.size() && is_final(writes[pending_from].state)) pending_from++;
    if (pending_from < serial)
      fail($sformatf(
           "write %0d issued as line %0d of the power failure, past the capacity of %0d, before write %0d had its outcome",
           serial, pf_new_issued, pf_capacity(), pending_from));
  endfunction

  // a write offered but not yet taken already counts as issued for the supersede rule
  function automatic void mark_offered();
    int next;
    foreach (retry_q[i])
    if (same_line(retry_q[i]) && writes[retry_q[i]].retry_offer < 0)
      writes[retry_q[i]].retry_offer = cycle;
    // the last retry the reserve covers, offered, spends it
    if (in_pf && cycle > pf_start_cycle && dirty_status < 0 && pf_retry_excess > 0
        && pf_retries_used + 1 >= pf_retries)
      foreach (retry_q[i]) if (same_line(retry_q[i])) begin
        lose_excess_retries();
        break;
      end
    next = issue_next;
    while (next < writes.size() && writes[next].state != WriteUnreleased
           && writes[next].state != WriteReleased)
      next++;
    if (next < writes.size() && same_line(next)) begin
      writes[next].offered = 1'b1;
      if (writes[next].first_offer < 0) begin
        writes[next].first_offer = cycle;
        writes[next].stall_before_offer = stall_recent != '0;
        check_pf_line(next);
      end
    end
  endfunction

  function automatic void take_ack();
    int serial;
    if (record_id_valid && ma_id == record_id) begin
      record_id_valid = 1'b0;
      record_acked = 1'b1;
      record_ack_cycle = cycle;
      record_error = ma_error;
      return;
    end
    if (!write_of_id.exists(ma_id)) begin
      fail($sformatf("acknowledge of id %0h, which has no write in flight", ma_id));
      return;
    end
    serial = write_of_id[ma_id];
    write_of_id.delete(ma_id);
    // a retry the reserve forbade, already reported
    if (serial < 0) return;
    acks_checked++;
    if (trace) $display("model: cycle %0d acknowledge of write %0d, error %b", cycle, serial, ma_error);
    if (!ma_error) finish(serial, WriteDurable);
    else write_failed(serial);
    resolve_superseded();
  endfunction

  // power failure and the shutdown record

  function automatic record_t predict_record();
    record_t record;
    record.written = 0;
    record.failed = 0;
    record.dropped = 0;
    record.unwritten = 0;
    for (int i = epoch_start; i < writes.size(); i++) begin
      case (writes[i].state)
        WriteDurable: if (writes[i].final_cycle >= pf_start_cycle) record.written++;
        // a reserve loss that an earlier abort forestalled is left unwritten
        WriteLost:
        if (writes[i].final_cycle >= pf_start_cycle) begin
          if (dirty_status >= 0 && writes[i].reserve_lost && writes[i].loss_cycle > abort_cycle)
            record.unwritten++;
          else record.failed++;
        end
        WriteUnreleased: record.dropped++;
        WriteDropped: if (writes[i].final_cycle >= pf_start_cycle) record.dropped++;
        WriteReleased: record.unwritten++;
        default: ;
      endcase
    end
    // Waiting retries past the reserve are lost, whichever of them the block
    // picks, unless an abort comes before the reserve is spent. A loss still
    // being settled was decided at its acknowledge.
    if (dirty_status < 0) begin
      record.unwritten -= pf_retry_excess;
      record.failed += pf_retry_excess;
    end
    foreach (loss_q[i])
    if (writes[loss_q[i]].state == WriteReleased) begin
      record.unwritten--;
      if (writes[loss_q[i]].loss_cycle >= pf_start_cycle) record.failed++;
    end
    if (dirty_status >= 0) record.status = dirty_status;
    else record.status = record.failed > 0 ? RecordMediaError : RecordClean;
    return record;
  endfunction

  // Losses to the retry reserve are decided without an acknowledge, and
  // only flagged, because the record's limit counts from acknowledges.
  function automatic void take_anchor();
    record_anchor = -1;
    record_reserve_loss = pf_retry_excess > 0;
    record_open = usage > 0;
    for (int i = epoch_start; i < writes.size(); i++) begin
      if (writes[i].reserve_lost) record_reserve_loss = 1'b1;
      else if ((writes[i].state == WriteDurable || writes[i].state == WriteLost)
               && writes[i].final_cycle > record_anchor)
        record_anchor = writes[i].final_cycle;
    end
  endfunction

  // acknowledges left out of the abort record, skipped[1] the abort cycle's, skipped[0] the one before
  function automatic bit uncounted(longint at, bit [1:0] skipped);
    return at > abort_cycle || skipped[1] && at == abort_cycle
        || skipped[0] && at == abort_cycle - 1;
  endfunction

  // A write's outcome in the abort record. A superseded write waits on its own
  // failing acknowledge and on every write after it in its chain, and
  // as_loss takes one whose loss was also allowed as lost at that acknowledge.
  function automatic write_state_e abort_outcome(int serial, bit [1:0] skipped, bit as_loss);
    int next;
    if (writes[serial].reserve_lost)
      return writes[serial].loss_cycle > abort_cycle ? WriteReleased : WriteLost;
    if (as_loss) return uncounted(writes[serial].loss_cycle, skipped) ? WriteReleased : WriteLost;
    if (writes[serial].state != WriteDurable && writes[serial].state != WriteLost)
      return WriteReleased;
    if (!writes[serial].superseded)
      return uncounted(writes[serial].final_cycle, skipped) ? WriteReleased : writes[serial].state;
    if (uncounted(writes[serial].fail_cycle, skipped)) return WriteReleased;
    next = next_younger(serial);
    return next < 0 ? writes[serial].state : abort_outcome(next, skipped, 1'b0);
  endfunction

  // released writes the record counts as written, failed or left unwritten
  function automatic bit in_record(int serial);
    return writes[serial].state == WriteReleased
        || (writes[serial].state == WriteDurable || writes[serial].state == WriteLost)
        && writes[serial].final_cycle >= pf_start_cycle;
  endfunction

  // Records that an abort allows. The acknowledges of the abort cycle and of
  // the cycle before can each be left uncounted, with every outcome they
  // decided. A superseded write whose loss was also allowed adds the records
  // with that loss, each such write on its own.
  function automatic void abort_records(ref record_t allowed[$]);
    for (int skipped = 0; skipped < 4; skipped++) begin
      int total;
      int written[$];
      int failed[$];
      written = '{0};
      failed = '{0};
      total = 0;
      for (int i = epoch_start; i < writes.size(); i++)
      if (in_record(i)) begin
        total++;
        case (abort_outcome(i, skipped, 1'b0))
          WriteDurable: written[0]++;
          WriteLost: failed[0]++;
          default: ;
        endcase
      end
      foreach (either_loss_q[k]) begin
        int serial;
        int count;
        write_state_e kept;
        write_state_e lost;
        serial = either_loss_q[k];
        if (!in_record(serial) || writes[serial].loss_cycle < pf_start_cycle) continue;
        kept = abort_outcome(serial, skipped, 1'b0);
        lost = abort_outcome(serial, skipped, 1'b1);
        if (kept == lost) continue;
        count = written.size();
        for (int j = 0; j < count; j++) begin
          written.push_back(written[j] - (kept == WriteDurable) + (lost == WriteDurable));
          failed.push_back(failed[j] - (kept == WriteLost) + (lost == WriteLost));
        end
      end
      foreach (written[j]) begin
        record_t record;
        record = abort_prediction;
        record.written = written[j];
        record.failed = failed[j];
        record.unwritten = total - written[j] - failed[j];
        allowed.push_back(record);
      end
    end
  endfunction

  function automatic void take_abort_record();
    record_t allowed[$];
    bit matched;
    abort_records(allowed);
    matched = 1'b0;
    foreach (allowed[i])
    if (!matched && mc_data === record_line(allowed[i])) begin
      matched = 1'b1;
      record_expected = allowed[i];
    end
    if (!matched || mc_meta !== '0 || mc_poison !== 1'b0)
      fail($sformatf(
           "shutdown record %h, meta %h, poison %b; expected %s with the acknowledges of cycles %0d and %0d counted, or as left unwritten (%0d records allowed)%s",
           mc_data, mc_meta, mc_poison, record_text(allowed[0]), abort_cycle - 1, abort_cycle,
           allowed.size(), mc_data === record_line(late_record) ? $sformatf(
           ", which counts the acknowledges of cycle %0d after the abort in cycle %0d",
           abort_cycle + 1, abort_cycle) : ""));
    else $display("model: shutdown record at cycle %0d, %s", cycle, record_text(record_expected));
    close_record();
  endfunction

  function automatic void take_record();
    logic [DataBits-1:0] expected;
    // no younger write can be offered once the drain has ended
    settle_losses(1'b1);
    resolve_superseded();
    take_anchor();
    record_seen = 1'b1;
    record_cycle = cycle;
    record_expected = predict_record();
    expected = record_line(record_expected);
    records_checked++;
    if (aborted) begin
      take_abort_record();
      return;
    end
    // A write taken as superseded whose loss was also allowed may be counted
    // as failed instead of written, so that many records are allowed too.
    begin
      int either_count;
      either_count = 0;
      foreach (either_loss_q[i])
      if (writes[either_loss_q[i]].state == WriteDurable
          && writes[either_loss_q[i]].final_cycle >= pf_start_cycle)
        either_count++;
      for (int n = 1; n <= either_count; n++) begin
        record_t other;
        other = record_expected;
        other.written -= n;
        other.failed += n;
        if (dirty_status < 0) other.status = RecordMediaError;
        either_records.push_back(other);
      end
    end
    foreach (either_records[i])
    if (mc_data !== expected && mc_data === record_line(either_records[i])) begin
      record_expected = either_records[i];
      expected = record_line(record_expected);
    end
    if (mc_data !== expected || mc_meta !== '0 || mc_poison !== 1'b0)
      fail($sformatf("shutdown record %h, meta %h, poison %b; expected %s, line %h", mc_data,
                     mc_meta, mc_poison, record_text(record_expected), expected));
    else $display("model: shutdown record at cycle %0d, %s", cycle, record_text(record_expected));
    if (dirty_status < 0 && usage > 0)
      fail($sformatf("clean shutdown record with %0d released lines not durable", usage));
    close_record();
  endfunction

  function automatic void close_record();
    for (int i = epoch_start; i < writes.size(); i++)
    if (writes[i].state == WriteUnreleased) begin
      writes[i].state = WriteDropped;
      writes[i].final_cycle = cycle;
    end
    record_id_valid = 1'b1;
    record_id = mc_id;
  endfunction

  // The deadline and hold-up low end the drain early only where it had not
  // ended by itself, so the dirty status is decided at the trigger.
  function automatic void watch_triggers();
    longint deadline_at;
    bit running;
    if (!in_pf || record_seen) return;
    if (dirty_status >= 0) begin
      if (cycle == abort_cycle + 1) late_record = predict_record();
      return;
    end
    deadline_at = pf_start_cycle + pf_deadline - record_reserve;
    if (record_reserve >= pf_deadline) deadline_at = pf_start_cycle;
    running = usage > 0 || retry_pending() || loss_q.size() > 0 || cycle <= stop_end_cycle;
    if (drain_running && !running) drain_end_cycle = cycle;
    drain_running = running;
    if (running && holdup_cycle >= 0 && cycle >= holdup_cycle) dirty_status = RecordHoldupLow;
    else if (running && cycle >= deadline_at) dirty_status = RecordDeadline;
    if (dirty_status >= 0) begin
      abort_cycle = cycle;
      drop_unreleased();
      abort_prediction = predict_record();
      aborted = 1'b1;
    end else begin
      // An acknowledge that ended the drain in the trigger cycle or the one
      // before may also count as left unwritten, with the trigger's status.
      // Where the drain ended in the trigger cycle, an acknowledge of the
      // cycle before may be left unwritten with it.
      if (drain_end_cycle >= cycle - 1 && (cycle == holdup_cycle || cycle == deadline_at)) begin
        either_records.push_back(drain_end_cycle == cycle ? last_prediction : prediction_before);
        either_records[$].status = cycle == holdup_cycle ? RecordHoldupLow : RecordDeadline;
        if (drain_end_cycle == cycle) begin
          either_records.push_back(prediction_before);
          either_records[$].status = cycle == holdup_cycle ? RecordHoldupLow : RecordDeadline;
        end
      end
      prediction_before = last_prediction;
      last_prediction = predict_record();
    end
  endfunction

  // the start of the drain step drops what the stop step left unreleased
  function automatic void drop_unreleased();
    for (int i = unreleased_from; i < writes.size(); i++)
    if (writes[i].state == WriteUnreleased) begin
      writes[i].state = WriteDropped;
      writes[i].final_cycle = cycle;
      flushes_hit(i);
    end
  endfunction

  // registers

  function automatic void take_register_write();
    case (paddr & 12'hffc)
      RegCtrl: begin
        if (pwdata[1] != auto_commit) mode_change_cycle = cycle;
        protect = pwdata[0];
        auto_commit = pwdata[1];
        if (auto_commit) release_before(writes.size(), 1'b0);
      end
      RegCommand: begin
        if (pwdata[0] && !in_pf) begin
          budget = shadow_budget;
          cost_line = shadow_cost_line;
          cost_fixed = shadow_cost_fixed;
          pf_retries = int'(shadow_pf_retries);
          capacity_before = capacity;
          capacity = capacity_of(budget, cost_line, cost_fixed, pf_retries, DEPTH);
          capacity_met = cost_fixed + longint'(pf_retries) * cost_line <= budget;
          capacity_cycle = cycle;
        end
      end
      RegBudget: shadow_budget = longint'(pwdata);
      RegCostLine: shadow_cost_line = longint'(pwdata[15:0]);
      RegCostFixed: shadow_cost_fixed = longint'(pwdata);
      RegPfRetries: shadow_pf_retries = longint'(pwdata[7:0]);
      RegPfFilter: pf_filter = int'(pwdata[7:0]);
      RegCommitWait: commit_wait = int'(pwdata[15:0]);
      RegPfDeadline: pf_deadline = longint'(pwdata[23:0]);
      RegRecordReserve: record_reserve = longint'(pwdata[15:0]);
      RegRecordWait: record_wait = longint'(pwdata[15:0]);
      RegRecordAddrLo: record_addr[31:0] = pwdata;
      RegRecordAddrHi: record_addr[39:32] = pwdata[7:0];
      RegRetryLimit: retry_limit = int'(pwdata[3:0]);
      default: ;
    endcase
    record_addr = record_addr & ((64'd1 << ADDR_W) - 1);
  endfunction

  // responses

  function automatic void check_read(int tag, read_t read);
    bit may_error;
    bit must_error;
    line_t expected;
    bit owed;
    owed = read_errors_owed.exists(read.addr) && read_errors_owed[read.addr] > 0;
    if (read.write >= 0) begin
      write_t write;
      write = writes[read.write];
      expected = write.line;
      may_error = write.state == WriteLost && write.final_cycle <= read.accept_cycle
          || write.loss_cycle >= 0 && write.loss_cycle <= read.accept_cycle
             && (write.state == WriteReleased || write.superseded);
      must_error = write.state == WriteLost && write.final_cycle < read.accept_cycle;
    end else begin
      cell_t state;
      state = image_of(read.addr);
      expected = state.line;
      must_error = state.error;
      may_error = state.error;
    end
    reads_checked++;
    if (rsp_status == StatusError) begin
      reads_error++;
      if (!(may_error || owed))
        fail($sformatf("read %0h of %0h returned an error, expected data", tag, read.addr));
      else if (owed && !may_error) read_errors_owed[read.addr]--;
    end else if (rsp_status == StatusOk) begin
      if (must_error)
        fail($sformatf("read %0h of %0h returned OK, expected an error (its last write was lost)",
                       tag, read.addr));
      else if (rsp_data !== expected.data || rsp_meta !== expected.meta
               || rsp_poison !== expected.poison)
        fail($sformatf(
             "read %0h of %0h accepted at cycle %0d returned data %h meta %h poison %b, expected %h %h %b (%s)",
             tag, read.addr, read.accept_cycle, rsp_data[63:0], rsp_meta, rsp_poison,
             expected.data[63:0], expected.meta, expected.poison,
             read.write >= 0 ? $sformatf("write %0d", read.write) : "media"));
    end else fail($sformatf("read %0h returned status %0d", tag, rsp_status));
  endfunction

  function automatic void check_flush(int tag, flush_t flush);
    flushes_checked++;
    if (rsp_data !== '0 || rsp_meta !== '0 || rsp_poison !== 1'b0)
      fail($sformatf("flush %0h returned nonzero data, meta or poison", tag));
    if (rsp_status == StatusOk) begin
      if (flush.ok_cycle < 0 || flush.bad_cycle >= 0 && flush.bad_cycle <= flush.ok_cycle)
        fail($sformatf(
             "flush %0h accepted at cycle %0d completed OK while a write before it could still be lost%s",
             tag, flush.accept_cycle, flush.bad_cycle >= 0 ? $sformatf(
             " (a write before it was lost or discarded at cycle %0d)", flush.bad_cycle) : $sformatf(
             " (barrier %0d, first unreleased %0d, first pending %0d, usage %0d, capacity %0d, protect %b)",
             flush.barrier, unreleased_from, pending_from, usage, effective_capacity(), protect)));
    end else if (rsp_status == StatusFailed) begin
      flushes_failed++;
      if (flush.bad_cycle < 0 && pending_loss(flush.barrier, flush.accept_cycle) < 0)
        fail($sformatf("flush %0h accepted at cycle %0d failed, but no write before it was lost",
                       tag, flush.accept_cycle));
    end else fail($sformatf("flush %0h returned status %0d", tag, rsp_status));
  endfunction

  function automatic void take_response();
    int tag;
    tag = int'(rsp_tag);
    if (rsp_op == RspRead) begin
      if (!reads.exists(tag)) fail($sformatf("read response with tag %0h, not outstanding", tag));
      else begin
        check_read(tag, reads[tag]);
        reads.delete(tag);
      end
    end else begin
      if (!flushes.exists(tag)) fail($sformatf("flush response with tag %0h, not outstanding", tag));
      else begin
        check_flush(tag, flushes[tag]);
        flushes.delete(tag);
      end
    end
  endfunction

  // The block loses its buffer, retries decided before the reset included, and
  // the media keeps its commands.
  function automatic void block_reset();
    for (int i = epoch_start; i < writes.size(); i++) begin
      if (!is_final(writes[i].state)) writes[i].state = WriteReset;
      writes[i].retry_wait = 1'b0;
    end
    epoch_start = writes.size();
    unreleased_from = epoch_start;
    pending_from = epoch_start;
    issue_next = epoch_start;
    usage = 0;
    retry_q.delete();
    loss_q.delete();
    superseded_q.delete();
    either_loss_q.delete();
    stall_recent = '0;
    write_of_id.delete();
    reads.delete();
    flushes.delete();
    read_errors_owed.delete();
    set_defaults();
    sync_wanted = 1'b1;
    media_wait = 1'b1;
  endfunction

  function automatic void take_image(cell_t store[logic [63:0]]);
    image = store;
    sync_wanted = 1'b0;
  endfunction

  function automatic void media_read_error(logic [ADDR_W-1:0] addr);
    if (read_errors_owed.exists(addr)) read_errors_owed[addr]++;
    else read_errors_owed[addr] = 1;
  endfunction

  // the record's line, fixed in the first cycle of a sequence
  function automatic logic [63:0] record_target();
    return in_pf ? pf_record_addr : record_addr;
  endfunction

  // the hold-up low input as it passes the filter
  function automatic void holdup_low_at(longint at);
    holdup_cycle = at;
  endfunction

  // usage over the last cycles, for a register read that lags the model
  function automatic int lowest_recent_usage();
    int lowest;
    lowest = usage;
    foreach (usage_history[i]) if (usage_history[i] < lowest) lowest = usage_history[i];
    return lowest;
  endfunction

  function automatic int pending_requests();
    return reads.num() + flushes.num();
  endfunction

  function automatic bit quiet();
    return reads.num() == 0 && flushes.num() == 0 && usage == 0 && retry_q.size() == 0
        && loss_q.size() == 0 && write_of_id.num() == 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      if (epoch_start != writes.size() || !sync_wanted) block_reset();
    end else begin
      record_addr_before = record_addr;
      if (psel && penable && pready && pwrite && !pslverr) take_register_write();

      if (pf_active && !in_pf) begin
        if (trace) $display("model: cycle %0d power-fail sequence starts", cycle);
        in_pf = 1'b1;
        pf_start_cycle = cycle;
        pf_record_addr = record_addr_before;
        stop_end_cycle = cycle + commit_wait;
        claim_waiting_retries();
      end

      if (commit_valid && commit_ready) begin
        if (in_pf && cycle < stop_end_cycle) stop_end_cycle = cycle;
        if (commit_discard) begin
          discards_seen++;
          if (req_valid && req_ready) fail("a request was accepted in the cycle of a discard");
          discard_unreleased();
        end else begin
          commits_seen++;
          release_before(writes.size(), 1'b0);
        end
      end
      if (req_valid && req_ready) take_request();

      if (media_wait && mc_idle) media_wait = 1'b0;
      if (!media_wait) begin
        if (mc_valid && mc_write && !mc_ready) mark_offered();
        if (mc_valid && mc_ready) take_command();
        if (ma_valid) take_ack();
      end else if (ma_valid || md_valid) acks_ignored++;

      if (rsp_valid && rsp_ready) take_response();
      if (pf_done && !done_seen) begin
        done_seen = 1'b1;
        // after an abort the record can still wait behind a command the media has not taken
        if (!record_seen && (dirty_status < 0 || cycle < abort_cycle + record_wait))
          fail("pf_done_o rose with no shutdown record taken");
        // the record step starts after an abort, or up to 4 cycles before the record
        else if (!record_acked && cycle < (dirty_status >= 0 ? abort_cycle : record_cycle - 4) + record_wait)
          fail("pf_done_o rose before the record was acknowledged or its wait ran out");
      end

      settle_losses();
      resolve_superseded();

      // pointers over finished writes, then the flushes now allowed to complete
      while (unreleased_from < writes.size() && writes[unreleased_from].state != WriteUnreleased)
        unreleased_from++;
      while (pending_from < writes.size() && is_final(writes[pending_from].state)) pending_from++;
      // the drain step shows as the commit port closing, or the wait running out
      if (in_pf && (commit_ready === 1'b0 && !(commit_valid && commit_discard)
                    || cycle > stop_end_cycle + 2))
        drop_unreleased();
      watch_triggers();
      usage_history[cycle % 16] = usage;
      stall_recent = {stall_recent[1:0], port_stalled()};
      if (trace && cycle >= trace_from && cycle <= trace_to)
        $display("model: cycle %0d usage %0d, capacity %0d, first unreleased %0d, first pending %0d, protect %b, in power failure %b",
                 cycle, usage, effective_capacity(), unreleased_from, pending_from, protect, in_pf);
      foreach (flushes[tag])
      if (flushes[tag].ok_cycle < 0 && flushes[tag].bad_cycle < 0
          && (pending_from >= flushes[tag].barrier
              || protected_now() && unreleased_from >= flushes[tag].barrier))
        flushes[tag].ok_cycle = cycle;
    end
  end

endmodule
