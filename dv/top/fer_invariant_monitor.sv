module fer_invariant_monitor
  import fer_ref_pkg::*;
#(
    parameter int MaxErrors = 20
) (
    input logic clk,
    input logic rst_n,
    input logic viral,

    input logic   req_valid,
    input logic   req_ready,
    input seq_t   req_seq,
    input logic   rsp_valid,
    input logic   rsp_ready,
    input class_t rsp_class,

    input logic commit_valid,
    input logic commit_ready,
    input seq_t commit_seq,
    input logic commit_fence,
    input logic commit_cold
);

  localparam int HalfSpace = SeqSpace / 2;

  int errors;
  int checks;
  longint cycle;

  // episode as seen at the ports
  bit bring_up;
  bit viral_q;
  bit in_episode;
  bit fence_seen;
  bit fence_taken;
  seq_t fence_seq;
  seq_t episode_seqs[$];
  int episode_deliveries;
  int fences_checked;

  // Credits toward the host. The block's transmit credits are not visible,
  // so they are deduced from the host's grant and its returns since it became
  // active, less the slots taken on the response stream since viral fell.
  localparam int HistoryDepth = 64;
  // a return sent by the host is taken by the block within this many cycles
  // when no lane fault toward it is open
  localparam int ReturnReach = 32;

  bit host_active;
  bit module_tracked;
  bit host_tracked;
  int grant[NumClasses];
  int returns_base[NumClasses];
  int returns_now[NumClasses];
  int built_base[NumClasses];
  int built_now[NumClasses];
  int received_base[NumClasses];
  int received_now[NumClasses];
  int accepted[NumClasses];
  int credit_checks;
  int least_credit[NumClasses];
  int balance_checks;
  int balance_errors;
  int credit_reads;
  int credit_reads_skipped;
  int tracking_epoch;
  longint tracked_since;
  bit tracked_q;
  longint sample_cycle[HistoryDepth];
  int sample_epoch[HistoryDepth];
  int sample_returns[HistoryDepth][NumClasses];
  int sample_accepted[HistoryDepth][NumClasses];

  function automatic void fail(string text);
    errors++;
    $error("invariant: %s", text);
    if (errors >= MaxErrors) $fatal(1, "invariant: %0d errors, stopping", errors);
  endfunction

  // a sequence at or before the last clean one, modulo 4096
  function automatic bit at_or_before(seq_t seq, seq_t last);
    return seq_t'(last - seq) < seq_t'(HalfSpace);
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    bring_up = 1'b1;
    viral_q = 1'b0;
    in_episode = 1'b0;
    fence_seen = 1'b0;
    fence_taken = 1'b0;
    fence_seq = '0;
    episode_deliveries = 0;
    fences_checked = 0;
    host_active = 1'b0;
    module_tracked = 1'b0;
    host_tracked = 1'b0;
    credit_checks = 0;
    balance_checks = 0;
    balance_errors = 0;
    credit_reads = 0;
    credit_reads_skipped = 0;
    tracking_epoch = 0;
    tracked_since = 0;
    tracked_q = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      grant[c] = 0;
      returns_base[c] = 0;
      returns_now[c] = 0;
      built_base[c] = 0;
      built_now[c] = 0;
      received_base[c] = 0;
      received_now[c] = 0;
      accepted[c] = 0;
      least_credit[c] = 1 << 30;
    end
    foreach (sample_cycle[i]) begin
      sample_cycle[i] = -1;
      sample_epoch[i] = -1;
    end
  end

  // The test passes, each cycle at the falling edge, what the host holds:
  // whether it is active, the grant it sends in sync, the credit returns of
  // the flits it has sent and of those it has built, the slots it has taken
  // from the block, all since time zero, and its buffer accounting.
  function automatic void host_sample(bit active, int frozen[NumClasses],
                                      int returns_sent[NumClasses], int returns_built[NumClasses],
                                      int received[NumClasses], int held[NumClasses],
                                      int pending[NumClasses], int owned[NumClasses],
                                      int depth);
    // nothing is returned or taken outside the active state, so the counts
    // of the last inactive cycle are the base of the next activation
    if (!active) begin
      returns_base  = returns_sent;
      built_base    = returns_built;
      received_base = received;
    end
    if (active && !host_tracked) host_tracked = 1'b1;
    if (!active) host_tracked = 1'b0;
    host_active = active;
    returns_now = returns_sent;
    built_now = returns_built;
    received_now = received;
    if (!module_tracked) grant = frozen;
    check_transmit_credits();
    check_balance(held, pending, owned, depth);
    record_sample();
  endfunction

  function automatic bit both_tracked();
    return module_tracked && host_tracked;
  endfunction

  // Transmit credits of the block: the grant plus every return the host has
  // sent since it became active, less every slot taken on the response
  // stream since viral fell, never goes below zero.
  function automatic void check_transmit_credits();
    if (!both_tracked()) return;
    for (int c = 0; c < NumClasses; c++) begin
      int credit;
      credit = grant[c] + returns_now[c] - returns_base[c] - accepted[c];
      if (credit < least_credit[c]) least_credit[c] = credit;
      if (credit < 0)
        fail($sformatf(
             "class %0d: block took %0d response slots on a grant of %0d and %0d returns",
             c,
             accepted[c],
             grant[c],
             returns_now[c] - returns_base[c]
             ));
    end
    credit_checks++;
  endfunction

  // Conservation toward the host, as an equality in every cycle in which
  // both ends are active. The block's credits plus the returns in flight are
  // the grant plus the returns built, less the slots taken; slots in flight
  // are those taken and not yet in the host's buffer.
  function automatic void check_balance(int held[NumClasses], int pending[NumClasses],
                                        int owned[NumClasses], int depth);
    int total;
    if (!both_tracked()) return;
    total = 0;
    for (int c = 0; c < NumClasses; c++) begin
      int credit_and_returns;
      int in_flight;
      int sum;
      credit_and_returns = grant[c] + built_now[c] - built_base[c] - accepted[c];
      in_flight = accepted[c] - (received_now[c] - received_base[c]);
      sum = credit_and_returns + in_flight + held[c] + pending[c];
      total += owned[c];
      if (in_flight < 0)
        fail($sformatf("class %0d: the host took %0d slots more than the block sent", c,
                       -in_flight));
      if (sum != owned[c] && balance_errors < 3) begin
        balance_errors++;
        fail($sformatf(
             "class %0d toward the host: block credits and returns %0d + in flight %0d + held %0d + pending %0d = %0d, the host owns %0d",
             c,
             credit_and_returns,
             in_flight,
             held[c],
             pending[c],
             sum,
             owned[c]
             ));
      end
    end
    if (total > depth) fail($sformatf("the host's classes own %0d of %0d entries", total, depth));
    balance_checks++;
  endfunction

  function automatic void record_sample();
    int slot;
    if (both_tracked() && !tracked_q) begin
      tracking_epoch++;
      tracked_since = cycle;
    end
    tracked_q = both_tracked();
    slot = int'(cycle % HistoryDepth);
    sample_cycle[slot] = cycle;
    sample_epoch[slot] = both_tracked() ? tracking_epoch : -1;
    sample_returns[slot] = returns_now;
    sample_accepted[slot] = accepted;
  endfunction

  // A read of TX_CREDIT returns the block's credits at some cycle from first
  // to last. They can be no more than the grant plus the returns sent by then,
  // less the slots taken, and no less than that figure without the returns
  // still in flight. The lower bound is left out while a lane fault toward
  // the block is open, because its receiver may hold a flit for long.
  function automatic void check_credit_read(longint first, longint last, logic [31:0] data,
                                            bit lane_fault);
    int early;
    int late;
    early = int'((first - ReturnReach) % HistoryDepth);
    late = int'(last % HistoryDepth);
    if (last - first + ReturnReach >= HistoryDepth || first < ReturnReach
        || sample_cycle[early] != first - ReturnReach || sample_cycle[late] != last
        || sample_epoch[early] < 0 || sample_epoch[early] != tracking_epoch
        || sample_epoch[late] != tracking_epoch || !both_tracked()) begin
      credit_reads_skipped++;
      return;
    end
    for (int c = 0; c < NumClasses; c++) begin
      int seen;
      int most;
      int least;
      int at_first;
      at_first = int'(first % HistoryDepth);
      seen = int'(data[10*c+:9]);
      most = grant[c] + sample_returns[late][c] - returns_base[c] - sample_accepted[at_first][c];
      least = grant[c] + sample_returns[early][c] - returns_base[c] - sample_accepted[late][c];
      if (seen > most)
        fail($sformatf(
             "class %0d: TX_CREDIT reads %0d, above the %0d that the host's grant of %0d and returns allow",
             c,
             seen,
             most,
             grant[c]
             ));
      else if (!lane_fault && seen < least)
        fail($sformatf(
             "class %0d: TX_CREDIT reads %0d, below the %0d that the host's grant of %0d and returns give",
             c,
             seen,
             least,
             grant[c]
             ));
    end
    credit_reads++;
  endfunction

  // every token and delivery of the episode lies at or before the fence's sequence
  function automatic void check_fence(seq_t last);
    foreach (episode_seqs[i])
    if (!at_or_before(episode_seqs[i], last)) begin
      fail($sformatf(
           "sequence %0d delivered or committed in an episode whose fence is at %0d",
           episode_seqs[i],
           last
           ));
      break;
    end
    fences_checked++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bring_up = 1'b1;
      in_episode = 1'b0;
      fence_seen = 1'b0;
      fence_taken = 1'b0;
      module_tracked = 1'b0;
      episode_seqs.delete();
    end else begin
      // deliveries and tokens of an episode
      if (req_valid && req_ready) begin
        if (in_episode && fence_seen)
          fail($sformatf("slot of flit %0d delivered after the fence of the episode", req_seq));
        if (in_episode) begin
          episode_seqs.push_back(req_seq);
          episode_deliveries++;
        end
      end
      // A restart in sync fences again, with nothing delivered in between.
      if (commit_valid && !commit_cold && in_episode) begin
        if (fence_taken && !commit_fence)
          fail($sformatf("commit token at %0d presented after the episode's fence", commit_seq));
        else if (fence_taken) begin
          fence_taken = 1'b0;
          fence_seen  = 1'b1;
          fence_seq   = commit_seq;
          check_fence(commit_seq);
        end else if (commit_fence && !fence_seen) begin
          fence_seen = 1'b1;
          fence_seq  = commit_seq;
          check_fence(commit_seq);
        end else if (!commit_fence) episode_seqs.push_back(commit_seq);
        if (commit_fence && commit_ready) fence_taken = 1'b1;
      end

      // episode edges
      if (viral && !viral_q && !bring_up) begin
        in_episode = 1'b1;
        fence_seen = 1'b0;
        fence_taken = 1'b0;
        episode_seqs.delete();
        module_tracked = 1'b0;
      end
      if (!viral && viral_q) begin
        bring_up = 1'b0;
        in_episode = 1'b0;
        module_tracked = 1'b1;
        foreach (accepted[c]) accepted[c] = 0;
      end
      if (viral) module_tracked = 1'b0;

      // response slots taken while the block is active use a credit, from
      // the first cycle with viral low
      if (rsp_valid && rsp_ready && !viral && module_tracked) accepted[rsp_class]++;
    end
    viral_q <= rst_n && viral;
    checks++;
  end

endmodule
