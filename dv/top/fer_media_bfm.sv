module fer_media_bfm
  import fer_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // request stream, slots from the host
    input  logic                      req_valid,
    output logic                      req_ready,
    input  class_t                    req_class,
    input  logic   [SlotDataBits-1:0] req_data,
    input  logic   [SlotMetaBits-1:0] req_meta,
    input  seq_t                      req_seq,

    // response stream, slots to the host
    output logic                      rsp_valid,
    input  logic                      rsp_ready,
    output class_t                    rsp_class,
    output logic   [SlotDataBits-1:0] rsp_data,
    output logic   [SlotMetaBits-1:0] rsp_meta,

    // commit port
    input  logic commit_valid,
    output logic commit_ready,
    input  seq_t commit_seq,
    input  logic commit_fence,
    input  logic commit_cold
);

  typedef enum int {
    WritePending,
    WritePersisted,
    WriteDropped
  } write_state_e;

  typedef struct {
    slot_t        slot;
    write_state_e state;
  } write_t;

  typedef struct {
    pace_e mode;
    int    percent;
    int    run_max;
    bit    on;
    int    run_left;
  } pacer_t;

  localparam logic [15:0] AnswerMark = 16'hA5A5;

  // knobs, set by the tests
  pacer_t req_pacer = '{PaceAlways, 100, 16, 1'b1, 0};
  pacer_t rsp_pacer = '{PaceAlways, 100, 16, 1'b1, 0};
  bit originate = 1'b0;
  int class_weight[NumClasses] = '{1, 1, 1};
  bit answer_requests = 1'b1;
  bit flush_stall = 1'b0;
  int commit_delay_min = 0;
  int commit_delay_max = 4;
  bit commit_eager = 1'b0;
  bit commit_hold = 1'b0;

  // media state
  write_t writes[$];
  slot_t offer_q[$];
  int owed_in_queue;
  int pending_flush[$];
  bit stalled;
  int commit_wait;
  bit commit_armed;
  bit fence_applied;

  // counters, read by the tests
  int delivered;
  int covered;
  int persisted;
  int dropped;
  int tokens;
  int fences;
  int cold_fences;
  int originated;
  int answered;
  int offered;
  int max_stall;
  int stall_cycles;
  longint cycle;

  function automatic bit pace(ref pacer_t pacer);
    case (pacer.mode)
      PaceAlways: return 1'b1;
      PaceNever:  return 1'b0;
      PaceRandom: return ($urandom_range(99) < pacer.percent);
      default: begin
        if (pacer.run_left == 0) begin
          pacer.on = !pacer.on;
          pacer.run_left = $urandom_range(pacer.run_max, 1);
        end
        pacer.run_left--;
        return pacer.on;
      end
    endcase
  endfunction

  function automatic class_t draw_class();
    int total;
    int pick;
    total = 0;
    foreach (class_weight[c]) total += class_weight[c];
    pick = $urandom_range(total - 1);
    foreach (class_weight[c]) begin
      if (pick < class_weight[c]) return class_t'(c);
      pick -= class_weight[c];
    end
    return ClassRequest;
  endfunction

  function automatic slot_t new_slot(class_t cls, logic [15:0] mark, logic [31:0] reference);
    slot_t slot;
    slot.cls = cls;
    for (int w = 0; w < SlotDataBits / 32; w++) slot.data[32*w+:32] = $urandom();
    slot.meta = {mark, reference, 16'(originated + answered)};
    slot.seq  = '0;
    return slot;
  endfunction

  // a write is covered by every token accepted after it was delivered
  function automatic void cover_writes(int count);
    for (int i = covered; i < count; i++) begin
      if (writes[i].state == WritePending) begin
        writes[i].state = WritePersisted;
        persisted++;
      end
    end
    if (count > covered) covered = count;
  endfunction

  function automatic void drop_uncovered();
    for (int i = covered; i < writes.size(); i++) begin
      if (writes[i].state == WritePending) begin
        writes[i].state = WriteDropped;
        dropped++;
      end
    end
    covered = writes.size();
  endfunction

  // flushes are answered once persisted or dropped
  function automatic void answer_flushes();
    while (pending_flush.size() > 0 && pending_flush[0] < covered) begin
      void'(pending_flush.pop_front());
      if (answer_requests) begin
        offer_q.push_back(new_slot(ClassResponse, AnswerMark, 32'(answered)));
        owed_in_queue++;
        answered++;
      end
    end
  endfunction

  function automatic bit fence_ready();
    return owed_in_queue == 0 && pending_flush.size() == 0;
  endfunction

  task automatic set_request_pace(pace_e mode, int percent = 100, int run_max = 16);
    req_pacer.mode = mode;
    req_pacer.percent = percent;
    req_pacer.run_max = run_max;
  endtask

  task automatic set_response_pace(pace_e mode, int percent = 100, int run_max = 16);
    rsp_pacer.mode = mode;
    rsp_pacer.percent = percent;
    rsp_pacer.run_max = run_max;
  endtask

  task automatic queue_slot(slot_t slot);
    offer_q.push_back(slot);
  endtask

  function automatic int owed();
    return owed_in_queue + pending_flush.size();
  endfunction

  initial begin
    req_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp_class = '0;
    rsp_data = '0;
    rsp_meta = '0;
    commit_ready = 1'b0;
    owed_in_queue = 0;
    stalled = 1'b0;
    commit_wait = 0;
    commit_armed = 1'b0;
    fence_applied = 1'b0;
    cycle = 0;
    delivered = 0;
    covered = 0;
    persisted = 0;
    dropped = 0;
    tokens = 0;
    fences = 0;
    cold_fences = 0;
    originated = 0;
    answered = 0;
    offered = 0;
    max_stall = 0;
    stall_cycles = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // A fence takes effect when first seen, because no slot is delivered
    // while it waits, and it is accepted once every owed response is out.
    if (commit_valid && (commit_fence || commit_cold) && !fence_applied) begin
      if (!commit_cold) cover_writes(delivered);
      drop_uncovered();
      answer_flushes();
      fence_applied = 1'b1;
    end

    // commit tokens, sampled before this cycle's deliveries
    if (commit_valid && commit_ready) begin
      tokens++;
      if (commit_cold) cold_fences++;
      else if (commit_fence) fences++;
      else cover_writes(delivered);
      fence_applied = 1'b0;
      stalled = 1'b0;
      answer_flushes();
    end

    // request stream
    if (req_valid && req_ready) begin
      slot_t slot;
      slot = '{cls: req_class, data: req_data, meta: req_meta, seq: req_seq};
      writes.push_back('{slot, WritePending});
      delivered++;
      if (req_class == ClassRequest && answer_requests) begin
        offer_q.push_back(new_slot(ClassResponse, AnswerMark, req_meta[31:0]));
        owed_in_queue++;
        answered++;
      end
      if (req_class == ClassFlush) begin
        pending_flush.push_back(delivered - 1);
        if (flush_stall) stalled = 1'b1;
      end
    end
    if (stalled) begin
      stall_cycles++;
      if (stall_cycles > max_stall) max_stall = stall_cycles;
    end else begin
      stall_cycles = 0;
    end
    req_ready <= !stalled && pace(req_pacer);

    // response stream, a presented slot is held until taken
    if (rsp_valid && rsp_ready) begin
      slot_t taken;
      taken = offer_q.pop_front();
      offered++;
      if (taken.meta[63:48] == AnswerMark) owed_in_queue--;
    end
    if (originate && offer_q.size() < 4) begin
      offer_q.push_back(new_slot(draw_class(), 16'h0, 32'(originated)));
      originated++;
    end
    if (!rsp_valid || rsp_ready) begin
      if (offer_q.size() > 0 && pace(rsp_pacer)) begin
        rsp_valid <= 1'b1;
        rsp_class <= offer_q[0].cls;
        rsp_data  <= offer_q[0].data;
        rsp_meta  <= offer_q[0].meta;
      end else begin
        rsp_valid <= 1'b0;
      end
    end

    // commit handshake with a random delay, fences wait for owed responses
    if (commit_valid && commit_ready) begin
      commit_ready <= 1'b0;
      commit_armed = 1'b0;
    end else if (commit_valid) begin
      if (!commit_armed) begin
        commit_armed = 1'b1;
        commit_wait  = $urandom_range(commit_delay_max, commit_delay_min);
      end
      if (commit_wait > 0) begin
        commit_wait--;
        commit_ready <= 1'b0;
      end else begin
        commit_ready <= (commit_fence || commit_cold) ? fence_ready() : !commit_hold;
      end
    end else begin
      commit_armed = 1'b0;
      commit_ready <= commit_eager;
    end
  end

endmodule
