module fer_pdc_drain_fv
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH    = 4,
    parameter  int unsigned READS    = 2,
    localparam int unsigned IndexW   = $clog2(DEPTH),
    localparam int unsigned ADDR_W   = IndexW,
    localparam int unsigned PtrW     = IndexW + 1,
    localparam int unsigned SlotW    = $clog2(READS + ResponseSlack),
    localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW,
    localparam int unsigned IdW      = IdIndexW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              alloc_i,
    input logic              commit_i,
    input logic              drop_i,
    input logic              link_i,
    input logic [IndexW-1:0] link_entry_i,
    input logic              mc_ready_i,
    input logic              ma_valid_i,
    input logic [   IdW-1:0] ma_id_i,
    input logic              ma_error_i,
    input logic              mc_idle_i,
    input logic              drain_read_ready_i,
    input logic              miss_arrive_i,
    input logic              miss_room_i,
    input logic [ SlotW-1:0] miss_slot_i,
    input logic              record_valid_i,
    input logic              over_capacity_i,
    input logic              pf_drain_i,
    input logic              pf_halt_i,
    input logic [       7:0] pf_retries_i,
    input logic [       8:0] drain_high_i,
    input logic [       3:0] retry_limit_i,
    input logic [       8:0] capacity_i
);

  localparam int unsigned CountW = $clog2(2 * DEPTH + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  function automatic ptr_t ptr_next(ptr_t ptr);
    if (ptr[IndexW-1:0] == IndexW'(DEPTH - 1)) return {~ptr[PtrW-1], IndexW'(0)};
    return ptr + ptr_t'(1);
  endfunction

  function automatic count_t span(ptr_t ptr, ptr_t base);
    if (ptr[PtrW-1] == base[PtrW-1]) return count_t'(ptr[IndexW-1:0]) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(ptr[IndexW-1:0]);
  endfunction

  function automatic count_t age(logic [IndexW-1:0] entry, ptr_t base);
    if (entry >= base[IndexW-1:0]) return count_t'(entry) - count_t'(base[IndexW-1:0]);
    return count_t'(DEPTH) - count_t'(base[IndexW-1:0]) + count_t'(entry);
  endfunction

  logic                                         mc_valid;
  logic                                         mc_write;
  logic          [         IdW-1:0]             mc_id;
  logic          [      ADDR_W-1:0]             mc_addr;
  logic          [LineDataBits-1:0]             mc_data;
  logic          [LineMetaBits-1:0]             mc_meta;
  logic                                         mc_poison;
  logic                                         idle_seen;
  logic                                         drain_read_valid;
  logic          [      IndexW-1:0]             drain_read_entry;
  logic          [       DEPTH-1:0]             finished;
  logic          [       DEPTH-1:0]             lost;
  logic          [       DEPTH-1:0]             loss_decided;
  logic                                         loss_valid;
  logic          [      IndexW-1:0]             loss_entry;
  logic                                         loss_pending;
  logic                                         miss_ready;
  logic                                         record_ready;
  logic                                         record_ack;
  logic                                         record_ack_error;
  logic                                         drain_priority;
  logic                                         event_write_error;
  logic                                         event_retry;
  logic                                         event_superseded;
  logic          [             8:0]             event_writes_lost;
  error_report_t                                write_error;

  // buffer pointers and newer links
  ptr_t                                         head_q;
  ptr_t                                         commit_q;
  ptr_t                                         tail_q;
  logic          [       DEPTH-1:0]             newer_valid_q;
  logic          [       DEPTH-1:0][IndexW-1:0] newer_entry_q;
  logic          [       DEPTH-1:0]             linked_q;
  logic                                         alloc;
  logic                                         retire;
  logic          [      IndexW-1:0]             head_index;
  logic          [      IndexW-1:0]             tail_index;

  // media: writes in flight, the record, the line address read back
  logic          [       DEPTH-1:0]             in_flight_q;
  logic                                         record_flight_q;
  logic          [      IndexW-1:0]             read_entry_q;
  logic                                         sent_write;
  logic                                         sent_record;
  logic                                         ack_write;
  logic                                         ack_record;

  // waiting misses, the oldest offered
  logic          [             1:0]             marks_q;
  ptr_t          [             1:0]             mark_q;
  ptr_t          [             1:0]             tail_history_q;
  logic          [             1:0]             alloc_history_q;
  logic                                         miss_valid;
  logic                                         miss_arrive;

  assign head_index = head_q[IndexW-1:0];
  assign tail_index = tail_q[IndexW-1:0];
  assign alloc = alloc_i && span(tail_q, head_q) < count_t'(DEPTH) && !drop_i;
  assign retire = head_q != commit_q && finished[head_index];
  assign sent_write = mc_valid && mc_ready_i && id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE;
  assign sent_record = mc_valid && mc_ready_i && id_kind_e'(mc_id[IdW-1-:2]) == ID_RECORD;
  assign ack_write = ma_valid_i && id_kind_e'(ma_id_i[IdW-1-:2]) == ID_WRITE;
  assign ack_record = ma_valid_i && id_kind_e'(ma_id_i[IdW-1-:2]) == ID_RECORD;

  fer_pdc_drain #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .READS (READS)
  ) u_drain (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mc_valid_o         (mc_valid),
      .mc_ready_i         (mc_ready_i),
      .mc_write_o         (mc_write),
      .mc_id_o            (mc_id),
      .mc_addr_o          (mc_addr),
      .mc_data_o          (mc_data),
      .mc_meta_o          (mc_meta),
      .mc_poison_o        (mc_poison),
      .ma_valid_i         (ma_valid_i),
      .ma_id_i            (ma_id_i),
      .ma_error_i         (ma_error_i),
      .mc_idle_i          (mc_idle_i),
      .idle_seen_o        (idle_seen),
      .head_i             (head_q),
      .commit_ptr_i       (commit_q),
      .tail_i             (tail_q),
      .newer_valid_i      (newer_valid_q),
      .newer_entry_i      (newer_entry_q),
      .retire_valid_i     (retire),
      .retire_entry_i     (head_index),
      .drain_read_valid_o (drain_read_valid),
      .drain_read_entry_o (drain_read_entry),
      .drain_read_ready_i (drain_read_ready_i),
      .ram_data_i         ('0),
      .ram_addr_i         (read_entry_q),
      .finished_o         (finished),
      .lost_o             (lost),
      .loss_decided_o     (loss_decided),
      .loss_valid_o       (loss_valid),
      .loss_entry_o       (loss_entry),
      .loss_pending_o     (loss_pending),
      .miss_valid_i       (miss_valid),
      .miss_addr_i        ('0),
      .miss_slot_i        (miss_slot_i),
      .miss_ready_o       (miss_ready),
      .miss_room_i        (miss_room_i),
      .miss_mark_valid_i  (miss_valid),
      .miss_mark_i        (mark_q[0]),
      .record_valid_i     (record_valid_i),
      .record_addr_i      ('0),
      .record_line_i      ('0),
      .record_ready_o     (record_ready),
      .record_ack_o       (record_ack),
      .record_ack_error_o (record_ack_error),
      .over_capacity_i    (over_capacity_i),
      .pf_drain_i         (pf_drain_i),
      .pf_halt_i          (pf_halt_i),
      .pf_retries_i       (pf_retries_i),
      .drain_high_i       (drain_high_i),
      .retry_limit_i      (retry_limit_i),
      .capacity_i         (capacity_i),
      .drain_priority_o   (drain_priority),
      .event_write_error_o(event_write_error),
      .event_retry_o      (event_retry),
      .event_superseded_o (event_superseded),
      .event_writes_lost_o(event_writes_lost),
      .write_error_o      (write_error)
  );

  // A write's newer link is set once, to a later write, and cleared when
  // either end leaves the buffer. A drop takes back the unreleased entries.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      commit_q      <= '0;
      tail_q        <= '0;
      newer_valid_q <= '0;
      newer_entry_q <= '0;
      linked_q      <= '0;
    end else begin
      if (retire) head_q <= ptr_next(head_q);
      if (commit_i && !drop_i) commit_q <= tail_q;
      if (drop_i) tail_q <= commit_q;
      else if (alloc) tail_q <= ptr_next(tail_q);
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (drop_i && age(IndexW'(entry), head_q) >= span(commit_q, head_q)) begin
          newer_valid_q[entry] <= 1'b0;
          linked_q[entry]      <= 1'b0;
        end
        if (drop_i && newer_valid_q[entry] && age(
                newer_entry_q[entry], head_q
            ) >= span(
                commit_q, head_q
            )) begin
          newer_valid_q[entry] <= 1'b0;
        end
      end
      if (alloc && link_i) begin
        newer_valid_q[link_entry_i] <= 1'b1;
        newer_entry_q[link_entry_i] <= tail_index;
        linked_q[link_entry_i]      <= 1'b1;
      end
      if (alloc) linked_q[tail_index] <= 1'b0;
      if (retire) begin
        newer_valid_q[head_index] <= 1'b0;
        linked_q[head_index]      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q     <= '0;
      record_flight_q <= 1'b0;
      read_entry_q    <= '0;
    end else begin
      if (drain_read_valid && drain_read_ready_i) read_entry_q <= drain_read_entry;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (ack_write && ma_id_i[IndexW-1:0] == entry) in_flight_q[entry] <= 1'b0;
        else if (sent_write && mc_id[IndexW-1:0] == entry) in_flight_q[entry] <= 1'b1;
      end
      if (ack_record) record_flight_q <= 1'b0;
      else if (sent_record) record_flight_q <= 1'b1;
    end
  end

  // A read accepted in cycle t, with no write beside it, waits from t + 3
  // with the tail of t as its mark. A drop pulls the marks back to the new
  // tail.
  assign miss_valid  = marks_q != '0;
  assign miss_arrive = miss_arrive_i && marks_q != 2'd2 && !alloc_history_q[1];

  function automatic ptr_t pulled(ptr_t mark);
    if (drop_i && span(mark, head_q) > span(commit_q, head_q)) return commit_q;
    return mark;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marks_q         <= '0;
      mark_q          <= '0;
      tail_history_q  <= '0;
      alloc_history_q <= '0;
    end else begin
      tail_history_q <= {pulled(tail_history_q[0]), pulled(tail_q)};
      alloc_history_q <= {alloc_history_q[0], alloc};
      marks_q <= marks_q + 2'(miss_arrive) - 2'(miss_ready);
      mark_q[0] <= pulled(miss_ready ? mark_q[1] : mark_q[0]);
      mark_q[1] <= pulled(mark_q[1]);
      if (miss_arrive) mark_q[marks_q-2'(miss_ready)] <= pulled(tail_history_q[1]);
    end
  end

  logic init_q = 1'b1;
  logic halt_q;
  logic record_held_q;
  logic drain_q;
  logic [7:0] retries_q;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q        <= 1'b0;
      record_held_q <= 1'b0;
      drain_q       <= 1'b0;
      retries_q     <= '0;
    end else begin
      halt_q        <= pf_halt_i;
      record_held_q <= record_valid_i && !record_ready;
      drain_q       <= pf_drain_i;
      retries_q     <= pf_retries_i;
    end
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (!ma_valid_i || ack_write || ack_record);
    assume (!ack_write || (32'(ma_id_i[IdIndexW-1:0]) < DEPTH && in_flight_q[ma_id_i[IndexW-1:0]]));
    assume (!ack_record || record_flight_q);
    assume (!(alloc_i && link_i) || (32'(link_entry_i) < DEPTH && age(
        link_entry_i, head_q
    ) < span(
        tail_q, head_q
    ) && !linked_q[link_entry_i]));
    assume (!record_held_q || record_valid_i);
    assume (!halt_q || pf_halt_i);
    // a sequence runs to reset, with the retry reserve it started with, and
    // a halt comes only in a sequence
    assume (!drain_q || (pf_drain_i && pf_retries_i == retries_q));
    assume (!pf_halt_i || pf_drain_i);
  end

  // the environment's own state, proof helpers
  logic links_wrong;
  logic [1:0] marks_wrong;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      marks_wrong[slot] = slot < marks_q &&
          (span(mark_q[slot], head_q) > span(tail_history_q[1], head_q) || span(
           mark_q[slot], head_q) < span(u_drain.issue_q, head_q) || 32'(mark_q[slot][IndexW-1:0]) >=
           DEPTH || (slot == 1 && span(mark_q[1], head_q) < span(mark_q[0], head_q)));
    end
  end

  always_comb begin
    links_wrong = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (newer_valid_q[entry]) begin
        links_wrong |= !linked_q[entry] || 32'(newer_entry_q[entry]) >= DEPTH ||
            age(IndexW'(entry), head_q) >= span(tail_q, head_q) ||
            age(newer_entry_q[entry], head_q) >= span(tail_q, head_q) ||
            age(newer_entry_q[entry], head_q) <= age(IndexW'(entry), head_q);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      environment_order :
      assert (span(
          commit_q, head_q
      ) <= span(
          tail_q, head_q
      ) && span(
          tail_q, head_q
      ) <= count_t'(DEPTH) && 32'(head_q[IndexW-1:0]) < DEPTH &&
          32'(commit_q[IndexW-1:0]) < DEPTH && 32'(tail_q[IndexW-1:0]) < DEPTH);
      environment_links : assert (!links_wrong);
      environment_halt : assert (halt_q == u_drain.u_drain_props.halted_q);
      environment_line_read :
      assert (!u_drain.read_pending_q || u_drain.read_entry_q == read_entry_q);
      environment_skid_lines :
      assert ((u_drain.skid_count_q < 2'd1 || u_drain.skid_q[0].addr == u_drain.skid_q[0].entry)
          && (u_drain.skid_count_q < 2'd2 || u_drain.skid_q[1].addr == u_drain.skid_q[1].entry)
          && u_drain.skid_count_q <= 2'd2);
      environment_marks : assert (marks_q <= 2'd2 && marks_wrong == '0);
      environment_tail_history :
      assert (span(
          u_drain.issue_q, head_q
      ) <= span(
          tail_history_q[1], head_q
      ) && span(
          tail_history_q[1], head_q
      ) <= span(
          tail_history_q[0], head_q
      ) && span(
          tail_history_q[0], head_q
      ) <= span(
          tail_q, head_q
      ) && 32'(tail_history_q[0][IndexW-1:0]) < DEPTH &&
          32'(tail_history_q[1][IndexW-1:0]) < DEPTH);
      environment_in_flight :
      assert (u_drain.in_flight_q == (in_flight_q | (u_drain.ack_valid_q ? DEPTH'(1) << u_drain.ack_entry_q : '0)));
    end
  end

  // a command's address is the line of the entry its id names
  always_comb begin
    if (rst_ni && mc_valid && id_kind_e'(mc_id[IdW-1-:2]) == ID_WRITE) begin
      command_address_of_its_entry : assert (mc_addr == mc_id[IndexW-1:0]);
    end
  end

endmodule
