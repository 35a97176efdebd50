// Probes of the budgets. Every latency counts from the rising edge of the
// transfer or event to the first rising edge that samples the output high.
longint probe_accept[int];
int probe_latency[int];
longint probe_miss_accept;
logic [ADDR_W-1:0] probe_miss_line;
int probe_miss_latency;
longint probe_commit_accept;
int probe_commit_latency;
longint probe_stop_from;
int probe_stop_latency;
int probe_drain_writes;
longint probe_drain_first;
longint probe_drain_last;
longint probe_last_drain_ack;
int probe_record_latency;

initial begin
  probe_miss_accept = -1;
  probe_miss_latency = -1;
  probe_commit_accept = -1;
  probe_commit_latency = -1;
  probe_stop_from = -1;
  probe_stop_latency = -1;
  probe_drain_writes = 0;
  probe_drain_first = -1;
  probe_drain_last = -1;
  probe_last_drain_ack = -1;
  probe_record_latency = -1;
end

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (rsp_valid === 1'b1 && probe_accept.exists(int'(rsp_tag))
        && !probe_latency.exists(int'(rsp_tag)))
      probe_latency[int'(rsp_tag)] = int'(cycle - probe_accept[int'(rsp_tag)]);
    if (req_valid && req_ready && req_op != OpWrite) begin
      probe_accept[int'(req_tag)] = cycle;
      probe_latency.delete(int'(req_tag));
    end
    if (probe_miss_accept >= 0 && probe_miss_latency < 0 && mc_valid === 1'b1 && !mc_write
        && mc_addr == probe_miss_line)
      probe_miss_latency = int'(cycle - probe_miss_accept);
    if (probe_commit_accept >= 0 && probe_commit_latency < 0 && mc_valid === 1'b1 && mc_write)
      probe_commit_latency = int'(cycle - probe_commit_accept);
    if (commit_valid && commit_ready && !commit_discard && probe_commit_accept == -2)
      probe_commit_accept = cycle;
    if (probe_stop_from >= 0 && probe_stop_latency < 0 && !req_ready)
      probe_stop_latency = int'(cycle - probe_stop_from);
    if (pf_active && !pf_done) begin
      if (mc_valid === 1'b1 && mc_ready && mc_write && 64'(mc_addr) != u_model.record_addr) begin
        probe_drain_writes++;
        if (probe_drain_first < 0) probe_drain_first = cycle;
        probe_drain_last = cycle;
      end
      if (ma_valid && !u_model.record_seen) probe_last_drain_ack = cycle;
      if (probe_record_latency < 0 && mc_valid === 1'b1 && mc_write
          && 64'(mc_addr) == u_model.record_addr && probe_last_drain_ack >= 0)
        probe_record_latency = int'(cycle - probe_last_drain_ack);
    end
  end
end

task automatic test_budget_write_rate();
  longint first;
  int stalls;
  needs = NeedWrites | NeedMeasure;
  set_capacity(DEPTH);
  for (int burst = 0; burst < 64; burst++) begin
    for (int i = 0; i < 32; i++) write(line_at((32 * burst + i) % 512));
    commit();
  end
  while (u_req.accepted == 0) tick();
  first = u_req.last_accept_cycle;
  stalls = u_req.ready_low_cycles;
  wait_requests("write stream");
  measure("pdc_budget_write_rate writes per cycle",
          real'(u_req.accepted - 1) / real'(u_req.last_accept_cycle - first), 1.0, 1'b1);
  measure("pdc_budget_write_rate stall cycles", u_req.ready_low_cycles - stalls, 0);
  if (u_req.stall_cycle_q.size() > 0) $display("first refused cycles: %p", u_req.stall_cycle_q);
endtask

task automatic read_stream(string name, int count, int lines, int base);
  longint first;
  longint start_accepted;
  int stalls;
  start_accepted = u_req.accepted;
  stalls = u_req.ready_low_cycles;
  for (int i = 0; i < count; i++) read(line_at(base + i % lines));
  while (u_req.accepted == start_accepted) tick();
  first = u_req.last_accept_cycle;
  wait_requests(name);
  measure($sformatf("pdc_budget_read_rate %s reads per cycle", name),
          real'(u_req.accepted - start_accepted - 1) / real'(u_req.last_accept_cycle - first), 1.0,
          1'b1);
  measure($sformatf("pdc_budget_read_rate %s stall cycles", name),
          u_req.ready_low_cycles - stalls, 0);
endtask

task automatic test_budget_read_rate();
  needs = NeedReads | NeedWrites | NeedMeasure;
  set_capacity(DEPTH);

  // hits, with the acknowledges held so that the lines stay in the buffer
  u_media.hold = 1'b1;
  for (int i = 0; i < 64; i++) write(line_at(i));
  commit();
  wait_requests("lines to hit");
  cycles(8);
  read_stream("hits", 512, 64, 0);
  u_media.hold = 1'b0;
  wait_settled("hits");

  // misses at the target's media latency of READS and at a shorter one
  u_media.set_latency(READS, READS);
  read_stream("misses at a latency of READS", 512, 512, 1000);
  wait_settled("misses at READS");
  u_media.set_latency(READS - 8, READS - 8);
  read_stream("misses at a latency of READS - 8", 512, 512, 2000);
  wait_settled("misses at READS - 8");
  check(u_media.max_reads_in_flight == READS, $sformatf(
        "at most %0d reads were at the media at once, READS is %0d", u_media.max_reads_in_flight,
        READS));
endtask

task automatic test_budget_hit_latency();
  int worst;
  needs = NeedReads | NeedMeasure;
  set_capacity(DEPTH);
  u_media.hold = 1'b1;
  worst = 0;
  for (int i = 0; i < 16; i++) begin
    int tag;
    write(line_at(i));
    commit();
    wait_requests("write");
    cycles(6);
    tag = (tag_next + 1) % (1 << TAG_W);
    read(line_at(i));
    wait_requests("read");
    while (!probe_latency.exists(tag)) tick();
    if (probe_latency[tag] > worst) worst = probe_latency[tag];
    cycles(4);
  end
  u_media.hold = 1'b0;
  measure("pdc_budget_hit_latency cycles", worst, 6);
endtask

task automatic test_budget_miss_latency();
  int worst;
  needs = NeedReads | NeedMeasure;
  worst = 0;
  for (int i = 0; i < 16; i++) begin
    probe_miss_line = line_at(700 + i);
    probe_miss_latency = -1;
    probe_miss_accept = -1;
    read(probe_miss_line);
    while (u_req.request_q.size() > 0 || req_valid) tick();
    probe_miss_accept = u_req.last_accept_cycle;
    while (probe_miss_latency < 0 && cycle < probe_miss_accept + 100) tick();
    check(probe_miss_latency >= 0, "read miss never reached the media");
    if (probe_miss_latency > worst) worst = probe_miss_latency;
    wait_settled("miss");
  end
  measure("pdc_budget_miss_latency cycles", worst, 4);
endtask

task automatic test_budget_commit_latency();
  int worst;
  needs = NeedWrites | NeedMeasure;
  set_capacity(DEPTH);
  worst = 0;
  for (int i = 0; i < 16; i++) begin
    write(line_at(i));
    for (int k = 0; k < i % 4; k++) write(line_at(100 + k));
    wait_requests("writes");
    cycles(i % 5);
    probe_commit_latency = -1;
    probe_commit_accept = -2;
    commit();
    while (probe_commit_latency < 0 && cycle < u_req.cycle + 100) tick();
    wait_requests("commit");
    cycles(10);
    check(probe_commit_latency >= 0, "released write never reached the media");
    if (probe_commit_latency > worst) worst = probe_commit_latency;
    wait_settled("commit");
  end
  probe_commit_accept = -1;
  measure("pdc_budget_commit_latency cycles", worst, 4);
endtask

task automatic test_budget_flush_latency();
  int worst;
  needs = NeedFlushes | NeedMeasure;
  set_capacity(DEPTH);
  u_media.hold = 1'b1;
  worst = 0;
  for (int i = 0; i < 16; i++) begin
    int tag;
    longint start;
    write(line_at(i));
    tag = (tag_next + 1) % (1 << TAG_W);
    if (i % 2 == 0) begin
      flush();
      commit(4);
    end else begin
      commit();
      flush(4);
    end
    wait_requests("flush");
    start = u_req.last_commit_cycle > probe_accept[tag] ? u_req.last_commit_cycle : probe_accept[tag];
    while (!probe_latency.exists(tag)) tick();
    if (probe_accept[tag] + probe_latency[tag] - start > worst)
      worst = int'(probe_accept[tag] + probe_latency[tag] - start);
    cycles(4);
  end
  u_media.hold = 1'b0;
  measure("pdc_budget_flush_latency cycles", worst, 4);
endtask

// from the filtered pf_i, two flops and PF_FILTER cycles after the first
// edge that samples it, to req_ready_o low with a write offered
task automatic test_budget_pf_stop();
  needs = NeedRecord | NeedMeasure;
  set_capacity(DEPTH);
  for (int i = 0; i < 400; i++) write(line_at(i % 256), 0);
  for (int i = 0; i < 4; i++) commit();
  cycles(20);
  charge_supply();
  fork
    u_supply.set_pf(1'b1);
  join_none
  @(posedge clk);
  #1;
  probe_stop_from = cycle + 2 + (u_model.pf_filter < 1 ? 1 : u_model.pf_filter) - 1;
  wait_done("power failure");
  measure("pdc_budget_pf_stop cycles", probe_stop_latency, 2);
  u_req.clear();
endtask

task automatic test_budget_pf_drain_rate();
  needs = NeedRecord | NeedWrites | NeedMeasure;
  set_capacity(DEPTH);
  u_media.set_ready_pace(PaceNever);
  for (int i = 0; i < DEPTH; i++) write(line_at(i));
  commit();
  wait_requests("writes");
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  u_media.set_ready_pace(PaceAlways);
  wait_done("drain");
  // the first write may have been offered before the failure
  measure("pdc_budget_pf_drain_rate lines per cycle",
          real'(probe_drain_writes - 1) / real'(probe_drain_last - probe_drain_first), 1.0, 1'b1);
endtask

task automatic test_budget_record_latency();
  needs = NeedRecord | NeedWrites | NeedMeasure;
  set_capacity(DEPTH);
  u_media.set_ready_pace(PaceNever);
  for (int i = 0; i < 32; i++) write(line_at(i));
  commit();
  wait_requests("writes");
  charge_supply();
  power_fail();
  while (!pf_active) tick();
  commit();
  wait_requests("commit ending the stop step");
  u_media.set_ready_pace(PaceAlways);
  wait_done("record");
  measure("pdc_budget_record_latency cycles", probe_record_latency, 4);
endtask

// The energy rule against the block's own PROTECTED and USAGE, and the
// hold-up ledger at a power failure with the buffer at its capacity.
task automatic test_energy_ledger();
  int protected_reads;
  needs = NeedRecord | NeedWrites | NeedMeasure | NeedFlushes;
  protected_reads = 0;
  apb_write(RegCommitWait, 16);
  apb_write(RegRecordWait, 64);
  set_rule_energy(DEPTH / 2, 4, 2);
  u_media.set_ready_pace(PaceBursty, 50, 1);
  for (int burst = 0; burst < 40; burst++) begin
    logic [31:0] status;
    logic [31:0] usage;
    for (int i = 0; i < 6 + burst % 20; i++) write(line_at((burst * 7 + i) % 300));
    flush();
    commit();
    cycles($urandom_range(8));
    apb_read(RegStatus, status);
    apb_read(RegUsage, usage);
    if (status & StatusProtected) begin
      protected_reads++;
      check(u_model.lowest_recent_usage() <= u_model.capacity, $sformatf(
            "STATUS.PROTECTED read with a usage of at least %0d over the last cycles, above the capacity %0d (USAGE read %0d)",
            u_model.lowest_recent_usage(), u_model.capacity, usage));
    end
  end
  wait_settled("traffic");
  u_media.set_ready_pace(PaceNever);
  for (int i = 0; i < DEPTH / 2; i++) write(line_at(400 + i));
  commit();
  wait_requests("writes up to the capacity");
  cycles(4);
  u_media.set_ready_pace(PaceBursty, 50, 1);
  power_fail_and_wait("ledger");
  check_ledger("buffer at its capacity, media taking a line every other cycle");
  measure("pdc_energy_ledger store left at the record acknowledge",
          u_supply.store_at.exists(u_model.record_ack_cycle) ? u_supply.store_at[u_model.record_ack_cycle] : -1,
          0, 1'b1);
  $display("ledger: %0d status reads with PROTECTED set", protected_reads);
endtask
