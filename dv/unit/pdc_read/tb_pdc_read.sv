module tb_pdc_read;
  import fer_pdc_pkg::*;

  parameter int unsigned DEPTH = 128;
  parameter int unsigned ADDR_W = 34;
  parameter int unsigned TAG_W = 10;
  parameter int unsigned READS = 32;
  parameter int unsigned FLUSHES = 16;

  localparam int unsigned IndexW = $clog2(DEPTH);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned Slots = READS + fer_pdc_pkg::ResponseSlack;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW;
  localparam int unsigned IdW = IdIndexW + 2;
  localparam int unsigned FlushW = FLUSHES > 1 ? $clog2(FLUSHES) : 1;
  localparam int unsigned Requests = 3000;
  localparam int unsigned WatchdogCycles = 100000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  logic                             slot_free;
  logic          [       SlotW-1:0] slot_index;
  logic                             slot_take;
  logic                             result_valid;
  logic                             result_hit;
  logic          [      IndexW-1:0] result_entry;
  logic          [      ADDR_W-1:0] result_addr;
  logic          [       TAG_W-1:0] result_tag;
  logic          [       SlotW-1:0] result_slot;
  logic          [        PtrW-1:0] result_mark;
  logic                             hit_read_valid;
  logic          [      IndexW-1:0] hit_read_entry;
  logic                             hit_read_ready;
  line_t                            ram_data;
  logic                             miss_valid;
  logic          [      ADDR_W-1:0] miss_addr;
  logic          [       SlotW-1:0] miss_slot;
  logic                             miss_ready;
  logic                             miss_mark_valid;
  logic          [        PtrW-1:0] miss_mark;
  logic                             md_valid;
  logic          [         IdW-1:0] md_id;
  logic          [LineDataBits-1:0] md_data;
  logic          [LineMetaBits-1:0] md_meta;
  logic                             md_poison;
  logic                             md_error;
  logic                             flush_rsp_valid;
  logic                             flush_rsp_ready;
  logic          [       TAG_W-1:0] flush_rsp_tag;
  status_e                          flush_rsp_status;
  logic          [      FlushW-1:0] flush_rsp_slot;
  logic                             flush_taken;
  logic          [      FlushW-1:0] flush_taken_slot;
  logic                             rsp_valid;
  logic                             rsp_ready;
  rsp_op_e                          rsp_op;
  logic          [       TAG_W-1:0] rsp_tag;
  logic          [LineDataBits-1:0] rsp_data;
  logic          [LineMetaBits-1:0] rsp_meta;
  logic                             rsp_poison;
  status_e                          rsp_status;
  logic                             event_read_hit;
  logic                             event_read_error;
  error_report_t                    read_error;

  fer_pdc_read #(
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .TAG_W  (TAG_W),
      .READS  (READS),
      .FLUSHES(FLUSHES)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slot_free_o       (slot_free),
      .slot_index_o      (slot_index),
      .slot_take_i       (slot_take),
      .result_valid_i    (result_valid),
      .result_hit_i      (result_hit),
      .result_entry_i    (result_entry),
      .result_addr_i     (result_addr),
      .result_tag_i      (result_tag),
      .result_slot_i     (result_slot),
      .result_mark_i     (result_mark),
      .hit_read_valid_o  (hit_read_valid),
      .hit_read_entry_o  (hit_read_entry),
      .hit_read_ready_i  (hit_read_ready),
      .ram_data_i        (ram_data),
      .miss_valid_o      (miss_valid),
      .miss_addr_o       (miss_addr),
      .miss_slot_o       (miss_slot),
      .miss_ready_i      (miss_ready),
      .miss_room_o       (miss_room),
      .miss_sent_i       (miss_sent),
      .miss_mark_valid_o (miss_mark_valid),
      .miss_mark_o       (miss_mark),
      .md_valid_i        (md_valid),
      .md_id_i           (md_id),
      .md_data_i         (md_data),
      .md_meta_i         (md_meta),
      .md_poison_i       (md_poison),
      .md_error_i        (md_error),
      .idle_seen_i       (1'b1),
      .flush_rsp_valid_i (flush_rsp_valid),
      .flush_rsp_ready_o (flush_rsp_ready),
      .flush_rsp_tag_i   (flush_rsp_tag),
      .flush_rsp_status_i(flush_rsp_status),
      .flush_rsp_slot_i  (flush_rsp_slot),
      .flush_taken_o     (flush_taken),
      .flush_taken_slot_o(flush_taken_slot),
      .rsp_valid_o       (rsp_valid),
      .rsp_ready_i       (rsp_ready),
      .rsp_op_o          (rsp_op),
      .rsp_tag_o         (rsp_tag),
      .rsp_data_o        (rsp_data),
      .rsp_meta_o        (rsp_meta),
      .rsp_poison_o      (rsp_poison),
      .rsp_status_o      (rsp_status),
      .event_read_hit_o  (event_read_hit),
      .event_read_error_o(event_read_error),
      .read_error_o      (read_error)
  );

  int unsigned errors;
  int unsigned cycle;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  function automatic line_t line_of(input int unsigned key);
    line_t line;
    line.data   = {16{key}};
    line.meta   = {2{~key}};
    line.poison = key[2];
    return line;
  endfunction

  // expected response of each tag
  typedef struct {
    logic        flush;
    int unsigned key;
    status_e     status;
    int unsigned entry;
  } expect_t;

  expect_t     expected      [int unsigned];
  int unsigned next_tag;
  int unsigned responses;
  int unsigned flushes_sent;
  int unsigned flushes_taken;
  int unsigned entries_full;
  int unsigned requests;
  // flush queue entries in use, from the flush's accept to its release
  logic        entry_busy    [FLUSHES];
  int unsigned entry_tag     [FLUSHES];
  int unsigned flush_waiting [      $];

  // lookup pipeline of the buffer: two stages from accept to result
  typedef struct {
    logic              valid;
    logic              hit;
    logic [IndexW-1:0] entry;
    logic [SlotW-1:0]  slot;
    logic [TAG_W-1:0]  tag;
  } lookup_t;

  lookup_t stage1;
  lookup_t stage2;

  // media reads in flight
  typedef struct {
    logic [SlotW-1:0] slot;
    int unsigned      due;
  } media_t;

  media_t                   media           [    $];
  logic        [ SlotW-1:0] miss_tag_slot   [int unsigned];
  int unsigned              slot_key        [Slots];
  logic                     slot_error      [Slots];

  int unsigned              request_percent;
  int unsigned              ready_percent;
  int unsigned              grant_percent;
  logic                     grant_ok;
  logic                     hit_seen;
  logic        [IndexW-1:0] hit_entry_seen;
  logic                     miss_seen;
  logic        [ SlotW-1:0] miss_slot_seen;
  logic                     miss_room;
  logic                     miss_sent;
  logic                     port_valid;
  logic        [ SlotW-1:0] port_slot;
  logic                     sent_seen;
  logic        [ SlotW-1:0] sent_slot_seen;
  logic                     rsp_seen;
  logic                     flush_seen;
  logic                     take_seen;
  logic        [ SlotW-1:0] take_slot;

  assign hit_read_ready = hit_read_valid && grant_ok;
  assign result_valid = stage2.valid;
  assign result_hit = stage2.hit;
  assign result_entry = stage2.entry;
  assign result_slot = stage2.slot;
  assign result_tag = stage2.tag;
  assign result_addr = ADDR_W'(stage2.tag);
  assign result_mark = '0;

  // checks at the edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      hit_seen = hit_read_valid && hit_read_ready;
      hit_entry_seen = hit_read_entry;
      miss_seen = miss_valid && miss_ready;
      miss_slot_seen = miss_slot;
      sent_seen = miss_sent;
      sent_slot_seen = port_slot;
      // the command register in front of the media, offered only with room
      if (miss_seen) begin
        port_valid = 1'b1;
        port_slot  = miss_slot;
      end else if (sent_seen) begin
        port_valid = 1'b0;
      end
      flush_seen = flush_rsp_valid && flush_rsp_ready;
      rsp_seen   = rsp_valid && rsp_ready;
      take_seen  = slot_take;
      take_slot  = slot_index;
      // a flush queue entry is freed exactly when its response is taken
      if (flush_taken != (rsp_seen && rsp_op == RSP_FLUSH))
        fail($sformatf(
             "flush entry release %0b with response taken %0b and op %s",
             flush_taken,
             rsp_seen,
             rsp_op.name()
             ));
      if (flush_taken) begin
        if (!entry_busy[flush_taken_slot])
          fail($sformatf("flush entry %0d freed while not in use", flush_taken_slot));
        else if (expected.exists(
                rsp_tag
            ) && expected[rsp_tag].flush && expected[rsp_tag].entry != flush_taken_slot)
          fail($sformatf(
               "tag %0d frees flush entry %0d, not its own %0d",
               rsp_tag,
               flush_taken_slot,
               expected[rsp_tag].entry
               ));
        entry_busy[flush_taken_slot] = 1'b0;
        flushes_taken++;
      end
      if (rsp_seen) begin
        responses++;
        if (!expected.exists(rsp_tag))
          fail($sformatf("response for tag %0d not outstanding", rsp_tag));
        else begin
          if (expected[rsp_tag].flush != (rsp_op == RSP_FLUSH)) fail("response with the wrong op");
          if (rsp_status != expected[rsp_tag].status)
            fail($sformatf("tag %0d status %0d", rsp_tag, rsp_status));
          if (rsp_op == RSP_READ && (rsp_data != line_of(
                  expected[rsp_tag].key
              ).data || rsp_meta != line_of(
                  expected[rsp_tag].key
              ).meta || rsp_poison != line_of(
                  expected[rsp_tag].key
              ).poison)) begin
            fail($sformatf("tag %0d returned wrong data", rsp_tag));
          end
          if (rsp_op == RSP_FLUSH && (rsp_data != '0 || rsp_meta != '0))
            fail("flush response with data");
          expected.delete(rsp_tag);
        end
      end
    end
  end

  // buffer, media and flush source, just after the edge
  always @(posedge clk) begin
    if (rst_n) begin
      #0.1;
      if (hit_seen) ram_data = line_of(32'h1000 + hit_entry_seen);
      stage2 = stage1;
      stage1.valid = 1'b0;
      if (take_seen) begin
        stage1 = '{
            1'b1,
            $urandom_range(0, 1),
            IndexW'($urandom_range(0, DEPTH - 1)),
            take_slot,
            TAG_W'(next_tag)
        };
        expected[next_tag] = '{1'b0, 0, STATUS_OK, 0};
        if (stage1.hit) expected[next_tag].key = 32'h1000 + stage1.entry;
        next_tag = (next_tag + 1) % (1 << TAG_W);
        requests++;
      end
      if (stage2.valid && !stage2.hit) slot_key[stage2.slot] = stage2.tag;
      if (sent_seen) begin
        media.push_back('{sent_slot_seen, cycle + $urandom_range(1, 3 * READS / 2)});
      end
      md_valid = 1'b0;
      foreach (media[index]) begin
        if (media[index].due <= cycle) begin
          md_valid = 1'b1;
          md_id = {ID_READ, IdIndexW'(media[index].slot)};
          md_error = $urandom_range(0, 9) == 0;
          {md_poison, md_meta, md_data} = line_of(32'h8000 + slot_key[media[index].slot]);
          if (expected.exists(slot_key[media[index].slot])) begin
            expected[slot_key[media[index].slot]].key = 32'h8000 + slot_key[media[index].slot];
            expected[slot_key[media[index].slot]].status = md_error ? STATUS_ERROR : STATUS_OK;
          end else begin
            fail("media read for a slot without a waiting read");
          end
          media.delete(index);
          break;
        end
      end
      if (flush_seen) flush_rsp_valid = 1'b0;
      // The flush queue takes a flush into a random free entry, and offers
      // its completions one at a time in random order.
      if (requests < Requests && $urandom_range(0, 9) == 0) begin
        automatic int unsigned free_entries[$];
        for (int entry = 0; entry < FLUSHES; entry++) begin
          if (!entry_busy[entry]) free_entries.push_back(entry);
        end
        if (free_entries.size() == 0) begin
          entries_full++;
        end else begin
          automatic int unsigned entry;
          entry = free_entries[$urandom_range(0, free_entries.size()-1)];
          entry_busy[entry] = 1'b1;
          flush_waiting.push_back(entry);
          expected[next_tag] = '{1'b1, 0, $urandom_range(0, 1) ? STATUS_FAILED : STATUS_OK, entry};
          entry_tag[entry] = next_tag;
          next_tag = (next_tag + 1) % (1 << TAG_W);
          flushes_sent++;
        end
      end
      if (!flush_rsp_valid && flush_waiting.size() != 0 && $urandom_range(0, 1) == 0) begin
        automatic int unsigned pick;
        automatic int unsigned entry;
        pick  = $urandom_range(0, flush_waiting.size() - 1);
        entry = flush_waiting[pick];
        flush_waiting.delete(pick);
        flush_rsp_valid = 1'b1;
        flush_rsp_tag = TAG_W'(entry_tag[entry]);
        flush_rsp_slot = FlushW'(entry);
        flush_rsp_status = expected[entry_tag[entry]].status;
      end
      slot_take = slot_free && requests < Requests && $urandom_range(0, 99) < request_percent;
      // The response port stalls for 400 cycles of every 1,000 while requests
      // come, so that flushes hold every queue entry.
      rsp_ready = (requests >= Requests || cycle % 1000 >= 400) &&
          $urandom_range(0, 99) < ready_percent;
      grant_ok = $urandom_range(0, 99) < grant_percent;
    end
  end

  assign miss_sent  = port_valid && miss_room;
  assign miss_ready = miss_valid && cycle[0] && (!port_valid || miss_sent);

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: the test did not end within %0d cycles", WatchdogCycles);
  end

  initial begin
    errors = 0;
    cycle = 0;
    next_tag = 1;
    responses = 0;
    flushes_sent = 0;
    flushes_taken = 0;
    entries_full = 0;
    requests = 0;
    for (int entry = 0; entry < FLUSHES; entry++) entry_busy[entry] = 1'b0;
    stage1 = '{1'b0, 1'b0, '0, '0, '0};
    stage2 = stage1;
    slot_take = 1'b0;
    md_valid = 1'b0;
    md_id = '0;
    md_error = 1'b0;
    md_data = '0;
    md_meta = '0;
    md_poison = 1'b0;
    flush_rsp_valid = 1'b0;
    flush_rsp_tag = '0;
    flush_rsp_slot = '0;
    flush_rsp_status = STATUS_OK;
    rsp_ready = 1'b0;
    grant_ok = 1'b0;
    hit_seen = 1'b0;
    hit_entry_seen = '0;
    miss_seen = 1'b0;
    miss_slot_seen = '0;
    port_valid = 1'b0;
    port_slot = '0;
    sent_seen = 1'b0;
    sent_slot_seen = '0;
    rsp_seen = 1'b0;
    flush_seen = 1'b0;
    take_seen = 1'b0;
    take_slot = '0;
    ram_data = '0;
    for (int slot = 0; slot < Slots; slot++) slot_key[slot] = 0;
    request_percent = 80;
    ready_percent = 70;
    grant_percent = 60;
    // the reset falls after time zero, so that its edge reaches every flop
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (requests >= Requests);
    repeat (4 * READS + 200) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d responses missing", expected.size()));
    if (!slot_free) fail("no response slot free at the end");
    if (flushes_taken != flushes_sent)
      fail($sformatf("%0d flush entries freed of %0d flushes", flushes_taken, flushes_sent));
    if (entries_full == 0) fail("the flush queue entries were never all in use");
    $display("%0d responses checked, %0d of them flushes, all flush entries in use in %0d cycles",
             responses, flushes_taken, entries_full);
    if (responses < Requests - 10) fail("too few responses");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
