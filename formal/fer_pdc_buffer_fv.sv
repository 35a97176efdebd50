module fer_pdc_buffer_fv
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned ADDR_W  = 2,
    parameter  int unsigned TAG_W   = 1,
    parameter  int unsigned READS   = 2,
    parameter  int unsigned FLUSHES = 2,
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned PtrW    = IndexW + 1,
    localparam int unsigned SlotW   = $clog2(READS + ResponseSlack)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              req_valid_i,
    input op_e               req_op_i,
    input logic [ADDR_W-1:0] req_addr_i,
    input logic              commit_valid_i,
    input logic              commit_discard_i,
    input logic              auto_commit_i,
    input logic              pf_stop_i,
    input logic              pf_commit_close_i,
    input logic              pf_drop_i,
    input logic              flush_free_i,
    input logic              drain_read_valid_i,
    input logic [IndexW-1:0] drain_read_entry_i,
    input logic              drain_priority_i,
    input logic [ DEPTH-1:0] finished_i,
    input logic [ DEPTH-1:0] lose_i
);

  localparam int unsigned CountW = $clog2(2 * DEPTH + 1);
  localparam int unsigned ReadCountW = $clog2(READS + 1);

  logic                               req_ready;
  logic                               alloc;
  line_t                              alloc_line;
  logic  [    ADDR_W-1:0]             alloc_addr;
  logic                               slot_take;
  logic                               flush_push;
  logic  [     TAG_W-1:0]             flush_tag;
  logic  [      PtrW-1:0]             flush_barrier;
  logic                               lookup_valid;
  logic                               lookup_write;
  logic  [    ADDR_W-1:0]             lookup_addr;
  logic  [    IndexW-1:0]             lookup_entry;
  logic  [     TAG_W-1:0]             lookup_tag;
  logic  [     SlotW-1:0]             lookup_slot;
  logic  [      PtrW-1:0]             lookup_mark;
  logic                               entry_free;
  logic  [      PtrW-1:0]             head;
  logic  [      PtrW-1:0]             commit_ptr;
  logic  [      PtrW-1:0]             tail;
  logic  [           8:0]             usage;
  logic                               empty;
  logic                               commit_ready;
  logic                               commit_fire;
  logic                               drop_valid;
  logic  [           8:0]             drop_count;
  logic                               result_valid;
  logic                               result_hit;
  logic  [    IndexW-1:0]             result_entry;
  logic  [    ADDR_W-1:0]             result_addr;
  logic  [     TAG_W-1:0]             result_tag;
  logic  [     SlotW-1:0]             result_slot;
  logic  [      PtrW-1:0]             result_mark;
  logic                               hit_read_valid;
  logic  [    IndexW-1:0]             hit_read_entry;
  logic                               hit_read_ready;
  logic                               drain_read_ready;
  line_t                              ram_data;
  logic  [    ADDR_W-1:0]             ram_addr;
  logic  [     DEPTH-1:0]             newer_valid;
  logic  [     DEPTH-1:0][IndexW-1:0] newer_entry;
  logic                               retire_valid;
  logic  [    IndexW-1:0]             retire_entry;
  logic                               retire_lost;
  logic                               event_write;
  logic                               event_read;
  logic                               event_flush;
  logic  [     DEPTH-1:0]             lost_q;

  // reads in flight and the hit queue of the read unit
  logic  [ReadCountW-1:0]             reads_q;
  logic  [ReadCountW-1:0]             hits_q;
  logic  [     READS-1:0][IndexW-1:0] hit_queue_q;
  logic                               slot_free;

  fer_pdc_intake #(
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .TAG_W  (TAG_W),
      .READS  (READS),
      .FLUSHES(FLUSHES)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready),
      .req_op_i        (req_op_i),
      .req_tag_i       ('0),
      .req_addr_i      (req_addr_i),
      .req_data_i      ('0),
      .req_meta_i      ('0),
      .req_poison_i    (1'b0),
      .commit_valid_i  (commit_valid_i),
      .commit_discard_i(commit_discard_i),
      .pf_stop_i       (pf_stop_i),
      .entry_free_i    (entry_free),
      .tail_i          (tail),
      .slot_free_i     (slot_free),
      .slot_index_i    ('0),
      .flush_free_i    (flush_free_i),
      .alloc_o         (alloc),
      .alloc_line_o    (alloc_line),
      .alloc_addr_o    (alloc_addr),
      .slot_take_o     (slot_take),
      .flush_push_o    (flush_push),
      .flush_tag_o     (flush_tag),
      .flush_barrier_o (flush_barrier),
      .lookup_valid_o  (lookup_valid),
      .lookup_write_o  (lookup_write),
      .lookup_addr_o   (lookup_addr),
      .lookup_entry_o  (lookup_entry),
      .lookup_tag_o    (lookup_tag),
      .lookup_slot_o   (lookup_slot),
      .lookup_mark_o   (lookup_mark),
      .event_write_o   (event_write),
      .event_read_o    (event_read),
      .event_flush_o   (event_flush)
  );

  fer_pdc_buffer #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W),
      .READS (READS)
  ) u_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_valid_i    (commit_valid_i),
      .commit_discard_i  (commit_discard_i),
      .commit_ready_o    (commit_ready),
      .auto_commit_i     (auto_commit_i),
      .pf_commit_close_i (pf_commit_close_i),
      .pf_drop_i         (pf_drop_i),
      .alloc_i           (alloc),
      .alloc_line_i      (alloc_line),
      .alloc_addr_i      (alloc_addr),
      .lookup_valid_i    (lookup_valid),
      .lookup_write_i    (lookup_write),
      .lookup_addr_i     (lookup_addr),
      .lookup_entry_i    (lookup_entry),
      .lookup_tag_i      (lookup_tag),
      .lookup_slot_i     (lookup_slot),
      .lookup_mark_i     (lookup_mark),
      .entry_free_o      (entry_free),
      .head_o            (head),
      .commit_ptr_o      (commit_ptr),
      .tail_o            (tail),
      .usage_o           (usage),
      .empty_o           (empty),
      .commit_fire_o     (commit_fire),
      .drop_valid_o      (drop_valid),
      .drop_count_o      (drop_count),
      .result_valid_o    (result_valid),
      .result_hit_o      (result_hit),
      .result_entry_o    (result_entry),
      .result_addr_o     (result_addr),
      .result_tag_o      (result_tag),
      .result_slot_o     (result_slot),
      .result_mark_o     (result_mark),
      .hit_read_valid_i  (hit_read_valid),
      .hit_read_entry_i  (hit_read_entry),
      .hit_read_ready_o  (hit_read_ready),
      .drain_read_valid_i(drain_read_valid_i),
      .drain_read_entry_i(drain_read_entry_i),
      .drain_read_ready_o(drain_read_ready),
      .drain_priority_i  (drain_priority_i),
      .ram_data_o        (ram_data),
      .ram_addr_o        (ram_addr),
      .newer_valid_o     (newer_valid),
      .newer_entry_o     (newer_entry),
      .finished_i        (finished_i),
      .lost_i            (lost_q),
      .retire_valid_o    (retire_valid),
      .retire_entry_o    (retire_entry),
      .retire_lost_o     (retire_lost)
  );

  // read unit: a slot per read until its miss is known or its hit is read
  logic hit_push;
  logic hit_pop;
  logic read_done;

  assign slot_free = reads_q < ReadCountW'(READS);
  assign hit_push = result_valid && result_hit;
  assign hit_pop = hit_read_valid && hit_read_ready;
  assign read_done = (result_valid && !result_hit) || hit_pop;
  assign hit_read_valid = hits_q != '0;
  assign hit_read_entry = hit_queue_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      hits_q  <= '0;
    end else begin
      reads_q <= reads_q + ReadCountW'(slot_take) - ReadCountW'(read_done);
      hits_q  <= hits_q + ReadCountW'(hit_push) - ReadCountW'(hit_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_pop) begin
      for (int slot = 0; slot < READS - 1; slot++) hit_queue_q[slot] <= hit_queue_q[slot+1];
    end
    if (hit_push) hit_queue_q[hits_q-ReadCountW'(hit_pop)] <= result_entry;
  end

  // The drain loses released writes, and a lost write stays lost until it
  // retires.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_q | lose_i;
      if (retire_valid) lost_q[retire_entry] <= 1'b0;
    end
  end

  // reset first, then the drain's and the sequencer's rules
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  function automatic logic [CountW-1:0] age(logic [IndexW-1:0] entry, logic [PtrW-1:0] base);
    if (entry >= base[IndexW-1:0]) return CountW'(entry) - CountW'(base[IndexW-1:0]);
    return CountW'(DEPTH) - CountW'(base[IndexW-1:0]) + CountW'(entry);
  endfunction

  logic [CountW-1:0] released;

  assign released = commit_ptr[PtrW-1] == head[PtrW-1] ?
      CountW'(commit_ptr[IndexW-1:0]) - CountW'(head[IndexW-1:0]) :
      CountW'(DEPTH) - CountW'(head[IndexW-1:0]) + CountW'(commit_ptr[IndexW-1:0]);

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (!req_valid_i || req_op_i != OP_RSVD);
    assume (!drain_read_valid_i || age(drain_read_entry_i, head) < released);
    assume (!pf_drop_i || (pf_stop_i && pf_commit_close_i && !lookup_write));
    assume ((lost_q & ~finished_i) == '0);
    for (int entry = 0; entry < DEPTH; entry++) begin
      assume (!lose_i[entry] || age(IndexW'(entry), head) < released);
    end
  end

  // the environment's own count of held entries, a proof helper
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic [ReadCountW-1:0] holders;

    always_comb begin
      holders = '0;
      if (result_valid && result_hit && result_entry == entry) holders += 1'b1;
      if (u_buffer.hold_release_q && u_buffer.hold_release_entry_q == entry) holders += 1'b1;
      for (int slot = 0; slot < READS; slot++) begin
        if (slot < hits_q && hit_queue_q[slot] == entry) holders += 1'b1;
      end
      if (rst_ni) hold_counts_reads_in_flight : assert (u_buffer.hold_q[entry] == holders);
    end
  end

  logic queue_in_range;

  always_comb begin
    queue_in_range = 1'b1;
    for (int slot = 0; slot < READS; slot++) begin
      if (slot < hits_q && 32'(hit_queue_q[slot]) >= DEPTH) queue_in_range = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      reads_cover_hits :
      assert (4'(hits_q) + 4'(result_valid) + 4'(lookup_valid && !lookup_write) <= 4'(reads_q)
              && reads_q <= ReadCountW'(READS));
      queued_entries_in_range : assert (queue_in_range);
      lookup_entry_in_range : assert (!lookup_write || 32'(lookup_entry) < DEPTH);
      lost_only_released : assert ((lost_q & ~u_buffer.released_q) == '0);
      hold_release_in_range :
      assert (!u_buffer.hold_release_q || 32'(u_buffer.hold_release_entry_q) < DEPTH);
    end
  end

endmodule
