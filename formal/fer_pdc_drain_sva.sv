module fer_pdc_drain_sva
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

    input logic [  PtrW-1:0]             head_i,
    input logic [  PtrW-1:0]             commit_ptr_i,
    input logic [  PtrW-1:0]             issue_q,
    input logic                          issue_grant,
    input logic                          retry_grant,
    input logic                          read_pending_q,
    input logic [IndexW-1:0]             read_entry_q,
    input logic                          read_retry_q,
    input logic [       1:0]             skid_count_q,
    input logic [IndexW-1:0]             skid_entry_0,
    input logic [IndexW-1:0]             skid_entry_1,
    input logic                          skid_retry_0,
    input logic                          skid_retry_1,
    input logic                          mc_retry_q,
    input logic                          command_valid_q,
    input logic                          mc_valid_o,
    input logic                          mc_ready_i,
    input logic [   IdW-1:0]             mc_id_o,
    input logic                          miss_mark_valid_i,
    input logic [  PtrW-1:0]             miss_mark_i,
    input logic                          pf_halt_i,
    input logic                          retire_valid_i,
    input logic [IndexW-1:0]             retire_entry_i,
    input logic [ DEPTH-1:0]             issued_q,
    input logic [ DEPTH-1:0]             in_flight_q,
    input logic [ DEPTH-1:0]             durable_q,
    input logic [ DEPTH-1:0]             lost_q,
    input logic [ DEPTH-1:0]             finished_o,
    input logic [ DEPTH-1:0]             retry_wait_q,
    input logic [ DEPTH-1:0]             offered_q,
    input logic [ DEPTH-1:0]             superseded_q,
    input logic [ DEPTH-1:0][IndexW-1:0] successor_q,
    input logic                          ack_valid_q,
    input logic [IndexW-1:0]             ack_entry_q,
    input logic                          ack_failed,
    input logic                          pick_drain,
    input logic                          retry_valid,
    input logic [IndexW-1:0]             retry_entry,
    input logic                          idle_seen_q,
    input logic                          miss_room_i,
    input logic [ DEPTH-1:0]             newer_valid_i,
    input logic [ DEPTH-1:0][IndexW-1:0] newer_entry_i,
    input logic [  PtrW-1:0]             tail_i,
    input logic                          start_drop,
    input logic                          spend,
    input logic                          retry_in_skid,
    input logic                          retry_loaded,
    input logic                          drain_line_retry,
    input logic [       8:0]             reserve_taken,
    input logic [       7:0]             pf_retries_i,
    input logic [       7:0]             pf_retries_used_q,
    input logic                          pf_drain_i,
    input logic                          line_first_offer,
    input logic [fer_pdc_pkg::CountW-1:0] pf_lines_q,
    input logic [  fer_pdc_pkg::CountW:0] pf_lines,
    input logic [fer_pdc_pkg::CountW-1:0] capacity_i,
    input logic                          offered_open,
    input logic                          miss_held,
    input logic                          tail_back,
    input logic [  PtrW-1:0]             held_mark_q,
    input logic [ DEPTH-1:0]             waits_retry_q,
    input logic [ DEPTH-1:0]             spend_held_q
);

  localparam int unsigned CountW = $clog2(2 * DEPTH + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  function automatic count_t span(ptr_t ptr, ptr_t base);
    if (ptr[PtrW-1] == base[PtrW-1]) return count_t'(ptr[IndexW-1:0]) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(ptr[IndexW-1:0]);
  endfunction

  function automatic count_t age(logic [IndexW-1:0] entry, ptr_t base);
    if (entry >= base[IndexW-1:0]) return count_t'(entry) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(entry);
  endfunction

  logic              command_write;
  logic [IndexW-1:0] command_entry;
  logic              sent;
  logic [ DEPTH-1:0] ever_sent_q;
  logic [ DEPTH-1:0] pipe_once;
  logic [ DEPTH-1:0] pipe_twice;
  logic [ DEPTH-1:0] retry_held;
  logic              retry_flag_wrong;
  logic              retry_behind_new_line;
  logic              order_wrong;

  assign command_write = command_valid_q && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_WRITE;
  assign command_entry = mc_id_o[IndexW-1:0];
  assign sent = command_write && mc_valid_o && mc_ready_i;

  // a read miss first offered in this cycle
  logic read_offered_q;
  logic read_first_offer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_offered_q <= 1'b0;
    else read_offered_q <= mc_valid_o && !mc_ready_i && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_READ;
  end

  assign read_first_offer = mc_valid_o && id_kind_e'(mc_id_o[IdW-1-:2]) == ID_READ && !read_offered_q;

  int unsigned failures;
  int unsigned first_sends;

  always_ff @(posedge clk_i) begin
    if (rst_ni && sent && !ever_sent_q[command_entry]) first_sends <= first_sends + 1;
  end

  // a halt drops the lines between the data ram and the port
  logic halted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) halted_q <= 1'b0;
    else if (pf_halt_i) halted_q <= 1'b1;
  end

  // entries sent at least once since their allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ever_sent_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (retire_valid_i && retire_entry_i == entry) ever_sent_q[entry] <= 1'b0;
        else if (sent && command_entry == entry) ever_sent_q[entry] <= 1'b1;
      end
    end
  end

  // each entry in the read, the skid or the command register at most once
  logic sent_not_prefix;
  logic pipe_order_wrong;

  always_comb begin
    logic [3:0]             held;
    logic [3:0][IndexW-1:0] held_entry;
    logic [3:0]             held_retry;
    held = {read_pending_q, skid_count_q >= 2'd2, skid_count_q >= 2'd1, command_write};
    held_entry = {read_entry_q, skid_entry_1, skid_entry_0, command_entry};
    held_retry = {read_retry_q, skid_retry_1, skid_retry_0, mc_retry_q};
    retry_flag_wrong = (read_pending_q && read_retry_q != ever_sent_q[read_entry_q])
        || (command_write && mc_retry_q != ever_sent_q[command_entry])
        || (skid_count_q >= 2'd1 && skid_retry_0 != ever_sent_q[skid_entry_0])
        || (skid_count_q >= 2'd2 && skid_retry_1 != ever_sent_q[skid_entry_1]);
    pipe_order_wrong = 1'b0;
    retry_behind_new_line = 1'b0;
    for (int held_index = 1; held_index < 4; held_index++) begin
      if (held[held_index] && !held_retry[held_index] && retry_wait_q != '0) begin
        retry_behind_new_line = 1'b1;
      end
    end
    for (int later = 0; later < 4; later++) begin
      for (int earlier = 0; earlier < later; earlier++) begin
        // the command register may hold a new line loaded before the retry
        if (earlier > 0 && held[later] && held[earlier] && held_retry[later] && !held_retry[earlier]) begin
          retry_behind_new_line = 1'b1;
        end
        if (held[later] && held[earlier] && !ever_sent_q[held_entry[later]] && !ever_sent_q[held_entry[earlier]]
            && age(
                held_entry[later], head_i
            ) <= age(
                held_entry[earlier], head_i
            )) begin
          pipe_order_wrong = 1'b1;
        end
      end
    end
    sent_not_prefix = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      // lines dropped by a halt or taken back by a retry are younger than those
      // still held
      for (int held_index = 0; held_index < 4; held_index++) begin
        if ((issued_q[entry] || age(IndexW'(entry), head_i) < span(issue_q, head_i)) && !ever_sent_q[entry] && !pipe_once[entry] && held[held_index]
            && !ever_sent_q[held_entry[held_index]]
            && age(
                IndexW'(entry), head_i
            ) < age(
                held_entry[held_index], head_i
            )) begin
          pipe_order_wrong = 1'b1;
        end
      end
      for (int older = 0; older < DEPTH; older++) begin
        if (ever_sent_q[entry] && !ever_sent_q[older] && age(
                IndexW'(older), head_i
            ) < age(
                IndexW'(entry), head_i
            )) begin
          sent_not_prefix = 1'b1;
        end
      end
    end
  end

  always_comb begin
    order_wrong = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [2:0] copies;
      copies = 3'(read_pending_q && read_entry_q == entry) + 3'(command_write && command_entry == entry)
          + 3'(skid_count_q >= 2'd1 && skid_entry_0 == entry) + 3'(skid_count_q >= 2'd2 && skid_entry_1 == entry);
      pipe_once[entry] = copies == 3'd1;
      retry_held[entry] = (read_pending_q && read_retry_q && read_entry_q == entry)
          || (command_write && mc_retry_q && command_entry == entry)
          || (skid_count_q >= 2'd1 && skid_retry_0 && skid_entry_0 == entry)
          || (skid_count_q >= 2'd2 && skid_retry_1 && skid_entry_1 == entry);
      pipe_twice[entry] = copies > 3'd1;
      // an entry goes out first only after every older one
      if (sent && command_entry == entry && !ever_sent_q[entry]) begin
        for (int older = 0; older < DEPTH; older++) begin
          if (age(
                  IndexW'(older), head_i
              ) < age(
                  IndexW'(entry), head_i
              ) && !ever_sent_q[older] && !finished_o[older]) begin
            order_wrong = 1'b1;
          end
        end
      end
    end
  end

  // retry reserve, power-fail lines and read misses held by the drain
  logic             pf_drain_q;
  logic             pre_retry_q;
  logic             pre_retry;
  logic [      8:0] pf_retry_sends_q;
  logic [      8:0] reserve_bound;
  logic             spend_q;
  logic [DEPTH-1:0] retry_on_way;
  logic             line_past_held_mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_drain_q       <= 1'b0;
      pre_retry_q      <= 1'b0;
      pf_retry_sends_q <= '0;
      spend_q          <= 1'b0;
    end else begin
      pf_drain_q <= pf_drain_i;
      spend_q    <= spend;
      pre_retry_q <= pre_retry;
      if (pf_drain_i && sent && mc_retry_q && pf_retry_sends_q != 9'd255) begin
        pf_retry_sends_q <= pf_retry_sends_q + 9'd1;
      end
    end
  end

  // a retry already offered when the sequence starts goes out whatever the
  // reserve
  assign pre_retry = pf_drain_i && !pf_drain_q ? command_write && mc_valid_o && mc_retry_q
      : pre_retry_q;
  assign reserve_bound = 9'(pf_retries_i) > 9'(pre_retry) ? 9'(pf_retries_i) : 9'(pre_retry);

  always_comb begin
    retry_on_way = '0;
    if (read_pending_q && read_retry_q) retry_on_way[read_entry_q] = 1'b1;
    if (skid_count_q >= 2'd1 && skid_retry_0) retry_on_way[skid_entry_0] = 1'b1;
    if (skid_count_q >= 2'd2 && skid_retry_1) retry_on_way[skid_entry_1] = 1'b1;
    line_past_held_mark = 1'b0;
    if (miss_held) begin
      if (read_pending_q && !read_retry_q && age(read_entry_q, head_i) >= span(held_mark_q, head_i))
        line_past_held_mark = 1'b1;
      if (skid_count_q >= 2'd1 && !skid_retry_0 && age(skid_entry_0, head_i) >= span(held_mark_q, head_i))
        line_past_held_mark = 1'b1;
      if (skid_count_q >= 2'd2 && !skid_retry_1 && age(skid_entry_1, head_i) >= span(held_mark_q, head_i))
        line_past_held_mark = 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  head_issue_commit_order :
  assert property (span(issue_q, head_i) <= span(commit_ptr_i, head_i) && 32'(issue_q[IndexW-1:0]) < DEPTH)
  else begin
    failures++;
    $error("%m");
  end
  no_unreleased_entry_issued :
  assert property (!issue_grant || span(issue_q, head_i) < span(commit_ptr_i, head_i))
  else begin
    failures++;
    $error("%m");
  end
  no_issue_at_or_after_miss_mark :
  assert property (!(issue_grant && miss_mark_valid_i) || span(issue_q, head_i) < span(miss_mark_i, head_i))
  else begin
    failures++;
    $error("%m");
  end
  write_sent_only_if_released :
  assert property (!sent || age(command_entry, head_i) < span(commit_ptr_i, head_i))
  else begin
    failures++;
    $error("%m");
  end
  first_sends_in_entry_order :
  assert property (!order_wrong)
  else begin
    failures++;
    $error("%m");
  end
  sent_entries_from_head :
  assert property (!sent_not_prefix && (ever_sent_q & ~issued_q) == '0)
  else begin
    failures++;
    $error("%m");
  end
  unsent_lines_in_entry_order :
  assert property (!pipe_order_wrong)
  else begin
    failures++;
    $error("%m");
  end
  line_never_twice_in_pipeline :
  assert property (pipe_twice == '0)
  else begin
    failures++;
    $error("%m");
  end
  retry_only_of_sent_lines :
  assert property (!retry_flag_wrong)
  else begin
    failures++;
    $error("%m");
  end
  retries_ahead_of_new_lines :
  assert property (!retry_behind_new_line)
  else begin
    failures++;
    $error("%m");
  end
  write_not_sent_while_in_flight :
  assert property (!sent || !in_flight_q[command_entry])
  else begin
    failures++;
    $error("%m");
  end
  outcome_exclusive :
  assert property ((durable_q & lost_q) == '0)
  else begin
    failures++;
    $error("%m");
  end
  no_line_loaded_while_deciding :
  assert property (!ack_failed || (!issue_grant && !pick_drain))
  else begin
    failures++;
    $error("%m");
  end
  retry_ahead_of_younger_write :
  assert property (!retry_grant || !newer_valid_i[retry_entry] || !offered_q[newer_entry_i[retry_entry]])
  else begin
    failures++;
    $error("%m");
  end
  read_offered_with_room :
  assert property (!read_first_offer || miss_room_i)
  else begin
    failures++;
    $error("%m");
  end
  only_reads_wait_for_room :
  assert property (!command_valid_q || mc_valid_o || start_drop || id_kind_e'(mc_id_o[IdW-1-:2]) == ID_READ)
  else begin
    failures++;
    $error("%m");
  end
  retries_sent_counted :
  assert property (pf_retry_sends_q == 9'(pf_retries_used_q))
  else begin
    failures++;
    $error("%m");
  end
  retries_counted_only_in_sequence :
  assert property (pf_drain_q || pf_retry_sends_q == '0)
  else begin
    failures++;
    $error("%m");
  end
  retry_flag_only_on_writes :
  assert property (!(command_valid_q && mc_retry_q) || id_kind_e'(mc_id_o[IdW-1-:2]) == ID_WRITE)
  else begin
    failures++;
    $error("%m");
  end
  retries_sent_within_reserve :
  assert property (!pf_drain_i || pf_retry_sends_q + 9'(sent && mc_retry_q) <= reserve_bound)
  else begin
    failures++;
    $error("%m");
  end
  reserve_taken_within_bound :
  assert property (!pf_drain_q || reserve_taken <= reserve_bound)
  else begin
    failures++;
    $error("%m");
  end
  retry_loaded_within_reserve :
  assert property (!(retry_loaded && pf_drain_i) || reserve_taken < 9'(pf_retries_i))
  else begin
    failures++;
    $error("%m");
  end
  no_retry_waits_after_spend :
  assert property (!spend_q || (retry_wait_q == '0 && !retry_in_skid))
  else begin
    failures++;
    $error("%m");
  end
  spend_held_exactly_after_spend :
  assert property (spend_q == (spend_held_q != '0))
  else begin
    failures++;
    $error("%m");
  end
  line_loaded_within_capacity :
  assert property (!(pick_drain && !drain_line_retry && pf_drain_i && pf_lines >= (fer_pdc_pkg::CountW + 1)'(capacity_i)) || !offered_open)
  else begin
    failures++;
    $error("%m");
  end
  no_issue_at_or_after_held_mark :
  assert property (!(issue_grant && miss_held) || span(issue_q, head_i) < span(held_mark_q, head_i))
  else begin
    failures++;
    $error("%m");
  end
  held_mark_in_range :
  assert property (!miss_held || (span(issue_q, head_i) <= span(held_mark_q, head_i) && (tail_back || span(held_mark_q, head_i) <= span(tail_i, head_i)) && 32'(held_mark_q[IndexW-1:0]) < DEPTH))
  else begin
    failures++;
    $error("%m");
  end
  new_lines_before_held_mark :
  assert property (!line_past_held_mark)
  else begin
    failures++;
    $error("%m");
  end
  new_write_sent_before_held_mark :
  assert property (!(miss_held && sent && !ever_sent_q[command_entry]) || age(command_entry, head_i) < span(held_mark_q, head_i))
  else begin
    failures++;
    $error("%m");
  end
  entries_in_range :
  assert property ((!command_write || 32'(command_entry) < DEPTH) && (!read_pending_q || 32'(read_entry_q) < DEPTH) && (skid_count_q < 2'd1 || 32'(skid_entry_0) < DEPTH) && (skid_count_q < 2'd2 || 32'(skid_entry_1) < DEPTH) && (!ack_valid_q || 32'(ack_entry_q) < DEPTH) && (!retry_valid || 32'(retry_entry) < DEPTH))
  else begin
    failures++;
    $error("%m");
  end
  no_line_read_after_halt :
  assert property (!halted_q || (!read_pending_q && skid_count_q == '0))
  else begin
    failures++;
    $error("%m");
  end
  no_line_loaded_in_halt :
  assert property (!pf_halt_i || !pick_drain)
  else begin
    failures++;
    $error("%m");
  end
  nothing_before_media_idle :
  assert property (idle_seen_q || (issued_q == '0 && !command_valid_q && !read_pending_q && skid_count_q == '0))
  else begin
    failures++;
    $error("%m");
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic acked;
    logic open;
    logic [2:0] places;

    // a write stays in flight through the cycle that decides its acknowledge
    assign acked = ack_valid_q && ack_entry_q == entry;
    assign open = issued_q[entry] && !durable_q[entry] && !lost_q[entry] && !superseded_q[entry];
    assign places = 3'(pipe_once[entry]) + 3'(in_flight_q[entry]) + 3'(retry_wait_q[entry]);

    outcome_only_of_issued :
    assert property (!(durable_q[entry] || lost_q[entry] || retry_wait_q[entry] || superseded_q[entry]) || issued_q[entry])
    else begin
      failures++;
      $error("%m");
    end
    outcome_only_of_sent :
    assert property (!(in_flight_q[entry] || durable_q[entry] || lost_q[entry] || retry_wait_q[entry] || superseded_q[entry]) || ever_sent_q[entry])
    else begin
      failures++;
      $error("%m");
    end
    unsent_write_in_pipeline :
    assert property (!issued_q[entry] || ever_sent_q[entry] || pipe_once[entry] || halted_q)
    else begin
      failures++;
      $error("%m");
    end
    open_write_in_one_place :
    assert property (!open || places == 3'd1 || (halted_q && places == 3'd0))
    else begin
      failures++;
      $error("%m");
    end
    finished_write_nowhere :
    assert property (open || places == 3'd0)
    else begin
      failures++;
      $error("%m");
    end
    acknowledge_of_write_in_flight :
    assert property (!acked || in_flight_q[entry])
    else begin
      failures++;
      $error("%m");
    end
    successor_open_and_younger :
    assert property (!(superseded_q[entry] && !durable_q[entry] && !lost_q[entry]) || (32'(successor_q[entry]) < DEPTH && offered_q[successor_q[entry]] && !superseded_q[successor_q[entry]] && age(successor_q[entry], head_i) > age(entry, head_i)))
    else begin
      failures++;
      $error("%m");
    end
    // A retry in the cycle of the halt takes the skid's lines back but not the
    // line arriving from the data ram, which the halt drops. The drain reads
    // nothing more until reset, so after a halt an entry may disagree with
    // the issue pointer only if it was never sent.
    issued_exactly_below_issue_pointer :
    assert property (issued_q[entry] == (age(entry, head_i) < span(issue_q, head_i)) || (halted_q && !ever_sent_q[entry] && !pipe_once[entry] && !in_flight_q[entry]))
    else begin
      failures++;
      $error("%m");
    end
    issued_only_released :
    assert property (!issued_q[entry] || age(entry, head_i) < span(commit_ptr_i, head_i))
    else begin
      failures++;
      $error("%m");
    end
    pipeline_only_issued :
    assert property (!pipe_once[entry] || issued_q[entry])
    else begin
      failures++;
      $error("%m");
    end
    in_flight_only_issued :
    assert property (!in_flight_q[entry] || issued_q[entry])
    else begin
      failures++;
      $error("%m");
    end
    offered_exactly_loaded_or_sent :
    assert property (offered_q[entry] == (ever_sent_q[entry] || (command_write && command_entry == entry)))
    else begin
      failures++;
      $error("%m");
    end
    follower_flag_exact :
    assert property (!(superseded_q[entry] && !durable_q[entry] && !lost_q[entry]) || halted_q || waits_retry_q[entry] == (retry_wait_q[successor_q[entry]] || retry_on_way[successor_q[entry]]))
    else begin
      failures++;
      $error("%m");
    end
    retry_behind_no_offered_younger :
    assert property (!(retry_wait_q[entry] || retry_held[entry]) || !newer_valid_i[entry] || !offered_q[newer_entry_i[entry]])
    else begin
      failures++;
      $error("%m");
    end
  end

endmodule

bind fer_pdc_drain fer_pdc_drain_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .READS (READS)
) u_drain_sva (
    .skid_entry_0(skid_q[0].entry),
    .skid_entry_1(skid_q[1].entry),
    .skid_retry_0(skid_q[0].retry),
    .skid_retry_1(skid_q[1].retry),
    .drain_line_retry(drain_line.retry),
    .*
);
