`include "fer_assert.svh"

module fer_pdc_buffer
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned ADDR_W = 34,
    parameter  int unsigned TAG_W  = 10,
    parameter  int unsigned READS  = 32,
    localparam int unsigned IndexW = $clog2(DEPTH),
    localparam int unsigned PtrW   = IndexW + 1,
    localparam int unsigned SlotW  = $clog2(READS + ResponseSlack)
) (
    input logic clk_i,
    input logic rst_ni,

    // commit port
    input  logic commit_valid_i,
    input  logic commit_discard_i,
    output logic commit_ready_o,
    input  logic auto_commit_i,
    input  logic pf_commit_close_i,
    input  logic pf_drop_i,

    // allocation at accept
    input logic               alloc_i,
    input line_t              alloc_line_i,
    input logic  [ADDR_W-1:0] alloc_addr_i,

    // lookup stage
    input logic              lookup_valid_i,
    input logic              lookup_write_i,
    input logic [ADDR_W-1:0] lookup_addr_i,
    input logic [IndexW-1:0] lookup_entry_i,
    input logic [ TAG_W-1:0] lookup_tag_i,
    input logic [ SlotW-1:0] lookup_slot_i,
    input logic [  PtrW-1:0] lookup_mark_i,

    // pointers and occupancy
    output logic              entry_free_o,
    output logic [  PtrW-1:0] head_o,
    output logic [  PtrW-1:0] commit_ptr_o,
    output logic [  PtrW-1:0] tail_o,
    output logic [CountW-1:0] usage_o,
    output logic              empty_o,
    output logic              commit_fire_o,
    output logic              drop_valid_o,
    output logic [CountW-1:0] drop_count_o,

    // read lookup result
    output logic              result_valid_o,
    output logic              result_hit_o,
    output logic [IndexW-1:0] result_entry_o,
    output logic [ADDR_W-1:0] result_addr_o,
    output logic [ TAG_W-1:0] result_tag_o,
    output logic [ SlotW-1:0] result_slot_o,
    output logic [  PtrW-1:0] result_mark_o,

    // data ram read port
    input  logic               hit_read_valid_i,
    input  logic  [IndexW-1:0] hit_read_entry_i,
    output logic               hit_read_ready_o,
    input  logic               drain_read_valid_i,
    input  logic  [IndexW-1:0] drain_read_entry_i,
    output logic               drain_read_ready_o,
    input  logic               drain_priority_i,
    output line_t              ram_data_o,
    output logic  [ADDR_W-1:0] ram_addr_o,

    // links and retirement
    output logic [ DEPTH-1:0]             newer_valid_o,
    output logic [ DEPTH-1:0][IndexW-1:0] newer_entry_o,
    input  logic [ DEPTH-1:0]             finished_i,
    input  logic [ DEPTH-1:0]             lost_i,
    output logic                          retire_valid_o,
    output logic [IndexW-1:0]             retire_entry_o,
    output logic                          retire_lost_o
);

  // every read in flight may hold one entry
  localparam int unsigned HoldW = $clog2(READS + ResponseSlack + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [HoldW-1:0] hold_t;

  function automatic ptr_t ptr_next(ptr_t ptr);
    if (ptr[IndexW-1:0] == index_t'(DEPTH - 1)) begin
      return {~ptr[PtrW-1], index_t'(0)};
    end
    return ptr + ptr_t'(1);
  endfunction

  // entries from base up to ptr, 0 to DEPTH
  function automatic logic [CountW-1:0] span(ptr_t ptr, ptr_t base);
    logic [CountW-1:0] ptr_index;
    logic [CountW-1:0] base_index;
    ptr_index  = CountW'(ptr[IndexW-1:0]);
    base_index = CountW'(base[IndexW-1:0]);
    if (ptr[PtrW-1] == base[PtrW-1]) begin
      return ptr_index - base_index;
    end
    return CountW'(DEPTH) - base_index + ptr_index;
  endfunction

  // pointers
  ptr_t                            head_q;
  ptr_t                            head_d;
  ptr_t                            commit_q;
  ptr_t                            commit_d;
  ptr_t                            tail_q;
  ptr_t                            tail_d;
  logic                            full;

  // entry state
  logic   [ DEPTH-1:0]             valid_q;
  logic   [ DEPTH-1:0]             valid_d;
  logic   [ DEPTH-1:0]             released_q;
  logic   [ DEPTH-1:0]             released_d;
  logic   [ DEPTH-1:0]             youngest_q;
  logic   [ DEPTH-1:0]             youngest_d;
  logic   [ DEPTH-1:0]             youngest_released_q;
  logic   [ DEPTH-1:0]             youngest_released_d;
  logic   [ DEPTH-1:0]             newer_valid_q;
  logic   [ DEPTH-1:0]             newer_valid_d;
  index_t [ DEPTH-1:0]             newer_entry_q;
  index_t [ DEPTH-1:0]             newer_entry_d;
  hold_t  [ DEPTH-1:0]             hold_q;
  hold_t  [ DEPTH-1:0]             hold_d;
  logic   [ DEPTH-1:0][ADDR_W-1:0] addr_q;
  logic   [ DEPTH-1:0]             busy;

  // commit port
  logic                            commit_take;
  logic                            commit_release;
  logic                            discard_take;
  logic                            drop;

  // lookup stage
  logic   [ DEPTH-1:0]             match;
  logic                            lookup_write;
  logic                            lookup_read;

  // index stage
  logic                            result_valid_q;
  logic   [ DEPTH-1:0]             result_onehot_q;
  logic   [ADDR_W-1:0]             result_addr_q;
  logic   [ TAG_W-1:0]             result_tag_q;
  logic   [ SlotW-1:0]             result_slot_q;
  ptr_t                            result_mark_q;
  index_t                          result_entry;

  // retirement
  index_t                          head_index;
  logic                            retire;

  // data ram
  logic                            ram_write_q;
  index_t                          ram_write_entry_q;
  line_t                           ram_write_line_q;
  logic                            hit_grant;
  logic                            drain_grant;
  logic                            drain_turn_q;
  index_t                          ram_read_entry;
  index_t                          ram_read_entry_q;
  logic                            hold_release_q;
  index_t                          hold_release_entry_q;

  assign head_index = head_q[IndexW-1:0];

  // commit port
  assign commit_ready_o = rst_ni && !pf_commit_close_i &&
      !(commit_discard_i && lookup_valid_i && lookup_write_i);
  assign commit_fire_o = commit_valid_i && commit_ready_o;
  assign commit_take = commit_fire_o && !commit_discard_i;
  assign discard_take = commit_fire_o && commit_discard_i;
  assign commit_release = commit_take || auto_commit_i;
  assign drop = discard_take || pf_drop_i;

  assign lookup_write = lookup_valid_i && lookup_write_i;
  assign lookup_read = lookup_valid_i && !lookup_write_i;

  // address match over the youngest entries
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      match[entry] = valid_q[entry] && youngest_q[entry] && addr_q[entry] == lookup_addr_i;
    end
  end

  assign full   = span(tail_q, head_q) == CountW'(DEPTH);
  assign retire = head_q != commit_q && finished_i[head_index];

  // A commit releases every entry allocated before this cycle, so it marks
  // all valid entries and copies the youngest flags as they leave the
  // lookup stage. A drop then keeps only the released entries and restores
  // their youngest flags from the released copy.
  always_comb begin
    valid_d             = valid_q;
    released_d          = released_q;
    youngest_d          = youngest_q;
    youngest_released_d = youngest_released_q;
    newer_valid_d       = newer_valid_q;
    newer_entry_d       = newer_entry_q;

    // lookup of a write
    if (lookup_write) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (match[entry]) begin
          youngest_d[entry]    = 1'b0;
          newer_valid_d[entry] = 1'b1;
          newer_entry_d[entry] = lookup_entry_i;
        end
      end
      youngest_d[lookup_entry_i] = 1'b1;
    end

    // commit
    if (commit_release) begin
      released_d          = valid_q;
      youngest_released_d = youngest_d;
    end

    // discard or power-fail drop
    if (drop) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        valid_d[entry] = valid_q[entry] && released_d[entry];
        youngest_d[entry] = youngest_released_d[entry] && valid_d[entry];
        youngest_released_d[entry] = youngest_released_d[entry] && valid_d[entry];
        if (!valid_d[entry] || youngest_released_d[entry]) begin
          newer_valid_d[entry] = 1'b0;
        end
      end
    end

    // A lost write answers no more reads. Its released copy stays, because a
    // drop still has to clear its link when it points into the dropped range.
    youngest_d = youngest_d & ~(lost_i & valid_q);

    // retirement
    if (retire) begin
      valid_d[head_index]             = 1'b0;
      released_d[head_index]          = 1'b0;
      youngest_d[head_index]          = 1'b0;
      youngest_released_d[head_index] = 1'b0;
      newer_valid_d[head_index]       = 1'b0;
    end

    // allocation
    if (alloc_i) begin
      valid_d[tail_q[IndexW-1:0]]             = 1'b1;
      released_d[tail_q[IndexW-1:0]]          = 1'b0;
      youngest_d[tail_q[IndexW-1:0]]          = 1'b0;
      youngest_released_d[tail_q[IndexW-1:0]] = 1'b0;
      newer_valid_d[tail_q[IndexW-1:0]]       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q             <= '0;
      released_q          <= '0;
      youngest_q          <= '0;
      youngest_released_q <= '0;
      newer_valid_q       <= '0;
      newer_entry_q       <= '0;
    end else begin
      valid_q             <= valid_d;
      released_q          <= released_d;
      youngest_q          <= youngest_d;
      youngest_released_q <= youngest_released_d;
      newer_valid_q       <= newer_valid_d;
      newer_entry_q       <= newer_entry_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      addr_q[tail_q[IndexW-1:0]] <= alloc_addr_i;
    end
  end

  // pointers
  always_comb begin
    head_d   = head_q;
    commit_d = commit_q;
    tail_d   = tail_q;
    if (retire) begin
      head_d = ptr_next(head_q);
    end
    if (commit_release) begin
      commit_d = tail_q;
    end
    if (alloc_i) begin
      tail_d = ptr_next(tail_q);
    end
    if (drop) begin
      tail_d = commit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      commit_q <= '0;
      tail_q   <= '0;
    end else begin
      head_q   <= head_d;
      commit_q <= commit_d;
      tail_q   <= tail_d;
    end
  end

  assign head_o        = head_q;
  assign commit_ptr_o  = commit_q;
  assign tail_o        = tail_q;
  assign usage_o       = span(commit_q, head_q);
  assign empty_o       = head_q == tail_q;
  assign drop_valid_o  = drop;
  assign drop_count_o  = span(tail_q, commit_d);
  assign newer_valid_o = newer_valid_q;
  assign newer_entry_o = newer_entry_q;

  // allocation space
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      busy[entry] = valid_q[entry] || hold_q[entry] != '0;
    end
  end

  assign entry_free_o   = rst_ni && !full && !busy[tail_q[IndexW-1:0]];

  // retirement
  assign retire_valid_o = retire;
  assign retire_entry_o = head_index;
  assign retire_lost_o  = lost_i[head_index];

  // index stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q  <= 1'b0;
      result_onehot_q <= '0;
    end else begin
      result_valid_q  <= lookup_read;
      result_onehot_q <= lookup_read ? match : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_read) begin
      result_addr_q <= lookup_addr_i;
      result_tag_q  <= lookup_tag_i;
      result_slot_q <= lookup_slot_i;
      result_mark_q <= lookup_mark_i;
    end
  end

  // the match is one-hot, so the index is an OR of the set positions
  always_comb begin
    result_entry = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (result_onehot_q[entry]) begin
        result_entry |= index_t'(entry);
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_hit_o   = |result_onehot_q;
  assign result_entry_o = result_entry;
  assign result_addr_o  = result_addr_q;
  assign result_tag_o   = result_tag_q;
  assign result_slot_o  = result_slot_q;
  assign result_mark_o  = result_mark_q;

  // Hit hold, from the lookup until the cycle after the hit's ram read is
  // granted. The release waits a cycle to keep the grant off the counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_release_q       <= 1'b0;
      hold_release_entry_q <= '0;
    end else begin
      hold_release_q       <= hit_grant;
      hold_release_entry_q <= hit_read_entry_i;
    end
  end

  always_comb begin
    hold_d = hold_q;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (lookup_read && match[entry]) begin
        hold_d[entry] = hold_d[entry] + hold_t'(1);
      end
      if (hold_release_q && hold_release_entry_q == index_t'(entry)) begin
        hold_d[entry] = hold_d[entry] - hold_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  // ram read port, hits first unless the drain has priority
  always_comb begin
    hit_grant   = 1'b0;
    drain_grant = 1'b0;
    if (hit_read_valid_i && drain_read_valid_i) begin
      if (drain_priority_i && drain_turn_q) begin
        drain_grant = 1'b1;
      end else begin
        hit_grant = 1'b1;
      end
    end else begin
      hit_grant   = hit_read_valid_i;
      drain_grant = drain_read_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_turn_q <= 1'b1;
    end else if (hit_grant || drain_grant) begin
      drain_turn_q <= hit_grant;
    end
  end

  assign hit_read_ready_o = hit_grant;
  assign drain_read_ready_o = drain_grant;
  assign ram_read_entry = hit_grant ? hit_read_entry_i : drain_read_entry_i;

  // The address is picked after the grant, from the entry registered with it.
  // The register loads every cycle, because only the cycle after a grant
  // reads it, and an enable would add to the late grant path.
  always_ff @(posedge clk_i) begin
    ram_read_entry_q <= ram_read_entry;
  end

  assign ram_addr_o = addr_q[ram_read_entry_q];

  // The line is written one cycle after its accept to keep the port's data
  // off the ram setup path. No read reaches the entry earlier than that.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      ram_write_entry_q <= tail_q[IndexW-1:0];
      ram_write_line_q  <= alloc_line_i;
    end
  end

  fer_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(LineBits)
  ) u_data (
      .clk_i    (clk_i),
      .wr_en_i  (ram_write_q),
      .wr_addr_i(ram_write_entry_q),
      .wr_data_i(ram_write_line_q),
      .rd_en_i  (hit_grant || drain_grant),
      .rd_addr_i(ram_read_entry),
      .rd_data_o(ram_data_o)
  );

`ifndef FER_NO_ASSERT
  // Pairwise checks over every entry are too slow for every cycle, so one
  // entry is checked against all others per cycle, in turn.
  index_t scan_q;
  logic scan_youngest_twice;
  logic scan_released_twice;
  logic scan_valid_wrong;
  logic scan_released_wrong;
  logic [DEPTH-1:0] link_wrong;
  logic [DEPTH-1:0] lookup_entry_mask;

  // a write between accept and lookup has neither flag nor link yet, and a
  // lost write keeps its link without its flag
  assign link_wrong = valid_q & ~lost_i & ~(newer_valid_q ^ youngest_q);
  assign lookup_entry_mask = lookup_write ? DEPTH'(1) << lookup_entry_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q == index_t'(DEPTH - 1) ? '0 : scan_q + index_t'(1);
    end
  end

  always_comb begin
    logic [CountW-1:0] scan_age;
    scan_youngest_twice = 1'b0;
    scan_released_twice = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (index_t'(entry) != scan_q && valid_q[entry] && valid_q[scan_q] &&
          addr_q[entry] == addr_q[scan_q]) begin
        scan_youngest_twice |= youngest_q[entry] && youngest_q[scan_q];
        scan_released_twice |= youngest_released_q[entry] && youngest_released_q[scan_q];
      end
    end
    if (CountW'(scan_q) >= CountW'(head_index)) begin
      scan_age = CountW'(scan_q) - CountW'(head_index);
    end else begin
      scan_age = CountW'(DEPTH) - CountW'(head_index) + CountW'(scan_q);
    end
    scan_valid_wrong = valid_q[scan_q] != (scan_age < span(tail_q, head_q));
    scan_released_wrong = released_q[scan_q] != (scan_age < span(commit_q, head_q));
  end

  `FER_ASSERT(one_youngest_per_address_a, !scan_youngest_twice)
  `FER_ASSERT(one_youngest_released_per_address_a, !scan_released_twice)
  `FER_ASSERT(valid_between_head_and_tail_a, !scan_valid_wrong)
  `FER_ASSERT(released_between_head_and_commit_a, !scan_released_wrong)
  `FER_ASSERT(lookup_match_unique_a, $onehot0(match))
  `FER_ASSERT(result_onehot_a, $onehot0(result_onehot_q))

  // pointers
  `FER_ASSERT(commit_within_tail_a, span(commit_q, head_q) <= span(tail_q, head_q))
  `FER_ASSERT(tail_within_depth_a, span(tail_q, head_q) <= CountW'(DEPTH))

  // flags only on live entries, and a link exactly where a newer write exists
  `FER_ASSERT(flags_on_valid_a, ((youngest_q | youngest_released_q | released_q) & ~valid_q) == '0)
  `FER_ASSERT(released_flag_on_released_a, (youngest_released_q & ~released_q) == '0)
  `FER_ASSERT(newer_link_not_youngest_a, (link_wrong & ~lookup_entry_mask) == '0)

  // allocation
  `FER_ASSERT_IMPLY(alloc_into_free_a, alloc_i, entry_free_o)
  `FER_ASSERT_IMPLY(alloc_not_held_a, alloc_i, hold_q[tail_q[IndexW-1:0]] == '0)
  `FER_ASSERT_IMPLY(alloc_not_with_drop_a, drop, !alloc_i)
  `FER_ASSERT_IMPLY(discard_not_with_write_lookup_a, drop, !lookup_write)
  `FER_ASSERT_IMPLY(
      lookup_write_of_new_entry_a, lookup_write,
      valid_q[lookup_entry_i] && !released_q[lookup_entry_i] && !youngest_q[lookup_entry_i])

  // retirement
  `FER_ASSERT_IMPLY(retire_finished_a, retire, finished_i[head_index] && released_q[head_index])
  `FER_ASSERT_IMPLY(finished_only_released_a, finished_i[head_index] && valid_q[head_index],
                    released_q[head_index])

  // ram read port
  `FER_ASSERT_IMPLY(hit_read_of_held_entry_a, hit_grant, hold_q[hit_read_entry_i] != '0)
  `FER_ASSERT_IMPLY(drain_read_of_released_a, drain_grant,
                    valid_q[drain_read_entry_i] && released_q[drain_read_entry_i])
  `FER_ASSERT(one_ram_grant_a, !(hit_grant && drain_grant))
  `FER_ASSERT(hold_within_reads_a, hold_q[scan_q] <= hold_t'(READS + ResponseSlack))
  `FER_ASSERT_KNOWN(control_known_a, {commit_ready_o, entry_free_o, retire_valid_o, result_valid_o})
`endif

endmodule
