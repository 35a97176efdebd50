module fer_pdc_buffer_props
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned ADDR_W = 34,
    parameter  int unsigned READS  = 32,
    localparam int unsigned IndexW = $clog2(DEPTH),
    localparam int unsigned PtrW   = IndexW + 1,
    localparam int unsigned HoldW  = $clog2(READS + ResponseSlack + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [ DEPTH-1:0]             valid_q,
    input logic [ DEPTH-1:0]             released_q,
    input logic [ DEPTH-1:0]             youngest_q,
    input logic [ DEPTH-1:0]             youngest_released_q,
    input logic [ DEPTH-1:0]             newer_valid_q,
    input logic [ DEPTH-1:0]             lost_i,
    input logic [ DEPTH-1:0][IndexW-1:0] newer_entry_q,
    input logic [ DEPTH-1:0][ HoldW-1:0] hold_q,
    input logic [ DEPTH-1:0][ADDR_W-1:0] addr_q,
    input logic [  PtrW-1:0]             head_q,
    input logic [  PtrW-1:0]             commit_q,
    input logic [  PtrW-1:0]             tail_q,
    input logic                          alloc_i,
    input logic                          lookup_write,
    input logic [IndexW-1:0]             lookup_entry_i,
    input logic                          hit_grant,
    input logic [IndexW-1:0]             hit_read_entry_i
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

  count_t             allocated;
  count_t             released;
  logic   [DEPTH-1:0] settled;
  logic   [DEPTH-1:0] newest;
  logic   [DEPTH-1:0] newest_released;
  logic               youngest_twice;
  logic               released_twice;
  logic               link_wrong;

  // a loss takes the flag off at the end of the cycle it is shown
  logic   [DEPTH-1:0] lost_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lost_seen_q <= '0;
    else lost_seen_q <= lost_i & valid_q;
  end

  assign allocated = span(tail_q, head_q);
  assign released  = span(commit_q, head_q);

  // a write in its lookup stage has no flag yet
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      settled[entry] = valid_q[entry] && !(lookup_write && lookup_entry_i == entry);
    end
  end

  // pairwise over every entry
  always_comb begin
    youngest_twice = 1'b0;
    released_twice = 1'b0;
    link_wrong     = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      newest[entry]          = settled[entry];
      newest_released[entry] = valid_q[entry] && released_q[entry];
      for (int other = 0; other < DEPTH; other++) begin
        if (other != entry && addr_q[other] == addr_q[entry]) begin
          if (valid_q[entry] && valid_q[other]) begin
            youngest_twice |= youngest_q[entry] && youngest_q[other];
            released_twice |= youngest_released_q[entry] && youngest_released_q[other];
          end
          if (settled[other] && age(other, head_q) > age(entry, head_q)) newest[entry] = 1'b0;
          if (valid_q[other] && released_q[other] && age(other, head_q) > age(entry, head_q)) begin
            newest_released[entry] = 1'b0;
          end
        end
      end
      if (settled[entry] && !lost_i[entry]) link_wrong |= newer_valid_q[entry] == youngest_q[entry];
      if (valid_q[entry] && !lost_i[entry] && newer_valid_q[entry]) begin
        link_wrong |= 32'(newer_entry_q[entry]) >= DEPTH || !valid_q[newer_entry_q[entry]]
            || addr_q[newer_entry_q[entry]] != addr_q[entry]
            || age(
            newer_entry_q[entry], head_q
        ) <= age(
            entry, head_q
        );
        for (int other = 0; other < DEPTH; other++) begin
          if (valid_q[other] && addr_q[other] == addr_q[entry] && age(
                  other, head_q
              ) > age(
                  entry, head_q
              ) && age(
                  other, head_q
              ) < age(
                  newer_entry_q[entry], head_q
              )) begin
            link_wrong = 1'b1;
          end
        end
      end
    end
  end

  // newest write per line
  always_comb begin
    if (rst_ni) begin
      one_youngest_per_address : assert (!youngest_twice);
      one_youngest_released_per_address : assert (!released_twice);
      youngest_is_newest :
      assert ((youngest_q & ~newest) == '0 && (newest & ~lost_i & ~youngest_q) == '0);
      lost_write_answers_no_read : assert ((youngest_q & lost_seen_q) == '0);
      youngest_released_is_newest_released :
      assert ((youngest_released_q & ~newest_released) == '0 && (newest_released & ~lost_i & ~youngest_released_q) == '0);
      newer_link_names_next_write : assert (!link_wrong);
    end
  end

  // pointers and the entries between them
  always_comb begin
    if (rst_ni) begin
      pointers_in_range :
      assert (32'(head_q[IndexW-1:0]) < DEPTH && 32'(commit_q[IndexW-1:0]) < DEPTH
              && 32'(tail_q[IndexW-1:0]) < DEPTH);
      head_commit_tail_order : assert (released <= allocated && allocated <= count_t'(DEPTH));
    end
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_comb begin
      if (rst_ni) begin
        valid_between_head_and_tail : assert (valid_q[entry] == (age(entry, head_q) < allocated));
        released_between_head_and_commit :
        assert (released_q[entry] == (age(entry, head_q) < released));
      end
    end
  end

  // entries held by a hit
  always_comb begin
    if (rst_ni) begin
      alloc_not_held :
      assert (!alloc_i || (hold_q[tail_q[IndexW-1:0]] == '0 && !valid_q[tail_q[IndexW-1:0]]));
      hit_read_of_held_entry : assert (!hit_grant || hold_q[hit_read_entry_i] != '0);
    end
  end

endmodule

bind fer_pdc_buffer fer_pdc_buffer_props #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .READS (READS)
) u_buffer_props (.*);
