module tb_pdc_buffer #(
    parameter int unsigned DEPTH = 128
);
  import fer_pdc_pkg::*;

  localparam int unsigned ADDR_W = 34;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned READS = 16;
  localparam int unsigned FLUSHES = 4;
  localparam int unsigned IndexW = $clog2(DEPTH);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned SlotW = $clog2(READS + fer_pdc_pkg::ResponseSlack);
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned AddressPool = 16;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [IndexW-1:0] index_t;

  logic clk;
  logic rst_ni;

  // request and commit ports
  logic req_valid;
  logic req_ready;
  op_e req_op;
  logic [TAG_W-1:0] req_tag;
  logic [ADDR_W-1:0] req_addr;
  line_t req_line;
  logic commit_valid;
  logic commit_ready;
  logic commit_discard;
  logic auto_commit;
  logic pf_commit_close;
  logic pf_drop;
  logic pf_stop;

  // intake to buffer
  logic entry_free;
  logic alloc;
  line_t alloc_line;
  logic [ADDR_W-1:0] alloc_addr;
  logic lookup_valid;
  logic lookup_write;
  logic [ADDR_W-1:0] lookup_addr;
  index_t lookup_entry;
  logic [TAG_W-1:0] lookup_tag;
  logic [SlotW-1:0] lookup_slot;
  ptr_t lookup_mark;
  logic slot_free;
  logic [SlotW-1:0] slot_index;
  logic slot_take;
  logic flush_push;
  logic [TAG_W-1:0] flush_tag;
  ptr_t flush_barrier;
  logic event_write;
  logic event_read;
  logic event_flush;

  // buffer outputs
  ptr_t head;
  ptr_t commit_ptr;
  ptr_t tail;
  logic [CountW-1:0] usage;
  logic empty;
  logic commit_fire;
  logic drop_valid;
  logic [CountW-1:0] drop_count;
  logic result_valid;
  logic result_hit;
  index_t result_entry;
  logic [ADDR_W-1:0] result_addr;
  logic [TAG_W-1:0] result_tag;
  logic [SlotW-1:0] result_slot;
  ptr_t result_mark;
  logic hit_read_valid;
  index_t hit_read_entry;
  logic hit_read_ready;
  logic drain_read_valid;
  index_t drain_read_entry;
  logic drain_read_ready;
  logic drain_priority;
  line_t ram_data;
  logic [ADDR_W-1:0] ram_addr;
  logic [DEPTH-1:0] newer_valid;
  logic [DEPTH-1:0][IndexW-1:0] newer_entry;
  logic [DEPTH-1:0] finished;
  logic [DEPTH-1:0] lost;
  logic retire_valid;
  index_t retire_entry;
  logic retire_lost;

  fer_pdc_intake #(
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .TAG_W  (TAG_W),
      .READS  (READS),
      .FLUSHES(FLUSHES)
  ) u_intake (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_op_i        (req_op),
      .req_tag_i       (req_tag),
      .req_addr_i      (req_addr),
      .req_data_i      (req_line.data),
      .req_meta_i      (req_line.meta),
      .req_poison_i    (req_line.poison),
      .commit_valid_i  (commit_valid),
      .commit_discard_i(commit_discard),
      .pf_stop_i       (pf_stop),
      .entry_free_i    (entry_free),
      .tail_i          (tail),
      .slot_free_i     (slot_free),
      .slot_index_i    (slot_index),
      .flush_free_i    (1'b0),
      .alloc_o         (alloc),
      .alloc_line_o    (alloc_line),
      .alloc_addr_o    (alloc_addr),
      .slot_take_o     (slot_take),
      .flush_push_o    (flush_push),
      .flush_tag_o     (flush_tag),
      .flush_barrier_o (flush_barrier),
      .lookup_valid_o  (lookup_valid),
      .lookup_write_o  (lookup_write),
      .lookup_addr_o   (lookup_addr),
      .lookup_entry_o  (lookup_entry),
      .lookup_tag_o    (lookup_tag),
      .lookup_slot_o   (lookup_slot),
      .lookup_mark_o   (lookup_mark),
      .event_write_o   (event_write),
      .event_read_o    (event_read),
      .event_flush_o   (event_flush)
  );

  fer_pdc_buffer #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W),
      .READS (READS)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .commit_valid_i    (commit_valid),
      .commit_discard_i  (commit_discard),
      .commit_ready_o    (commit_ready),
      .auto_commit_i     (auto_commit),
      .pf_commit_close_i (pf_commit_close),
      .pf_drop_i         (pf_drop),
      .alloc_i           (alloc),
      .alloc_line_i      (alloc_line),
      .alloc_addr_i      (alloc_addr),
      .lookup_valid_i    (lookup_valid),
      .lookup_write_i    (lookup_write),
      .lookup_addr_i     (lookup_addr),
      .lookup_entry_i    (lookup_entry),
      .lookup_tag_i      (lookup_tag),
      .lookup_slot_i     (lookup_slot),
      .lookup_mark_i     (lookup_mark),
      .entry_free_o      (entry_free),
      .head_o            (head),
      .commit_ptr_o      (commit_ptr),
      .tail_o            (tail),
      .usage_o           (usage),
      .empty_o           (empty),
      .commit_fire_o     (commit_fire),
      .drop_valid_o      (drop_valid),
      .drop_count_o      (drop_count),
      .result_valid_o    (result_valid),
      .result_hit_o      (result_hit),
      .result_entry_o    (result_entry),
      .result_addr_o     (result_addr),
      .result_tag_o      (result_tag),
      .result_slot_o     (result_slot),
      .result_mark_o     (result_mark),
      .hit_read_valid_i  (hit_read_valid),
      .hit_read_entry_i  (hit_read_entry),
      .hit_read_ready_o  (hit_read_ready),
      .drain_read_valid_i(drain_read_valid),
      .drain_read_entry_i(drain_read_entry),
      .drain_read_ready_o(drain_read_ready),
      .drain_priority_i  (drain_priority),
      .ram_data_o        (ram_data),
      .ram_addr_o        (ram_addr),
      .newer_valid_o     (newer_valid),
      .newer_entry_o     (newer_entry),
      .finished_i        (finished),
      .lost_i            (lost),
      .retire_valid_o    (retire_valid),
      .retire_entry_o    (retire_entry),
      .retire_lost_o     (retire_lost)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // reference model: every write with its address, line and release state
  typedef enum int {
    W_UNRELEASED,
    W_RELEASED,
    W_DROPPED,
    W_RETIRED
  } write_state_e;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    line_t             line;
    index_t            entry;
    int unsigned       accepted;
    write_state_e      state;
    int unsigned       retired;
    bit                issued;
    bit                finished;
    bit                lost;
    int unsigned       finish_at;
  } write_t;

  typedef struct {
    int          write;
    int unsigned accepted;
    logic [TAG_W-1:0] tag;
    logic [SlotW-1:0] slot;
    logic [ADDR_W-1:0] addr;
    ptr_t        mark;
  } read_t;

  typedef struct {
    int          write;
    int unsigned ready_at;
  } hit_t;

  write_t writes[$];
  read_t reads[$];
  hit_t hits[$];
  int latest[logic [ADDR_W-1:0]];
  int oldest_live;
  int next_issue;
  ptr_t model_head;
  ptr_t model_commit;
  ptr_t model_tail;
  int reads_open;

  // ram read checked in the cycle after its grant
  int ram_check_write;
  bit ram_check_pending;

  // coverage of the cases the directed phases aim at
  int unsigned hits_seen;
  int unsigned misses_seen;
  int unsigned hold_stalls;
  int unsigned drops_seen;
  int unsigned drops_with_read_lookup;
  int unsigned stale_hits;
  int unsigned lost_seen;
  int unsigned out_of_order_finishes;
  int unsigned commits_with_write_lookup;

  // stimulus settings, changed by the phases
  int unsigned hit_delay_max;
  int unsigned finish_delay_max;
  int unsigned drain_gap_percent;
  int unsigned lost_percent;
  bit drain_enable;

  function automatic ptr_t ptr_next(ptr_t ptr);
    if (ptr[IndexW-1:0] == index_t'(DEPTH - 1)) return {~ptr[PtrW-1], index_t'(0)};
    return ptr + ptr_t'(1);
  endfunction

  function automatic int unsigned span(ptr_t ptr, ptr_t base);
    if (ptr[PtrW-1] == base[PtrW-1]) return int'(ptr[IndexW-1:0]) - int'(base[IndexW-1:0]);
    return DEPTH - int'(base[IndexW-1:0]) + int'(ptr[IndexW-1:0]);
  endfunction

  function automatic bit entry_held(index_t entry);
    foreach (hits[i]) begin
      if (writes[hits[i].write].entry == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  // model step, from the port values of the cycle ending at this edge
  // the ports open one cycle after reset ends
  bit out_of_reset;

  always @(posedge clk) begin
    if (rst_ni) begin
      model_cycle();
    end
    out_of_reset <= rst_ni;
  end

  task automatic model_cycle();
    bit discard_fire;
    bit release_all;
    int live;

    // ram data of the grant in the previous cycle
    if (ram_check_pending) begin
      check(ram_data == writes[ram_check_write].line, $sformatf(
            "ram data of entry %0d differs from write %0d", writes[ram_check_write].entry,
            ram_check_write));
      check(ram_addr == writes[ram_check_write].addr, "ram address differs");
      ram_check_pending = 1'b0;
    end

    // pointers and occupancy as the model has them
    check(head == model_head, $sformatf("head %0h, expected %0h", head, model_head));
    check(commit_ptr == model_commit, $sformatf("commit %0h, expected %0h", commit_ptr,
                                                 model_commit));
    check(tail == model_tail, $sformatf("tail %0h, expected %0h", tail, model_tail));
    check(usage == CountW'(span(model_commit, model_head)), "usage");
    check(empty == (model_head == model_tail), "empty");

    live = span(model_tail, model_head);

    // retirement, in order, of finished entries only
    if (retire_valid) begin
      while (oldest_live < writes.size() && writes[oldest_live].state == W_DROPPED) oldest_live++;
      if (oldest_live >= writes.size()) begin
        fail("retirement with no live write");
      end else begin
        check(writes[oldest_live].state == W_RELEASED, "retired write was not released");
        check(writes[oldest_live].finished, "retired write was not finished");
        check(retire_entry == writes[oldest_live].entry, "retired entry out of order");
        check(retire_lost == writes[oldest_live].lost, "retire lost flag");
        writes[oldest_live].state   = W_RETIRED;
        writes[oldest_live].retired = cycle;
        oldest_live++;
      end
      model_head = ptr_next(model_head);
    end else if (model_head != model_commit && oldest_live < writes.size()) begin
      // a finished head must retire at once
      for (int i = oldest_live; i < writes.size(); i++) begin
        if (writes[i].state != W_DROPPED) begin
          check(!writes[i].finished, "finished head entry did not retire");
          break;
        end
      end
    end

    // commit, discard and drop cover writes accepted before this cycle
    discard_fire = commit_valid && commit_ready && commit_discard;
    release_all = auto_commit || (commit_valid && commit_ready && !commit_discard);
    check(commit_fire == (commit_valid && commit_ready), "commit fire");
    check(commit_ready == (out_of_reset && !pf_commit_close &&
                           !(commit_discard && lookup_valid && lookup_write)), "commit ready");
    if (release_all) begin
      if (lookup_valid && lookup_write) commits_with_write_lookup++;
      for (int i = oldest_live; i < writes.size(); i++) begin
        if (writes[i].state == W_UNRELEASED) writes[i].state = W_RELEASED;
      end
      model_commit = model_tail;
    end
    if (discard_fire || pf_drop) begin
      int dropped;
      dropped = 0;
      drops_seen++;
      if (lookup_valid && !lookup_write) drops_with_read_lookup++;
      for (int i = oldest_live; i < writes.size(); i++) begin
        if (writes[i].state == W_UNRELEASED) begin
          writes[i].state = W_DROPPED;
          dropped++;
        end
      end
      check(drop_valid, "drop not signalled");
      check(drop_count == CountW'(dropped), $sformatf("drop count %0d, expected %0d", drop_count,
                                                      dropped));
      model_tail = model_commit;
      // the latest write of each address is now the latest not dropped
      foreach (latest[address]) begin
        int index;
        index = latest[address];
        while (index >= 0 && writes[index].state == W_DROPPED) begin
          index--;
          while (index >= 0 && writes[index].addr != address) index--;
        end
        latest[address] = index;
      end
    end else begin
      check(!drop_valid, "drop signalled without a discard");
    end

    // lookup result of a read accepted two cycles ago
    if (result_valid) begin
      read_t read;
      if (reads.size() == 0) begin
        fail("lookup result with no read");
      end else begin
        bit expect_hit;
        read = reads.pop_front();
        check(cycle == read.accepted + 2, "lookup result not two cycles after accept");
        check(result_addr == read.addr && result_tag == read.tag && result_slot == read.slot &&
              result_mark == read.mark, "lookup result fields");
        expect_hit = read.write >= 0 && !(writes[read.write].state == W_RETIRED &&
                                          writes[read.write].retired < read.accepted + 1);
        check(result_hit == expect_hit, $sformatf("read of %0h: hit %0d, expected %0d",
                                                   read.addr, result_hit, expect_hit));
        if (result_hit && expect_hit) begin
          check(result_entry == writes[read.write].entry, "hit on the wrong entry");
          if (writes[read.write].state != W_UNRELEASED && writes[read.write].state != W_RELEASED)
            stale_hits++;
          hits.push_back('{write: read.write, ready_at: cycle + $urandom_range(0, hit_delay_max)});
          hits_seen++;
        end else begin
          misses_seen++;
          reads_open--;
        end
      end
    end

    // request port, against the occupancy at the start of the cycle
    if (req_valid && !req_ready && req_op == OP_WRITE && !pf_stop &&
        !(commit_valid && commit_discard) && live < DEPTH) begin
      if (entry_held(model_tail[IndexW-1:0])) hold_stalls++;
      else begin
        // the tail entry may still be held by a read in its lookup or index stage
        bit maybe_held;
        maybe_held = 1'b0;
        foreach (reads[i]) begin
          if (reads[i].write >= 0 && writes[reads[i].write].entry == model_tail[IndexW-1:0])
            maybe_held = 1'b1;
        end
        if (!maybe_held) begin
          fail($sformatf("write refused with a free entry at tail %0h (valid %0d hold %0d free %0d)",
                         model_tail, u_dut.valid_q[model_tail[IndexW-1:0]],
                         u_dut.hold_q[model_tail[IndexW-1:0]], entry_free));
        end
      end
    end
    if (req_valid && req_ready) begin
      check(!pf_stop && !(commit_valid && commit_discard), "request taken while closed");
      if (req_op == OP_WRITE) begin
        write_t write;
        check(live < DEPTH, "write taken into a full buffer");
        check(!entry_held(model_tail[IndexW-1:0]), "write allocated an entry held by a hit");
        write.addr = req_addr;
        write.line = req_line;
        write.entry = model_tail[IndexW-1:0];
        write.accepted = cycle;
        write.state = W_UNRELEASED;
        write.retired = 0;
        write.issued = 1'b0;
        write.finished = 1'b0;
        write.lost = 1'b0;
        write.finish_at = 0;
        writes.push_back(write);
        latest[req_addr] = writes.size() - 1;
        model_tail = ptr_next(model_tail);
      end else if (req_op == OP_READ) begin
        read_t read;
        read.write = latest.exists(req_addr) ? latest[req_addr] : -1;
        read.accepted = cycle;
        read.tag = req_tag;
        read.slot = slot_index;
        read.addr = req_addr;
        read.mark = model_tail;
        reads.push_back(read);
        reads_open++;
      end else begin
        fail("unexpected op taken");
      end
    end

    // ram read grants, at most one
    check(!(hit_read_ready && drain_read_ready), "two ram grants");
    check(!hit_read_ready || hit_read_valid, "hit grant without request");
    check(!drain_read_ready || drain_read_valid, "drain grant without request");
    if (hit_read_valid && drain_read_valid && !drain_priority) begin
      check(hit_read_ready, "hit did not go first");
    end
    if (hit_read_ready) begin
      hit_t hit;
      hit = hits.pop_front();
      check(writes[hit.write].entry == hit_read_entry, "hit read of another entry");
      ram_check_write = hit.write;
      ram_check_pending = 1'b1;
      reads_open--;
    end
    if (drain_read_ready) begin
      check(writes[next_issue].entry == drain_read_entry, "drain read of another entry");
      writes[next_issue].issued = 1'b1;
      writes[next_issue].finish_at = cycle + 1 + $urandom_range(0, finish_delay_max);
      ram_check_write = next_issue;
      ram_check_pending = 1'b1;
      next_issue++;
    end
  endtask

  // stimulus queues, each item held on its port until taken
  typedef struct {
    op_e               op;
    logic [ADDR_W-1:0] addr;
    int unsigned       not_before;
  } request_item_t;

  typedef struct {
    bit          discard;
    int unsigned not_before;
  } commit_item_t;

  request_item_t request_queue[$];
  commit_item_t commit_queue[$];
  logic [ADDR_W-1:0] pool[AddressPool];
  int unsigned pool_size;

  // port drivers, on the falling edge
  always @(negedge clk) begin
    if (!rst_ni) begin
      req_valid = 1'b0;
      commit_valid = 1'b0;
    end else begin
      drive_ports();
    end
  end

  task automatic drive_ports();
    // request port
    if (req_valid && req_ready_seen) request_queue.pop_front();
    if (request_queue.size() > 0 && request_queue[0].not_before <= cycle) begin
      if (!req_valid || req_ready_seen || req_op != request_queue[0].op ||
          req_addr != request_queue[0].addr) begin
        req_op = request_queue[0].op;
        req_addr = request_queue[0].addr;
        req_tag = TAG_W'($urandom);
        for (int word = 0; word < LineDataBits / 32; word++) begin
          req_line.data[word*32+:32] = $urandom;
        end
        req_line.meta = {$urandom, $urandom};
        req_line.poison = 1'($urandom);
      end
      req_valid = 1'b1;
    end else begin
      req_valid = 1'b0;
    end

    // commit port
    if (commit_valid && commit_ready_seen) commit_queue.pop_front();
    if (commit_queue.size() > 0 && commit_queue[0].not_before <= cycle) begin
      commit_valid = 1'b1;
      commit_discard = commit_queue[0].discard;
    end else begin
      commit_valid = 1'b0;
      commit_discard = 1'($urandom);
    end

    slot_free = reads_open < READS;
    slot_index = SlotW'(cycle);

    // finishes out of order, cleared after retirement
    for (int i = oldest_live; i < writes.size(); i++) begin
      if (writes[i].issued && !writes[i].finished && writes[i].finish_at <= cycle) begin
        writes[i].finished = 1'b1;
        writes[i].lost = $urandom_range(0, 99) < lost_percent;
        if (writes[i].lost) lost_seen++;
        finished[writes[i].entry] = 1'b1;
        lost[writes[i].entry] = writes[i].lost;
        for (int j = oldest_live; j < i; j++) begin
          if (writes[j].state == W_RELEASED && !writes[j].finished) begin
            out_of_order_finishes++;
            break;
          end
        end
      end
    end
    if (retire_seen) begin
      finished[retire_entry_seen] = 1'b0;
      lost[retire_entry_seen] = 1'b0;
    end

    // drain reads in order over released writes
    while (next_issue < writes.size() && writes[next_issue].state == W_DROPPED) next_issue++;
    drain_read_valid = drain_enable && next_issue < writes.size() &&
        writes[next_issue].state == W_RELEASED && !writes[next_issue].issued &&
        $urandom_range(0, 99) >= drain_gap_percent;
    drain_read_entry = drain_read_valid ? writes[next_issue].entry : index_t'($urandom);

    // hit reads after their delay
    hit_read_valid = hits.size() > 0 && hits[0].ready_at <= cycle;
    hit_read_entry = hit_read_valid ? writes[hits[0].write].entry : index_t'($urandom);
  endtask

  // handshakes seen at the rising edge, for the falling-edge drivers
  bit req_ready_seen;
  bit commit_ready_seen;
  bit retire_seen;
  index_t retire_entry_seen;

  always @(posedge clk) begin
    req_ready_seen <= req_ready;
    commit_ready_seen <= commit_ready;
    retire_seen <= retire_valid;
    retire_entry_seen <= retire_entry;
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // wait until the stimulus is taken and the buffer and reads are empty
  task automatic settle();
    int unsigned start;
    start = cycle;
    while (request_queue.size() > 0 || commit_queue.size() > 0 || req_valid || commit_valid) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        $fatal(1, "stimulus never taken: %0d requests, %0d commits, reads open %0d, ready %0d",
               request_queue.size(), commit_queue.size(), reads_open, req_ready);
      end
    end
    commit_queue.push_back('{discard: 1'b0, not_before: 0});
    while (commit_queue.size() > 0 || reads_open > 0 || !empty || hits.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        $fatal(1, "buffer never drained: reads open %0d, hits %0d, head %0h, tail %0h", reads_open,
               hits.size(), head, tail);
      end
    end
    wait_cycles(2);
  endtask

  task automatic push_request(input op_e op, input logic [ADDR_W-1:0] addr, input int unsigned at);
    request_queue.push_back('{op: op, addr: addr, not_before: at});
  endtask

  task automatic push_commit(input bit discard, input int unsigned at);
    commit_queue.push_back('{discard: discard, not_before: at});
  endtask

  // Every request and commit choice in three consecutive cycles, after a
  // released and an unreleased write to the same line, then two reads.
  task automatic directed_combinations();
    logic [ADDR_W-1:0] line;
    logic [ADDR_W-1:0] other;
    line  = pool[0];
    other = pool[1];
    for (int prefix = 0; prefix < 2; prefix++) begin
      for (int pattern = 0; pattern < 729; pattern++) begin
        int unsigned start;
        int code;
        push_request(OP_WRITE, line, 0);
        if (prefix == 1) push_request(OP_WRITE, other, 0);
        while (request_queue.size() > 0 || req_valid) @(posedge clk);
        push_commit(1'b0, 0);
        while (commit_queue.size() > 0 || commit_valid) @(posedge clk);
        push_request(OP_WRITE, line, 0);
        while (request_queue.size() > 0 || req_valid) @(posedge clk);
        @(negedge clk);
        start = cycle + 1;
        code = pattern;
        for (int step = 0; step < 3; step++) begin
          int request_choice;
          int commit_choice;
          request_choice = code % 3;
          code = code / 3;
          commit_choice = code % 3;
          code = code / 3;
          if (request_choice == 1) push_request(OP_WRITE, line, start + step);
          if (request_choice == 2) push_request(OP_READ, line, start + step);
          if (commit_choice == 1) push_commit(1'b0, start + step);
          if (commit_choice == 2) push_commit(1'b1, start + step);
        end
        push_request(OP_READ, line, start + 3);
        push_request(OP_READ, line, start + 4);
        push_commit(1'b1, start + 5);
        push_request(OP_READ, line, start + 6);
        push_request(OP_READ, other, start + 6);
        settle();
      end
    end
  endtask

  // a hit held for long while the buffer wraps onto its entry
  task automatic directed_hit_hold();
    int unsigned saved_delay;
    saved_delay = hit_delay_max;
    for (int round = 0; round < 4; round++) begin
      hit_delay_max = 3 * DEPTH;
      push_request(OP_WRITE, pool[2], 0);
      push_request(OP_READ, pool[2], 0);
      push_commit(1'b0, cycle + 4);
      for (int i = 0; i < 2 * DEPTH; i++) begin
        @(negedge clk);
        while (request_queue.size() > 1) @(negedge clk);
        push_request(OP_WRITE, pool[3 + i % 4], 0);
        if (span(model_tail, model_commit) > 12 && commit_queue.size() == 0) push_commit(1'b0, 0);
      end
      push_commit(1'b0, 0);
      settle();
    end
    hit_delay_max = saved_delay;
  endtask

  // auto-commit and power-fail drops with reads in their lookup stage
  task automatic directed_drops();
    for (int round = 0; round < 200; round++) begin
      int unsigned start;
      for (int i = 0; i < 1 + round % 5; i++) push_request(OP_WRITE, pool[i % 3], 0);
      push_request(OP_READ, pool[0], 0);
      push_request(OP_READ, pool[1], 0);
      while (request_queue.size() > 1 || req_valid) @(posedge clk);
      @(negedge clk);
      pf_stop = 1'b1;
      repeat (round % 3) @(negedge clk);
      pf_drop = 1'b1;
      @(negedge clk);
      pf_drop = 1'b0;
      pf_stop = 1'b0;
      start = cycle;
      push_request(OP_READ, pool[0], start);
      push_request(OP_READ, pool[2], start);
      settle();
    end
    auto_commit = 1'b1;
    for (int i = 0; i < 400; i++) begin
      push_request($urandom_range(0, 1) ? OP_WRITE : OP_READ, pool[$urandom_range(0, 3)], 0);
      if (i % 7 == 0) push_commit($urandom_range(0, 1), 0);
    end
    settle();
    auto_commit = 1'b0;
    pf_commit_close = 1'b1;
    push_request(OP_WRITE, pool[0], 0);
    push_commit(1'b0, 0);
    wait_cycles(20);
    check(commit_queue.size() == 1, "commit taken while the port was closed");
    pf_commit_close = 1'b0;
    settle();
  endtask

  task automatic random_traffic();
    int unsigned stop;
    stop = cycle + RandomCycles;
    while (cycle < stop) begin
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        pool_size = $urandom_range(1, AddressPool);
        hit_delay_max = $urandom_range(0, 40);
        finish_delay_max = $urandom_range(0, 60);
        drain_gap_percent = $urandom_range(0, 60);
        lost_percent = $urandom_range(0, 20);
      end
      drain_priority = 1'($urandom);
      if (request_queue.size() < 2 && $urandom_range(0, 99) < 80) begin
        push_request($urandom_range(0, 99) < 55 ? OP_WRITE : OP_READ,
                     pool[$urandom_range(0, pool_size - 1)], 0);
      end
      if (commit_queue.size() == 0) begin
        int unsigned draw;
        draw = $urandom_range(0, 999);
        if (draw < 60) push_commit(1'b0, 0);
        else if (draw < 70) push_commit(1'b1, 0);
      end
      if (span(model_tail, model_head) == DEPTH && commit_queue.size() == 0) push_commit(1'b0, 0);
    end
    settle();
  endtask

  initial begin
    string phase;
    rst_ni = 1'b0;
    req_valid = 1'b0;
    req_op = OP_WRITE;
    req_tag = '0;
    req_addr = '0;
    req_line = '0;
    commit_valid = 1'b0;
    commit_discard = 1'b0;
    auto_commit = 1'b0;
    pf_commit_close = 1'b0;
    pf_drop = 1'b0;
    pf_stop = 1'b0;
    slot_free = 1'b1;
    slot_index = '0;
    hit_read_valid = 1'b0;
    hit_read_entry = '0;
    drain_read_valid = 1'b0;
    drain_read_entry = '0;
    drain_priority = 1'b0;
    finished = '0;
    lost = '0;
    oldest_live = 0;
    next_issue = 0;
    model_head = '0;
    model_commit = '0;
    model_tail = '0;
    reads_open = 0;
    ram_check_pending = 1'b0;
    hit_delay_max = 4;
    finish_delay_max = 12;
    drain_gap_percent = 10;
    lost_percent = 5;
    drain_enable = 1'b1;
    pool_size = AddressPool;
    // lines that differ in a single high or low address bit
    for (int i = 0; i < AddressPool; i++) begin
      pool[i] = {$urandom, $urandom};
      if (i % 4 == 1) pool[i] = pool[i-1] ^ (ADDR_W'(1) << (ADDR_W - 1));
      if (i % 4 == 3) pool[i] = pool[i-1] ^ ADDR_W'(1);
    end
    if (!$value$plusargs("phase=%s", phase)) phase = "all";

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    wait_cycles(2);

    if (phase == "all" || phase == "directed") begin
      directed_combinations();
      $display("cycle %0d: combinations done", cycle);
      directed_hit_hold();
      $display("cycle %0d: hit hold done", cycle);
      directed_drops();
      $display("cycle %0d: drops done", cycle);
    end
    if (phase == "all" || phase == "random") random_traffic();

    $display("checks %0d, hits %0d, misses %0d, stale hits %0d, hold stalls %0d, drops %0d",
             checks, hits_seen, misses_seen, stale_hits, hold_stalls, drops_seen);
    $display("drops beside a read lookup %0d, commits beside a write lookup %0d, lost %0d, finishes out of order %0d",
             drops_with_read_lookup, commits_with_write_lookup, lost_seen, out_of_order_finishes);
    if (phase == "all" || phase == "directed") begin
      if (hold_stalls == 0) fail("no write waited for a hit hold");
      if (stale_hits == 0) fail("no hit on a dropped or retired write");
      if (drops_with_read_lookup == 0) fail("no drop beside a read lookup");
    end
    if (hits_seen == 0 || misses_seen == 0 || lost_seen == 0 || out_of_order_finishes == 0)
      fail("a basic case was never reached");
    for (int i = 0; i < writes.size(); i++) begin
      if (writes[i].state != W_RETIRED && writes[i].state != W_DROPPED) begin
        fail($sformatf("write %0d neither retired nor dropped", i));
        break;
      end
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
