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

  // transmit credits of the block, deduced from the host's grant and returns
  bit host_active;
  bit module_tracked;
  bit host_tracked;
  int grant[NumClasses];
  int returns_base[NumClasses];
  int returns_now[NumClasses];
  int accepted[NumClasses];
  int credit_checks;
  int least_credit[NumClasses];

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
    for (int c = 0; c < NumClasses; c++) begin
      grant[c] = 0;
      returns_base[c] = 0;
      returns_now[c] = 0;
      accepted[c] = 0;
      least_credit[c] = 1 << 30;
    end
  end

  // The test passes what the host holds each cycle: whether it is active,
  // the grant it sends in sync, and the credit returns of every flit it has
  // sent since time zero.
  function automatic void host_sample(bit active, int frozen[NumClasses],
                                      int returns_sent[NumClasses]);
    if (active && !host_active) begin
      returns_base = returns_sent;
      host_tracked = 1'b1;
    end
    if (!active) host_tracked = 1'b0;
    host_active = active;
    returns_now = returns_sent;
    if (!module_tracked) grant = frozen;
  endfunction

  // Transmit credits of the block: the grant plus every return the host has
  // sent since it became active, less every slot taken on the response
  // stream since viral fell, never goes below zero.
  function automatic void check_transmit_credits();
    if (!(module_tracked && host_tracked)) return;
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
      // response slots taken while the block is active use a credit
      if (rsp_valid && rsp_ready && !viral && module_tracked) accepted[rsp_class]++;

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
      check_transmit_credits();
    end
    viral_q <= rst_n && viral;
    checks++;
  end

endmodule
