module tb_pdc_drain;
  import fer_pdc_pkg::*;

  parameter int unsigned DEPTH = 128;
  parameter int unsigned ADDR_W = 34;
  parameter int unsigned READS = 32;

  localparam int unsigned IndexW = $clog2(DEPTH);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned SlotW = $clog2(READS + fer_pdc_pkg::ResponseSlack);
  localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW;
  localparam int unsigned IdW = IdIndexW + 2;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned NoSeq = 32'hffff_ffff;
  localparam int unsigned CaseCapacities[3] = '{0, 1, 3};

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // dut ports
  logic                                         mc_valid;
  logic                                         mc_ready;
  logic                                         mc_write;
  logic          [         IdW-1:0]             mc_id;
  logic          [      ADDR_W-1:0]             mc_addr;
  logic          [LineDataBits-1:0]             mc_data;
  logic          [LineMetaBits-1:0]             mc_meta;
  logic                                         mc_poison;
  logic                                         ma_valid;
  logic          [         IdW-1:0]             ma_id;
  logic                                         ma_error;
  logic                                         mc_idle;
  logic                                         idle_seen;
  logic          [        PtrW-1:0]             head;
  logic          [        PtrW-1:0]             commit_ptr;
  logic          [        PtrW-1:0]             tail;
  logic          [       DEPTH-1:0]             newer_valid;
  logic          [       DEPTH-1:0][IndexW-1:0] newer_entry;
  logic                                         retire_valid;
  logic          [      IndexW-1:0]             retire_entry;
  logic                                         read_valid;
  logic          [      IndexW-1:0]             read_entry;
  logic                                         read_ready;
  line_t                                        ram_data;
  logic          [      ADDR_W-1:0]             ram_addr;
  logic          [       DEPTH-1:0]             finished;
  logic          [       DEPTH-1:0]             lost;
  logic          [       DEPTH-1:0]             loss_decided;
  logic                                         loss_valid;
  logic          [      IndexW-1:0]             loss_entry;
  logic                                         loss_pending;
  logic                                         miss_valid;
  logic          [      ADDR_W-1:0]             miss_addr;
  logic          [       SlotW-1:0]             miss_slot;
  logic                                         miss_ready;
  logic                                         miss_room;
  logic                                         miss_sent;
  logic                                         room_bit;
  logic                                         miss_mark_valid;
  logic          [        PtrW-1:0]             miss_mark;
  logic                                         record_valid;
  logic          [      ADDR_W-1:0]             record_addr;
  line_t                                        record_line;
  logic                                         record_ready;
  logic                                         record_ack;
  logic                                         record_ack_error;
  logic                                         over_capacity;
  logic          [      CountW-1:0]             capacity;
  logic                                         pf_drain;
  logic                                         pf_halt;
  logic          [             7:0]             pf_retries;
  logic          [      CountW-1:0]             drain_high;
  logic          [             3:0]             retry_limit;
  logic                                         drain_priority;
  logic                                         event_write_error;
  logic                                         event_retry;
  logic                                         event_superseded;
  logic          [      CountW-1:0]             event_writes_lost;
  error_report_t                                write_error;

  fer_pdc_drain #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .READS (READS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .mc_valid_o         (mc_valid),
      .mc_ready_i         (mc_ready),
      .mc_write_o         (mc_write),
      .mc_id_o            (mc_id),
      .mc_addr_o          (mc_addr),
      .mc_data_o          (mc_data),
      .mc_meta_o          (mc_meta),
      .mc_poison_o        (mc_poison),
      .ma_valid_i         (ma_valid),
      .ma_id_i            (ma_id),
      .ma_error_i         (ma_error),
      .mc_idle_i          (mc_idle),
      .idle_seen_o        (idle_seen),
      .head_i             (head),
      .commit_ptr_i       (commit_ptr),
      .tail_i             (tail),
      .newer_valid_i      (newer_valid),
      .newer_entry_i      (newer_entry),
      .retire_valid_i     (retire_valid),
      .retire_entry_i     (retire_entry),
      .drain_read_valid_o (read_valid),
      .drain_read_entry_o (read_entry),
      .drain_read_ready_i (read_ready),
      .ram_data_i         (ram_data),
      .ram_addr_i         (ram_addr),
      .finished_o         (finished),
      .lost_o             (lost),
      .loss_decided_o     (loss_decided),
      .loss_valid_o       (loss_valid),
      .loss_entry_o       (loss_entry),
      .loss_pending_o     (loss_pending),
      .miss_valid_i       (miss_valid),
      .miss_addr_i        (miss_addr),
      .miss_slot_i        (miss_slot),
      .miss_ready_o       (miss_ready),
      .miss_room_i        (miss_room),
      .miss_sent_o        (miss_sent),
      .miss_mark_valid_i  (miss_mark_valid),
      .miss_mark_i        (miss_mark),
      .record_valid_i     (record_valid),
      .record_addr_i      (record_addr),
      .record_line_i      (record_line),
      .record_ready_o     (record_ready),
      .record_ack_o       (record_ack),
      .record_ack_error_o (record_ack_error),
      .over_capacity_i    (over_capacity),
      .capacity_i         (capacity),
      .pf_drain_i         (pf_drain),
      .pf_halt_i          (pf_halt),
      .pf_retries_i       (pf_retries),
      .drain_high_i       (drain_high),
      .retry_limit_i      (retry_limit),
      .drain_priority_o   (drain_priority),
      .event_write_error_o(event_write_error),
      .event_retry_o      (event_retry),
      .event_superseded_o (event_superseded),
      .event_writes_lost_o(event_writes_lost),
      .write_error_o      (write_error)
  );

  // knobs of the current phase
  int unsigned              ready_percent;
  int unsigned              grant_percent;
  int unsigned              error_percent;
  int unsigned              ack_latency_min;
  int unsigned              ack_latency_max;
  // failures forced on the first sends of a write, by its sequence number
  int unsigned              force_fail                      [int unsigned];
  logic                     room_forced;
  logic                     room_value;
  // writes first offered during a power failure, and acknowledges seen in it
  int unsigned              pf_new_offers;
  int unsigned              pf_offers_before_ack;
  int unsigned              pf_acks;
  int unsigned              max_loss_event;
  // retries sent in a power failure, with one on the port, reached the reserve
  logic                     reserve_reached;
  int unsigned              address_pool;
  logic                     checking_alternation;
  logic                     checking_priority;
  logic                     checking_rate;

  int unsigned              errors;
  int unsigned              cycle;
  logic                     mc_idle_seen_tb;
  logic                     pf_halt_seen;
  // first cycle of a halt in the directed case, zero when none
  int unsigned              halt_first;
  int unsigned              rate_start_seq;
  logic                     trace = $test$plusargs("trace");

  // handshakes seen at a rising edge, acted on just after it
  logic                     grant_seen;
  logic        [IndexW-1:0] grant_entry;
  logic                     retire_seen;
  logic                     record_taken;
  logic                     miss_pop;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  int unsigned event_count_retry;
  int unsigned event_count_write_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_count_retry <= 0;
      event_count_write_error <= 0;
    end else begin
      event_count_retry <= event_count_retry + 32'(event_retry);
      event_count_write_error <= event_count_write_error + 32'(event_write_error);
    end
  end


  // buffer model
  logic        [DEPTH-1:0]             entry_valid;
  logic        [DEPTH-1:0][ADDR_W-1:0] entry_addr;
  int unsigned                         entry_seq    [DEPTH];
  int unsigned                         next_seq;
  int unsigned                         released_seq;
  logic                                grant_ok;

  function automatic logic [PtrW-1:0] ptr_next(input logic [PtrW-1:0] ptr);
    if (ptr[IndexW-1:0] == IndexW'(DEPTH - 1)) return {~ptr[IndexW], IndexW'(0)};
    return ptr + PtrW'(1);
  endfunction

  function automatic int unsigned ptr_age(logic [PtrW-1:0] pointer);
    int unsigned distance;
    distance = int'(pointer[IndexW-1:0]) - int'(head[IndexW-1:0]);
    if (pointer[IndexW] != head[IndexW]) distance = distance + DEPTH;
    return distance % (2 * DEPTH);
  endfunction

  function automatic int unsigned distance(input logic [PtrW-1:0] from, input logic [PtrW-1:0] to);
    if (from[IndexW] == to[IndexW]) return int'(to[IndexW-1:0]) - int'(from[IndexW-1:0]);
    return int'(to[IndexW-1:0]) + DEPTH - int'(from[IndexW-1:0]);
  endfunction

  function automatic int unsigned age_of(input logic [IndexW-1:0] entry);
    return (int'(entry) + DEPTH - int'(head[IndexW-1:0])) % DEPTH;
  endfunction

  function automatic line_t line_of(input int unsigned seq);
    line_t line;
    line.data   = {16{seq}};
    line.meta   = {2{~seq}};
    line.poison = seq[3];
    return line;
  endfunction

  // newer links from scratch: each entry points at the next younger entry
  // with its address
  task automatic relink();
    logic [PtrW-1:0] older;
    logic [PtrW-1:0] younger;
    newer_valid = '0;
    for (older = head; older != tail; older = ptr_next(older)) begin
      for (younger = ptr_next(older); younger != tail; younger = ptr_next(younger)) begin
        if (entry_addr[younger[IndexW-1:0]] == entry_addr[older[IndexW-1:0]]) begin
          newer_valid[older[IndexW-1:0]] = 1'b1;
          newer_entry[older[IndexW-1:0]] = younger[IndexW-1:0];
          break;
        end
      end
    end
  endtask

  task automatic allocate(input logic [ADDR_W-1:0] addr);
    logic [IndexW-1:0] entry;
    logic [  PtrW-1:0] older;
    entry = tail[IndexW-1:0];
    for (older = head; older != tail; older = ptr_next(older)) begin
      if (entry_addr[older[IndexW-1:0]] == addr && !newer_valid[older[IndexW-1:0]]) begin
        newer_valid[older[IndexW-1:0]] = 1'b1;
        newer_entry[older[IndexW-1:0]] = entry;
      end
    end
    entry_valid[entry] = 1'b1;
    entry_addr[entry]  = addr;
    entry_seq[entry]   = next_seq;
    newer_valid[entry] = 1'b0;
    next_seq++;
    tail = ptr_next(tail);
  endtask

  function automatic logic buffer_full();
    return tail[IndexW-1:0] == head[IndexW-1:0] && tail[IndexW] != head[IndexW];
  endfunction

  assign read_ready   = read_valid && grant_ok;
  assign retire_valid = head != tail && finished[head[IndexW-1:0]];
  assign retire_entry = head[IndexW-1:0];

  // media model
  typedef struct {
    logic [IdW-1:0] id;
    int unsigned    due;
    logic           error;
  } ack_t;

  ack_t        acks            [$];
  logic        id_busy         [logic          [   IdW-1:0]];
  int unsigned last_seq_at     [logic          [ADDR_W-1:0]];
  int unsigned sends           [int unsigned];
  int unsigned failures        [int unsigned];
  logic        last_ok         [int unsigned];
  int unsigned first_sent_cycle[int unsigned];
  int unsigned fail_cycle      [int unsigned];
  int unsigned next_first_seq;
  logic        dropped         [int unsigned];
  int unsigned resends;
  int unsigned pf_resends;
  int unsigned error_acks;
  int unsigned lost_total;
  int unsigned superseded_seen;
  int unsigned record_sent;
  int unsigned record_acked;
  logic        record_expected;

  // misses
  typedef struct {
    logic [SlotW-1:0]  slot;
    logic [ADDR_W-1:0] addr;
    logic [PtrW-1:0]   mark;
    int unsigned       mark_seq;
  } miss_t;

  miss_t       misses       [    $];
  miss_t       picked       [    $];
  logic        slot_busy    [READS];
  int unsigned miss_done_due[READS];
  int unsigned misses_sent;

  // the head of the queue on the miss port
  task automatic present_miss();
    miss_valid = misses.size() != 0;
    miss_mark_valid = miss_valid;
    miss_addr = '0;
    miss_slot = '0;
    miss_mark = '0;
    if (miss_valid) begin
      miss_addr = misses[0].addr;
      miss_slot = misses[0].slot;
      miss_mark = misses[0].mark;
    end
  endtask

  task automatic add_miss();
    miss_t miss;
    int slot = -1;
    for (int index = 0; index < READS; index++) begin
      if (!slot_busy[index]) begin
        slot = index;
        break;
      end
    end
    if (slot < 0) return;
    slot_busy[slot] = 1'b1;
    miss_done_due[slot] = NoSeq;
    miss.slot = SlotW'(slot);
    miss.addr = ADDR_W'(32'h0010_0000 + $urandom_range(0, 1023));
    miss.mark = tail;
    miss.mark_seq = next_seq;
    misses.push_back(miss);
    present_miss();
  endtask

  // command port checks, sampled at each rising edge
  logic                           mc_valid_q;
  logic                           mc_ready_q;
  logic        [         IdW-1:0] mc_id_q;
  logic        [      ADDR_W-1:0] mc_addr_q;
  logic        [LineDataBits-1:0] mc_data_q;
  logic                           last_was_drain;
  logic                           last_was_miss;
  int unsigned                    backlog_q;
  logic                           miss_waited_q;
  int unsigned                    stream_streak;

  task automatic command_sent();
    id_kind_e kind;
    logic [IndexW-1:0] entry;
    int unsigned seq;
    kind = id_kind_e'(mc_id[IdW-1-:2]);
    if (!idle_seen || !mc_idle_seen_tb) fail("command before the media was idle");
    if (id_busy.exists(mc_id)) fail($sformatf("id %0h reused while in flight", mc_id));
    id_busy[mc_id] = 1'b1;
    case (kind)
      ID_WRITE: begin
        entry = mc_id[IndexW-1:0];
        seq   = entry_seq[entry];
        if (!entry_valid[entry]) fail($sformatf("write of entry %0d that is not allocated", entry));
        if (seq >= released_seq)
          fail($sformatf("write of unreleased entry %0d (seq %0d)", entry, seq));
        if (mc_addr != entry_addr[entry])
          fail($sformatf("entry %0d sent to a wrong address", entry));
        if (mc_data != line_of(
                seq
            ).data || mc_meta != line_of(
                seq
            ).meta || mc_poison != line_of(
                seq
            ).poison) begin
          fail($sformatf("entry %0d sent with wrong data", entry));
        end
        if (last_seq_at.exists(mc_addr) && last_seq_at[mc_addr] > seq) begin
          fail($sformatf(
               "write seq %0d to %0h after younger seq %0d", seq, mc_addr, last_seq_at[mc_addr]));
        end
        last_seq_at[mc_addr] = seq;
        if (!sends.exists(seq)) begin
          sends[seq] = 0;
          failures[seq] = 0;
          while (dropped.exists(next_first_seq)) next_first_seq++;
          if (seq != next_first_seq)
            fail($sformatf("first send of seq %0d, expected %0d", seq, next_first_seq));
          next_first_seq = seq + 1;
          first_sent_cycle[seq] = cycle;
          foreach (misses[index]) begin
            if (seq >= misses[index].mark_seq) begin
              fail($sformatf(
                   "write seq %0d passed the waiting miss of slot %0d", seq, misses[index].slot));
            end
          end
          // a miss taken from the read unit and not yet sent holds its mark too
          foreach (picked[index]) begin
            if (seq >= picked[index].mark_seq) begin
              fail($sformatf(
                   "write seq %0d passed the taken miss of slot %0d", seq, picked[index].slot));
            end
          end
        end else begin
          if (failures[seq] != sends[seq])
            fail($sformatf("seq %0d sent again without a failure", seq));
          resends++;
          if (pf_drain) pf_resends++;
        end
        if (pf_halt_seen) fail("write issued after the halt");
        acks.push_back('{mc_id, cycle + $urandom_range(ack_latency_min, ack_latency_max),
                       $urandom_range(
                           0, 99
                       ) <
                       error_percent
                       || (
                       force_fail.exists(seq) && sends[seq] < force_fail[seq]
                       )
                       });
        sends[seq]++;
      end
      ID_READ: begin
        if (picked.size() == 0 || picked[0].slot != mc_id[SlotW-1:0]
            || picked[0].addr != mc_addr) begin
          fail("read of a miss that was not offered");
        end else begin
          miss_done_due[mc_id[SlotW-1:0]] = cycle + $urandom_range(1, ack_latency_max);
          void'(picked.pop_front());
          misses_sent++;
        end
        if (mc_write) fail("read miss sent as a write");
      end
      ID_RECORD: begin
        if (!record_expected) fail("record sent without a request");
        record_expected = 1'b0;
        record_sent++;
        if (mc_addr != record_addr || mc_data != record_line.data)
          fail("record sent with wrong fields");
        acks.push_back('{mc_id, cycle + $urandom_range(ack_latency_min, ack_latency_max), 1'b0});
      end
      default: fail("command with a reserved id kind");
    endcase
  endtask

  // outcome model, applied where an entry finishes
  task automatic entry_finished(input logic [IndexW-1:0] entry);
    int unsigned seq;
    logic expect_lost;
    logic [IndexW-1:0] newer;
    seq = entry_seq[entry];
    if (!sends.exists(seq)) begin
      fail($sformatf("entry %0d finished but never sent", entry));
      return;
    end
    if (last_ok.exists(seq) && last_ok[seq]) begin
      if (lost[entry]) fail($sformatf("entry %0d lost after a clean acknowledge", entry));
      return;
    end
    // A younger write sent in the cycle after the failure or earlier had been
    // loaded for the port by the failure and supersedes it. One sent later may
    // have waited on the port or not, so either outcome is accepted.
    if (newer_valid[entry] && sends.exists(
            entry_seq[newer_entry[entry]]
        ) && (first_sent_cycle[entry_seq[newer_entry[entry]]] <= fail_cycle[seq] + 1 ||
              finished[newer_entry[entry]] && lost[entry] == lost[newer_entry[entry]])) begin
      newer = newer_entry[entry];
      superseded_seen++;
      if (!finished[newer])
        fail($sformatf("superseded entry %0d finished before its successor %0d", entry, newer));
      else if (lost[entry] != lost[newer]) begin
        fail($sformatf(
             "superseded entry %0d lost=%0b, successor %0d lost=%0b",
             entry,
             lost[entry],
             newer,
             lost[newer]
             ));
      end
      return;
    end
    if (!lost[entry])
      fail($sformatf("entry %0d durable without a clean acknowledge or a successor", entry));
    if (failures[seq] != 32'(retry_limit) + 1 && !reserve_reached) begin
      fail($sformatf(
           "entry %0d lost after %0d failures, limit %0d", entry, failures[seq], retry_limit));
    end
  endtask

  logic        [ DEPTH-1:0] finished_q;
  logic        [ DEPTH-1:0] lost_q;
  logic                     loss_valid_q;
  logic        [IndexW-1:0] loss_entry_q;
  logic        [ADDR_W-1:0] loss_addr_q;
  int unsigned              writes_lost_events;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // hold while stalled
      if (mc_valid_q && !mc_ready_q) begin
        if (!mc_valid || mc_id != mc_id_q || mc_addr != mc_addr_q || mc_data != mc_data_q)
          fail("command changed while stalled");
      end
      if (mc_valid && !(mc_valid_q && !mc_ready_q) && id_kind_e'(mc_id[IdW-1-:2]) == ID_READ
          && !miss_room)
        fail("read offered without room at the media");

      if (trace) begin
        $display(
            "cycle %0d mc %b/%b id %0h miss %b slot %0d ready %b queue %0d read %b/%b entry %0d",
            cycle, mc_valid, mc_ready, mc_id, miss_valid, miss_slot, miss_ready, misses.size(),
            read_valid, read_ready, read_entry);
      end
      if (pf_drain && pf_resends + 32'(mc_valid && id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE
          && sends.exists(
              entry_seq[mc_id[IndexW-1:0]]
          )) >= 32'(pf_retries)) begin
        reserve_reached = 1'b1;
      end
      // a write, new or retry, first offered after the halt's first cycle was
      // loaded after the abort
      if (halt_first != 0 && cycle > halt_first && mc_valid && !(mc_valid_q && !mc_ready_q)
          && id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE) begin
        fail($sformatf(
             "write of entry %0d first offered %0d cycles after the halt rose",
             mc_id[IndexW-1:0],
             cycle - halt_first
             ));
      end
      // a new line first offered in a power failure
      if (mc_valid && !(mc_valid_q && !mc_ready_q) && pf_drain
          && id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE && !sends.exists(
              entry_seq[mc_id[IndexW-1:0]]
          )) begin
        pf_new_offers++;
        if (pf_acks == 0) pf_offers_before_ack++;
      end
      if (mc_valid && mc_ready) begin
        command_sent();
        if (id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE) begin
          if (checking_alternation && last_was_drain && miss_waited_q)
            fail("two drain commands while a miss waited");
          last_was_drain = 1'b1;
          last_was_miss  = 1'b0;
        end else begin
          if (checking_alternation && last_was_miss && backlog_q >= 4 && released_seq - next_first_seq >= 4
              && next_first_seq > rate_start_seq) begin
            fail("two misses while the drain had a backlog");
          end
          last_was_miss = id_kind_e'(mc_id[IdW-1-:2]) == ID_READ;
          if (checking_priority && distance(
                  head, commit_ptr
              ) > 0 && stream_streak > 0 && released_seq - next_first_seq >= 3) begin
            fail("miss sent ahead of the drain while the drain had priority");
          end
          last_was_drain = 1'b0;
        end
      end else begin
        last_was_drain = 1'b0;
        last_was_miss  = 1'b0;
      end
      backlog_q = released_seq - next_first_seq;
      stream_streak = mc_valid && mc_ready && mc_write ? stream_streak + 1 : 0;
      if (checking_rate && next_first_seq > rate_start_seq && released_seq - next_first_seq >= 3 && !(mc_valid && mc_ready)) begin
        fail("drain stream stalled with the media ready");
      end
      miss_waited_q = miss_valid;
      if (miss_valid && miss_ready) begin
        picked.push_back(misses[0]);
        miss_pop = 1'b1;
      end
      grant_seen   = read_valid && read_ready;
      grant_entry  = read_entry;
      retire_seen  = retire_valid;
      record_taken = record_valid && record_ready;

      // acknowledges
      if (ma_valid && idle_seen && id_kind_e'(ma_id[IdW-1-:2]) == ID_WRITE && pf_drain) pf_acks++;
      if (ma_valid && idle_seen && id_kind_e'(ma_id[IdW-1-:2]) == ID_WRITE) begin
        int unsigned seq;
        seq = entry_seq[ma_id[IndexW-1:0]];
        id_busy.delete(ma_id);
        last_ok[seq] = !ma_error;
        if (ma_error) begin
          failures[seq]++;
          fail_cycle[seq] = cycle;
          error_acks++;
        end
      end
      if (ma_valid && idle_seen && id_kind_e'(ma_id[IdW-1-:2]) == ID_RECORD) id_busy.delete(ma_id);
      if (record_ack) record_acked++;

      // outcomes
      if ((lost & ~loss_decided) != '0) fail("a lost entry no longer marked as decided");
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (finished[entry] && !finished_q[entry] && entry_valid[entry])
          entry_finished(IndexW'(entry));
        if (lost[entry] && !lost_q[entry]) begin
          lost_total++;
          if (!loss_valid || age_of(loss_entry) > age_of(IndexW'(entry))) begin
            fail($sformatf("entry %0d lost without a loss event naming an older entry", entry));
          end
        end
      end
      if (loss_valid_q) begin
        if (!write_error.valid || write_error.kind != ERROR_WRITE_LOST
            || write_error.addr != MaxAddrW'(loss_addr_q)) begin
          fail("lost write not reported with its address");
        end
      end
      if (event_writes_lost != '0) writes_lost_events += event_writes_lost;
      if (event_writes_lost > max_loss_event) max_loss_event = event_writes_lost;
      loss_valid_q <= loss_valid;
      loss_entry_q <= loss_entry;
      loss_addr_q <= entry_addr[loss_entry];
      finished_q <= finished & ~({DEPTH{retire_valid}} & (DEPTH'(1) << retire_entry));
      lost_q <= lost & ~({DEPTH{retire_valid}} & (DEPTH'(1) << retire_entry));
      if (!idle_seen && (finished != '0 || mc_valid)) fail("activity before the media was idle");
    end
    mc_valid_q <= mc_valid;
    mc_ready_q <= mc_ready;
    mc_id_q <= mc_id;
    mc_addr_q <= mc_addr;
    mc_data_q <= mc_data;
  end

  // buffer and media drive, on the rising edge after the checks
  int unsigned write_percent;
  int unsigned commit_percent;
  int unsigned discard_percent;
  int unsigned miss_percent;
  logic        writes_on;

  always @(posedge clk) begin
    if (rst_n) begin
      #0.1;
      if (miss_pop) void'(misses.pop_front());
      miss_pop = 1'b0;
      present_miss();
      if (grant_seen) begin
        ram_data = line_of(entry_seq[grant_entry]);
        ram_addr = entry_addr[grant_entry];
      end
      if (retire_seen) begin
        entry_valid[head[IndexW-1:0]] = 1'b0;
        newer_valid[head[IndexW-1:0]] = 1'b0;
        head = ptr_next(head);
      end
      if ($urandom_range(0, 99) < discard_percent && commit_ptr != tail) begin
        for (
            logic [PtrW-1:0] dropped_ptr = commit_ptr;
            dropped_ptr != tail;
            dropped_ptr = ptr_next(dropped_ptr)
        ) begin
          entry_valid[dropped_ptr[IndexW-1:0]] = 1'b0;
          dropped[entry_seq[dropped_ptr[IndexW-1:0]]] = 1'b1;
        end
        // the read unit pulls every waiting mark beyond the new tail back to it
        foreach (misses[index]) begin
          if (ptr_age(misses[index].mark) > ptr_age(commit_ptr)) misses[index].mark = commit_ptr;
        end
        tail = commit_ptr;
        relink();
        present_miss();
      end else begin
        if (writes_on && $urandom_range(0, 99) < write_percent && !buffer_full()) begin
          allocate(ADDR_W'(32'h200 + $urandom_range(0, address_pool - 1)));
        end
        if ($urandom_range(0, 99) < commit_percent) begin
          commit_ptr   = tail;
          released_seq = next_seq;
        end
      end
      if ($urandom_range(0, 99) < miss_percent) add_miss();
      for (int slot = 0; slot < READS; slot++) begin
        if (slot_busy[slot] && miss_done_due[slot] <= cycle) begin
          slot_busy[slot] = 1'b0;
          id_busy.delete({ID_READ, IdIndexW'(slot)});
        end
      end

      mc_ready = $urandom_range(0, 99) < ready_percent;
      grant_ok = $urandom_range(0, 99) < grant_percent;

      ma_valid = 1'b0;
      foreach (acks[index]) begin
        if (acks[index].due <= cycle) begin
          ma_valid = 1'b1;
          ma_id = acks[index].id;
          ma_error = acks[index].error;
          acks.delete(index);
          break;
        end
      end
      if (!mc_idle_seen_tb && $urandom_range(0, 3) == 0) begin
        // stray acknowledges from before the reset must be dropped
        ma_valid = 1'b1;
        ma_id = {ID_WRITE, IdIndexW'($urandom_range(0, DEPTH - 1))};
        ma_error = $urandom_range(0, 1);
      end
      if (record_taken) record_valid = 1'b0;
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    #0.2;
  endtask

  task automatic quiesce(input int unsigned limit);
    int unsigned waited = 0;
    writes_on = 1'b0;
    discard_percent = 0;
    commit_percent = 100;
    miss_percent = 0;
    while ((head != tail || misses.size() != 0 || acks.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    #0.2;
    if (waited >= limit)
      fail($sformatf(
           "buffer did not drain: head %0h tail %0h misses %0d acks %0d",
           head,
           tail,
           misses.size(),
           acks.size()
           ));
    wait_cycles(4);
  endtask

  task automatic set_traffic(input int unsigned ready, input int unsigned grant,
                             input int unsigned error, input int unsigned pool,
                             input int unsigned write, input int unsigned commit,
                             input int unsigned miss);
    ready_percent = ready;
    grant_percent = grant;
    error_percent = error;
    address_pool = pool;
    write_percent = write;
    commit_percent = commit;
    miss_percent = miss;
    writes_on = 1'b1;
  endtask

  // the read unit's room for a read at the media, full now and then
  always @(posedge clk) room_bit <= $urandom_range(0, 3) != 0;
  assign miss_room = room_forced ? room_value : checking_rate || checking_alternation || room_bit;

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not end within %0d cycles", WatchdogCycles);
  end

  // testbench state from scratch, with the block held in reset
  task automatic reset_all();
    rst_n = 1'b0;
    cycle = 0;
    finished_q = '0;
    lost_q = '0;
    loss_valid_q = 1'b0;
    loss_entry_q = '0;
    loss_addr_q = '0;
    mc_valid_q = 1'b0;
    mc_ready_q = 1'b0;
    writes_lost_events = 0;
    lost_total = 0;
    resends = 0;
    pf_resends = 0;
    error_acks = 0;
    superseded_seen = 0;
    record_sent = 0;
    record_acked = 0;
    misses_sent = 0;
    miss_waited_q = 1'b0;
    write_percent = 0;
    commit_percent = 0;
    miss_percent = 0;
    for (int entry = 0; entry < DEPTH; entry++) entry_seq[entry] = 0;
    head = '0;
    commit_ptr = '0;
    tail = '0;
    entry_valid = '0;
    newer_valid = '0;
    newer_entry = '0;
    entry_addr = '0;
    next_seq = 0;
    released_seq = 0;
    next_first_seq = 0;
    rate_start_seq = 0;
    grant_seen = 1'b0;
    grant_entry = '0;
    retire_seen = 1'b0;
    record_taken = 1'b0;
    miss_pop = 1'b0;
    present_miss();
    for (int slot = 0; slot < READS; slot++) slot_busy[slot] = 1'b0;
    mc_ready = 1'b0;
    grant_ok = 1'b0;
    ma_valid = 1'b0;
    ma_id = '0;
    ma_error = 1'b0;
    mc_idle = 1'b0;
    mc_idle_seen_tb = 1'b0;
    pf_halt_seen = 1'b0;
    halt_first = 0;
    record_valid = 1'b0;
    record_addr = ADDR_W'(32'h0fff_ff00);
    record_line = line_of(32'h5244_5046);
    record_expected = 1'b0;
    over_capacity = 1'b0;
    pf_drain = 1'b0;
    pf_halt = 1'b0;
    pf_retries = 8'd0;
    drain_high = CountW'(DEPTH);
    retry_limit = 4'd3;
    ram_data = '0;
    ram_addr = '0;
    checking_alternation = 1'b0;
    checking_priority = 1'b0;
    checking_rate = 1'b0;
    stream_streak = 0;
    last_was_drain = 1'b0;
    last_was_miss = 1'b0;
    backlog_q = 0;
    ack_latency_max = 8;
    discard_percent = 0;
    set_traffic(100, 100, 0, 64, 0, 0, 0);
    writes_on = 1'b0;
    capacity = CountW'(DEPTH);
    ack_latency_min = 1;
    room_forced = 1'b0;
    room_value = 1'b0;
    pf_new_offers = 0;
    pf_offers_before_ack = 0;
    pf_acks = 0;
    max_loss_event = 0;
    reserve_reached = 1'b0;
    acks.delete();
    id_busy.delete();
    last_seq_at.delete();
    sends.delete();
    failures.delete();
    last_ok.delete();
    first_sent_cycle.delete();
    fail_cycle.delete();
    dropped.delete();
    force_fail.delete();
    misses.delete();
    picked.delete();
    present_miss();
  endtask

  // directed cases, each from a reset of its own

  task automatic restart(input string name);
    $display("case: %s", name);
    reset_all();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);
    mc_idle = 1'b1;
    mc_idle_seen_tb = 1'b1;
    wait_cycles(1);
    mc_idle = 1'b0;
    set_traffic(100, 100, 0, 64, 0, 0, 0);
    writes_on = 1'b0;
    wait_cycles(2);
  endtask

  task automatic release_all();
    commit_ptr   = tail;
    released_seq = next_seq;
  endtask

  task automatic wait_for(input string what, input int unsigned limit, ref int unsigned value,
                          input int unsigned target);
    int unsigned waited = 0;
    while (value < target && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (value < target)
      fail($sformatf("%s: %0d of %0d after %0d cycles", what, value, target, limit));
  endtask

  task automatic wait_drained(input int unsigned limit);
    int unsigned waited = 0;
    while (head != tail && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (head != tail) fail($sformatf("buffer not drained after %0d cycles", limit));
  endtask

  // P writes each fail `fails` times; their retries are decided behind a
  // stalled port and wait when the sequence starts with a reserve of R. The
  // port takes nothing from before the failing acknowledges until five
  // cycles into the sequence.
  task automatic case_reserve(input int unsigned reserve, input int unsigned writes,
                              input int unsigned fails);
    logic pre_offered;
    int unsigned first_round;
    int unsigned second_round;
    int unsigned lost_expected;
    restart($sformatf("reserve %0d, %0d writes failing %0d times", reserve, writes, fails));
    retry_limit = 4'd3;
    pf_retries = 8'(reserve);
    ack_latency_min = 5;
    ack_latency_max = 5;
    for (int write = 0; write < writes; write++) begin
      force_fail[next_seq] = fails;
      allocate(ADDR_W'(32'h300 + write));
    end
    release_all();
    wait_for("first sends", 40, next_first_seq, writes);
    ready_percent = 0;
    wait_for("failing acknowledges", 40, error_acks, writes);
    wait_cycles(20);
    // a retry already offered goes out whatever the reserve
    pre_offered = mc_valid && sends.exists(entry_seq[mc_id[IndexW-1:0]]);
    pf_drain = 1'b1;
    pf_resends = 0;
    wait_cycles(5);
    ready_percent = 100;
    wait_drained(400);
    first_round = writes < (reserve > 32'(pre_offered) ? reserve : 32'(pre_offered))
        ? writes : (reserve > 32'(pre_offered) ? reserve : 32'(pre_offered));
    second_round = fails < 2 ? 0 : (reserve > first_round ? (reserve - first_round < first_round
        ? reserve - first_round : first_round) : 0);
    lost_expected = writes - first_round + (fails < 2 ? 0 : first_round - second_round);
    if (pf_resends != first_round + second_round || lost_total != lost_expected) begin
      fail($sformatf(
           "reserve %0d, %0d writes, %0d failures each, %0s: %0d retries and %0d lost in the sequence, expected %0d and %0d",
           reserve,
           writes,
           fails,
           pre_offered ? "a retry offered" : "none offered",
           pf_resends,
           lost_total,
           first_round + second_round,
           lost_expected
           ));
    end
    if (writes - first_round > 1 && max_loss_event < writes - first_round)
      fail($sformatf(
           "%0d waiting retries not lost at once (largest loss event %0d)",
           writes - first_round,
           max_loss_event
           ));
    if (writes_lost_events != lost_total)
      fail($sformatf("%0d losses counted, %0d seen", writes_lost_events, lost_total));
    if (event_count_retry != resends)
      fail($sformatf("%0d retries counted, %0d sent", event_count_retry, resends));
    pf_drain = 1'b0;
  endtask

  // Thirty released lines wait behind a stalled port when the sequence
  // starts, or stream out for a few cycles before it, with a write latency
  // of 60 cycles. Only the first `capacity` lines first offered in the
  // sequence may go out before an acknowledge.
  task automatic case_lines(input int unsigned lines, input int offset);
    restart($sformatf("capacity %0d, sequence %0d cycles after the port opens", lines, offset));
    capacity = CountW'(lines);
    pf_retries = 8'd0;
    ack_latency_min = 60;
    ack_latency_max = 60;
    ready_percent = 0;
    for (int line = 0; line < 30; line++) allocate(ADDR_W'(32'h400 + line));
    release_all();
    wait_cycles(10);
    if (offset < 0) begin
      pf_drain = 1'b1;
      wait_cycles(-offset);
      ready_percent = 100;
    end else begin
      ready_percent = 100;
      wait_cycles(offset);
      pf_drain = 1'b1;
    end
    wait_cycles(50);
    if (pf_offers_before_ack != lines)
      fail($sformatf(
           "capacity %0d: %0d new lines first offered in the sequence before an acknowledge",
           lines,
           pf_offers_before_ack
           ));
    wait_drained(4000);
    if (lost_total != 0) fail("lines lost with no media error");
    pf_drain = 1'b0;
  endtask

  // a retry counts once its command is taken, and never when a halt stops it
  task automatic case_retry_count(input int halt_offset);
    restart(halt_offset < 0 ? "retry counted when sent" : $sformatf(
            "retry stopped by a halt %0d cycles after its failure", halt_offset));
    retry_limit = 4'd3;
    ack_latency_min = 6;
    ack_latency_max = 6;
    force_fail[next_seq] = 1;
    allocate(ADDR_W'(32'h500));
    release_all();
    wait_for("first send", 20, next_first_seq, 1);
    if (halt_offset < 0) begin
      ready_percent = 0;
      wait_for("failing acknowledge", 20, error_acks, 1);
      wait_cycles(60);
      if (event_count_retry != 0)
        fail($sformatf("%0d retries counted while the retry waits for the port", event_count_retry
             ));
      ready_percent = 100;
      wait_drained(100);
      if (event_count_retry != 1 || resends != 1)
        fail($sformatf(
             "%0d retries counted, %0d sent, expected one each", event_count_retry, resends));
    end else begin
      while (!(ma_valid && ma_error)) wait_cycles(1);
      if (halt_offset > 0) wait_cycles(halt_offset);
      pf_drain = 1'b1;
      pf_halt  = 1'b1;
      wait_cycles(2);
      pf_halt_seen = 1'b1;
      wait_cycles(60);
      if (event_count_retry != 0 || resends != 0)
        fail($sformatf("%0d retries counted and %0d sent after a halt", event_count_retry, resends
             ));
    end
  endtask

  // A miss without room at the media waits in the command register. Writes
  // accepted before it go out within the commit budget, writes accepted
  // after it wait for it, and it goes once room comes.
  task automatic case_miss_room(input logic in_power_fail);
    int unsigned commit_cycle;
    int unsigned first_offer;
    restart(in_power_fail ? "miss without room, power failure" : "miss without room");
    room_forced = 1'b1;
    room_value  = 1'b0;
    for (int line = 0; line < 4; line++) allocate(ADDR_W'(32'h600 + line));
    add_miss();
    for (int line = 4; line < 6; line++) allocate(ADDR_W'(32'h600 + line));
    wait_cycles(10);
    if (misses.size() != 0) fail("miss not taken by the drain");
    if (in_power_fail) pf_drain = 1'b1;
    release_all();
    commit_cycle = cycle;
    first_offer  = 0;
    for (int wait_count = 0; wait_count < 40; wait_count++) begin
      if (first_offer == 0 && mc_valid && id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE)
        first_offer = cycle;
      wait_cycles(1);
    end
    if (first_offer == 0) fail("no write offered within 40 cycles of the release");
    else if (first_offer - commit_cycle > 4)
      fail($sformatf("first write offered %0d cycles after the release", first_offer - commit_cycle
           ));
    if (next_first_seq != 4 || misses_sent != 0)
      fail($sformatf(
           "%0d writes and %0d reads sent while the read had no room, expected 4 and 0",
           next_first_seq,
           misses_sent
           ));
    room_value = 1'b1;
    wait_drained(100);
    wait_cycles(4);
    if (next_first_seq != 6 || misses_sent != 1)
      fail($sformatf("%0d writes and %0d reads sent, expected 6 and 1", next_first_seq, misses_sent
           ));
    pf_drain = 1'b0;
  endtask

  // Two lines wait in the skid behind a write stalled on the port when a
  // deadline aborts the drain in cycle A, so the halt rises in A + 1. With a
  // retry the skid holds the retry and a new line behind it. The port opens
  // in A + 1 + offset. Only the command loaded in A may be offered after the
  // abort, first in A + 1, and the record follows it.
  task automatic case_halt_load(input int offset, input logic with_retry);
    int unsigned writes_expected;
    int unsigned retries_expected;
    restart($sformatf(
            "%0s in the skid, port open %0d cycles from the halt",
            with_retry ? "retry and line" : "two lines",
            offset
            ));
    retry_limit = 4'd3;
    pf_retries = 8'd4;
    ack_latency_min = 4;
    ack_latency_max = 4;
    if (with_retry) force_fail[next_seq] = 1;
    for (int line = 0; line < 6; line++) allocate(ADDR_W'(32'h700 + line));
    if (with_retry) begin
      release_all();
      wait_for("first send", 20, next_first_seq, 1);
      mc_ready = 1'b0;
      ready_percent = 0;
      wait_for("failing acknowledge", 20, error_acks, 1);
    end else begin
      ready_percent = 0;
      mc_ready = 1'b0;
      release_all();
    end
    wait_cycles(12);

    // the setup must have reached its state
    if (!mc_valid || mc_ready || u_dut.skid_count_q != 2'd2
        || u_dut.skid_q[0].retry != with_retry || u_dut.skid_q[1].retry) begin
      fail($sformatf(
           "setup: offered %b, %0d lines in the skid, head retry %b",
           mc_valid,
           u_dut.skid_count_q,
           u_dut.skid_q[0].retry
           ));
    end

    pf_drain = 1'b1;
    wait_cycles(3);
    halt_first = cycle + 2;
    for (int step = 0; step < 5; step++) begin
      // values set here hold in cycle + 1
      if (cycle + 1 == halt_first) pf_halt = 1'b1;
      if (int'(cycle + 1) == int'(halt_first) + offset) begin
        ready_percent = 100;
        mc_ready = 1'b1;
      end
      if (cycle + 1 == halt_first + 2) begin
        record_valid = 1'b1;
        record_expected = 1'b1;
      end
      wait_cycles(1);
    end
    wait_cycles(30);

    // the stalled write goes out, and with the port open in A the line or
    // retry loaded in A follows it
    writes_expected  = (with_retry ? 2 : 1) + (offset < 0 && !with_retry ? 1 : 0);
    retries_expected = offset < 0 && with_retry ? 1 : 0;
    if (next_first_seq != writes_expected || resends != retries_expected || record_sent != 1) begin
      fail($sformatf(
           "offset %0d: %0d new writes, %0d retries and %0d records sent, expected %0d, %0d and 1",
           offset,
           next_first_seq,
           resends,
           record_sent,
           writes_expected,
           retries_expected
           ));
    end
    halt_first = 0;
  endtask

  task automatic run_case(input string name);
    case (name)
      "reserve": begin
        for (int reserve = 0; reserve <= 2; reserve++)
        for (int writes = 1; writes <= 3; writes++)
        for (int fails = 1; fails <= 2; fails++) case_reserve(reserve, writes, fails);
      end
      "lines": begin
        foreach (CaseCapacities[index]) begin
          case_lines(CaseCapacities[index], -5);
          case_lines(CaseCapacities[index], 0);
          case_lines(CaseCapacities[index], 3);
          case_lines(CaseCapacities[index], 7);
        end
      end
      "retry_count": begin
        case_retry_count(-1);
        case_retry_count(0);
        case_retry_count(1);
        case_retry_count(2);
      end
      "halt_load": begin
        for (int offset = -1; offset <= 1; offset++) begin
          case_halt_load(offset, 1'b0);
          case_halt_load(offset, 1'b1);
        end
      end
      "miss_room": begin
        case_miss_room(1'b0);
        case_miss_room(1'b1);
      end
      default: fail($sformatf("unknown case %s", name));
    endcase
  endtask

  initial begin
    int unsigned drained;
    string case_name;
    errors = 0;
    reset_all();
    if ($value$plusargs("case=%s", case_name)) begin
      run_case(case_name);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // nothing goes out before the media has been idle
    $display("phase: idle wait");
    set_traffic(100, 100, 0, 64, 50, 20, 5);
    wait_cycles(60);
    if (next_first_seq != 0 || misses_sent != 0) fail("commands sent before the media was idle");
    @(posedge clk);
    #0.2;
    mc_idle = 1'b1;
    mc_idle_seen_tb = 1'b1;
    @(posedge clk);
    #0.2;
    mc_idle = 1'b0;
    quiesce(4000);

    // one line per cycle with the media and the ram always ready
    $display("phase: stream");
    set_traffic(100, 100, 0, 1024, 100, 0, 0);
    wait_cycles(DEPTH - 8);
    writes_on = 1'b0;
    wait_cycles(2);
    rate_start_seq = next_first_seq;
    commit_percent = 100;
    checking_rate  = 1'b1;
    wait_cycles(DEPTH);
    checking_rate = 1'b0;
    quiesce(4000);

    // alternation between the drain and misses, with a backlog ahead of
    // every mark
    $display("phase: round robin");
    drain_high = CountW'(DEPTH);
    for (int round = 0; round < 4; round++) begin
      set_traffic(100, 100, 0, 1024, 100, 0, 0);
      wait_cycles(DEPTH - 8);
      writes_on = 1'b0;
      miss_percent = 50;
      commit_percent = 100;
      wait_cycles(2);
      rate_start_seq = next_first_seq;
      checking_alternation = 1'b1;
      wait_cycles(DEPTH);
      checking_alternation = 1'b0;
      quiesce(4000);
    end

    // misses that share a mark hold later writes until the last is sent
    $display("phase: marks");
    for (int round = 0; round < 4; round++) begin
      set_traffic(100, 100, 0, 1024, 0, 100, 0);
      for (int count = 0; count < READS / 2; count++) add_miss();
      writes_on = 1'b1;
      write_percent = 100;
      wait_cycles(READS * 2);
      quiesce(4000);
    end

    // a discard below the mark of a waiting miss
    $display("phase: discard under a mark");
    for (int round = 0; round < 8; round++) begin
      // the first miss stalls in the command register
      set_traffic(0, 100, 0, 1024, 0, 0, 0);
      add_miss();
      wait_cycles(2);
      write_percent = 100;
      wait_cycles($urandom_range(2, 6));
      add_miss();
      wait_cycles($urandom_range(0, 3));
      discard_percent = 100;
      wait_cycles(1);
      discard_percent = 0;
      commit_percent  = 100;
      wait_cycles($urandom_range(1, 6));
      add_miss();
      wait_cycles($urandom_range(0, 4));
      writes_on = 1'b0;
      ready_percent = 100;
      quiesce(4000);
    end

    // drain priority over capacity and above the watermark
    $display("phase: priority");
    over_capacity = 1'b1;
    set_traffic(100, 100, 0, 1024, 100, 0, 0);
    wait_cycles(DEPTH / 2);
    writes_on = 1'b0;
    for (int count = 0; count < READS / 2; count++) add_miss();
    commit_percent = 100;
    wait_cycles(6);
    checking_priority = 1'b1;
    wait_cycles(DEPTH / 2);
    checking_priority = 1'b0;
    over_capacity = 1'b0;
    quiesce(4000);
    drain_high = CountW'(8);
    set_traffic(100, 100, 0, 1024, 100, 0, 0);
    wait_cycles(DEPTH / 2);
    writes_on = 1'b0;
    for (int count = 0; count < READS / 2; count++) add_miss();
    commit_percent = 100;
    wait_cycles(3);
    if (!drain_priority) fail("no drain priority above the watermark");
    quiesce(4000);
    drain_high = CountW'(DEPTH / 2);

    // errors on lines written often, with misses, discards and back-pressure
    $display("phase: errors");
    for (int round = 0; round < 6; round++) begin
      retry_limit = 4'($urandom_range(0, 3));
      ack_latency_max = $urandom_range(2, 24);
      discard_percent = 2;
      set_traffic($urandom_range(40, 100), $urandom_range(30, 100), $urandom_range(10, 40),
                  $urandom_range(2, 6), 60, 15, 8);
      wait_cycles(1500);
      error_percent = 0;
      quiesce(8000);
    end

    // retries capped in all during a power failure
    $display("phase: power failure");
    retry_limit = 4'd3;
    pf_retries  = 8'($urandom_range(1, 6));
    set_traffic(100, 100, 0, 3, 100, 0, 0);
    wait_cycles(DEPTH / 2);
    writes_on = 1'b0;
    pf_drain = 1'b1;
    pf_resends = 0;
    error_percent = 35;
    commit_percent = 100;
    drained = 0;
    while (head != tail && drained < 8000) begin
      @(posedge clk);
      drained++;
    end
    #0.2;
    if (pf_resends > 32'(pf_retries))
      fail($sformatf("%0d retries in a power failure, cap %0d", pf_resends, pf_retries));
    error_percent = 0;
    quiesce(8000);

    // halt: the record goes first and nothing more is issued
    $display("phase: halt");
    set_traffic(100, 100, 0, 1024, 100, 100, 0);
    wait_cycles(DEPTH / 2);
    writes_on = 1'b0;
    @(posedge clk);
    #0.2;
    pf_halt = 1'b1;
    record_valid = 1'b1;
    record_expected = 1'b1;
    wait_cycles(2);
    pf_halt_seen = 1'b1;
    wait_cycles(200);
    if (record_sent != 1 || record_acked != 1) fail("record not sent and acknowledged once");

    if (resends != 0 && event_count_retry == 0) fail("retries not counted");
    if (event_count_write_error != error_acks) begin
      fail($sformatf(
           "%0d error acknowledges counted, %0d given", event_count_write_error, error_acks));
    end
    if (writes_lost_events != lost_total)
      fail($sformatf("%0d losses counted, %0d seen", writes_lost_events, lost_total));
    $display(
        "sent %0d lines, %0d retries, %0d error acknowledges, %0d superseded, %0d lost, %0d misses",
        next_first_seq, resends, error_acks, superseded_seen, lost_total, misses_sent);
    if (next_first_seq < 1000 || error_acks == 0 || superseded_seen == 0 || lost_total == 0 || resends == 0) begin
      fail("the run did not reach every outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end


endmodule
