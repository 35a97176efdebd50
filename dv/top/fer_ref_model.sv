module fer_ref_model
  import fer_ref_pkg::*;
#(
    parameter int SLOT_DEPTH = 128,
    // cycles before viral or reset in which an accepted slot can miss its flit
    parameter int ViralLossWindow = 6,
    parameter int ResetLossWindow = 12,
    // cycles after a reset in which the host may still leave sync on a
    // message the block sent before it
    parameter int StaleHandshakeWindow = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                      req_valid,
    input logic                      req_ready,
    input class_t                    req_class,
    input logic   [SlotDataBits-1:0] req_data,
    input logic   [SlotMetaBits-1:0] req_meta,
    input seq_t                      req_seq,

    input logic                      rsp_valid,
    input logic                      rsp_ready,
    input class_t                    rsp_class,
    input logic   [SlotDataBits-1:0] rsp_data,
    input logic   [SlotMetaBits-1:0] rsp_meta,

    input logic commit_valid,
    input logic commit_ready,
    input seq_t commit_seq,
    input logic commit_fence,
    input logic commit_cold,

    input logic viral
);

  typedef struct {
    slot_t slot;
    int    flit_index;
    int    activation;
  } req_entry_t;

  typedef struct {
    slot_t  slot;
    longint accept_cycle;
    bit     may_lose;
  } host_entry_t;

  typedef struct {
    seq_t seq;
    int   activation;
    bit   viral;
    int   slots;
  } host_flit_t;

  localparam int MaxErrors = 20;

  longint cycle;
  longint reset_cycle;
  int errors;

  // host to media
  host_flit_t host_flits[$];
  bit host_seq_known;
  seq_t host_next_seq;
  req_entry_t expect_req[$];
  int in_queue[NumClasses];
  int delivered;
  int delivered_class[NumClasses];
  int dropped_req;
  logic [SlotMetaBits-1:0] dropped_meta[$];
  seq_t last_delivered_seq;
  bit any_delivered;
  int last_delivered_index;
  int max_delivered_index;

  // media to host
  host_entry_t expect_host[$];
  int accepted_rsp;
  int discarded_rsp;
  int lost_rsp;
  int received_host;
  int received_class[NumClasses];

  // episodes and fences
  int host_activation;
  bit host_is_active;
  int cut_activation;
  bit fence_done;
  bit cold_expected;
  bit bring_up;
  int episodes;
  int fences;
  int cold_fences;
  int tokens;
  int last_fence_index;
  int episode_flits;
  seq_t last_fence_seq;
  int trigger_first;
  int trigger_last;
  int trigger_activation;
  bit trigger_expected;
  bit early_trigger_ok;
  bit viral_q;
  int restarts;
  int unpredicted_restarts;
  int unseen_activations;
  bit block_active_seen;
  int unseen_activation;
  bit viral_fell_since_fence;
  bit last_control_bad;
  bit activation_started;

  // commit tokens
  bit token_open;
  seq_t token_seq;
  logic token_fence;
  logic token_cold;
  seq_t seq_before;
  int delivered_before;
  int delivered_at_token;

  // credits
  bit credits_tracked;
  bit credit_fault;
  int owned[NumClasses];
  int owned_known[NumClasses];
  bit owned_set;
  int owned_before[NumClasses];
  bit owned_before_set;
  longint owned_since;
  int returned_since[NumClasses];
  int growth[NumClasses];
  int delivered_since[NumClasses];
  int credit_checks;

  // The block's receive credits, kept by the rules from its frozen grant: a
  // free is withheld while its class owns more than its limit, one growth
  // step a cycle, and every module flit carries what was pending before the
  // cycle in which it was formed.
  localparam int CreditLog = 1024;
  localparam int VerdictDelay = 6;
  localparam int ApplyDelay = 2;
  localparam int MaxReturn = 255;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    longint      written;
  } apb_write_t;

  bit rx_on;
  bit rx_grant_known;
  longint rx_start;
  longint rx_done;
  int rx_owned[NumClasses];
  int rx_limit[NumClasses];
  int rx_shadow[NumClasses];
  apb_write_t apb_writes[$];
  bit commit_waiting;
  longint commit_written;
  bit limits_due;
  longint limits_from;
  int limits_next[NumClasses];

  // A verdict is unseen from the first host flit on a new map until a slot
  // of it or of a later flit is delivered, because the block's reader may
  // be waiting at that boundary.
  typedef struct {
    longint cycle;
    bit     unseen;
  } verdict_t;

  typedef struct {
    flit_t      flit;
    bit         clean;
    logic [7:0] map;
    longint     arrival;
  } held_flit_t;

  localparam int HeldFlits = 1024;
  // A held flit is placed by its words on the transmit pins, which the timing
  // monitor keeps for 2,048 cycles, so a hold that reaches further back than
  // this is dropped as one that overflows.
  localparam int HeldReach = 2048 - 128;

  verdict_t verdicts[$];
  logic [7:0] arrival_map;
  bit switch_unseen;
  int switch_first;
  bit holding;
  bit held_writes;
  held_flit_t held[$];
  bit limits_unknown;
  longint pending_made[NumClasses];
  longint returns_seen[NumClasses];
  longint log_cycle[CreditLog];
  int log_free[CreditLog];
  int log_limit[CreditLog][NumClasses];
  longint pending_at[CreditLog][NumClasses];
  int last_block_grant[NumClasses];
  bit last_block_grant_known;
  int prev_module_width;
  seq_t prev_module_seq;
  bit prev_module_known;
  int return_checks;
  int return_errors;

  // Clean block flits whose returns are not checked. The first three
  // reasons are faults that the credit rules allow for, and any other is an
  // error.
  typedef enum int {
    UnplacedAfterLoss,
    UnplacedPastHistory,
    UnplacedCommitUnseen,
    UnplacedError,
    UnplacedReasons
  } unplaced_e;

  localparam longint FormedNotSent = -1;
  localparam longint FormedPastHistory = -2;

  int returns_unplaced[UnplacedReasons];

  // lane switch, seen from the host's end of the link
  typedef struct {
    logic [7:0] map;
    int         last_index;
    int         copies;
    int         rejects;
  } window_request_t;

  bit switch_open;
  logic [7:0] switch_module_from;
  logic [7:0] switch_host_from;
  logic [7:0] switch_to;
  bit switch_module_moved;
  window_request_t window_request[seq_t];
  int window_rejects_owed[seq_t];
  bit window_ignored[seq_t];
  int window_checked;

  // module transmit flits
  bit module_seq_known;
  seq_t module_next_seq;
  int module_flits;
  int module_payload_slots;
  int module_slot_capacity;
  int lanes_lost_at;

  function automatic void fail(string text);
    errors++;
    $error("model: %s", text);
    if (errors >= MaxErrors) $fatal(1, "model: %0d errors, stopping", errors);
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    delivered = 0;
    host_seq_known = 1'b0;
    dropped_req = 0;
    last_delivered_seq = '0;
    any_delivered = 1'b0;
    last_delivered_index = -1;
    max_delivered_index = -1;
    accepted_rsp = 0;
    discarded_rsp = 0;
    lost_rsp = 0;
    received_host = 0;
    host_activation = 0;
    host_is_active = 1'b0;
    cut_activation = 0;
    fence_done = 1'b1;
    cold_expected = 1'b1;
    bring_up = 1'b1;
    episodes = 0;
    fences = 0;
    cold_fences = 0;
    tokens = 0;
    last_fence_index = -1;
    episode_flits = 0;
    last_fence_seq = '0;
    trigger_expected = 1'b0;
    early_trigger_ok = 1'b0;
    viral_q = 1'b0;
    restarts = 0;
    unpredicted_restarts = 0;
    unseen_activations = 0;
    block_active_seen = 1'b0;
    unseen_activation = -1;
    viral_fell_since_fence = 1'b1;
    last_control_bad = 1'b0;
    activation_started = 1'b0;
    token_open = 1'b0;
    delivered_at_token = 0;
    credits_tracked = 1'b0;
    credit_fault = 1'b0;
    owned_set = 1'b0;
    owned_before_set = 1'b0;
    owned_since = 0;
    credit_checks = 0;
    rx_on = 1'b0;
    rx_grant_known = 1'b0;
    rx_start = 0;
    rx_done = 0;
    commit_waiting = 1'b0;
    commit_written = 0;
    limits_due = 1'b0;
    limits_from = 0;
    arrival_map = '0;
    switch_unseen = 1'b0;
    switch_first = 0;
    holding = 1'b0;
    held_writes = 1'b0;
    limits_unknown = 1'b0;
    last_block_grant_known = 1'b0;
    prev_module_width = 0;
    prev_module_seq = '0;
    prev_module_known = 1'b0;
    return_checks = 0;
    return_errors = 0;
    foreach (returns_unplaced[reason]) returns_unplaced[reason] = 0;
    foreach (log_cycle[i]) log_cycle[i] = -1;
    for (int c = 0; c < NumClasses; c++) begin
      rx_limit[c] = default_limit(SLOT_DEPTH, c);
      rx_shadow[c] = rx_limit[c];
      rx_owned[c] = 0;
      pending_made[c] = 0;
      returns_seen[c] = 0;
    end
    switch_open = 1'b0;
    window_checked = 0;
    module_seq_known = 1'b0;
    module_flits = 0;
    module_payload_slots = 0;
    module_slot_capacity = 0;
    lanes_lost_at = -1;
    for (int c = 0; c < NumClasses; c++) begin
      in_queue[c] = 0;
      delivered_class[c] = 0;
      received_class[c] = 0;
      returned_since[c] = 0;
      delivered_since[c] = 0;
      owned[c] = 0;
    end
  end

  // host flits, as sent by the host

  function automatic void host_sent(flit_t flit);
    flit_fields_t fields;
    host_flit_t record;
    int index;
    bit bad;
    fields = decode_flit(flit);
    index = host_flits.size();
    record.seq = fields.seq;
    record.activation = host_activation;
    record.viral = fields.viral;
    record.slots = 0;

    // a bad flit sent on an active link is the trigger of the next episode
    bad = !crc_good(flit) || fields.kind == 2'd3 || (host_seq_known && fields.seq != host_next_seq);
    if (bad && host_is_active && fence_done && !trigger_expected && !viral_q && !bring_up)
      expect_trigger(index, index);
    if (bad) credit_fault = 1'b1;
    host_seq_known = 1'b1;
    host_next_seq  = fields.seq + 1'b1;

    // The first NOP or payload flit after a lost control flit of the host's
    // resync reaches a module still in sync at a sequence it was not
    // announced, so the module restarts containment and drops this activation.
    // Such a flit was built in the active state even when the host has left
    // it again by the time its last word is sent.
    if (fields.kind != FlitControl && !fields.viral && !activation_started && viral_q && fence_done
        && last_control_bad) begin
      restarts++;
      episode_flits = index;
      cut_activation = host_activation;
      fence_done = 1'b0;
    end
    if (fields.kind == FlitControl) last_control_bad = !crc_good(flit);
    else if (!fields.viral) activation_started = 1'b1;

    // after the fence, flits of the activation that was cut are dropped, and
    // so are the slots of a bad flit, reserved type included
    if ((fields.kind == FlitPayload || fields.kind == 2'd3) && !fields.viral) begin
      for (int k = 0; k < SlotsPerFlit; k++) begin
        if (fields.slot_valid[k]) begin
          record.slots++;
          if (bad || (fence_done && host_activation <= cut_activation)) begin
            dropped_req++;
            dropped_meta.push_back(flit_slot(flit, k).meta);
          end else begin
            expect_req.push_back('{flit_slot(flit, k), index, host_activation});
            in_queue[flit[18+2*k+:2]]++;
          end
        end
      end
    end
    host_flits.push_back(record);
  endfunction

  function automatic int host_flit_count();
    return host_flits.size();
  endfunction

  // the first bad flit is one of the host flits first to last
  function automatic void expect_trigger(int first, int last);
    trigger_expected = 1'b1;
    credit_fault = 1'b1;
    trigger_first = early_trigger_ok ? 0 : first;
    trigger_last = last;
    trigger_activation = host_activation;
  endfunction

  // While a fault that the model cannot place (a lane fault or a software
  // request) is open, the block may trigger on any flit before the bad one.
  function automatic void allow_early_trigger(bit on);
    early_trigger_ok = on;
    if (on && trigger_expected) trigger_first = 0;
  endfunction

  // An activation of the host that ends while the block is still in sync
  // is taken by the block only if it leaves sync on one of its flits. If no
  // slot of it has been delivered when the next activation starts, the
  // block never took it and its slots are dropped.
  // expected slots of one activation, or of every activation up to it
  function automatic void drop_requests(int activation, bit earlier_too);
    req_entry_t keep[$];
    foreach (expect_req[i]) begin
      if (expect_req[i].activation == activation
          || (earlier_too && expect_req[i].activation < activation)) begin
        in_queue[expect_req[i].slot.cls]--;
        dropped_req++;
        dropped_meta.push_back(expect_req[i].slot.meta);
      end else begin
        keep.push_back(expect_req[i]);
      end
    end
    expect_req = keep;
  endfunction

  function automatic void drop_unseen_activation();
    drop_requests(unseen_activation, 1'b0);
    unseen_activations++;
    unseen_activation = -1;
  endfunction

  function automatic void set_host_state(bit active);
    if (!active && host_is_active && !block_active_seen) unseen_activation = host_activation;
    if (active && !host_is_active && unseen_activation >= 0) drop_unseen_activation();
    if (active && !host_is_active) begin
      block_active_seen = 1'b0;
      host_activation++;
      activation_started = 1'b0;

      // the module triggered again before the host left sync, so every flit
      // of this activation comes after its last clean sequence, also when the
      // module has already entered sync again and drops them there
      if (viral_q && (!fence_done || host_left_earlier_sync())) cut_activation = host_activation;

      // a handshake finished just before a reset of the block is no fault
      if (cold_expected && cycle - reset_cycle > StaleHandshakeWindow)
        fail("link active before the cold fence was accepted");
      credits_tracked = 1'b0;
    end
    if (!active && host_is_active) begin
      foreach (expect_host[i]) expect_host[i].may_lose = 1'b1;
      credits_tracked = 1'b0;
    end
    host_is_active = active;
  endfunction

  // media request stream

  function automatic void deliver(slot_t slot);
    req_entry_t entry;
    delivered++;
    delivered_class[slot.cls]++;
    delivered_since[slot.cls]++;
    if (expect_req.size() == 0) begin
      fail($sformatf("unexpected slot on the request stream: %s", slot_text(slot)));
      return;
    end
    entry = expect_req.pop_front();
    in_queue[entry.slot.cls]--;
    if (switch_unseen && entry.flit_index >= switch_first) switch_seen();
    if (entry.activation == unseen_activation) unseen_activation = -1;
    if (entry.slot !== slot) begin
      fail($sformatf(
           "request stream slot %0d is %s, expected %s (host flit %0d)",
           delivered,
           slot_text(
               slot
           ),
           slot_text(
               entry.slot
           ),
           entry.flit_index
           ));
    end
    if (trigger_expected && entry.activation <= trigger_activation
        && entry.flit_index >= trigger_last) begin
      fail($sformatf(
           "slot of host flit %0d delivered, at or after the bad flit (%0d to %0d)",
           entry.flit_index,
           trigger_first,
           trigger_last
           ));
    end
    last_delivered_seq = slot.seq;
    last_delivered_index = entry.flit_index;
    any_delivered = 1'b1;
    if (entry.flit_index > max_delivered_index) max_delivered_index = entry.flit_index;
  endfunction

  // The flit of the last clean sequence is searched among the flits sent
  // before the episode began. The host goes on sending while a fence waits,
  // for any time, and a later flit can carry the same sequence.
  function automatic int fence_index(seq_t seq);
    for (int i = episode_flits - 1; i >= 0; i--) begin
      if (host_flits[i].activation <= cut_activation && host_flits[i].seq == seq) return i;
    end
    return -1;
  endfunction

  function automatic void check_fence(seq_t seq, string when);
    int index;
    index = fence_index(seq);
    if (index < 0) begin
      fail($sformatf("fence %s at sequence %0d, which the host never sent up to activation %0d",
                     when, seq, cut_activation));
      for (int i = host_flits.size() - 1; i >= 0; i--)
        if (host_flits[i].seq == seq) begin
          $display("model: host flit %0d has that sequence, in activation %0d", i,
                   host_flits[i].activation);
          break;
        end
      return;
    end
    foreach (expect_req[i]) begin
      if (expect_req[i].activation <= cut_activation && expect_req[i].flit_index <= index) begin
        fail($sformatf(
             "fence %s at %0d while a slot of host flit %0d (seq %0d) is undelivered",
             when,
             seq,
             expect_req[i].flit_index,
             expect_req[i].slot.seq
             ));
        break;
      end
    end
    if (max_delivered_index > index && host_flits[max_delivered_index].activation <= cut_activation)
      fail($sformatf(
           "fence at %0d (host flit %0d of %0d) but a slot of host flit %0d (seq %0d) was delivered",
           seq,
           index,
           host_flits.size(),
           max_delivered_index,
           host_flits[max_delivered_index].seq
           ));
    if (trigger_expected && (index + 1 < trigger_first || index + 1 > trigger_last))
      fail($sformatf(
           "fence at host flit %0d (seq %0d), the bad flit was one of %0d to %0d",
           index,
           seq,
           trigger_first,
           trigger_last
           ));
  endfunction

  // A second fence while viral has stayed high is a restart in sync. When
  // the control flit the block missed was lost in the channel, the model
  // has not predicted it, and the host's activation since then is cut.
  function automatic void restart_seen();
    if (!fence_done || viral_fell_since_fence) return;
    restarts++;
    unpredicted_restarts++;
    episode_flits = host_flits.size();
    cut_activation = host_activation;
    fence_done = 1'b0;
  endfunction

  function automatic void purge_cut();
    drop_requests(cut_activation, 1'b1);
  endfunction

  function automatic void fence_accepted(seq_t seq);
    int index;
    index = fence_index(seq);
    check_fence(seq, "accepted");
    fences++;
    last_fence_index = index;
    last_fence_seq   = seq;
    purge_cut();
    fence_done = 1'b1;
    viral_fell_since_fence = 1'b0;
    trigger_expected = 1'b0;
  endfunction

  // media response stream, slots for the host

  function automatic longint host_slot(slot_t slot);
    received_host++;
    received_class[slot.cls]++;
    while (expect_host.size() > 0) begin
      host_entry_t head;
      head = expect_host[0];
      if (head.slot.cls == slot.cls && head.slot.data == slot.data && head.slot.meta == slot.meta)
      begin
        void'(expect_host.pop_front());
        return head.accept_cycle;
      end
      if (!head.may_lose) break;
      void'(expect_host.pop_front());
      lost_rsp++;
    end
    if (expect_host.size() == 0) fail($sformatf("host received an unexpected %s", slot_text(slot)));
    else
      fail($sformatf(
           "host received %s, expected %s accepted in cycle %0d",
           slot_text(
               slot
           ),
           slot_text(
               expect_host[0].slot
           ),
           expect_host[0].accept_cycle
           ));
    return -1;
  endfunction

  // module flits as received by the host, with what the host took from them

  function automatic void module_flit(flit_t flit, bit clean, bit returns_taken);
    flit_fields_t fields;
    fields = decode_flit(flit);
    if (lanes_lost_at >= 0 && module_flits >= lanes_lost_at) begin
      module_seq_known = 1'b0;
      lanes_lost_at = -1;
    end
    module_flits++;
    if (!clean) begin
      module_seq_known = 1'b0;
      return;
    end
    if (module_seq_known && fields.seq != module_next_seq)
      fail($sformatf("module flit sequence %0d, expected %0d", fields.seq, module_next_seq));
    module_seq_known = 1'b1;
    module_next_seq  = fields.seq + 1'b1;
    case (fields.kind)
      FlitNop: if (fields.slot_valid != '0) fail($sformatf("nop flit %0d has slots", fields.seq));
      FlitPayload: begin
        if (fields.slot_valid == '0) fail($sformatf("payload flit %0d has no slot", fields.seq));
        for (int k = 0; k < SlotsPerFlit; k++) begin
          if (fields.slot_valid[k] && fields.slot_class[k] >= NumClasses)
            fail($sformatf("flit %0d slot %0d has class %0d", fields.seq, k, fields.slot_class[k]));
        end
      end
      FlitControl: ;
      default: fail($sformatf("module flit %0d has type %0d", fields.seq, fields.kind));
    endcase
    if (fields.kind != FlitControl) begin
      module_slot_capacity += SlotsPerFlit;
      module_payload_slots += $countones(fields.slot_valid);
    end
    if (returns_taken && fields.kind != FlitControl)
      for (int c = 0; c < NumClasses; c++) returned_since[c] += fields.credit_return[c];
  endfunction

  // A switch is in progress at the module from the grant until its own
  // transmitter has switched and its receive map is the new map. A host
  // request that the host sends after a module flit on the new map reached
  // it, and at least two flits before its own first flit on that map, reaches
  // the module inside that window. A request for another map is then
  // rejected in one flit per copy, and one for the new map gets no answer.
  // Later requests are not predicted, because the window closes a few
  // cycles after the host's switch marker arrives.

  function automatic void switch_begin(logic [7:0] module_from, logic [7:0] host_from,
                                      logic [7:0] to);
    if (switch_open && switch_to == to) return;
    switch_open = 1'b1;
    switch_module_from = module_from;
    switch_host_from = host_from;
    switch_to = to;
    switch_module_moved = 1'b0;
    window_request.delete();
  endfunction

  function automatic bit in_window();
    return switch_open && switch_module_moved;
  endfunction

  // The host's first flit on the new map settles which requests were
  // inside, and ends the switch as far as the model goes.
  function automatic void window_close(int index);
    foreach (window_request[number]) begin
      int expected;
      if (window_request[number].last_index > index - 2) continue;
      expected = window_request[number].map == switch_to ? 0 : window_request[number].copies;
      window_checked++;
      if (window_request[number].rejects > expected)
        fail($sformatf(
             "host request %0d for %b in the switch window rejected %0d times, expected %0d",
             number,
             window_request[number].map,
             window_request[number].rejects,
             expected
             ));
      else if (window_request[number].rejects < expected)
        window_rejects_owed[number] = expected - window_request[number].rejects;
      if (expected == 0) window_ignored[number] = 1'b1;
    end
    window_request.delete();
    switch_open = 1'b0;
  endfunction

  // a recovery remap ended the switch
  function automatic void switch_abandon();
    switch_open = 1'b0;
    window_request.delete();
  endfunction

  // host flits as sent, with the map they were sent on
  function automatic void switch_host_flit(flit_t flit, logic [7:0] map, logic [7:0] module_map);
    flit_fields_t fields;
    int index;
    if (!crc_good(flit)) return;
    fields = decode_flit(flit);
    index  = host_flits.size() - 1;
    if (fields.opcode == 4'd2) switch_begin(module_map, map, fields.lane_map);
    if (!switch_open) return;
    if (map == switch_to && map != switch_host_from) begin
      window_close(index);
      return;
    end
    if (map != switch_to && map != switch_host_from) begin
      switch_abandon();
      return;
    end
    if (fields.opcode == 4'd1 && in_window()) begin
      seq_t number;
      number = fields.switch_seq;
      if (!window_request.exists(number)) window_request[number] = '{fields.lane_map, index, 0, 0};
      window_request[number].last_index = index;
      window_request[number].copies++;
    end
  endfunction

  // clean module flits as the host received them, with the map it received on
  function automatic void switch_module_flit(flit_t flit, logic [7:0] map, logic [7:0] host_map);
    flit_fields_t fields;
    seq_t number;
    fields = decode_flit(flit);
    number = fields.switch_seq;

    // a cold start of the block ends its switch
    if (fields.kind == FlitControl && fer_tb_pkg::get_resync(flit).cold_start) switch_abandon();
    if (fields.opcode == 4'd2) switch_begin(map, host_map, fields.lane_map);
    if (switch_open && map != switch_to && map != switch_module_from) switch_abandon();
    if (switch_open && map == switch_to && map != switch_module_from) begin
      switch_module_moved = 1'b1;

      // the host already sent on the new map, so the block has no window
      if (switch_host_from == switch_to) switch_open = 1'b0;
    end
    if (in_window() && fields.opcode == 4'd1)
      fail($sformatf("module asked for %b while its switch to %b was in progress", fields.lane_map,
                     switch_to));
    if (in_window() && fields.opcode == 4'd2 && fields.lane_map != switch_to)
      fail($sformatf("module granted %b while its switch to %b was in progress", fields.lane_map,
                     switch_to));
    if (fields.opcode != 4'd3) return;
    if (window_request.exists(number)) begin
      window_request[number].rejects++;
    end else if (window_rejects_owed.exists(number)) begin
      window_rejects_owed[number]--;
      if (window_rejects_owed[number] == 0) window_rejects_owed.delete(number);
    end else if (window_ignored.exists(number)) begin
      fail($sformatf("module rejected request %0d for the map it was switching to", number));
    end
  endfunction

  // The map a side comes up on from the lanes that locked in bring-up: all
  // of them, or else the recovery map of four. Every window count is zero
  // before the first adoption, so lane health picks the four lowest-numbered
  // locked lanes. With fewer than four the link stays down.
  function automatic logic [7:0] bring_map(logic [7:0] usable, logic [7:0] full);
    logic [7:0] map;
    if (usable == full) return full;
    map = '0;
    for (int lane = 0; lane < 8 && $countones(map) < 4; lane++) if (usable[lane]) map[lane] = 1'b1;
    return $countones(map) == 4 ? map : '0;
  endfunction

  // the host lost lock on a lane, so the next flit it frames may be any
  function automatic void module_lanes_lost();
    module_seq_known = 1'b0;
  endfunction

  // The host lost its alignment after it had received this many flits. The
  // glue that hands over the flits runs in another process, so flits
  // received before the loss may still be on their way.
  function automatic void module_lanes_lost_after(int received);
    if (module_flits >= received) module_seq_known = 1'b0;
    else lanes_lost_at = received;
  endfunction

  // credits: host credits, slots in flight or held, and credits freed but not
  // yet back at the host add up to what the class owns
  // slots the host has sent in its current activation and the block has not delivered
  function automatic int queued(int cls);
    int count;
    count = 0;
    foreach (expect_req[i])
    if (expect_req[i].activation == host_activation && expect_req[i].slot.cls == cls) count++;
    return count;
  endfunction

  // the host has just become active: what it holds now is what each class owns
  // Conservation holds only while no fault is outstanding, so the check stops
  // at a bad flit or a reset and starts again when the host next becomes active.
  function automatic void check_credits(int credits[NumClasses], bit baseline);
    if (baseline) begin
      credits_tracked = 1'b0;
      credit_fault = 1'b0;
    end
    if (!credits_tracked && !baseline) return;
    if (credit_fault) return;
    if (!credits_tracked) begin
      for (int c = 0; c < NumClasses; c++) begin
        owned[c] = credits[c] + queued(c);
        returned_since[c] = 0;
        delivered_since[c] = 0;
        growth[c] = 0;
      end
      if (host_left_earlier_sync()) begin
        int total;
        total = 0;
        for (int c = 0; c < NumClasses; c++) total += owned[c];
        if (total > SLOT_DEPTH)
          fail($sformatf("classes own %0d credits of %0d", total, SLOT_DEPTH));
        if (owned_before_set)
          for (int c = 0; c < NumClasses; c++)
          if (owned[c] != owned_before[c])
            fail($sformatf(
                 "class %0d owns %0d credits after a resync the block has left again, expected %0d",
                 c,
                 owned[c],
                 owned_before[c]
                 ));
      end else if (owned_set) begin
        for (int c = 0; c < NumClasses; c++)
        if (owned[c] != owned_known[c])
          fail($sformatf(
               "class %0d owns %0d credits after resync, expected %0d", c, owned[c], owned_known[c]
               ));
      end else begin
        int total;
        total = 0;
        for (int c = 0; c < NumClasses; c++) total += owned[c];
        if (total > SLOT_DEPTH)
          fail($sformatf("classes own %0d credits of %0d", total, SLOT_DEPTH));
        owned_known = owned;
        owned_set   = 1'b1;
      end
      credits_tracked = 1'b1;
      return;
    end
    for (int c = 0; c < NumClasses; c++) begin
      int sum;
      int held;
      held = queued(c);
      sum  = credits[c] + held + delivered_since[c] - returned_since[c];
      if (delivered_since[c] + growth[c] < returned_since[c])
        fail($sformatf(
             "class %0d: %0d credits returned for %0d freed",
             c,
             returned_since[c],
             delivered_since[c]
             ));
      else if (sum != owned[c])
        fail($sformatf(
             "class %0d credits: host %0d + queued %0d + unreturned %0d = %0d, owns %0d",
             c,
             credits[c],
             held,
             delivered_since[c] - returned_since[c],
             sum,
             owned[c]
             ));
    end
    credit_checks++;
  endfunction

  // a new partition, owned from the next resync on
  function automatic void set_owned(int limits[NumClasses]);
    owned_known = limits;
    owned_set   = 1'b1;
  endfunction

  // The block entered sync in cycle at with a grant frozen at these limits.
  // The host can still leave the sync period before it, on a control flit
  // the block sent before it triggered again, so that grant is kept too.
  function automatic void sync_entered(int limits[NumClasses], longint at);
    owned_before = owned_known;
    owned_before_set = owned_set;
    owned_since = at;
    set_owned(limits);
  endfunction

  // The host leaves sync on the last clean control flit it received. That
  // flit belongs to an earlier sync period if its first word was on the
  // transmit pins before the block last entered sync.
  function automatic bit host_left_earlier_sync();
    for (int i = tb_fer_link.u_host.recv_flit_q.size() - 1; i >= 0; i--) begin
      fer_tb_pkg::recv_flit_t record;
      longint sent;
      record = tb_fer_link.u_host.recv_flit_q[i];
      if (record.verdict == fer_tb_pkg::VERDICT_UNCORRECTABLE
          || record.verdict == fer_tb_pkg::VERDICT_CRC
          || decode_flit(record.flit).kind != FlitControl)
        continue;
      sent = module_flit_sent(record.flit, record.map);
      return sent >= 0 && sent < owned_since;
    end
    return 1'b0;
  endfunction

  // A class whose limit grew while the host was still in sync grows by the
  // rules from the block's leave, so later limits add to the allowance and
  // do not replace it.
  function automatic void allow_growth(int limits[NumClasses]);
    for (int c = 0; c < NumClasses; c++)
    if (limits[c] > owned[c] + growth[c]) growth[c] = limits[c] - owned[c];
  endfunction

  // A repartition in the active state keeps the sum checked above, because a
  // withheld credit leaves the class and the freed count alike. A class that
  // grows is returned credits that no slot freed, up to its new limit.
  function automatic void repartition(int limits[NumClasses]);
    allow_growth(limits);
    set_owned(limits);
  endfunction

  function automatic int pending_requests();
    return expect_req.size();
  endfunction

  function automatic int pending_host(bit count_may_lose);
    int count;
    count = 0;
    foreach (expect_host[i]) if (count_may_lose || !expect_host[i].may_lose) count++;
    return count;
  endfunction

  function automatic void final_check();
    if (expect_req.size() > 0)
      fail($sformatf(
           "%0d slots never reached the request stream, first %s of host flit %0d",
           expect_req.size(),
           slot_text(
               expect_req[0].slot
           ),
           expect_req[0].flit_index
           ));
    if (pending_host(0) > 0) fail($sformatf("%0d slots never reached the host", pending_host(0)));
    if (token_open) fail("a commit token is still waiting");
    if (trigger_expected) fail("an expected containment never fenced");
    foreach (window_rejects_owed[number])
      fail($sformatf("host request %0d in the switch window was never rejected", number));
  endfunction

  // block receive credits

  // APB writes as they complete, in cycle w of their access phase; each
  // takes effect at the end of that cycle
  function automatic void apb_write_seen(logic [11:0] addr, logic [31:0] data, longint written);
    apb_writes.push_back('{addr, data, written});
  endfunction

  // Cycle 0 of host flit index at the block's pins, on the map it was sent
  // on. Its verdict follows 6 cycles later if the block frames it. At a map
  // change the block's reader can wait for the next boundary and lose every
  // flit until containment, and the ports show no verdict either way.
  function automatic void host_flit_arrived(int index, longint last_word, logic [7:0] map);
    if (arrival_map != '0 && map != arrival_map) begin
      switch_unseen = 1'b1;
      switch_first  = index;
    end
    arrival_map = map;
    verdicts.push_back('{last_word + VerdictDelay, switch_unseen});
    while (verdicts.size() > 256) void'(verdicts.pop_front());
  endfunction

  // A slot of a flit on the new map was delivered, so the reader took the
  // boundary and gave a verdict on every flit since it.
  function automatic void switch_seen();
    held_flit_t replay[$];
    switch_unseen = 1'b0;
    foreach (verdicts[i]) verdicts[i].unseen = 1'b0;
    if (!holding) return;
    holding = 1'b0;
    if (held.size() > 0 && cycle - held[0].arrival > HeldReach) begin
      hold_dropped();
      return;
    end
    replay = held;
    held.delete();
    foreach (replay[i]) module_flit_check(replay[i].flit, replay[i].clean, replay[i].map);
  endfunction

  // The block raised viral or was reset before the verdict was seen, so it
  // may have applied the commit later. The held flits are not checked, and
  // limits written meanwhile leave the applied limits unknown.
  function automatic void hold_refuted();
    if (rx_on || held.size() > 0) hold_dropped();
    if (held_writes) limits_unknown = 1'b1;
    holding = 1'b0;
  endfunction

  // The held flits still pass through with the check off, because their
  // sequence and the grant of a control flit are needed later.
  function automatic void hold_dropped();
    held_flit_t replay[$];
    returns_unplaced[UnplacedCommitUnseen]++;
    $display("model: cycle %0d, %0d held module flits not checked, %s", cycle, held.size(),
             unplaced_name(UnplacedCommitUnseen));
    rx_credit_stop();
    replay = held;
    held.delete();
    foreach (replay[i]) module_flit_check(replay[i].flit, replay[i].clean, replay[i].map);
  endfunction

  // a hold still open at the end of the run is counted as unchecked
  function automatic void returns_close();
    if (holding && (rx_on || held.size() > 0)) hold_dropped();
    holding = 1'b0;
  endfunction

  function automatic bit shadow_fits();
    int total;
    total = 0;
    for (int c = 0; c < NumClasses; c++) total += rx_shadow[c];
    return total <= SLOT_DEPTH;
  endfunction

  // Limits in force in this cycle. A commit is applied in the first cycle
  // after its access phase with a verdict, or in the next cycle while the
  // block is not active, with the shadow values of that cycle, and decides
  // withholding and growth from two cycles after that.
  // When that verdict is unseen, the commit is applied there all the same,
  // and the module flits received from then on are held unchecked until a
  // delivery shows that the block took the boundary, or are dropped from
  // the check when it raises viral first.
  function automatic void limit_cycle(bit active);
    if (commit_waiting && !active) begin
      commit_waiting = 1'b0;
      limits_due = 1'b1;
      limits_from = commit_written + 1 + ApplyDelay;
      limits_next = shadow_fits() ? rx_shadow : rx_limit;
      limits_unknown = 1'b0;
    end
    if (commit_waiting) begin
      int first;
      first = -1;
      foreach (verdicts[i])
      if (verdicts[i].cycle > commit_written && verdicts[i].cycle <= cycle
          && (first < 0 || verdicts[i].cycle < verdicts[first].cycle))
        first = i;
      if (first >= 0) begin
        commit_waiting = 1'b0;
        limits_due = 1'b1;
        limits_from = verdicts[first].cycle + ApplyDelay;
        limits_next = shadow_fits() ? rx_shadow : rx_limit;
        if (verdicts[first].unseen && !holding) begin
          holding = 1'b1;
          held_writes = 1'b0;
          if (rx_on)
            $display("model: cycle %0d, module flits held, limit commit of cycle %0d at %s",
                     cycle, commit_written, "a verdict not yet seen");
        end
        if (!holding) limits_unknown = 1'b0;
      end
    end
    if (limits_due && cycle >= limits_from) begin
      limits_due = 1'b0;
      rx_limit   = limits_next;
    end
    while (apb_writes.size() > 0 && apb_writes[0].written <= cycle) begin
      apb_write_t write;
      write = apb_writes.pop_front();
      for (int c = 0; c < NumClasses; c++)
      if (write.addr == RegLimit + 12'(4 * c)) begin
        rx_shadow[c] = int'(write.data);
        if (holding) held_writes = 1'b1;
      end
      if (write.addr == RegCommand && write.data[2] && !commit_waiting) begin
        commit_waiting = 1'b1;
        commit_written = write.written;
      end
    end
  endfunction

  // one cycle of withholding and growth, on the counts at its start
  function automatic void credit_step(longint at);
    int slot;
    int start_owned[NumClasses];
    int total;
    slot = int'(at % CreditLog);
    start_owned = rx_owned;
    total = 0;
    for (int c = 0; c < NumClasses; c++) total += start_owned[c];
    if (log_free[slot] >= 0) begin
      if (start_owned[log_free[slot]] > log_limit[slot][log_free[slot]]) rx_owned[log_free[slot]]--;
      else pending_made[log_free[slot]]++;
    end
    if (total < SLOT_DEPTH)
      for (int c = 0; c < NumClasses; c++)
      if (start_owned[c] < log_limit[slot][c]) begin
        rx_owned[c]++;
        pending_made[c]++;
        break;
      end
    for (int c = 0; c < NumClasses; c++) pending_at[slot][c] = pending_made[c];
    rx_done = at;
  endfunction

  function automatic void rx_credit_cycle(bit active, bit free, class_t free_class);
    int slot;
    limit_cycle(active);
    slot = int'(cycle % CreditLog);
    log_cycle[slot] = cycle;
    log_free[slot] = free ? int'(free_class) : -1;
    for (int c = 0; c < NumClasses; c++) log_limit[slot][c] = rx_limit[c];
    if (rx_on && rx_grant_known) credit_step(cycle);
  endfunction

  // The block leaves sync owning its frozen grant with nothing pending. The
  // grant is known from its last control flit once that reaches the host,
  // and the cycles since are then run again from the log. A flit formed in
  // the first cycle with viral low carries what was pending at the end of
  // the cycle before, which is nothing.
  function automatic void rx_credit_start();
    if (limits_unknown) begin
      returns_unplaced[UnplacedCommitUnseen]++;
      $display("model: cycle %0d, returns not checked in this activation, %s", cycle,
               unplaced_name(UnplacedCommitUnseen));
      return;
    end
    rx_on = 1'b1;
    rx_grant_known = 1'b0;
    rx_start = cycle;
    rx_done = cycle - 1;
    for (int c = 0; c < NumClasses; c++) begin
      pending_made[c] = 0;
      returns_seen[c] = 0;
      pending_at[(cycle-1)%CreditLog][c] = 0;
    end
  endfunction

  // 0 if the leave is older than the log
  function automatic bit rx_grant_found();
    rx_owned = last_block_grant;
    rx_grant_known = 1'b1;
    for (longint at = rx_start; at < cycle; at++) begin
      if (log_cycle[at%CreditLog] != at) return 1'b0;
      credit_step(at);
    end
    return 1'b1;
  endfunction

  function automatic void rx_credit_stop();
    rx_on = 1'b0;
    rx_grant_known = 1'b0;
  endfunction

  // Every word of the flit on every lane of its map from this index of the
  // transmit history. A NOP flit can start with a word of zeros, so the first
  // word alone does not place it.
  function automatic bit tx_flit_at(flit_t flit, logic [7:0] map, int index);
    int width;
    width = $countones(map);
    for (int logical = 0; logical < width; logical++) begin
      int physical;
      physical = physical_lane(map, logical);
      if (index + words_per_lane(width) > tb_fer_link.u_timing.tx_history[physical].size())
        return 1'b0;
      for (int word = 0; word < words_per_lane(width); word++)
      if (tb_fer_link.u_timing.tx_history[physical][index+word].word
          !== lane_word(flit, logical, word, width))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // The cycle module flit s was formed: the cycle before the first word of
  // the last beat of flit s - 1 is on the transmit pins (the word before
  // flit s, or the two before it at x4, passing over a marker). A word goes
  // on the pins when the one before it is taken, so that is the cycle in
  // which the word before the beat was taken, however long a ready gap then
  // holds the beat.
  function automatic longint module_flit_formed(flit_t flit, logic [7:0] map, int prev_width);
    int width;
    int lane;
    int index;
    logic [WordBits-1:0] first;
    width = $countones(map);
    lane  = physical_lane(map, 0);
    first = lane_word(flit, 0, 0, width);
    index = -1;
    for (int i = tb_fer_link.u_timing.tx_history[lane].size() - 1; i >= 0 && index < 0; i--)
    if (tb_fer_link.u_timing.tx_history[lane][i].word === first && tx_flit_at(flit, map, i))
      index = i;
    if (index < 0) return FormedNotSent;
    index--;
    if (index >= 0 && tb_fer_link.u_timing.tx_history[lane][index].word[63:32] == 32'h4F1D_B7A2)
      index--;
    if (prev_width == 4) index--;
    index--;
    if (index < 0) return FormedPastHistory;
    return tb_fer_link.u_timing.tx_history[lane][index].cycle;
  endfunction

  function automatic string unplaced_name(unplaced_e reason);
    case (reason)
      UnplacedAfterLoss: return "after a lost flit";
      UnplacedPastHistory: return "past the history";
      UnplacedCommitUnseen: return "at a limit commit with no verdict seen";
      default: return "in error";
    endcase
  endfunction

  function automatic string unplaced_summary();
    string text;
    text = "";
    for (int reason = 0; reason < UnplacedReasons; reason++)
      text = {text, reason > 0 ? ", " : "", $sformatf(
          "%0d %s", returns_unplaced[reason], unplaced_name(unplaced_e'(reason)))};
    return text;
  endfunction

  // A flit that is not checked ends the check for the activation, because
  // its returns would be missing from every later comparison.
  function automatic void returns_not_placed(unplaced_e reason, seq_t seq, string why);
    returns_unplaced[reason]++;
    if (reason == UnplacedError)
      fail($sformatf(
           "cycle %0d: returns of module flit %0d cannot be placed, %s", cycle, seq, why));
    else
      $display("model: cycle %0d, returns of module flit %0d not checked, %s", cycle, seq,
               unplaced_name(reason));
    rx_credit_stop();
  endfunction

  // cycle in which the first word of a module flit was taken on the transmit
  // pins, -1 if it is no longer in the history
  function automatic longint module_flit_sent(flit_t flit, logic [7:0] map);
    int width;
    int lane;
    logic [WordBits-1:0] first;
    width = $countones(map);
    if (width == 0) return -1;
    lane  = physical_lane(map, 0);
    first = lane_word(flit, 0, 0, width);
    for (int i = tb_fer_link.u_timing.tx_history[lane].size() - 1; i >= 0; i--)
    if (tb_fer_link.u_timing.tx_history[lane][i].word === first && tx_flit_at(flit, map, i))
      return tb_fer_link.u_timing.tx_history[lane][i].cycle;
    return -1;
  endfunction

  // clean module flits in order as the host received them, with the map
  function automatic void module_flit_returns(flit_t flit, bit clean, logic [7:0] map);
    if (!holding || !rx_on) begin
      module_flit_check(flit, clean, map);
      return;
    end
    held.push_back('{flit, clean, map, cycle});
    if (held.size() > HeldFlits || cycle - held[0].arrival > HeldReach) hold_dropped();
  endfunction

  function automatic void module_flit_check(flit_t flit, bit clean, logic [7:0] map);
    flit_fields_t fields;
    longint formed;
    int prev_width;
    bit follows;
    fields = decode_flit(flit);
    follows = prev_module_known && fields.seq == prev_module_seq + 1'b1;
    prev_width = prev_module_width;
    prev_module_known = clean;
    prev_module_seq = fields.seq;
    prev_module_width = $countones(map);
    if (clean && fields.kind == FlitControl) begin
      fer_tb_pkg::resync_t message;
      message = fer_tb_pkg::get_resync(flit);
      last_block_grant = '{message.grant_request, message.grant_response, message.grant_flush};
      last_block_grant_known = 1'b1;
    end
    if (!rx_on) return;
    if (!clean) begin
      rx_credit_stop();
      return;
    end
    if (fields.kind == FlitControl || fields.viral) return;

    // the flit before it was lost on the lanes or could not be read
    if (!follows) begin
      returns_not_placed(UnplacedAfterLoss, fields.seq, "");
      return;
    end

    if (!rx_grant_known) begin
      if (!last_block_grant_known) begin
        returns_not_placed(UnplacedError, fields.seq,
                           "no control flit of the block has reached the host");
        return;
      end
      if (!rx_grant_found()) begin
        returns_not_placed(UnplacedPastHistory, fields.seq, "");
        return;
      end
    end

    formed = module_flit_formed(flit, map, prev_width);
    if (formed == FormedPastHistory) begin
      returns_not_placed(UnplacedPastHistory, fields.seq, "");
      return;
    end
    if (formed == FormedNotSent) begin
      returns_not_placed(UnplacedError, fields.seq, $sformatf(
                         "its words on map %h are not on the transmit pins", map));
      return;
    end
    if (formed < rx_start || formed - 1 > rx_done) begin
      returns_not_placed(UnplacedError, fields.seq, $sformatf(
                         "formed in cycle %0d, outside the activation from cycle %0d to %0d",
                         formed, rx_start, rx_done + 1));
      return;
    end
    if (log_cycle[(formed-1)%CreditLog] != formed - 1) begin
      returns_not_placed(UnplacedPastHistory, fields.seq, "");
      return;
    end
    for (int c = 0; c < NumClasses; c++) begin
      longint pending;
      longint expected;
      pending  = pending_at[(formed-1)%CreditLog][c] - returns_seen[c];
      expected = pending > MaxReturn ? MaxReturn : pending;
      if (fields.credit_return[c] != expected && return_errors < 3) begin
        return_errors++;
        fail($sformatf(
             "module flit %0d returns %0d credits of class %0d, %0d were pending before cycle %0d (owns %0d, limit %0d)",
             fields.seq,
             fields.credit_return[c],
             c,
             pending,
             formed,
             rx_owned[c],
             rx_limit[c]
             ));
      end
      returns_seen[c] += fields.credit_return[c];
    end
    return_checks++;
  endfunction

  // port monitors

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      if (req_valid !== 1'b0) fail("request stream valid not low in reset");
      if (rsp_ready !== 1'b0) fail("response stream ready not low in reset");
      if (commit_valid !== 1'b0) fail("commit valid not low in reset");
    end

    // request stream
    seq_before = last_delivered_seq;
    delivered_before = delivered;
    if (rst_n && req_valid && req_ready) begin
      if (token_open && token_fence && !token_cold) fail("slot delivered while a fence waits");
      deliver('{cls: req_class, data: req_data, meta: req_meta, seq: req_seq});
    end

    // the block's receive credits
    if (!rst_n) begin
      if (holding) hold_refuted();
      rx_credit_stop();
      commit_waiting = 1'b0;
      limits_unknown = 1'b0;
      limits_due = 1'b0;
      apb_writes.delete();
      last_block_grant_known = 1'b0;
      for (int c = 0; c < NumClasses; c++) begin
        rx_limit[c]  = default_limit(SLOT_DEPTH, c);
        rx_shadow[c] = rx_limit[c];
      end
    end else begin
      if (viral && holding) hold_refuted();
      if (viral && rx_on) rx_credit_stop();
      if (!viral && viral_q && !rx_on) rx_credit_start();
      rx_credit_cycle(!viral, req_valid && req_ready, req_class);
    end

    // response stream
    if (rsp_valid && rsp_ready) begin
      accepted_rsp++;
      if (viral || !rst_n) begin
        discarded_rsp++;
      end else begin
        expect_host.push_back('{'{rsp_class, rsp_data, rsp_meta, '0}, cycle, !host_is_active});
      end
    end

    // commit tokens, against the deliveries of earlier cycles
    if (rst_n && commit_valid) begin
      if (!token_open) begin
        token_open  = 1'b1;
        token_seq   = commit_seq;
        token_fence = commit_fence;
        token_cold  = commit_cold;
        if ($isunknown({commit_seq, commit_fence, commit_cold}))
          fail("commit token has unknown bits");
        if (commit_cold && !cold_expected) fail("cold fence presented without a reset");
        if (commit_fence && !commit_cold && !viral) fail("fence presented outside an episode");
        if (commit_fence && !commit_cold) restart_seen();
        if (commit_fence && !commit_cold) check_fence(commit_seq, "presented");
        if (!commit_fence && !commit_cold) begin
          if (delivered_before == delivered_at_token)
            fail($sformatf("commit token %0d with nothing delivered since the last", commit_seq));
          else if (commit_seq != seq_before)
            fail($sformatf(
                 "commit token at %0d, latest delivered slot is of flit %0d", commit_seq, seq_before
                 ));
        end
      end else if (!token_fence && commit_fence && !commit_cold && !token_cold) begin
        // a waiting commit token becomes the fence
        token_fence = 1'b1;
        token_seq   = commit_seq;
        if (!viral) fail("commit token became a fence outside an episode");
        restart_seen();
        check_fence(commit_seq, "presented");
      end else if (commit_seq != token_seq || commit_fence != token_fence
                   || commit_cold != token_cold) begin
        fail($sformatf(
             "commit token changed while waiting: %0d %b %b to %0d %b %b",
             token_seq,
             token_fence,
             token_cold,
             commit_seq,
             commit_fence,
             commit_cold
             ));
      end
      if (commit_ready) begin
        token_open = 1'b0;
        tokens++;
        delivered_at_token = delivered_before;
        if (commit_cold) begin
          cold_fences++;
          cold_expected = 1'b0;
        end else if (commit_fence) begin
          fence_accepted(commit_seq);
        end
      end
    end else if (token_open && rst_n) begin
      fail("commit token withdrawn before it was accepted");
      token_open = 1'b0;
    end

    // Bring-up lasts from reset until viral first falls. The block may take
    // the cold fence before it raises viral, so that rise is no episode.
    viral_q <= viral;
    if (rst_n && !viral && viral_q && !cold_expected) bring_up = 1'b0;
    if (rst_n && !viral && viral_q) viral_fell_since_fence = 1'b1;
    if (rst_n && !viral && host_is_active) block_active_seen = 1'b1;
    if (rst_n && viral && !viral_q && !bring_up) begin
      episodes++;
      episode_flits = host_flits.size();
      cut_activation = host_activation;
      fence_done = 1'b0;
      foreach (expect_host[i])
      if (expect_host[i].accept_cycle >= cycle - ViralLossWindow) expect_host[i].may_lose = 1'b1;
    end
  end

  // a reset of the block loses its buffer and whatever was being framed
  always @(negedge rst_n) begin
    reset_cycle = cycle;
    if (cycle > 0) begin
      purge_cut_all();
      foreach (expect_host[i])
      if (expect_host[i].accept_cycle >= cycle - ResetLossWindow) expect_host[i].may_lose = 1'b1;
    end
    cold_expected = 1'b1;
    bring_up = 1'b1;
    cut_activation = host_activation;
    fence_done = 1'b1;
    viral_fell_since_fence = 1'b0;
    token_open = 1'b0;
    delivered_at_token = delivered;
    trigger_expected = 1'b0;
    credits_tracked = 1'b0;
    module_seq_known = 1'b0;
    switch_abandon();
  end

  function automatic void purge_cut_all();
    foreach (expect_req[i]) begin
      in_queue[expect_req[i].slot.cls]--;
      dropped_req++;
      dropped_meta.push_back(expect_req[i].slot.meta);
    end
    expect_req.delete();
  endfunction

endmodule
