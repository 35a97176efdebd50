module tb_rx_check;
  import fer_pkg::*;

  localparam int unsigned NumFlits = 3000;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned MinEachVerdict = 40;

  logic clk;
  logic rst_ni;
  logic flit_valid;
  logic [FlitBits-1:0] flit_data;
  logic flit_uncorrectable;
  dec_report_t report;
  link_state_e link_state;
  logic seq_load;
  seq_t seq_load_value;
  credit_t [NumClasses-1:0] class_room;
  logic verdict_valid;
  rx_verdict_t verdict;
  slot_t [NumSlots-1:0] slots;
  dec_report_t report_out;
  seq_t expected_seq;
  logic credit_return_valid;
  logic [NumClasses-1:0][CreditReturnW-1:0] credit_return;

  fer_rx_check u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_ni),
      .flit_valid_i         (flit_valid),
      .flit_data_i          (flit_data),
      .flit_uncorrectable_i (flit_uncorrectable),
      .report_i             (report),
      .link_state_i         (link_state),
      .seq_load_i           (seq_load),
      .seq_load_value_i     (seq_load_value),
      .resync_held_i        (1'b0),
      .resync_next_i        ('0),
      .class_room_i         (class_room),
      .verdict_valid_o      (verdict_valid),
      .verdict_o            (verdict),
      .slots_o              (slots),
      .report_o             (report_out),
      .expected_seq_o       (expected_seq),
      .credit_return_valid_o(credit_return_valid),
      .credit_return_o      (credit_return)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // reference crc-32, bit-serial over bytes as zlib computes it
  function automatic logic [31:0] reference_crc(input logic [FlitBits-1:0] flit,
                                                input int unsigned length);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    for (int byte_index = 0; byte_index < length; byte_index++) begin
      crc ^= 32'(flit[8*byte_index+:8]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // flits in flight, with the verdict the specification gives
  typedef struct {
    int unsigned sent_cycle;
    verdict_e verdict;
    logic deliver;
    flit_hdr_t hdr;
    link_ctl_t link_ctl;
    resync_msg_t resync;
    slot_t [NumSlots-1:0] slots;
    dec_report_t report;
    seq_t expected_after;
  } expect_t;

  expect_t pending[$];
  seq_t model_expected;
  int unsigned verdict_seen[6];
  int unsigned delivered_flits;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic verdict_e model_verdict(
      input logic [FlitBits-1:0] flit, input logic uncorrectable, input link_state_e state,
      input credit_t [NumClasses-1:0] room, input seq_t expected);
    flit_hdr_t hdr;
    link_ctl_t link_ctl;
    int count[NumClasses];
    logic protocol;
    hdr = flit[31:0];
    link_ctl = flit[95:32];
    protocol = hdr.ftype == FLIT_RSVD || 4'(link_ctl.opcode) > 4'd4;
    count = '{default: 0};
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (hdr.slot_valid[slot]) begin
        if (hdr.slot_class[slot] == 2'd3 || hdr.ftype != FLIT_PAYLOAD) protocol = 1'b1;
        else count[hdr.slot_class[slot]]++;
      end
    end
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      if (count[class_index] > int'(room[class_index])) protocol = 1'b1;
    end
    if (uncorrectable) return VERDICT_UNCORRECTABLE;
    if (flit[1855:1824] != reference_crc(flit, 228)) return VERDICT_CRC;
    if (state == LINK_ACTIVE && hdr.seq != expected) return VERDICT_SEQ;
    if (protocol) return VERDICT_PROTOCOL;
    if (hdr.viral && (hdr.ftype == FLIT_PAYLOAD || hdr.ftype == FLIT_NOP)) return VERDICT_VIRAL;
    return VERDICT_CLEAN;
  endfunction

  // random flit, mostly well formed, with one kind of fault picked at random
  task automatic make_flit(output logic [FlitBits-1:0] flit, output logic uncorrectable);
    flit_hdr_t   hdr;
    link_ctl_t   link_ctl;
    int unsigned kind;
    int unsigned slots_wanted;
    for (int word = 0; word < FlitBits / 32; word++) flit[32*word+:32] = $urandom;
    kind = $urandom_range(99);
    hdr = '0;
    hdr.seq = model_expected;
    hdr.ftype = flit_type_e'($urandom_range(2));
    if (hdr.ftype == FLIT_PAYLOAD || $urandom_range(9) == 0) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        hdr.slot_valid[slot] = $urandom_range(3) != 0;
        hdr.slot_class[slot] = 2'($urandom_range(2));
      end
    end
    hdr.reserved = 8'($urandom);
    link_ctl = flit[95:32];
    link_ctl.opcode = rcfg_op_e'($urandom_range(4));
    uncorrectable = 1'b0;
    case (kind) inside
      [0 : 5]:   uncorrectable = 1'b1;
      [6 : 11]:  hdr.seq = model_expected + seq_t'($urandom_range(4095, 1));
      [12 : 14]: hdr.ftype = FLIT_RSVD;
      [15 : 17]: link_ctl.opcode = rcfg_op_e'($urandom_range(15, 5));
      [18 : 20]: begin
        hdr.ftype = FLIT_PAYLOAD;
        slots_wanted = $urandom_range(NumSlots - 1);
        hdr.slot_valid[slots_wanted] = 1'b1;
        hdr.slot_class[slots_wanted] = CLASS_RSVD;
      end
      [21 : 30]: hdr.viral = 1'b1;
      default:   ;
    endcase
    flit[31:0] = hdr;
    flit[95:32] = link_ctl;
    flit[1855:1824] = reference_crc(flit, 228);
    if (kind inside {[31 : 36]}) flit[$urandom_range(1855)] ^= 1'b1;
    if (kind inside {[39 : 40]}) flit[1824+$urandom_range(31)] ^= 1'b1;
    if (kind inside {[37 : 38]}) begin
      flit[$urandom_range(1855)] ^= 1'b1;
      flit[$urandom_range(1855)] ^= 1'b1;
    end
  endtask

  function automatic dec_report_t random_report();
    logic [9*32-1:0] bits;
    for (int word = 0; word < 9; word++) bits[32*word+:32] = $urandom;
    return bits[$bits(dec_report_t)-1:0];
  endfunction

  task automatic randomize_inputs_between_flits();
    int unsigned pick;
    pick = $urandom_range(9);
    link_state = pick < 7 ? LINK_ACTIVE : link_state_e'($urandom_range(4));
    for (int class_index = 0; class_index < NumClasses; class_index++) begin
      class_room[class_index] = $urandom_range(3) == 0 ? credit_t'($urandom_range(256)) :
          credit_t'($urandom_range(3));
    end
  endtask

  // One flit, then a gap. Link state and room are changed only from the
  // verdict cycle on, so they are steady while the flit is checked.
  task automatic send_flit(input int unsigned gap, input bit load_in_check);
    logic [FlitBits-1:0] flit;
    logic uncorrectable;
    expect_t entry;
    make_flit(flit, uncorrectable);
    entry.hdr = flit[31:0];
    entry.link_ctl = flit[95:32];
    entry.resync = flit[159:96];
    entry.slots = flit[1823:96];
    entry.report = random_report();
    entry.verdict = model_verdict(flit, uncorrectable, link_state, class_room, model_expected);
    entry.deliver = entry.verdict == VERDICT_CLEAN && link_state == LINK_ACTIVE
        && entry.hdr.ftype inside {FLIT_PAYLOAD, FLIT_NOP};
    if (!(entry.verdict inside {VERDICT_UNCORRECTABLE, VERDICT_CRC, VERDICT_SEQ})) begin
      model_expected = entry.hdr.seq + 1'b1;
    end
    entry.sent_cycle = cycle;
    flit_valid = 1'b1;
    flit_data = flit;
    flit_uncorrectable = uncorrectable;
    report = entry.report;
    @(negedge clk);
    flit_valid = 1'b0;
    flit_data = {FlitBits / 32{$urandom}};
    flit_uncorrectable = 1'($urandom);
    report = random_report();

    // a load while the flit is checked wins over the flit's own update
    if (load_in_check) begin
      seq_load = 1'b1;
      seq_load_value = seq_t'($urandom);
      model_expected = seq_load_value;
    end
    entry.expected_after = model_expected;
    pending.push_back(entry);
    @(negedge clk);
    seq_load = 1'b0;
    randomize_inputs_between_flits();
    for (int wait_cycle = 2; wait_cycle < gap; wait_cycle++) begin
      if ($urandom_range(19) == 0 && wait_cycle + 1 < gap) begin
        seq_load = 1'b1;
        seq_load_value = $urandom_range(3) == 0 ? seq_t'($urandom) : model_expected;
        model_expected = seq_load_value;
      end else begin
        seq_load = 1'b0;
      end
      @(negedge clk);
    end
    seq_load = 1'b0;
  endtask

  // verdict checks, with the slots held for the two cycles after it
  expect_t current;
  int unsigned slots_hold;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (slots_hold != 0) begin
        checks++;
        if (slots !== current.slots) fail("slots changed before the unpacker took them");
        slots_hold <= slots_hold - 1;
      end
      if (credit_return_valid !== (verdict_valid && verdict.deliver)) begin
        fail("credit return valid without a delivered verdict");
      end
      if (verdict_valid) begin
        if (pending.size() == 0) begin
          fail("verdict without a flit");
        end else begin
          current = pending.pop_front();
          checks++;
          verdict_seen[current.verdict]++;
          if (current.deliver) delivered_flits++;
          if (cycle != current.sent_cycle + 2) begin
            fail($sformatf("verdict after %0d cycles, expected 2", cycle - current.sent_cycle));
          end
          if (verdict.verdict !== current.verdict || verdict.deliver !== current.deliver) begin
            fail($sformatf(
                 "seq %0d: verdict %s deliver %0b, expected %s deliver %0b",
                 current.hdr.seq,
                 verdict.verdict.name(),
                 verdict.deliver,
                 current.verdict.name(),
                 current.deliver
                 ));
          end
          if (verdict.hdr !== current.hdr || verdict.link_ctl !== current.link_ctl
              || verdict.resync !== current.resync) begin
            fail("header, link control or resync field differs");
          end
          if (slots !== current.slots) fail("slots differ in the verdict cycle");
          if (report_out !== current.report) fail("report not aligned with the verdict");
          if (expected_seq !== current.expected_after) begin
            fail($sformatf("expected sequence %0d, model %0d", expected_seq, current.expected_after
                 ));
          end
          if (current.deliver && credit_return !== current.link_ctl.credit_return) begin
            fail("credit returns differ");
          end
          slots_hold <= 2;
        end
      end
    end
  end

  task automatic reset_dut(input int unsigned length);
    rst_ni = 1'b0;
    repeat (length) begin
      @(negedge clk);
      if (verdict_valid !== 1'b0 || credit_return_valid !== 1'b0) begin
        fail("verdict or credit return during reset");
      end
    end
    pending.delete();
    slots_hold = 0;
    model_expected = '0;
    rst_ni = 1'b1;
  endtask

  initial begin
    logic [FlitBits-1:0] probe;
    cycle = 0;
    errors = 0;
    checks = 0;
    slots_hold = 0;
    delivered_flits = 0;
    verdict_seen = '{default: 0};
    flit_valid = 1'b0;
    flit_data = '0;
    flit_uncorrectable = 1'b0;
    report = '0;
    seq_load = 1'b0;
    seq_load_value = '0;
    link_state = LINK_ACTIVE;
    class_room = '{default: credit_t'(3)};
    model_expected = '0;

    // the reference crc against the standard check value of "123456789"
    probe = '0;
    for (int byte_index = 0; byte_index < 9; byte_index++)
    probe[8*byte_index+:8] = 8'h31 + 8'(byte_index);
    if (reference_crc(probe, 9) !== 32'hcbf4_3926) fail("reference crc is wrong");

    rst_ni = 1'b0;
    repeat (4) @(negedge clk);
    rst_ni = 1'b1;

    // a flit in the first cycle after reset
    send_flit(4, 1'b0);

    for (int flit_index = 0; flit_index < NumFlits; flit_index++) begin
      send_flit($urandom_range(3) == 0 ? $urandom_range(9, 5) : 4, $urandom_range(24) == 0);
      if (flit_index == NumFlits / 2) begin
        // reset with a flit inside the check
        send_flit(4, 1'b0);
        flit_valid = 1'b1;
        flit_data  = {FlitBits / 32{$urandom}};
        @(negedge clk);
        flit_valid = 1'b0;
        reset_dut(3);
        send_flit(4, 1'b0);
      end
    end
    repeat (6) @(negedge clk);

    if (pending.size() != 0) fail($sformatf("%0d flits without a verdict", pending.size()));
    for (int kind = 0; kind < 6; kind++) begin
      verdict_e kind_name;
      kind_name = verdict_e'(kind);
      $display("verdict %s: %0d", kind_name.name(), verdict_seen[kind]);
      if (verdict_seen[kind] < MinEachVerdict) begin
        fail($sformatf("too few %s verdicts", kind_name.name()));
      end
    end
    $display("delivered flits %0d, checks %0d, errors %0d", delivered_flits, checks, errors);
    if (errors == 0 && checks > NumFlits) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
