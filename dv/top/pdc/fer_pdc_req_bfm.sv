module fer_pdc_req_bfm
  import fer_pdc_tb_pkg::*;
#(
    parameter int ADDR_W = 34,
    parameter int TAG_W  = 10
) (
    input logic clk,
    input logic rst_n,

    output logic                req_valid,
    input  logic                req_ready,
    output logic [         1:0] req_op,
    output logic [   TAG_W-1:0] req_tag,
    output logic [  ADDR_W-1:0] req_addr,
    output logic [DataBits-1:0] req_data,
    output logic [MetaBits-1:0] req_meta,
    output logic                req_poison,

    output logic commit_valid,
    input  logic commit_ready,
    output logic commit_discard,

    output logic rsp_ready
);

  typedef struct {
    logic [1:0]          op;
    logic [TAG_W-1:0]    tag;
    logic [ADDR_W-1:0]   addr;
    line_t               line;
    int                  gap;
  } request_t;

  // A commit is presented once `after` requests have been accepted and never
  // waits for a later one, as the commit rule of the source demands.
  typedef struct {
    bit     discard;
    longint after;
    int     gap;
  } commit_t;

  request_t request_q[$];
  commit_t commit_q[$];
  pacer_t rsp_pacer = '{PaceAlways, 100, 16, 1'b1, 0};

  longint accepted;
  longint queued;
  longint commits;
  longint discards;
  longint cycle;
  longint last_accept_cycle;
  longint last_commit_cycle;
  int request_gap;
  int commit_gap;
  int ready_low_cycles;
  int stall_cycles;
  longint stall_cycle_q[$];
  bit hold;

  // Like a link token, which covers every slot delivered before it, a commit
  // for what has been accepted is offered once the request port has refused
  // for this many cycles (0 turns it off).
  int stall_commit = 0;
  longint covered;

  initial begin
    req_valid = 1'b0;
    req_op = '0;
    req_tag = '0;
    req_addr = '0;
    req_data = '0;
    req_meta = '0;
    req_poison = 1'b0;
    commit_valid = 1'b0;
    commit_discard = 1'b0;
    rsp_ready = 1'b1;
    accepted = 0;
    queued = 0;
    commits = 0;
    discards = 0;
    cycle = 0;
    last_accept_cycle = -1;
    last_commit_cycle = -1;
    request_gap = 0;
    commit_gap = 0;
    ready_low_cycles = 0;
    stall_cycles = 0;
    hold = 1'b0;
    covered = 0;
  end

  function automatic void push(logic [1:0] op, logic [TAG_W-1:0] tag, logic [ADDR_W-1:0] addr,
                               line_t line, int gap = 0);
    request_q.push_back('{op, tag, addr, line, gap});
    queued++;
  endfunction

  function automatic void push_commit(bit discard = 1'b0, int gap = 0);
    commit_q.push_back('{discard, queued, gap});
  endfunction

  // a commit or discard covering what has been accepted, offered at once
  function automatic void push_commit_accepted(bit discard = 1'b0);
    commit_q.push_back('{discard, accepted, 0});
  endfunction

  function automatic void set_response_pace(pace_e mode, int percent = 100, int run_max = 16);
    rsp_pacer.mode = mode;
    rsp_pacer.percent = percent;
    rsp_pacer.run_max = run_max;
  endfunction

  // requests and commits not yet presented are lost with a reset of the block
  function automatic void clear();
    request_q.delete();
    commit_q.delete();
    queued = accepted;
  endfunction

  function automatic bit idle();
    return request_q.size() == 0 && commit_q.size() == 0 && !req_valid && !commit_valid;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // request port
    if (req_valid && req_ready) begin
      void'(request_q.pop_front());
      accepted++;
      last_accept_cycle = cycle;
      request_gap = request_q.size() > 0 ? request_q[0].gap : 0;
    end
    if (req_valid && !req_ready) begin
      if (stall_cycle_q.size() < 16) stall_cycle_q.push_back(cycle);
      ready_low_cycles++;
      stall_cycles++;
    end else stall_cycles = 0;
    if (stall_commit > 0 && stall_cycles >= stall_commit && accepted > covered
        && !commit_valid && (commit_q.size() == 0 || commit_q[0].after > accepted)) begin
      commit_q.push_front('{1'b0, accepted, 0});
      commit_gap = 0;
      stall_cycles = 0;
    end
    if (!(req_valid && !req_ready)) begin
      if (request_gap > 0) request_gap--;
      if (request_q.size() > 0 && request_gap == 0 && !hold) begin
        req_valid <= 1'b1;
        req_op <= request_q[0].op;
        req_tag <= request_q[0].tag;
        req_addr <= request_q[0].addr;
        req_data <= request_q[0].line.data;
        req_meta <= request_q[0].line.meta;
        req_poison <= request_q[0].line.poison;
      end else begin
        req_valid <= 1'b0;
      end
    end

    // commit port
    if (commit_valid && commit_ready) begin
      if (commit_discard) discards++;
      else commits++;
      covered = accepted;
      last_commit_cycle = cycle;
      void'(commit_q.pop_front());
      commit_gap = commit_q.size() > 0 ? commit_q[0].gap : 0;
    end
    if (!(commit_valid && !commit_ready)) begin
      if (commit_gap > 0) commit_gap--;
      if (commit_q.size() > 0 && commit_gap == 0 && accepted >= commit_q[0].after && !hold) begin
        commit_valid <= 1'b1;
        commit_discard <= commit_q[0].discard;
      end else begin
        commit_valid <= 1'b0;
        commit_discard <= 1'b0;
      end
    end

    rsp_ready <= pace(rsp_pacer);
  end

endmodule
