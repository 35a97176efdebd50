`include "fer_assert.svh"

module fer_pdc_read
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH    = 128,
    parameter  int unsigned ADDR_W   = 34,
    parameter  int unsigned TAG_W    = 10,
    parameter  int unsigned READS    = 32,
    parameter  int unsigned FLUSHES  = 16,
    localparam int unsigned IndexW   = $clog2(DEPTH),
    localparam int unsigned PtrW     = IndexW + 1,
    localparam int unsigned SlotW    = $clog2(READS + ResponseSlack),
    localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW,
    localparam int unsigned IdW      = IdIndexW + 2,
    localparam int unsigned FlushW   = FLUSHES > 1 ? $clog2(FLUSHES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // response slot reservation at accept
    output logic             slot_free_o,
    output logic [SlotW-1:0] slot_index_o,
    input  logic             slot_take_i,

    // lookup result
    input logic              result_valid_i,
    input logic              result_hit_i,
    input logic [IndexW-1:0] result_entry_i,
    input logic [ADDR_W-1:0] result_addr_i,
    input logic [ TAG_W-1:0] result_tag_i,
    input logic [ SlotW-1:0] result_slot_i,
    input logic [  PtrW-1:0] result_mark_i,

    // buffer pointers, for marks left beyond a discard
    input logic [PtrW-1:0] head_i,
    input logic [PtrW-1:0] tail_i,

    // hit data from the buffer ram
    output logic               hit_read_valid_o,
    output logic  [IndexW-1:0] hit_read_entry_o,
    input  logic               hit_read_ready_i,
    input  line_t              ram_data_i,

    // misses to the media port
    output logic              miss_valid_o,
    output logic [ADDR_W-1:0] miss_addr_o,
    output logic [ SlotW-1:0] miss_slot_o,
    input  logic              miss_ready_i,
    output logic              miss_room_o,
    input  logic              miss_sent_i,
    output logic              miss_mark_valid_o,
    output logic [  PtrW-1:0] miss_mark_o,

    // media read data
    input logic                    md_valid_i,
    input logic [         IdW-1:0] md_id_i,
    input logic [LineDataBits-1:0] md_data_i,
    input logic [LineMetaBits-1:0] md_meta_i,
    input logic                    md_poison_i,
    input logic                    md_error_i,
    input logic                    idle_seen_i,

    // flush completions
    input  logic                 flush_rsp_valid_i,
    output logic                 flush_rsp_ready_o,
    input  logic    [ TAG_W-1:0] flush_rsp_tag_i,
    input  status_e              flush_rsp_status_i,
    input  logic    [FlushW-1:0] flush_rsp_slot_i,

    // a flush response taken frees its queue entry
    output logic              flush_taken_o,
    output logic [FlushW-1:0] flush_taken_slot_o,

    // response port
    output logic                       rsp_valid_o,
    input  logic                       rsp_ready_i,
    output rsp_op_e                    rsp_op_o,
    output logic    [       TAG_W-1:0] rsp_tag_o,
    output logic    [LineDataBits-1:0] rsp_data_o,
    output logic    [LineMetaBits-1:0] rsp_meta_o,
    output logic                       rsp_poison_o,
    output status_e                    rsp_status_o,

    output logic          event_read_hit_o,
    output logic          event_read_error_o,
    output error_report_t read_error_o
);

  localparam int unsigned Slots = READS + ResponseSlack;
  localparam int unsigned QueueCountW = $clog2(Slots + 1);
  localparam int unsigned InFlightW = $clog2(READS + 1);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountW = 2;

  typedef struct packed {
    logic [SlotW-1:0]  slot;
    logic [IndexW-1:0] entry;
  } hit_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [PtrW-1:0]  mark;
  } miss_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    line_t            line;
  } hit_line_t;

  // entries from head to a pointer
  function automatic logic [PtrW-1:0] age(input logic [PtrW-1:0] head,
                                          input logic [PtrW-1:0] pointer);
    logic [PtrW-1:0] distance;
    distance = {1'b0, pointer[IndexW-1:0]} - {1'b0, head[IndexW-1:0]};
    if (pointer[IndexW] != head[IndexW]) begin
      distance = distance + PtrW'(DEPTH);
    end
    return distance;
  endfunction

  function automatic logic [SlotW-1:0] slot_next(input logic [SlotW-1:0] slot);
    return slot == SlotW'(Slots - 1) ? '0 : slot + SlotW'(1);
  endfunction

  // A slot index has codes past the last slot, which no slot stored here
  // ever takes. Reads by slot are bounded all the same, so that synthesis
  // never leaves a value of its own choosing for them.
  function automatic logic within_slots(input logic [SlotW-1:0] slot);
    return 32'(slot) < Slots;
  endfunction

  // free list of response slots
  logic [Slots-1:0] free_q;
  logic             release_valid;
  logic [SlotW-1:0] release_slot;

  always_comb begin
    slot_index_o = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        slot_index_o = SlotW'(slot);
      end
    end
  end

  assign slot_free_o = |free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      if (slot_take_i) begin
        free_q[slot_index_o] <= 1'b0;
      end
      if (release_valid) begin
        free_q[release_slot] <= 1'b1;
      end
    end
  end

  // per-slot request fields
  logic [Slots-1:0][ TAG_W-1:0] tag_q;
  logic [Slots-1:0][ADDR_W-1:0] addr_q;
  logic [Slots-1:0]             error_q;

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      tag_q[result_slot_i]  <= result_tag_i;
      addr_q[result_slot_i] <= result_addr_i;
    end
  end

  assign event_read_hit_o = result_valid_i && result_hit_i;

  // hit queue, bypassed when empty
  hit_t [      Slots-1:0] hit_queue_q;
  logic [      SlotW-1:0] hit_read_q;
  logic [      SlotW-1:0] hit_write_q;
  logic [QueueCountW-1:0] hit_count_q;
  logic                   hit_new;
  hit_t                   hit_in;
  hit_t                   hit_queued;
  hit_t                   hit_head;
  logic                   hit_push;
  logic                   hit_pop;
  logic                   hit_grant;
  logic                   hit_pending_q;
  logic [      SlotW-1:0] hit_pending_slot_q;
  logic [ SkidCountW-1:0] skid_count_q;
  logic                   hit_room;

  assign hit_new = result_valid_i && result_hit_i;
  assign hit_in.slot = result_slot_i;
  assign hit_in.entry = result_entry_i;
  assign hit_queued = within_slots(hit_read_q) ? hit_queue_q[hit_read_q] : '0;
  assign hit_head = hit_count_q != '0 ? hit_queued : hit_in;

  assign hit_room = skid_count_q == '0 || (skid_count_q == SkidCountW'(1) && !hit_pending_q);
  assign hit_read_valid_o = (hit_count_q != '0 || hit_new) && hit_room;
  assign hit_read_entry_o = hit_head.entry;
  assign hit_grant = hit_read_valid_o && hit_read_ready_i;
  assign hit_pop = hit_grant && hit_count_q != '0;
  assign hit_push = hit_new && !(hit_grant && hit_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_read_q         <= '0;
      hit_write_q        <= '0;
      hit_count_q        <= '0;
      hit_pending_q      <= 1'b0;
      hit_pending_slot_q <= '0;
    end else begin
      if (hit_push) begin
        hit_write_q <= slot_next(hit_write_q);
      end
      if (hit_pop) begin
        hit_read_q <= slot_next(hit_read_q);
      end
      hit_count_q   <= hit_count_q + QueueCountW'(hit_push) - QueueCountW'(hit_pop);
      hit_pending_q <= hit_grant;
      if (hit_grant) begin
        hit_pending_slot_q <= hit_head.slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit_push) begin
      hit_queue_q[hit_write_q] <= hit_in;
    end
  end

  // miss queue
  miss_t [      Slots-1:0] miss_queue_q;
  logic  [      SlotW-1:0] miss_read_q;
  logic  [      SlotW-1:0] miss_write_q;
  logic  [QueueCountW-1:0] miss_count_q;
  logic                    miss_push;
  miss_t                   miss_in;
  miss_t                   miss_head;

  // A discard or a power-fail drop moves tail back, and writes accepted after
  // it take the places beyond. Every mark taken before it, in the queue or
  // in the lookup result of this cycle, is pulled back to the new tail.
  logic  [       PtrW-1:0] tail_q;
  logic                    tail_back;
  logic  [       PtrW-1:0] tail_next;

  assign tail_next = (tail_q[IndexW-1:0] == IndexW'(DEPTH - 1))
      ? {!tail_q[IndexW], IndexW'(0)} : tail_q + PtrW'(1);
  assign tail_back = tail_i != tail_q && tail_i != tail_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_i;
    end
  end

  function automatic logic [PtrW-1:0] pulled_back(input logic [PtrW-1:0] mark, input logic back,
                                                  input logic [PtrW-1:0] head,
                                                  input logic [PtrW-1:0] tail);
    return (back && age(head, mark) > age(head, tail)) ? tail : mark;
  endfunction

  assign miss_push = result_valid_i && !result_hit_i;
  assign miss_in.slot = result_slot_i;
  assign miss_in.mark = pulled_back(result_mark_i, tail_back, head_i, tail_i);
  assign miss_head = within_slots(miss_read_q) ? miss_queue_q[miss_read_q] : '0;

  // read data for a slot in flight
  id_kind_e             md_kind;
  logic                 md_take;
  logic     [Slots-1:0] media_busy_q;
  logic                 md_in_range;
  logic     [SlotW-1:0] md_slot;
  logic                 md_busy;

  assign md_kind = id_kind_e'(md_id_i[IdW-1-:2]);
  assign md_in_range = 32'(md_id_i[IdIndexW-1:0]) < Slots;
  assign md_slot = md_id_i[SlotW-1:0];
  assign md_busy = within_slots(md_slot) && media_busy_q[md_slot];
  assign md_take = md_valid_i && idle_seen_i && md_kind == ID_READ && md_in_range && md_busy;

  // At most READS reads at the media, and one more waiting for the port, for
  // which the drain checks the room again when it first offers it. A read
  // whose data arrives in a cycle leaves room in that cycle.
  localparam int unsigned LoadedW = $clog2(READS + 2);

  logic [  LoadedW-1:0] in_flight_q;
  logic [  LoadedW-1:0] in_flight;
  logic [InFlightW-1:0] at_media_q;
  logic                 md_read;

  assign in_flight = in_flight_q - LoadedW'(md_take);
  assign miss_valid_o = miss_count_q != '0 && 32'(in_flight) <= READS;

  // Only the id kind is decoded here, to keep the path from the read data
  // to the offer short, so read data for an id not in flight, which breaks
  // the media contract, still frees room in its cycle.
  assign md_read = md_valid_i && idle_seen_i && md_kind == ID_READ;
  assign miss_room_o = 32'(at_media_q) < READS || md_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_media_q <= '0;
    end else begin
      at_media_q <= at_media_q + InFlightW'(miss_sent_i) - InFlightW'(md_take);
    end
  end
  assign miss_slot_o = miss_head.slot;
  assign miss_addr_o = within_slots(miss_head.slot) ? addr_q[miss_head.slot] : '0;

  // A miss marks the drain from its lookup result on, a cycle before it is
  // queued, because a write released just after the read can be issued then.
  assign miss_mark_valid_o = miss_count_q != '0 || miss_push;
  assign miss_mark_o = miss_count_q != '0 ? pulled_back(
      miss_head.mark, tail_back, head_i, tail_i
  ) : miss_in.mark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_read_q  <= '0;
      miss_write_q <= '0;
      miss_count_q <= '0;
    end else begin
      if (miss_push) begin
        miss_write_q <= slot_next(miss_write_q);
      end
      if (miss_ready_i) begin
        miss_read_q <= slot_next(miss_read_q);
      end
      miss_count_q <= miss_count_q + QueueCountW'(miss_push) - QueueCountW'(miss_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Slots; index++) begin
      if (miss_push && miss_write_q == SlotW'(index)) begin
        miss_queue_q[index] <= miss_in;
      end else begin
        miss_queue_q[index].mark <=
            pulled_back(miss_queue_q[index].mark, tail_back, head_i, tail_i);
      end
    end
  end

  // media read data, registered
  logic              md_valid_q;
  logic  [SlotW-1:0] md_slot_q;
  line_t             md_line_q;
  logic              md_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      md_valid_q <= 1'b0;
      md_error_q <= 1'b0;
      md_slot_q  <= '0;
    end else begin
      md_valid_q <= md_take;
      if (md_take) begin
        md_error_q <= md_error_i;
        md_slot_q  <= md_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_take) begin
      md_line_q.data   <= md_data_i;
      md_line_q.meta   <= md_meta_i;
      md_line_q.poison <= md_poison_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight + LoadedW'(miss_ready_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      media_busy_q <= '0;
    end else begin
      if (miss_ready_i) begin
        media_busy_q[miss_head.slot] <= 1'b1;
      end
      if (md_valid_q) begin
        media_busy_q[md_slot_q] <= 1'b0;
      end
    end
  end

  assign event_read_error_o = md_valid_q && md_error_q;
  always_comb begin
    read_error_o                  = '0;
    read_error_o.valid            = md_valid_q && md_error_q;
    read_error_o.kind             = ERROR_READ;
    read_error_o.addr[ADDR_W-1:0] = within_slots(md_slot_q) ? addr_q[md_slot_q] : '0;
  end

  // Media data has no ready and takes the response ram first. Hit data
  // waits in the skid meanwhile.
  hit_line_t [SkidDepth-1:0] skid_q;
  hit_line_t                 hit_arriving;
  logic                      skid_push;
  logic                      skid_pop;
  logic                      store_valid;
  logic      [    SlotW-1:0] store_slot;
  line_t                     store_line;
  logic                      store_error;

  assign hit_arriving.slot = hit_pending_slot_q;
  assign hit_arriving.line = ram_data_i;

  assign skid_pop = !md_valid_q && skid_count_q != '0;
  assign skid_push = hit_pending_q && (md_valid_q || skid_count_q != '0);

  always_comb begin
    store_valid = md_valid_q || skid_count_q != '0 || hit_pending_q;
    store_error = 1'b0;
    if (md_valid_q) begin
      store_slot  = md_slot_q;
      store_line  = md_line_q;
      store_error = md_error_q;
    end else if (skid_count_q != '0) begin
      store_slot = skid_q[0].slot;
      store_line = skid_q[0].line;
    end else begin
      store_slot = hit_pending_slot_q;
      store_line = ram_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
    end else begin
      skid_count_q <= skid_count_q + SkidCountW'(skid_push) - SkidCountW'(skid_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      skid_q[0] <= skid_q[1];
    end
    if (skid_push) begin
      skid_q[skid_count_q-SkidCountW'(skid_pop)] <= hit_arriving;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_valid) begin
      error_q[store_slot] <= store_error;
    end
  end

  // response ram and the queue of slots ready to answer
  logic                    pick_read;
  logic  [      SlotW-1:0] done_head;
  line_t                   rsp_line;
  logic  [      SlotW-1:0] done_queue_q [Slots];
  logic  [      SlotW-1:0] done_read_q;
  logic  [      SlotW-1:0] done_write_q;
  logic  [QueueCountW-1:0] done_count_q;

  assign done_head = within_slots(done_read_q) ? done_queue_q[done_read_q] : '0;

  fer_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(LineBits)
  ) u_response (
      .clk_i    (clk_i),
      .wr_en_i  (store_valid),
      .wr_addr_i(store_slot),
      .wr_data_i(store_line),
      .rd_en_i  (pick_read),
      .rd_addr_i(done_head),
      .rd_data_o(rsp_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_read_q  <= '0;
      done_write_q <= '0;
      done_count_q <= '0;
    end else begin
      if (store_valid) begin
        done_write_q <= slot_next(done_write_q);
      end
      if (pick_read) begin
        done_read_q <= slot_next(done_read_q);
      end
      done_count_q <= done_count_q + QueueCountW'(store_valid) - QueueCountW'(pick_read);
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_valid) begin
      done_queue_q[done_write_q] <= store_slot;
    end
  end

  // response arbitration, round robin between reads and flushes
  logic                 out_free;
  logic                 stage_free;
  logic                 pick_flush;
  logic                 flush_turn_q;
  logic                 stage_valid_q;
  rsp_op_e              stage_op_q;
  logic    [ SlotW-1:0] stage_slot_q;
  logic    [FlushW-1:0] stage_flush_q;
  logic    [ TAG_W-1:0] stage_tag_q;
  status_e              stage_status_q;
  logic    [ SlotW-1:0] rsp_slot_q;
  logic    [FlushW-1:0] rsp_flush_q;
  logic    [ TAG_W-1:0] done_tag;
  logic                 done_error;

  assign done_tag = within_slots(done_head) ? tag_q[done_head] : '0;
  assign done_error = within_slots(done_head) && error_q[done_head];

  assign out_free = !rsp_valid_o || rsp_ready_i;
  assign stage_free = !stage_valid_q || out_free;
  assign pick_flush = stage_free && flush_rsp_valid_i && (done_count_q == '0 || flush_turn_q);
  assign pick_read = stage_free && done_count_q != '0 && !pick_flush;
  assign flush_rsp_ready_o = pick_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_turn_q   <= 1'b0;
      stage_valid_q  <= 1'b0;
      stage_op_q     <= RSP_READ;
      stage_slot_q   <= '0;
      stage_flush_q  <= '0;
      stage_tag_q    <= '0;
      stage_status_q <= STATUS_OK;
    end else begin
      if (pick_read) begin
        flush_turn_q <= 1'b1;
      end else if (pick_flush) begin
        flush_turn_q <= 1'b0;
      end
      if (pick_read || pick_flush) begin
        stage_valid_q <= 1'b1;
      end else if (out_free) begin
        stage_valid_q <= 1'b0;
      end
      if (pick_read) begin
        stage_op_q     <= RSP_READ;
        stage_slot_q   <= done_head;
        stage_tag_q    <= done_tag;
        stage_status_q <= done_error ? STATUS_ERROR : STATUS_OK;
      end else if (pick_flush) begin
        stage_op_q     <= RSP_FLUSH;
        stage_flush_q  <= flush_rsp_slot_i;
        stage_tag_q    <= flush_rsp_tag_i;
        stage_status_q <= flush_rsp_status_i;
      end
    end
  end

  // response register; the ram holds its read data until the next pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_flush_q <= '0;
    end else if (stage_valid_q && out_free) begin
      rsp_valid_o <= 1'b1;
      rsp_flush_q <= stage_flush_q;
    end else if (rsp_ready_i) begin
      rsp_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && out_free) begin
      rsp_op_o     <= stage_op_q;
      rsp_tag_o    <= stage_tag_q;
      rsp_status_o <= stage_status_q;
      rsp_slot_q   <= stage_slot_q;
      if (stage_op_q == RSP_READ) begin
        rsp_data_o   <= rsp_line.data;
        rsp_meta_o   <= rsp_line.meta;
        rsp_poison_o <= rsp_line.poison;
      end else begin
        rsp_data_o   <= '0;
        rsp_meta_o   <= '0;
        rsp_poison_o <= 1'b0;
      end
    end
  end

  assign release_valid = rsp_valid_o && rsp_ready_i && rsp_op_o == RSP_READ;
  assign release_slot = rsp_slot_q;
  assign flush_taken_o = rsp_valid_o && rsp_ready_i && rsp_op_o == RSP_FLUSH;
  assign flush_taken_slot_o = rsp_flush_q;

`ifndef FER_NO_ASSERT
  // Flush responses taken from the flush unit and not yet taken on the port,
  // counted apart from the stage and response registers.
  logic [1:0] flush_held_q;
  logic [1:0] flush_in_registers;

  assign flush_in_registers = 2'(stage_valid_q && stage_op_q == RSP_FLUSH)
      + 2'(rsp_valid_o && rsp_op_o == RSP_FLUSH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_held_q <= '0;
    end else begin
      flush_held_q <= flush_held_q + 2'(pick_flush) - 2'(flush_taken_o);
    end
  end

  `FER_ASSERT(flush_held_in_registers_a, flush_held_q == flush_in_registers)
`endif

  // handshakes, queues and the free list
  `FER_ASSERT_HOLD(rsp_hold_a, rsp_valid_o, rsp_ready_i, {rsp_op_o, rsp_tag_o, rsp_data_o,
                                                          rsp_meta_o, rsp_poison_o, rsp_status_o,
                                                          rsp_flush_q})
  `FER_ASSERT_IMPLY(take_free_slot_a, slot_take_i, slot_free_o)
  `FER_ASSERT_IMPLY(no_double_free_a, release_valid, !free_q[release_slot])
  `FER_ASSERT_IMPLY(take_release_distinct_a, slot_take_i && release_valid,
                    slot_index_o != release_slot)
  `FER_ASSERT_IMPLY(result_slot_taken_a, result_valid_i, !free_q[result_slot_i])
  `FER_ASSERT_IMPLY(hit_queue_no_overflow_a, hit_push, 32'(hit_count_q) < Slots)
  `FER_ASSERT_IMPLY(miss_queue_no_overflow_a, miss_push, 32'(miss_count_q) < Slots)
  `FER_ASSERT_IMPLY(miss_queue_no_underflow_a, miss_ready_i, miss_count_q != '0)
  `FER_ASSERT_IMPLY(done_queue_no_overflow_a, store_valid && !pick_read, 32'(done_count_q) < Slots)
  `FER_ASSERT_IMPLY(skid_no_overflow_a, skid_push && !skid_pop, 32'(skid_count_q) < SkidDepth)
  `FER_ASSERT(loaded_within_reads_a, 32'(in_flight_q) <= READS + 1)
  `FER_ASSERT(at_media_within_reads_a, 32'(at_media_q) <= READS)
  `FER_ASSERT_IMPLY(sent_with_room_a, miss_sent_i, 32'(at_media_q - InFlightW'(md_take)) < READS)
  `FER_ASSERT(at_media_loaded_a, 32'(at_media_q) <= 32'(in_flight_q))
  `FER_ASSERT_IMPLY(miss_slot_idle_a, miss_ready_i, !media_busy_q[miss_head.slot])

  // slots within the arrays
  `FER_ASSERT_IMPLY(result_slot_in_range_a, result_valid_i, within_slots(result_slot_i))
  `FER_ASSERT(hit_pointers_in_range_a, within_slots(hit_read_q) && within_slots(hit_write_q))
  `FER_ASSERT(miss_pointers_in_range_a, within_slots(miss_read_q) && within_slots(miss_write_q))
  `FER_ASSERT(done_pointers_in_range_a, within_slots(done_read_q) && within_slots(done_write_q))
  `FER_ASSERT_IMPLY(hit_slot_in_range_a, hit_grant, within_slots(hit_head.slot))
  `FER_ASSERT_IMPLY(miss_slot_in_range_a, miss_count_q != '0, within_slots(miss_head.slot))
  `FER_ASSERT_IMPLY(store_slot_in_range_a, store_valid, within_slots(store_slot))
  `FER_ASSERT_IMPLY(done_slot_in_range_a, pick_read, within_slots(done_head))
  `FER_ASSERT_KNOWN(rsp_valid_known_a, rsp_valid_o)

endmodule
