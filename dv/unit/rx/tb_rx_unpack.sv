module tb_rx_unpack #(
    parameter int unsigned SLOT_DEPTH = 128
);
  import fer_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned RandomFlits = 3000;
  localparam int unsigned LatencyCycles = 4;

  logic clk;
  logic rst_ni;
  link_state_e link_state;
  logic verdict_valid;
  rx_verdict_t verdict;
  slot_t [NumSlots-1:0] slots;
  logic media_req_valid;
  logic media_req_ready;
  logic [ClassW-1:0] media_req_class;
  logic [SlotDataBits-1:0] media_req_data;
  logic [SlotMetaBits-1:0] media_req_meta;
  logic [SeqW-1:0] media_req_seq;
  logic commit_valid;
  logic commit_ready;
  logic [SeqW-1:0] commit_seq;
  logic commit_fence;
  logic commit_cold;
  logic fence_req;
  logic fence_cold;
  seq_t fence_seq;
  logic fence_done;
  logic buffer_empty;
  credit_t [NumClasses-1:0] class_limit;
  logic limit_apply;
  credit_t [NumClasses-1:0] class_room;
  credit_t [NumClasses-1:0] return_pending;
  logic return_take;
  logic [NumClasses-1:0][CreditReturnW-1:0] return_count;
  logic credit_resync;
  credit_t [NumClasses-1:0] resync_grant;
  logic repartition_busy;

  fer_rx_unpack #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .slots_i           (slots),
      .media_req_valid_o (media_req_valid),
      .media_req_ready_i (media_req_ready),
      .media_req_class_o (media_req_class),
      .media_req_data_o  (media_req_data),
      .media_req_meta_o  (media_req_meta),
      .media_req_seq_o   (media_req_seq),
      .commit_valid_o    (commit_valid),
      .commit_ready_i    (commit_ready),
      .commit_seq_o      (commit_seq),
      .commit_fence_o    (commit_fence),
      .commit_cold_o     (commit_cold),
      .fence_req_i       (fence_req),
      .fence_cold_i      (fence_cold),
      .fence_seq_i       (fence_seq),
      .fence_done_o      (fence_done),
      .buffer_empty_o    (buffer_empty),
      .class_limit_i     (class_limit),
      .limit_apply_i     (limit_apply),
      .class_room_o      (class_room),
      .return_pending_o  (return_pending),
      .return_take_i     (return_take),
      .return_count_i    (return_count),
      .credit_resync_i   (credit_resync),
      .resync_grant_o    (resync_grant),
      .repartition_busy_o(repartition_busy)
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
    $error("%s", message);
  endtask

  // Reference model, advanced at every rising edge from the values that were
  // on the ports during the cycle before it.
  typedef struct packed {
    logic [ClassW-1:0] slot_class;
    slot_t slot;
    seq_t seq;
  } entry_t;

  entry_t expected_slots[$];
  int owned[NumClasses];
  int held[NumClasses];
  int pending[NumClasses];
  int limit[NumClasses];
  int grant[NumClasses];
  int room[NumClasses];
  bit busy;
  bit model_commit_valid;
  bit uncovered;
  seq_t latest_seq;
  bit fence_sent;
  bit fence_shown;
  bit fence_done_expected;
  int unsigned delivered_slots;
  int unsigned withheld;
  int unsigned grown;
  int unsigned fences_accepted;
  int unsigned tokens_accepted;
  int unsigned last_take_cycle;
  int unsigned first_out_cycle;

  function automatic bit grant_frozen(input link_state_e state);
    return state == LINK_SYNC || state == LINK_DRAIN;
  endfunction

  task automatic model_reset();
    expected_slots.delete();
    owned = '{default: 0};
    held = '{default: 0};
    pending = '{default: 0};
    limit = '{default: 0};
    grant = '{default: 0};
    room = '{default: 0};
    busy = 1'b0;
    model_commit_valid = 1'b0;
    uncovered = 1'b0;
    fence_sent = 1'b0;
    fence_shown = 1'b0;
    fence_done_expected = 1'b0;
  endtask

  function automatic int total_held();
    return held[0] + held[1] + held[2];
  endfunction

  always @(posedge clk) begin
    if (rst_ni) model_step();
  end

  task automatic model_step();
    bit take;
    bit delivered;
    bit accepted;
    bit token_free;
    bit uncovered_next;
    bit shrinking[NumClasses];
    bit below[NumClasses];
    bit unowned;
    int owned_sum;
    int grow_class;
    int take_count[NumClasses];
    int take_total;

    take = verdict_valid && verdict.deliver;
    delivered = media_req_valid && media_req_ready;
    accepted = commit_valid && commit_ready;
    checks++;

    // credit outputs
    for (int c = 0; c < NumClasses; c++) begin
      if (class_room[c] !== room[c] || return_pending[c] !== pending[c]
          || resync_grant[c] !== grant[c]) begin
        fail($sformatf(
             "class %0d: room %0d pending %0d grant %0d, model %0d %0d %0d",
             c,
             class_room[c],
             return_pending[c],
             resync_grant[c],
             room[c],
             pending[c],
             grant[c]
             ));
      end
    end
    if (repartition_busy !== busy) fail("repartition busy differs");
    if (buffer_empty !== (total_held() == 0 && !(take && verdict.hdr.slot_valid != '0))) begin
      fail("buffer empty differs");
    end

    // media request stream
    if (delivered) begin
      entry_t want;
      if (expected_slots.size() == 0) begin
        fail("slot delivered that was never written");
      end else begin
        want = expected_slots.pop_front();
        if (media_req_class !== want.slot_class || media_req_data !== want.slot.data
            || media_req_meta !== want.slot.meta || media_req_seq !== want.seq) begin
          fail($sformatf(
               "slot out of order or corrupted: seq %0d class %0d, expected %0d %0d",
               media_req_seq,
               media_req_class,
               want.seq,
               want.slot_class
               ));
        end
      end
      if (fence_shown || (commit_valid && commit_fence)) fail("slot delivered after a fence");
      delivered_slots++;
    end
    if (media_req_valid && first_out_cycle == 0) first_out_cycle = cycle;

    // commit port
    if (commit_valid !== model_commit_valid) begin
      fail($sformatf("commit valid %0b, model %0b", commit_valid, model_commit_valid));
    end
    if (fence_done !== fence_done_expected) fail("fence done differs");
    fence_done_expected = accepted && commit_fence;
    if (accepted) begin
      if (commit_fence) fences_accepted++;
      else tokens_accepted++;
    end

    // new slots of a delivered flit, valid slots first
    take_count = '{default: 0};
    take_total = 0;
    if (take) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (verdict.hdr.slot_valid[slot]) begin
          expected_slots.push_back({verdict.hdr.slot_class[slot], slots[slot], verdict.hdr.seq});
          take_count[verdict.hdr.slot_class[slot]]++;
          take_total++;
        end
      end
      last_take_cycle = cycle;
    end

    // token register for the next cycle
    token_free = !commit_valid || accepted;
    uncovered_next = (uncovered && !accepted) || delivered;
    if (delivered) latest_seq = media_req_seq;
    if (token_free) begin
      if (fence_req && !fence_sent && !(accepted && commit_fence) && total_held() == 0
          && take_total == 0 && link_state != LINK_ACTIVE) begin
        model_commit_valid = 1'b1;
        uncovered_next = 1'b0;
        expect_token(1'b1, fence_seq, fence_cold);
      end else if (!fence_req && uncovered_next) begin
        model_commit_valid = 1'b1;
        expect_token(1'b0, latest_seq, 1'b0);
      end else begin
        model_commit_valid = 1'b0;
      end
    end
    uncovered = uncovered_next;
    fence_sent = fence_req && (fence_sent || (accepted && commit_fence));
    fence_shown = fence_req && (fence_shown || (commit_valid && commit_fence));

    // credits
    owned_sum = owned[0] + owned[1] + owned[2];
    unowned = owned_sum < int'(SLOT_DEPTH);
    grow_class = -1;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      shrinking[c] = owned[c] > limit[c];
      below[c] = owned[c] < limit[c];
      if (below[c] && unowned) grow_class = c;
    end
    busy = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      if (shrinking[c] || (below[c] && unowned)) busy = 1'b1;
    end
    for (int c = 0; c < NumClasses; c++) begin
      held[c] += take_count[c];
      if (return_take) pending[c] -= int'(return_count[c]);
      if (delivered && int'(media_req_class) == c) begin
        held[c]--;
        if (shrinking[c]) begin
          owned[c]--;
          withheld++;
        end else begin
          pending[c]++;
        end
      end
      if (grow_class == c) begin
        owned[c]++;
        pending[c]++;
        grown++;
      end
      if (credit_resync) begin
        owned[c]   = grant[c];
        pending[c] = 0;
      end
      room[c] = grant_frozen(link_state) ? grant[c] - held[c] : owned[c] - held[c] - pending[c];
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (!grant_frozen(link_state)) grant[c] = limit[c];
      if (limit_apply || link_state == LINK_LOCKING) limit[c] = int'(class_limit[c]);
    end
  endtask

  // the token raised at this edge, checked in the cycle it is shown
  bit   token_check;
  bit   token_fence;
  seq_t token_seq;
  bit   token_cold;

  task automatic expect_token(input bit fence, input seq_t seq, input bit cold);
    token_check = 1'b1;
    token_fence = fence;
    token_seq   = seq;
    token_cold  = cold;
    if (fence && expected_slots.size() != 0) fail("fence raised with slots still queued");
  endtask

  always @(negedge clk) begin
    if (rst_ni && token_check) begin
      token_check = 1'b0;
      if (commit_valid !== 1'b1 || commit_fence !== token_fence
          || (!token_cold && commit_seq !== token_seq) || commit_cold !== token_cold) begin
        fail($sformatf(
             "token valid %0b fence %0b seq %0d cold %0b, expected fence %0b seq %0d",
             commit_valid,
             commit_fence,
             commit_seq,
             commit_cold,
             token_fence,
             token_seq
             ));
      end
    end
  end

  // drivers

  int unsigned next_verdict_cycle;
  int unsigned ready_percent;
  int unsigned commit_percent;
  bit packer_on;
  seq_t flit_seq;

  function automatic slot_t random_slot();
    slot_t slot;
    for (int word = 0; word < SlotBits / 32; word++) slot[32*word+:32] = $urandom;
    return slot;
  endfunction

  // One verdict as the check gives it. The slots stay for the verdict cycle
  // and the two after it, then change, so a late read shows up as corruption.
  task automatic send_verdict(input bit deliver, input logic [NumSlots-1:0] valid,
                              input logic [NumSlots-1:0][ClassW-1:0] classes);
    while (cycle < next_verdict_cycle) @(negedge clk);
    verdict = '0;
    verdict.verdict = VERDICT_CLEAN;
    verdict.deliver = deliver;
    verdict.hdr.ftype = FLIT_PAYLOAD;
    verdict.hdr.seq = flit_seq;
    verdict.hdr.slot_valid = valid;
    verdict.hdr.slot_class = classes;
    for (int slot = 0; slot < NumSlots; slot++) slots[slot] = random_slot();
    verdict_valid = 1'b1;
    flit_seq++;
    next_verdict_cycle = cycle + 4;
    @(negedge clk);
    verdict_valid = 1'b0;
    verdict.hdr   = flit_hdr_t'($urandom);
    fork
      begin
        repeat (2) @(negedge clk);
        for (int slot = 0; slot < NumSlots; slot++) slots[slot] = random_slot();
      end
    join_none
  endtask

  // a flit of random slots that fits the room the model gives now
  task automatic send_random_flit(input int unsigned class_mask);
    logic [NumSlots-1:0] valid;
    logic [NumSlots-1:0][ClassW-1:0] classes;
    int left[NumClasses];
    while (cycle < next_verdict_cycle) @(negedge clk);
    left = room;
    valid = '0;
    classes = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      int c;
      c = $urandom_range(NumClasses - 1);
      if (class_mask[c] && left[c] > 0 && $urandom_range(4) != 0) begin
        valid[slot]   = 1'b1;
        classes[slot] = ClassW'(c);
        left[c]--;
      end else begin
        classes[slot] = ClassW'($urandom_range(3));
      end
    end
    send_verdict(1'b1, valid, classes);
  endtask

  // three valid slots, each of a class that still has room
  task automatic send_full_flit();
    logic [NumSlots-1:0][ClassW-1:0] classes;
    int left[NumClasses];
    while (cycle < next_verdict_cycle) @(negedge clk);
    left = room;
    for (int slot = 0; slot < NumSlots; slot++) begin
      int c;
      c = $urandom_range(NumClasses - 1);
      for (int step = 0; step < NumClasses && left[c] == 0; step++) c = (c + 1) % NumClasses;
      if (left[c] == 0) fail("no room for a full flit");
      left[c]--;
      classes[slot] = ClassW'(c);
    end
    send_verdict(1'b1, 3'b111, classes);
  endtask

  // media side and packer
  always @(negedge clk) begin
    media_req_ready = $urandom_range(99) < ready_percent;
    commit_ready = $urandom_range(99) < commit_percent;
    return_take = 1'b0;
    return_count = '0;
    if (packer_on && rst_ni && $urandom_range(3) == 0) begin
      return_take = 1'b1;
      for (int c = 0; c < NumClasses; c++) begin
        int most;
        most = pending[c] > 255 ? 255 : pending[c];
        return_count[c] = CreditReturnW'($urandom_range(3) == 0 ? $urandom_range(most) : most);
      end
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_drained();
    while (expected_slots.size() != 0 || total_held() != 0) @(negedge clk);
    wait_cycles(2);
  endtask

  task automatic apply_limits(input int unsigned l0, input int unsigned l1, input int unsigned l2);
    class_limit[0] = credit_t'(l0);
    class_limit[1] = credit_t'(l1);
    class_limit[2] = credit_t'(l2);
    limit_apply = 1'b1;
    @(negedge clk);
    limit_apply = 1'b0;
  endtask

  // Fence, then resync back to active as containment would run it. An early
  // request comes one cycle before the link leaves active.
  task automatic fence_and_resync(input bit cold, input seq_t last_clean, input bit early);
    int unsigned start;
    if (early) begin
      fence_req = 1'b1;
      @(negedge clk);
    end
    link_state = cold ? LINK_DRAIN : LINK_CONTAIN;
    fence_req = 1'b1;
    fence_cold = cold;
    fence_seq = last_clean;
    start = cycle;
    while (!fence_done) begin
      @(negedge clk);
      if (cycle - start > 20000) $fatal(1, "fence never completed");
    end
    wait_cycles($urandom_range(3));
    fence_req  = 1'b0;
    link_state = LINK_SYNC;
    wait_cycles(2 + $urandom_range(3));
    credit_resync = 1'b1;
    @(negedge clk);
    credit_resync = 1'b0;
    link_state = LINK_ACTIVE;
    wait_cycles(2);
  endtask

  task automatic bring_up();
    link_state = LINK_LOCKING;
    wait_cycles(3);
    fence_and_resync(1'b1, '0, 1'b0);
    for (int c = 0; c < NumClasses; c++) begin
      if (owned[c] != limit[c]) fail("owned credits differ from the limits after bring-up");
    end
  endtask

  initial begin
    int unsigned base;
    cycle = 0;
    errors = 0;
    checks = 0;
    rst_ni = 1'b0;
    link_state = LINK_LOCKING;
    verdict_valid = 1'b0;
    verdict = '0;
    slots = '0;
    fence_req = 1'b0;
    fence_cold = 1'b0;
    fence_seq = '0;
    credit_resync = 1'b0;
    limit_apply = 1'b0;
    base = SLOT_DEPTH / 4;
    class_limit = '{credit_t'(base), credit_t'(base), credit_t'(base)};
    ready_percent = 100;
    commit_percent = 100;
    packer_on = 1'b1;
    flit_seq = seq_t'($urandom);
    next_verdict_cycle = 0;
    delivered_slots = 0;
    withheld = 0;
    grown = 0;
    fences_accepted = 0;
    tokens_accepted = 0;
    model_reset();
    wait_cycles(4);
    if (media_req_valid !== 1'b0 || commit_valid !== 1'b0) fail("transfer offered in reset");
    rst_ni = 1'b1;
    bring_up();

    // latency with an empty buffer, for each slot pattern
    for (int pattern = 1; pattern < 8; pattern++) begin
      int unsigned sent;
      wait_drained();
      first_out_cycle = 0;
      send_verdict(1'b1, NumSlots'(pattern), '0);
      sent = last_take_cycle;
      wait_drained();
      if (first_out_cycle - sent != LatencyCycles) begin
        fail($sformatf("latency %0d cycles, expected %0d", first_out_cycle - sent, LatencyCycles));
      end
    end

    // one slot a cycle out once the media side is ready
    begin
      int unsigned filled;
      int unsigned start;
      ready_percent = 0;
      packer_on = 1'b1;
      for (int flit = 0; flit < 12; flit++) send_random_flit(3'b111);
      wait_cycles(6);
      filled = expected_slots.size();
      if (filled < 2) fail("buffer did not fill");
      start = delivered_slots;
      ready_percent = 100;
      wait_cycles(2);
      for (int beat = expected_slots.size(); beat > 0; beat--) begin
        if (!media_req_valid) fail("gap in the media request stream at full throughput");
        @(negedge clk);
      end
      wait_drained();
      if (delivered_slots - start != filled) fail("slots lost at full throughput");
    end

    // A write waits at the head while more than half the sequence space of
    // empty flits passes, then a later write arrives and both leave in order.
    begin
      int unsigned start;
      wait_drained();
      start = delivered_slots;
      ready_percent = 0;
      send_verdict(1'b1, 3'b001, '0);
      for (int flit = 0; flit < 2100; flit++) send_verdict(1'b1, '0, '0);
      send_verdict(1'b1, 3'b001, '0);
      wait_cycles(20);
      if (delivered_slots != start || !media_req_valid)
        fail("long stall: slot not held at the head");
      ready_percent = 100;
      wait_drained();
      if (delivered_slots - start != 2) fail("long stall: the two writes did not both leave");
    end

    // random traffic and back-pressure
    for (int flit = 0; flit < RandomFlits; flit++) begin
      if (flit % 500 == 0) begin
        ready_percent  = 20 + $urandom_range(80);
        commit_percent = 10 + $urandom_range(90);
      end
      if ($urandom_range(7) == 0) next_verdict_cycle += $urandom_range(6);
      send_random_flit(3'b111);
    end
    ready_percent  = 100;
    commit_percent = 100;
    wait_drained();

    // shrink a class that holds its full allotment
    begin
      int unsigned full;
      apply_limits(base, base, base);
      wait_cycles(4);
      packer_on = 1'b1;
      ready_percent = 0;
      while (room[0] > 0) send_random_flit(3'b001);
      while (pending[0] != 0) @(negedge clk);
      packer_on = 1'b0;
      full = held[0];
      if (full != base || pending[0] != 0) fail("class 0 does not hold its full allotment");
      apply_limits(base / 2, base, base);
      wait_cycles(2);
      if (!repartition_busy) fail("no repartition busy while shrinking");
      ready_percent = 50;
      wait_drained();
      if (owned[0] != int'(base / 2)) fail("class 0 did not shrink to its new limit");
      packer_on = 1'b1;
      wait_cycles(4);
      if (repartition_busy) fail("repartition busy after the shrink finished");
    end

    // a shrink finishes only with traffic in its own class
    begin
      apply_limits(base, base, base);
      wait_cycles(base + 8);
      if (owned[0] != int'(base)) fail("class 0 did not grow back to its limit");
      apply_limits(base / 2, base, base);
      wait_cycles(500);
      if (!repartition_busy || owned[0] != int'(base))
        fail("a shrink without traffic in its class finished");
      for (int flit = 0; flit < 40; flit++) send_random_flit(3'b110);
      wait_drained();
      wait_cycles(4);
      if (!repartition_busy || owned[0] != int'(base))
        fail("traffic of other classes finished the shrink of class 0");
      while (owned[0] > int'(base / 2)) send_random_flit(3'b001);
      wait_drained();
      wait_cycles(4);
      if (owned[0] != int'(base / 2)) fail("class 0 did not shrink to its new limit");
      if (repartition_busy) fail("repartition busy after the shrink finished");
    end

    // grow a class from entries that no class owns
    begin
      int unsigned grown_before;
      grown_before = grown;
      apply_limits(base / 2, base + base / 2, base);
      for (int flit = 0; flit < 200; flit++) send_random_flit(3'b111);
      wait_drained();
      wait_cycles(4);
      if (owned[1] != int'(base + base / 2)) fail("class 1 did not grow to its new limit");
      if (grown - grown_before != base / 2) fail("growth took another number of credits");
      if (repartition_busy) fail("repartition busy after growing");
    end

    // limits that move while traffic runs
    ready_percent = 60;
    for (int round = 0; round < 20; round++) begin
      int unsigned share[NumClasses];
      int unsigned left;
      left = SLOT_DEPTH;
      for (int c = 0; c < NumClasses; c++) begin
        share[c] = 1 + $urandom_range(left / 2);
        left -= share[c];
      end
      apply_limits(share[0], share[1], share[2]);
      for (int flit = 0; flit < 40; flit++) send_random_flit(3'b111);
    end
    ready_percent = 100;
    wait_drained();
    apply_limits(base, base, base);

    // fence requested in the cycle of a full flit's verdict and each cycle after
    for (int delay = 0; delay < 10; delay++) begin
      seq_t last_clean;
      ready_percent = delay % 2 == 0 ? 100 : 40;
      wait_drained();
      send_random_flit(3'b111);
      while (cycle < next_verdict_cycle) @(negedge clk);
      last_clean = flit_seq;
      fork
        send_full_flit();
        begin
          wait_cycles(delay);
          fence_and_resync(1'b0, last_clean, delay % 3 == 2);
        end
      join
    end

    // a fence during back-pressure with an ordinary token pending
    ready_percent  = 30;
    commit_percent = 0;
    for (int flit = 0; flit < 10; flit++) send_random_flit(3'b111);
    fork
      begin
        wait_cycles(40);
        commit_percent = 50;
      end
    join_none
    fence_and_resync(1'b0, flit_seq - 1'b1, 1'b1);

    // a cold fence in mid-run, then reset in mid-traffic
    ready_percent  = 100;
    commit_percent = 100;
    fence_and_resync(1'b1, '0, 1'b0);
    ready_percent = 50;
    for (int flit = 0; flit < 20; flit++) send_random_flit(3'b111);
    rst_ni = 1'b0;
    model_reset();
    token_check = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (media_req_valid !== 1'b0 || commit_valid !== 1'b0) fail("transfer offered in reset");
    end
    rst_ni = 1'b1;
    ready_percent = 100;
    commit_percent = 100;
    bring_up();
    for (int flit = 0; flit < 200; flit++) send_random_flit(3'b111);
    wait_drained();
    wait_cycles(8);

    if (uncovered || commit_valid) fail("delivered slots left without a commit token");
    $display("depth %0d: %0d slots, %0d tokens, %0d fences, %0d withheld, %0d grown", SLOT_DEPTH,
             delivered_slots, tokens_accepted, fences_accepted, withheld, grown);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && delivered_slots > RandomFlits) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
