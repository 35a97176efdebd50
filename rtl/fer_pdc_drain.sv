`include "fer_assert.svh"

module fer_pdc_drain
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH    = 128,
    parameter  int unsigned ADDR_W   = 34,
    parameter  int unsigned READS    = 32,
    localparam int unsigned IndexW   = $clog2(DEPTH),
    localparam int unsigned PtrW     = IndexW + 1,
    localparam int unsigned SlotW    = $clog2(READS + ResponseSlack),
    localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW,
    localparam int unsigned IdW      = IdIndexW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // media command port
    output logic                    mc_valid_o,
    input  logic                    mc_ready_i,
    output logic                    mc_write_o,
    output logic [         IdW-1:0] mc_id_o,
    output logic [      ADDR_W-1:0] mc_addr_o,
    output logic [LineDataBits-1:0] mc_data_o,
    output logic [LineMetaBits-1:0] mc_meta_o,
    output logic                    mc_poison_o,

    // write acknowledges
    input logic           ma_valid_i,
    input logic [IdW-1:0] ma_id_i,
    input logic           ma_error_i,

    input  logic mc_idle_i,
    output logic idle_seen_o,

    // buffer state
    input logic [  PtrW-1:0]             head_i,
    input logic [  PtrW-1:0]             commit_ptr_i,
    input logic [  PtrW-1:0]             tail_i,
    input logic [ DEPTH-1:0]             newer_valid_i,
    input logic [ DEPTH-1:0][IndexW-1:0] newer_entry_i,
    input logic                          retire_valid_i,
    input logic [IndexW-1:0]             retire_entry_i,

    // data ram read port
    output logic               drain_read_valid_o,
    output logic  [IndexW-1:0] drain_read_entry_o,
    input  logic               drain_read_ready_i,
    input  line_t              ram_data_i,
    input  logic  [ADDR_W-1:0] ram_addr_i,

    // outcomes
    output logic [ DEPTH-1:0] finished_o,
    output logic [ DEPTH-1:0] lost_o,
    output logic [ DEPTH-1:0] outcome_durable_o,
    output logic [ DEPTH-1:0] outcome_lost_o,
    output logic [ DEPTH-1:0] loss_decided_o,
    output logic              loss_valid_o,
    output logic [IndexW-1:0] loss_entry_o,
    output logic              loss_pending_o,

    // read misses
    input  logic              miss_valid_i,
    input  logic [ADDR_W-1:0] miss_addr_i,
    input  logic [ SlotW-1:0] miss_slot_i,
    output logic              miss_ready_o,
    input  logic              miss_room_i,
    output logic              miss_sent_o,
    input  logic              miss_mark_valid_i,
    input  logic [  PtrW-1:0] miss_mark_i,

    // shutdown record
    input  logic               record_valid_i,
    input  logic  [ADDR_W-1:0] record_addr_i,
    input  line_t              record_line_i,
    output logic               record_ready_o,
    output logic               record_ack_o,
    output logic               record_ack_error_o,

    // priority and limits
    input  logic              over_capacity_i,
    input  logic [CountW-1:0] capacity_i,
    input  logic              pf_drain_i,
    input  logic              pf_halt_i,
    input  logic [       7:0] pf_retries_i,
    input  logic [CountW-1:0] drain_high_i,
    input  logic [       3:0] retry_limit_i,
    output logic              drain_priority_o,

    output logic                       event_write_error_o,
    output logic                       event_retry_o,
    output logic                       event_superseded_o,
    output logic          [CountW-1:0] event_writes_lost_o,
    output error_report_t              write_error_o
);

  localparam int unsigned RetryW = 4;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountW = 2;

  typedef struct packed {
    logic              retry;
    logic [IndexW-1:0] entry;
    logic [ADDR_W-1:0] addr;
    line_t             line;
  } drain_line_t;

  typedef logic [IndexW-1:0] entry_t;

  typedef enum logic [2:0] {
    DECIDE_RETRY,
    DECIDE_LOST,
    DECIDE_DURABLE,
    DECIDE_SUPERSEDED_LOST,
    DECIDE_REPOINT
  } decide_e;

  function automatic logic [PtrW-1:0] ptr_next(input logic [PtrW-1:0] ptr);
    if (ptr[IndexW-1:0] == IndexW'(DEPTH - 1)) begin
      return {~ptr[IndexW], IndexW'(0)};
    end
    return {ptr[IndexW], ptr[IndexW-1:0] + IndexW'(1)};
  endfunction

  function automatic logic [PtrW-1:0] ptr_prev(input logic [PtrW-1:0] ptr);
    if (ptr[IndexW-1:0] == '0) begin
      return {~ptr[IndexW], IndexW'(DEPTH - 1)};
    end
    return {ptr[IndexW], ptr[IndexW-1:0] - IndexW'(1)};
  endfunction

  // entries from one pointer up to a later one
  function automatic logic [CountW-1:0] ptr_distance(input logic [PtrW-1:0] from,
                                                     input logic [PtrW-1:0] to);
    if (from[IndexW] == to[IndexW]) begin
      return CountW'(to[IndexW-1:0]) - CountW'(from[IndexW-1:0]);
    end
    return CountW'(to[IndexW-1:0]) + CountW'(DEPTH) - CountW'(from[IndexW-1:0]);
  endfunction

  function automatic logic [CountW-1:0] entry_age(input logic [IndexW-1:0] from,
                                                  input logic [IndexW-1:0] entry);
    if (entry >= from) begin
      return CountW'(entry) - CountW'(from);
    end
    return CountW'(entry) + CountW'(DEPTH) - CountW'(from);
  endfunction

  // media idle after reset
  logic idle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q <= 1'b0;
    end else if (mc_idle_i) begin
      idle_seen_q <= 1'b1;
    end
  end

  assign idle_seen_o = idle_seen_q;

  // acknowledges
  id_kind_e              ma_kind;
  logic                  ack_write;
  logic                  ack_valid_q;
  logic                  ack_error_q;
  logic     [IndexW-1:0] ack_entry_q;
  logic     [ DEPTH-1:0] ack_select_q;
  logic     [ DEPTH-1:0] ack_select_d;
  logic                  ack_sequence_q;
  logic                  ack_halt_q;
  logic                  ack_durable;
  logic                  ack_failed;

  assign ma_kind = id_kind_e'(ma_id_i[IdW-1-:2]);
  // an id whose index lies past the buffer names no write in flight
  assign ack_write = ma_valid_i && idle_seen_q && ma_kind == ID_WRITE
      && 32'(ma_id_i[IdIndexW-1:0]) < DEPTH;
  assign record_ack_o = ma_valid_i && idle_seen_q && ma_kind == ID_RECORD;
  assign record_ack_error_o = record_ack_o && ma_error_i;

  // The entry is also kept one-hot, so that the decision selects the newer
  // link without a decode of the entry in its cycle.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      ack_select_d[entry] = ma_id_i[IndexW-1:0] == IndexW'(entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q    <= 1'b0;
      ack_error_q    <= 1'b0;
      ack_entry_q    <= '0;
      ack_select_q   <= DEPTH'(1);
      ack_sequence_q <= 1'b0;
      ack_halt_q     <= 1'b0;
    end else begin
      ack_valid_q    <= ack_write;
      ack_error_q    <= ack_write && ma_error_i;
      ack_sequence_q <= pf_drain_i;
      ack_halt_q     <= pf_halt_i;
      if (ack_write) begin
        ack_entry_q  <= ma_id_i[IndexW-1:0];
        ack_select_q <= ack_select_d;
      end
    end
  end

  assign ack_durable = ack_valid_q && !ack_error_q;
  assign ack_failed  = ack_valid_q && ack_error_q;

  // per-entry drain state
  logic [DEPTH-1:0]             issued_q;
  logic [DEPTH-1:0]             offered_q;
  logic [DEPTH-1:0]             in_flight_q;
  logic [DEPTH-1:0]             durable_q;
  logic [DEPTH-1:0]             lost_q;
  logic [DEPTH-1:0]             retry_wait_q;
  logic [DEPTH-1:0]             superseded_q;
  logic [DEPTH-1:0][IndexW-1:0] successor_q;
  logic [DEPTH-1:0][RetryW-1:0] retries_q;
  logic [DEPTH-1:0]             issued_d;
  logic [DEPTH-1:0]             offered_d;
  logic [DEPTH-1:0]             in_flight_d;
  logic [DEPTH-1:0]             durable_d;
  logic [DEPTH-1:0]             lost_d;
  logic [DEPTH-1:0]             retry_wait_d;
  logic [DEPTH-1:0]             superseded_d;
  logic [DEPTH-1:0][IndexW-1:0] successor_d;
  logic [DEPTH-1:0][RetryW-1:0] retries_d;
  logic [DEPTH-1:0]             lost_new_q;
  logic [DEPTH-1:0]             spend_lost;
  logic [DEPTH-1:0]             spend_held_q;
  logic [DEPTH-1:0]             finished_now;

  assign finished_now = durable_q | lost_q;

  // command taken back before its first offer, in the first cycle of a
  // sequence
  logic                 start_drop;
  logic    [IndexW-1:0] command_entry;
  logic                 mc_retry_q;
  logic                 retry_moved;
  logic    [IndexW-1:0] retry_moved_entry;
  logic    [ DEPTH-1:0] follows_moved;
  logic    [ DEPTH-1:0] offered_kept;
  logic    [ DEPTH-1:0] waits_now;
  logic    [ DEPTH-1:0] chain_waits;
  entry_t  [ DEPTH-1:0] target_of;

  // The failed write is decided in the cycle after its acknowledge, so that
  // every outcome follows its acknowledge at a fixed latency. A younger write
  // supersedes it once its command has been loaded for the port. Nothing is
  // selected or loaded in the deciding cycle, and a retry sends the lines
  // selected but not yet loaded back to the issue pointer, so the retry goes
  // ahead of them.
  logic                 newer_valid;
  logic    [IndexW-1:0] newer;
  logic                 newer_issued;
  logic    [IndexW-1:0] target;
  logic                 target_durable;
  logic                 target_finished;
  logic    [       7:0] pf_retries_used_q;
  logic    [CountW-1:0] retries_pending_q;
  logic    [  CountW:0] pf_retries_spent;
  logic                 retry_allowed;
  logic                 decide_fire;
  logic                 spend;
  logic                 decide_spent;
  decide_e              decide;
  logic    [ DEPTH-1:0] waits_retry_q;
  logic    [ DEPTH-1:0] waits_retry_d;
  logic    [ DEPTH-1:0] retry_pending;
  logic                 target_waits;

  assign decide_fire = ack_failed;

  always_comb begin
    newer_valid = 1'b0;
    newer = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (ack_select_q[entry]) begin
        newer_valid |= newer_valid_i[entry];
        newer |= newer_entry_i[entry];
      end
    end
  end

  assign newer_issued = newer_valid && offered_kept[newer];
  assign target = target_of[newer];
  assign target_durable = durable_q[target];
  assign target_finished = finished_now[target];
  assign target_waits = chain_waits[newer];

  // The decision reads these vectors by index, so they are formed from
  // registers ahead of the index, the take-back at the start of a sequence
  // included.
  always_comb begin
    offered_kept = offered_q;
    if (start_drop && !mc_retry_q) begin
      offered_kept[command_entry] = 1'b0;
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      follows_moved[entry] = successor_q[entry] == retry_moved_entry;
    end
    waits_now = waits_retry_q | ({DEPTH{start_drop && mc_retry_q}} & follows_moved);
    // the write that an entry leads to as the newer write of a failure, and
    // whether that write waits for its retry
    for (int entry = 0; entry < DEPTH; entry++) begin
      chain_waits[entry] = superseded_q[entry] && !finished_now[entry] ? waits_now[entry]
          : retry_pending[entry];
      target_of[entry] = superseded_q[entry] && !finished_now[entry] ? successor_q[entry]
          : IndexW'(entry);
    end
  end

  // Retries decided and not yet taken count against the reserve too, so that
  // several failures close together cannot overrun it. A cycle that spends
  // the reserve decides no retry.
  assign pf_retries_spent = (CountW + 1)'(pf_retries_used_q) + (CountW + 1)'(retries_pending_q);
  assign retry_allowed = retries_q[ack_entry_q] < retry_limit_i && !ack_halt_q && !spend
      && !(ack_sequence_q && pf_retries_spent >= (CountW + 1)'(pf_retries_i));

  // A target waiting for a retry that a spend loses in the same cycle is
  // taken as lost, because no later event would pass its loss on.
  assign decide_spent = spend && newer_issued && !target_finished && target_waits;

  always_comb begin
    if (newer_issued) begin
      if (!target_finished && !decide_spent) begin
        decide = DECIDE_REPOINT;
      end else if (target_durable) begin
        decide = DECIDE_DURABLE;
      end else begin
        decide = DECIDE_SUPERSEDED_LOST;
      end
    end else if (retry_allowed) begin
      decide = DECIDE_RETRY;
    end else begin
      decide = DECIDE_LOST;
    end
  end

  // lines selected and not yet offered, sent back by a retry, a spent
  // reserve or a take-back at the start of a sequence
  logic             rewind;
  logic [      1:0] rewind_count;
  logic [DEPTH-1:0] rewind_issued;
  logic [DEPTH-1:0] rewind_retry;

  assign rewind = (decide_fire && decide == DECIDE_RETRY) || spend || start_drop;
  assign retry_pending = retry_wait_q | rewind_retry;

  // pending retries, lowest index first
  logic              retry_valid;
  logic [IndexW-1:0] retry_entry;

  always_comb begin
    retry_valid = 1'b0;
    retry_entry = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (retry_wait_q[entry]) begin
        retry_valid = 1'b1;
        retry_entry = IndexW'(entry);
      end
    end
  end

  // command register and the read miss it holds back
  logic            command_valid_q;
  logic            command_gated_q;
  logic            command_fresh_q;
  logic            parked_q;
  logic [PtrW-1:0] held_mark_q;
  logic            miss_held;

  assign miss_held = parked_q || (command_valid_q && command_gated_q);

  // retry reserve
  // From the first cycle of a sequence every retry sent counts against the
  // reserve, and so does the retry in the command register. Once they reach
  // it, no retry is read or loaded, and the next cycle loses every retry
  // still waiting.
  logic       command_retry;
  logic [8:0] reserve_taken;
  logic       reserve_full;

  assign command_retry = command_valid_q && mc_retry_q;
  assign reserve_taken = 9'(pf_retries_used_q) + 9'(command_retry);
  assign reserve_full  = pf_drain_i && reserve_taken >= 9'(pf_retries_i);

  // issue and retry reads of the data ram
  logic [      PtrW-1:0] issue_q;
  logic                  read_pending_q;
  logic [    IndexW-1:0] read_entry_q;
  logic [SkidCountW-1:0] skid_count_q;
  logic                  read_retry_q;
  logic                  blocked;
  logic                  issue_open;
  logic                  room;
  logic                  read_grant;
  logic                  issue_grant;
  logic                  retry_grant;

  assign blocked = ack_failed || retry_valid || spend || start_drop;
  assign issue_open = issue_q != commit_ptr_i
      && !(miss_mark_valid_i && issue_q == miss_mark_i)
      && !(miss_held && issue_q == held_mark_q)
      && !blocked;
  assign room = skid_count_q == '0 || (skid_count_q == SkidCountW'(1) && !read_pending_q);

  assign drain_read_valid_o = idle_seen_q && !pf_halt_i && room
      && ((retry_valid && !reserve_full && !spend) || issue_open);
  assign drain_read_entry_o = retry_valid ? retry_entry : issue_q[IndexW-1:0];
  assign read_grant = drain_read_valid_o && drain_read_ready_i;
  assign retry_grant = read_grant && retry_valid;
  assign issue_grant = read_grant && !retry_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q        <= '0;
      read_pending_q <= 1'b0;
      read_entry_q   <= '0;
      read_retry_q   <= 1'b0;
    end else begin
      if (rewind) begin
        case (rewind_count)
          2'd1: issue_q <= ptr_prev(issue_q);
          2'd2: issue_q <= ptr_prev(ptr_prev(issue_q));
          2'd3: issue_q <= ptr_prev(ptr_prev(ptr_prev(issue_q)));
          default: ;
        endcase
      end else if (issue_grant) begin
        issue_q <= ptr_next(issue_q);
      end
      read_pending_q <= read_grant;
      if (read_grant) begin
        read_entry_q <= drain_read_entry_o;
        read_retry_q <= retry_grant;
      end
    end
  end

  // retries sent in the sequence, and those decided and not yet sent
  logic sent_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_retries_used_q <= '0;
      retries_pending_q <= '0;
    end else begin
      if (sent_retry && pf_drain_i && pf_retries_used_q != '1) begin
        pf_retries_used_q <= pf_retries_used_q + 8'd1;
      end
      if (spend) begin
        retries_pending_q <= CountW'(command_retry && !(mc_valid_o && mc_ready_i));
      end else begin
        retries_pending_q <= retries_pending_q + CountW'(decide_fire && decide == DECIDE_RETRY)
            - CountW'(sent_retry);
      end
    end
  end

  // skid behind the data ram, flushed when the drain halts
  drain_line_t [SkidDepth-1:0] skid_q;
  drain_line_t                 arriving;
  logic                        arriving_valid;
  logic                        drain_ready;
  drain_line_t                 drain_line;
  logic                        retry_in_skid;
  logic                        out_free;
  logic                        pick_record;
  logic                        pick_drain;
  logic                        pick_miss;
  logic                        miss_turn_q;
  logic                        drain_priority_q;
  logic                        skid_push;
  logic                        skid_pop;

  assign arriving.retry = read_retry_q;
  assign arriving.entry = read_entry_q;
  assign arriving.addr = ram_addr_i;
  assign arriving.line = ram_data_i;
  assign arriving_valid = read_pending_q && !pf_halt_i;

  assign drain_line = skid_count_q != '0 ? skid_q[0] : arriving;
  assign retry_in_skid = (skid_count_q != '0 && skid_q[0].retry)
      || (skid_count_q == SkidCountW'(2) && skid_q[1].retry) || (arriving_valid && arriving.retry);

  assign spend = ack_sequence_q && !ack_halt_q && !pf_halt_i
      && reserve_taken >= 9'(pf_retries_i) && (retry_valid || retry_in_skid);

  // In a power failure only the first capacity lines go out at once. A line
  // counts from its first offer in the sequence, and each line after them
  // waits until every line offered before it is durable or lost, so that the
  // retry reserve is never spent on lines beyond the promise.
  logic [CountW-1:0] pf_lines_q;
  logic [  CountW:0] pf_lines;
  logic              line_first_offer;
  logic              offered_open;
  logic              line_wait;

  assign line_first_offer = command_valid_q && command_fresh_q && !mc_retry_q && !start_drop
      && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_WRITE;
  assign pf_lines = (CountW + 1)'(pf_lines_q) + (CountW + 1)'(line_first_offer);
  assign offered_open = |(offered_q & ~finished_now);
  assign line_wait = pf_drain_i && pf_lines >= (CountW + 1)'(capacity_i) && offered_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_lines_q <= '0;
    end else if (!pf_drain_i) begin
      pf_lines_q <= '0;
    end else if (line_first_offer && pf_lines_q != '1) begin
      pf_lines_q <= pf_lines_q + 1'b1;
    end
  end

  // The halt itself keeps the skid's head from being loaded, because the skid
  // is emptied only at the end of the halt's first cycle.
  assign drain_ready = (skid_count_q != '0 || arriving_valid) && !pf_halt_i && !ack_failed
      && !spend && (drain_line.retry ? !reserve_full : !line_wait);

  // A read miss not yet offered gives the register up to the record at once,
  // and to a ready drain line once it has gone a cycle without room at the
  // media. It waits in the park until room has been seen, which lasts,
  // because no other read is sent while it waits.
  logic              miss_stalled_q;
  logic              preempt;
  logic              park_room_q;
  logic [ADDR_W-1:0] park_addr_q;
  logic [ SlotW-1:0] park_slot_q;
  logic              miss_source;

  assign preempt = command_valid_q && command_gated_q && idle_seen_q
      && (record_valid_i || (miss_stalled_q && drain_ready));
  assign miss_source = parked_q ? park_room_q : miss_valid_i;

  // media command arbitration
  assign out_free = !command_valid_q || (mc_valid_o && mc_ready_i) || preempt;
  assign pick_record = out_free && idle_seen_q && record_valid_i;
  assign pick_drain = out_free && idle_seen_q && !record_valid_i && drain_ready
      && (preempt || !miss_source || drain_priority_q || !miss_turn_q);
  assign pick_miss = out_free && idle_seen_q && !record_valid_i && miss_source && !pick_drain
      && !preempt;

  assign record_ready_o = pick_record;
  assign miss_ready_o = pick_miss && !parked_q;

  assign skid_pop = pick_drain && skid_count_q != '0;
  assign skid_push = arriving_valid && !(pick_drain && skid_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
    end else if (pf_halt_i || rewind) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= skid_count_q + SkidCountW'(skid_push) - SkidCountW'(skid_pop);
    end
  end

  always_comb begin
    rewind_count  = '0;
    rewind_issued = '0;
    rewind_retry  = '0;
    for (int slot = 0; slot < SkidDepth; slot++) begin
      if (32'(skid_count_q) > slot) begin
        if (skid_q[slot].retry) begin
          rewind_retry[skid_q[slot].entry] = 1'b1;
        end else begin
          rewind_issued[skid_q[slot].entry] = 1'b1;
          rewind_count += 2'd1;
        end
      end
    end
    if (arriving_valid) begin
      if (arriving.retry) begin
        rewind_retry[arriving.entry] = 1'b1;
      end else begin
        rewind_issued[arriving.entry] = 1'b1;
        rewind_count += 2'd1;
      end
    end
    if (start_drop) begin
      if (mc_retry_q) begin
        rewind_retry[command_entry] = 1'b1;
      end else begin
        rewind_issued[command_entry] = 1'b1;
        rewind_count += 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      skid_q[0] <= skid_q[1];
    end
    if (skid_push) begin
      skid_q[skid_count_q-SkidCountW'(skid_pop)] <= arriving;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_turn_q <= 1'b0;
    end else if (pick_drain) begin
      miss_turn_q <= 1'b1;
    end else if (pick_miss) begin
      miss_turn_q <= 1'b0;
    end
  end

  // parked miss and the mark it holds
  // A discard or a power-fail drop moves tail back, and the entries beyond
  // it go to writes younger than the miss, so the mark follows tail back as
  // the read unit's marks do.
  logic [PtrW-1:0] tail_q;
  logic            tail_back;
  logic [PtrW-1:0] mark_new;
  logic [PtrW-1:0] mark_kept;

  assign tail_back = tail_i != tail_q && tail_i != ptr_next(tail_q);

  function automatic logic [PtrW-1:0] pulled_back(input logic [PtrW-1:0] mark, input logic back,
                                                  input logic [PtrW-1:0] head,
                                                  input logic [PtrW-1:0] tail);
    return (back && ptr_distance(head, mark) > ptr_distance(head, tail)) ? tail : mark;
  endfunction

  // both candidates are pulled back ahead of the select, which comes late
  // in the cycle from the read room
  assign mark_new  = pulled_back(miss_mark_i, tail_back, head_i, tail_i);
  assign mark_kept = pulled_back(held_mark_q, tail_back, head_i, tail_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      held_mark_q    <= '0;
      parked_q       <= 1'b0;
      park_room_q    <= 1'b0;
      miss_stalled_q <= 1'b0;
    end else begin
      tail_q <= tail_i;
      held_mark_q <= miss_ready_o ? mark_new : mark_kept;
      if (preempt) begin
        parked_q    <= 1'b1;
        park_room_q <= miss_room_i;
      end else if (pick_miss) begin
        parked_q    <= 1'b0;
        park_room_q <= 1'b0;
      end else if (parked_q && miss_room_i) begin
        park_room_q <= 1'b1;
      end
      miss_stalled_q <= command_valid_q && command_gated_q && !mc_valid_o && !out_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (preempt) begin
      park_addr_q <= mc_addr_o;
      park_slot_q <= mc_id_o[SlotW-1:0];
    end
  end

  // command register
  logic [IdIndexW-1:0] write_index;
  logic [IdIndexW-1:0] miss_index;
  logic [  ADDR_W-1:0] miss_addr;

  always_comb begin
    write_index = '0;
    miss_index = '0;
    write_index[IndexW-1:0] = drain_line.entry;
    miss_index[SlotW-1:0] = parked_q ? park_slot_q : miss_slot_i;
  end

  assign miss_addr = parked_q ? park_addr_q : miss_addr_i;

  // A read is first offered only in a cycle in which the media holds fewer
  // than READS reads, counting one whose data arrives in that cycle as gone.
  // The check is made at the offer rather than at the load, because the load
  // comes a cycle ahead of the arrival that makes room. Once offered, the
  // read stays offered. A read that gives the register up is not offered in
  // that cycle, whatever the room.
  assign mc_valid_o = command_valid_q && !start_drop
      && (!command_gated_q || (miss_room_i && !preempt));

  // A write loaded in the cycle before a sequence would first be offered in
  // its first cycle. It is taken back when it is a new line and the capacity
  // is zero, or a retry and the reserve is zero, so that it counts only if
  // it was allowed.
  assign command_entry = mc_id_o[IndexW-1:0];
  assign start_drop = pf_drain_i && !ack_sequence_q && command_valid_q && command_fresh_q
      && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_WRITE
      && (mc_retry_q ? pf_retries_i == '0 : capacity_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_valid_q <= 1'b0;
      command_gated_q <= 1'b0;
      command_fresh_q <= 1'b0;
    end else if (pick_record || pick_drain || pick_miss) begin
      command_valid_q <= 1'b1;
      command_gated_q <= pick_miss;
      command_fresh_q <= 1'b1;
    end else if (start_drop) begin
      command_valid_q <= 1'b0;
      command_fresh_q <= 1'b0;
    end else begin
      if (mc_valid_o && mc_ready_i) begin
        command_valid_q <= 1'b0;
      end
      if (mc_valid_o) begin
        command_gated_q <= 1'b0;
      end
      command_fresh_q <= 1'b0;
    end
  end

  assign miss_sent_o = mc_valid_o && mc_ready_i && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_READ;

  always_ff @(posedge clk_i) begin
    if (pick_record) begin
      mc_write_o  <= 1'b1;
      mc_id_o     <= {ID_RECORD, IdIndexW'(0)};
      mc_addr_o   <= record_addr_i;
      mc_data_o   <= record_line_i.data;
      mc_meta_o   <= record_line_i.meta;
      mc_poison_o <= record_line_i.poison;
    end else if (pick_drain) begin
      mc_write_o  <= 1'b1;
      mc_id_o     <= {ID_WRITE, write_index};
      mc_addr_o   <= drain_line.addr;
      mc_data_o   <= drain_line.line.data;
      mc_meta_o   <= drain_line.line.meta;
      mc_poison_o <= drain_line.line.poison;
    end else if (pick_miss) begin
      mc_write_o  <= 1'b0;
      mc_id_o     <= {ID_READ, miss_index};
      mc_addr_o   <= miss_addr;
      mc_data_o   <= '0;
      mc_meta_o   <= '0;
      mc_poison_o <= 1'b0;
    end
  end

  // the retry flag is control state, read by the reserve
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_retry_q <= 1'b0;
    end else if (pick_record || pick_drain || pick_miss) begin
      mc_retry_q <= pick_drain && drain_line.retry;
    end
  end

  // drain priority
  logic [CountW-1:0] released_waiting;

  assign released_waiting = ptr_distance(issue_q, commit_ptr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_priority_q <= 1'b0;
    end else begin
      drain_priority_q <= released_waiting > drain_high_i || over_capacity_i || pf_drain_i;
    end
  end

  assign drain_priority_o = drain_priority_q;

  // entry state updates
  logic              sent_write;
  logic [IndexW-1:0] sent_entry;
  logic              retry_loaded;

  assign sent_write = mc_valid_o && mc_ready_i && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_WRITE;
  assign sent_entry = mc_id_o[IndexW-1:0];
  assign sent_retry = sent_write && mc_retry_q;
  assign retry_loaded = pick_drain && drain_line.retry;
  // a retry leaves the waiting ones when loaded and rejoins them when taken
  // back, and the two never fall in one cycle
  assign retry_moved = retry_loaded || (start_drop && mc_retry_q);
  assign retry_moved_entry = start_drop ? command_entry : drain_line.entry;

  always_comb begin
    issued_d      = issued_q;
    offered_d     = offered_q;
    in_flight_d   = in_flight_q;
    durable_d     = durable_q;
    lost_d        = lost_q;
    retry_wait_d  = retry_wait_q;
    superseded_d  = superseded_q;
    successor_d   = successor_q;
    retries_d     = retries_q;
    waits_retry_d = waits_retry_q;
    spend_lost    = '0;

    for (int entry = 0; entry < DEPTH; entry++) begin
      // entries that take a successor's outcome
      if (superseded_q[entry] && !finished_now[entry]) begin
        if (ack_durable && successor_q[entry] == ack_entry_q) begin
          durable_d[entry] = 1'b1;
        end
        if (decide_fire && successor_q[entry] == ack_entry_q) begin
          case (decide)
            DECIDE_LOST, DECIDE_SUPERSEDED_LOST: begin
              lost_d[entry]     = 1'b1;
              spend_lost[entry] = decide_spent;
            end
            DECIDE_DURABLE: durable_d[entry] = 1'b1;
            DECIDE_REPOINT: begin
              successor_d[entry]   = target;
              waits_retry_d[entry] = target_waits;
            end
            default: waits_retry_d[entry] = 1'b1;
          endcase
        end
        if (retry_moved && follows_moved[entry]) begin
          waits_retry_d[entry] = start_drop;
        end
        if (spend && waits_retry_q[entry]) begin
          lost_d[entry]     = 1'b1;
          spend_lost[entry] = 1'b1;
        end
      end
    end

    if (issue_grant) begin
      issued_d[issue_q[IndexW-1:0]] = 1'b1;
    end
    if (pick_drain) begin
      offered_d[drain_line.entry] = 1'b1;
    end
    if (sent_write) begin
      in_flight_d[sent_entry] = 1'b1;
    end
    if (retry_grant) begin
      retry_wait_d[retry_entry] = 1'b0;
    end
    if (ack_durable) begin
      in_flight_d[ack_entry_q] = 1'b0;
      durable_d[ack_entry_q]   = 1'b1;
    end

    if (decide_fire) begin
      in_flight_d[ack_entry_q] = 1'b0;
      case (decide)
        DECIDE_RETRY: begin
          retry_wait_d[ack_entry_q] = 1'b1;
          retries_d[ack_entry_q]    = retries_q[ack_entry_q] + RetryW'(1);
        end
        DECIDE_LOST: lost_d[ack_entry_q] = 1'b1;
        DECIDE_DURABLE: begin
          superseded_d[ack_entry_q] = 1'b1;
          durable_d[ack_entry_q]    = 1'b1;
        end
        DECIDE_SUPERSEDED_LOST: begin
          superseded_d[ack_entry_q] = 1'b1;
          lost_d[ack_entry_q]       = 1'b1;
          spend_lost[ack_entry_q]   = decide_spent;
        end
        default: begin
          superseded_d[ack_entry_q]  = 1'b1;
          successor_d[ack_entry_q]   = target;
          waits_retry_d[ack_entry_q] = target_waits;
        end
      endcase
    end
    if (rewind) begin
      issued_d  = issued_d & ~rewind_issued;
      offered_d = offered_d & ~rewind_issued;
    end
    if (spend) begin
      lost_d       = lost_d | retry_pending;
      spend_lost   = spend_lost | retry_pending;
      retry_wait_d = retry_wait_d & ~retry_pending;
    end else if (rewind) begin
      retry_wait_d = retry_wait_d | rewind_retry;
    end

    if (retire_valid_i) begin
      issued_d[retire_entry_i]      = 1'b0;
      offered_d[retire_entry_i]     = 1'b0;
      in_flight_d[retire_entry_i]   = 1'b0;
      durable_d[retire_entry_i]     = 1'b0;
      lost_d[retire_entry_i]        = 1'b0;
      retry_wait_d[retire_entry_i]  = 1'b0;
      superseded_d[retire_entry_i]  = 1'b0;
      retries_d[retire_entry_i]     = '0;
      waits_retry_d[retire_entry_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      offered_q     <= '0;
      in_flight_q   <= '0;
      durable_q     <= '0;
      lost_q        <= '0;
      retry_wait_q  <= '0;
      superseded_q  <= '0;
      retries_q     <= '0;
      waits_retry_q <= '0;
      lost_new_q    <= '0;
      spend_held_q  <= '0;
    end else begin
      issued_q      <= issued_d;
      offered_q     <= offered_d;
      in_flight_q   <= in_flight_d;
      durable_q     <= durable_d;
      lost_q        <= lost_d;
      retry_wait_q  <= retry_wait_d;
      superseded_q  <= superseded_d;
      retries_q     <= retries_d;
      waits_retry_q <= waits_retry_d;
      lost_new_q    <= (lost_d & ~lost_q & ~spend_lost) | spend_held_q;
      spend_held_q  <= spend_lost & ~lost_q;
    end
  end

  // successors are read only while their superseded flag is set
  always_ff @(posedge clk_i) begin
    successor_q <= successor_d;
  end

  // A lost entry shows as finished only once its loss event is out, so head
  // cannot pass it before the flush unit has compared its barriers with it.
  assign finished_o = durable_q | (lost_q & ~lost_new_q & ~spend_held_q);
  assign lost_o = lost_q & ~lost_new_q & ~spend_held_q;

  // outcomes as decided, ahead of the loss event
  assign outcome_durable_o = durable_q;
  assign outcome_lost_o = lost_q;

  // A loss stops reads from hitting the write from the cycle after its
  // acknowledge, ahead of the loss event.
  logic loss_decided;
  logic ack_loss;

  assign loss_decided = decide_fire && (decide == DECIDE_LOST || decide == DECIDE_SUPERSEDED_LOST);
  assign ack_loss = loss_decided && !decide_spent;

  always_comb begin
    loss_decided_o = lost_q;
    if (loss_decided) begin
      loss_decided_o[ack_entry_q] = 1'b1;
    end
    if (spend) begin
      loss_decided_o = loss_decided_o | retry_pending;
    end
  end

  // oldest entry of a loss event, searched a cycle after the loss
  logic [ DEPTH-1:0] lost_upper;
  logic              upper_found;
  logic [IndexW-1:0] upper_entry;
  logic [IndexW-1:0] any_entry;
  logic [CountW-1:0] lost_count;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      lost_upper[entry] = lost_new_q[entry] && IndexW'(entry) >= head_i[IndexW-1:0];
    end
    upper_found = 1'b0;
    upper_entry = '0;
    any_entry   = '0;
    lost_count  = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (lost_upper[entry]) begin
        upper_found = 1'b1;
        upper_entry = IndexW'(entry);
      end
      if (lost_new_q[entry]) begin
        any_entry = IndexW'(entry);
      end
      lost_count += CountW'(lost_new_q[entry]);
    end
  end

  // A loss by an acknowledge is decided in the acknowledge's cycle and
  // reaches lost_d a cycle later, but a loss by a spent reserve reaches it in
  // its deciding cycle, which can also decide an acknowledge. The spend's
  // losses are therefore held a cycle in spend_held_q and join the next
  // cycle's event, so that every loss reaches the error log 4 cycles after
  // its deciding cycle, as a read error does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_valid_o        <= 1'b0;
      loss_entry_o        <= '0;
      event_writes_lost_o <= '0;
    end else begin
      loss_valid_o        <= |lost_new_q;
      loss_entry_o        <= upper_found ? upper_entry : any_entry;
      event_writes_lost_o <= lost_count;
    end
  end

  // Every spend loses at least one retry that was not yet lost, so the held
  // losses mark exactly the cycles after a spend.
  logic spent_before;

  assign spent_before = |spend_held_q;

  assign loss_pending_o = (ma_valid_i && ma_error_i && ma_kind == ID_WRITE && idle_seen_q)
      || loss_decided || spend || spent_before || |lost_new_q;

  // address of each issued entry, read back for the error log
  logic              report_q;
  logic [ADDR_W-1:0] report_addr;

  fer_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ADDR_W)
  ) u_address (
      .clk_i    (clk_i),
      .wr_en_i  (read_pending_q),
      .wr_addr_i(read_entry_q),
      .wr_data_i(ram_addr_i),
      .rd_en_i  (loss_valid_o),
      .rd_addr_i(loss_entry_o),
      .rd_data_o(report_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= 1'b0;
    end else begin
      report_q <= loss_valid_o;
    end
  end

  always_comb begin
    write_error_o                  = '0;
    write_error_o.valid            = report_q;
    write_error_o.kind             = ERROR_WRITE_LOST;
    write_error_o.addr[ADDR_W-1:0] = report_addr;
  end

  assign event_write_error_o = ack_failed;
  assign event_retry_o = sent_retry;
  assign event_superseded_o = decide_fire && (decide == DECIDE_DURABLE
      || decide == DECIDE_SUPERSEDED_LOST || decide == DECIDE_REPOINT);

  // handshakes and ordering
  `FER_ASSERT_HOLD(mc_hold_a, mc_valid_o, mc_ready_i, {mc_write_o, mc_id_o, mc_addr_o, mc_data_o,
                                                       mc_meta_o, mc_poison_o})
  `FER_ASSERT_IMPLY(no_command_before_idle_a, mc_valid_o, idle_seen_q)
  `FER_ASSERT_IMPLY(no_read_before_idle_a, drain_read_valid_o, idle_seen_q)
  `FER_ASSERT_IMPLY(write_id_unique_a, sent_write, !in_flight_q[sent_entry])
  `FER_ASSERT_IMPLY(write_id_in_range_a, sent_write, 32'(sent_entry) < DEPTH)
  `FER_ASSERT_IMPLY(issue_released_a, issue_grant, ptr_distance(head_i, issue_q) < ptr_distance(
                    head_i, commit_ptr_i))
  `FER_ASSERT(issue_within_commit_a, ptr_distance(head_i, issue_q) <= ptr_distance(head_i,
                                                                                   commit_ptr_i))
  `FER_ASSERT_IMPLY(issue_before_mark_a, issue_grant && miss_mark_valid_i, ptr_distance(
                    head_i, issue_q) < ptr_distance(head_i, miss_mark_i))
  `FER_ASSERT_IMPLY(retry_no_younger_issued_a, retry_grant,
                    !(newer_valid_i[retry_entry] && offered_q[newer_entry_i[retry_entry]]))
  `FER_ASSERT_IMPLY(no_issue_while_deciding_a, ack_failed, !issue_grant && !pick_drain)
  `FER_ASSERT_IMPLY(no_read_while_spending_a, spend, !read_grant && !pick_drain)
  `FER_ASSERT_IMPLY(no_load_in_halt_a, pf_halt_i, !pick_drain)
  `FER_ASSERT_IMPLY(spend_leaves_no_retry_a, spend, ##1 retry_wait_q == '0 && !retry_in_skid)
  `FER_ASSERT_IMPLY(retry_within_reserve_a, retry_loaded && pf_drain_i,
                    reserve_taken < 9'(pf_retries_i))
  `FER_ASSERT_IMPLY(
      line_within_capacity_a,
      pick_drain && !drain_line.retry && pf_drain_i && pf_lines >= (CountW + 1)'(capacity_i),
      !offered_open)
  `FER_ASSERT_IMPLY(issue_before_held_mark_a, issue_grant && miss_held, ptr_distance(
                    head_i, issue_q) < ptr_distance(head_i, held_mark_q))
  `FER_ASSERT_IMPLY(line_before_held_mark_a, pick_drain && miss_held, entry_age(
                    head_i[IndexW-1:0], drain_line.entry) < ptr_distance(head_i, held_mark_q))
  `FER_ASSERT_IMPLY(preempt_unoffered_read_a, preempt,
                    !mc_valid_o && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_READ)
  `FER_ASSERT_IMPLY(one_miss_held_a, parked_q, !(command_valid_q && command_gated_q))
  `FER_ASSERT(offered_were_issued_a, (offered_q & ~issued_q) == '0)
  `FER_ASSERT_IMPLY(no_issue_while_retry_a, retry_valid, !issue_grant)
  `FER_ASSERT_IMPLY(retry_pending_counted_a, retry_valid, retries_pending_q != '0)
  `FER_ASSERT_IMPLY(retry_sent_was_pending_a, sent_retry, retries_pending_q != '0)
  `FER_ASSERT_IMPLY(loss_event_latency_a, ack_loss, ##2 loss_valid_o)
  `FER_ASSERT_IMPLY(spend_event_latency_a, spend, ##3 loss_valid_o)
  `FER_ASSERT_IMPLY(spend_apart_a, spend, !spent_before)
  `FER_ASSERT_IMPLY(loss_event_cause_a, loss_valid_o, $past(ack_loss, 2) || $past(spend, 3))
  `FER_ASSERT_IMPLY(ack_in_flight_a, ack_write, in_flight_q[ma_id_i[IndexW-1:0]])
  `FER_ASSERT(ack_select_matches_a, ack_select_q == DEPTH'(1) << ack_entry_q)
  `FER_ASSERT_IMPLY(skid_no_overflow_a, skid_push && !skid_pop, 32'(skid_count_q) < SkidDepth)
  `FER_ASSERT_IMPLY(skid_no_underflow_a, skid_pop, skid_count_q != '0)
  `FER_ASSERT_IMPLY(retire_finished_a, retire_valid_i, finished_o[retire_entry_i])
  `FER_ASSERT(outcome_exclusive_a, (durable_q & lost_q) == '0)
  `FER_ASSERT_IMPLY(one_pick_a, pick_record || pick_drain || pick_miss,
                    $onehot({pick_record, pick_drain, pick_miss}))

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_checks
    `FER_ASSERT_IMPLY(successor_final_a, superseded_q[entry] && !finished_now[entry],
                      !superseded_q[successor_q[entry]] || finished_now[successor_q[entry]])
    `FER_ASSERT_IMPLY(retry_not_in_flight_a, retry_wait_q[entry], !in_flight_q[entry])
    `FER_ASSERT_IMPLY(retry_not_finished_a, retry_wait_q[entry], !finished_now[entry])
  end

endmodule
