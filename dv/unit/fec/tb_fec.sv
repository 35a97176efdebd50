module tb_fec;
  import fer_pkg::*;
  import fer_gf_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned DecLatency = 2;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_HALF
  } ready_mode_e;

  typedef enum int {
    GAP_NONE,
    GAP_RANDOM,
    GAP_HALF
  } gap_mode_e;

  typedef struct {
    lane_map_t           lane_map;
    logic [FlitBits-1:0] received;
    logic [FlitBits-1:0] flit;
    logic                uncorrectable;
    dec_report_t         report;
    logic                crc_bad;
  } dec_vector_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  string vector_dir;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // encoder under test
  logic                enc_flit_valid;
  logic                enc_flit_ready;
  logic [FlitBits-1:0] enc_flit_data;
  logic                enc_beat_valid;
  logic                enc_beat_ready;
  logic [BeatBits-1:0] enc_beat_data;
  logic [BeatIdxW-1:0] enc_beat_idx;

  fer_fec_enc u_enc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flit_valid_i(enc_flit_valid),
      .flit_ready_o(enc_flit_ready),
      .flit_data_i (enc_flit_data),
      .beat_valid_o(enc_beat_valid),
      .beat_ready_i(enc_beat_ready),
      .beat_data_o (enc_beat_data),
      .beat_idx_o  (enc_beat_idx)
  );

  // decoder under test
  logic                       dec_beat_valid;
  logic        [BeatBits-1:0] dec_beat_data;
  logic        [BeatIdxW-1:0] dec_beat_idx;
  lane_map_t                  dec_beat_map;
  logic                       dec_flit_valid;
  logic        [FlitBits-1:0] dec_flit_data;
  logic                       dec_uncorrectable;
  dec_report_t                dec_report;

  fer_fec_dec u_dec (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .beat_valid_i        (dec_beat_valid),
      .beat_data_i         (dec_beat_data),
      .beat_idx_i          (dec_beat_idx),
      .beat_map_i          (dec_beat_map),
      .flit_valid_o        (dec_flit_valid),
      .flit_data_o         (dec_flit_data),
      .flit_uncorrectable_o(dec_uncorrectable),
      .report_o            (dec_report)
  );

  // vectors
  logic [FlitBits-1:0] enc_vectors[$];
  dec_vector_t dec_vectors[$];

  task automatic open_vectors(input string name, output int fd);
    fd = $fopen({vector_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", vector_dir, name);
  endtask

  task automatic load_vectors();
    int fd;
    int fields;
    logic [FlitBits-1:0] flit;
    dec_vector_t vector;

    open_vectors("enc.txt", fd);
    while ($fscanf(fd, "%h\n", flit) == 1) enc_vectors.push_back(flit);
    $fclose(fd);

    open_vectors("dec.txt", fd);
    forever begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h\n",
          vector.lane_map,
          vector.received,
          vector.flit,
          vector.uncorrectable,
          vector.report,
          vector.crc_bad
      );
      if (fields != 6) break;
      dec_vectors.push_back(vector);
    end
    $fclose(fd);

    if (enc_vectors.size() == 0 || dec_vectors.size() == 0) $fatal(1, "empty vector files");
    $display("loaded %0d encoder and %0d decoder vectors", enc_vectors.size(), dec_vectors.size());
  endtask

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // viral correction against galois
  task automatic check_viral();
    int fd;
    int count;
    logic [FlitBits-1:0] clear;
    logic [FlitBits-1:0] flagged;
    open_vectors("viral.txt", fd);
    count = 0;
    while ($fscanf(
        fd, "%h %h\n", clear, flagged
    ) == 2) begin
      if ((clear ^ viral_flip_mask()) != flagged)
        fail($sformatf("viral mask wrong on flit %0d", count));
      count++;
    end
    $fclose(fd);
    if (count == 0) fail("no viral vectors");
    $display("viral mask checked on %0d flits", count);
  endtask

  // encoder stimulus
  ready_mode_e ready_mode = READY_ALWAYS;
  logic [FlitBits-1:0] enc_expected[$];
  int enc_checked = 0;
  logic enc_strict = 1'b0;

  always @(negedge clk) begin
    case (ready_mode)
      READY_ALWAYS: enc_beat_ready <= 1'b1;
      READY_RANDOM: enc_beat_ready <= ($urandom_range(99) < 60);
      default: enc_beat_ready <= (cycle % 2 == 0) && ($urandom_range(15) != 0);
    endcase
  end

  task automatic enc_send(input logic [FlitBits-1:0] codeword, input int idle);
    logic [FlitBits-1:0] stimulus;
    stimulus = codeword;
    for (int i = CrcByte; i < FlitBytes; i++) stimulus[8*i+:8] = 8'($urandom);
    repeat (idle) begin
      @(negedge clk);
      enc_flit_valid <= 1'b0;
      enc_flit_data  <= {FlitBits / 32{$urandom}};
    end
    @(negedge clk);
    enc_flit_valid <= 1'b1;
    enc_flit_data  <= stimulus;
    do @(posedge clk); while (!enc_flit_ready);
    enc_expected.push_back(codeword);
  endtask

  task automatic enc_run(input int first, input int count, input ready_mode_e mode,
                         input int max_idle);
    ready_mode = mode;
    for (int i = first; i < first + count; i++) enc_send(enc_vectors[i], $urandom_range(max_idle));
    @(negedge clk);
    enc_flit_valid <= 1'b0;
    wait (enc_expected.size() == 0);
  endtask

  // encoder beats against galois, and no bubble when the framer always takes
  logic [BeatsPerFlit-1:0][BeatBits-1:0] enc_beats;
  int enc_next_idx = 0;
  longint unsigned enc_last_take = 0;
  logic enc_took = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_next_idx = 0;
      enc_took = 1'b0;
    end else if (enc_beat_valid && enc_beat_ready) begin
      if (enc_beat_idx !== BeatIdxW'(enc_next_idx)) begin
        fail($sformatf("encoder beat %0d, expected %0d", enc_beat_idx, enc_next_idx));
      end
      if (enc_strict && enc_took && cycle != enc_last_take + 1) begin
        fail($sformatf("encoder bubble of %0d cycles", cycle - enc_last_take - 1));
      end
      enc_last_take = cycle;
      enc_took = 1'b1;
      enc_beats[enc_beat_idx] = enc_beat_data;
      enc_next_idx = (enc_next_idx + 1) % BeatsPerFlit;
      if (enc_beat_idx == BeatIdxW'(BeatsPerFlit - 1)) begin
        if (enc_expected.size() == 0) begin
          fail("encoder flit without a flit sent");
        end else if (FlitBits'(enc_beats) !== enc_expected[0]) begin
          fail($sformatf(
               "encoder flit %0d differs from galois\n got  %h\n want %h",
               enc_checked,
               FlitBits'(enc_beats),
               enc_expected[0]
               ));
          void'(enc_expected.pop_front());
        end else begin
          void'(enc_expected.pop_front());
        end
        enc_checked++;
      end
    end
  end

  // decoder stimulus
  dec_vector_t dec_expected[$];
  longint unsigned dec_last_beat[$];
  int dec_checked = 0;
  int dec_corrected = 0;
  int dec_uncorrectable_seen = 0;
  int dec_miscorrected = 0;
  int dec_abandoned = 0;

  task automatic dec_idle();
    @(negedge clk);
    dec_beat_valid <= 1'b0;
    dec_beat_data  <= {BeatBits / 32{$urandom}};
    dec_beat_idx   <= BeatIdxW'($urandom);
    dec_beat_map   <= lane_map_t'($urandom);
  endtask

  task automatic dec_send(input dec_vector_t vector, input gap_mode_e mode, input int beats);
    for (int beat = 0; beat < beats; beat++) begin
      case (mode)
        GAP_RANDOM: repeat ($urandom_range(3) == 0 ? $urandom_range(4) : 0) dec_idle();
        GAP_HALF: if (beat != 0) dec_idle();
        default: ;
      endcase
      @(negedge clk);
      dec_beat_valid <= 1'b1;
      dec_beat_data  <= vector.received[BeatBits*beat+:BeatBits];
      dec_beat_idx   <= BeatIdxW'(beat);
      dec_beat_map   <= vector.lane_map;
      if (beat == BeatsPerFlit - 1) dec_expected.push_back(vector);
    end
  endtask

  task automatic dec_run(input int first, input int count);
    gap_mode_e mode;
    mode = GAP_RANDOM;
    for (int i = first; i < first + count; i++) begin
      if (i % 32 == 0) mode = gap_mode_e'($urandom_range(2));
      if ($urandom_range(49) == 0) begin
        dec_send(dec_vectors[i], mode, $urandom_range(1, BeatsPerFlit - 1));
        dec_abandoned++;
      end
      dec_send(dec_vectors[i], mode, BeatsPerFlit);
    end
    dec_idle();
    wait (dec_expected.size() == 0);
  endtask

  // handshakes known out of reset
  always @(posedge clk) begin
    if (rst_n && $isunknown({enc_flit_ready, enc_beat_valid, dec_flit_valid}))
      fail("an encoder or decoder handshake output is unknown");
  end

  // decoder results against the generator, at a fixed latency
  always @(posedge clk) begin
    if (rst_n && dec_beat_valid && dec_beat_idx == BeatIdxW'(BeatsPerFlit - 1)) begin
      dec_last_beat.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    dec_vector_t want;
    longint unsigned beat_cycle;
    logic corrected;
    corrected = 1'b0;
    if (rst_n && dec_flit_valid) begin
      if (dec_expected.size() == 0 || dec_last_beat.size() == 0) begin
        fail("decoder flit without a flit sent");
      end else begin
        want = dec_expected.pop_front();
        beat_cycle = dec_last_beat.pop_front();
        if (cycle != beat_cycle + DecLatency) begin
          fail($sformatf("decoder flit %0d after %0d cycles", dec_checked, cycle - beat_cycle));
        end
        if (dec_flit_data !== want.flit) begin
          fail($sformatf(
               "decoder flit %0d data\n got  %h\n want %h", dec_checked, dec_flit_data, want.flit));
        end
        if (dec_uncorrectable !== want.uncorrectable) begin
          fail($sformatf(
               "decoder flit %0d uncorrectable %0b, want %0b",
               dec_checked,
               dec_uncorrectable,
               want.uncorrectable
               ));
        end
        if (dec_report !== want.report) begin
          fail($sformatf(
               "decoder flit %0d report\n got  %h\n want %h", dec_checked, dec_report, want.report
               ));
        end
        if ((crc32_flit(dec_flit_data) != dec_flit_data[CrcBit+:CrcW]) != want.crc_bad) begin
          fail($sformatf("decoder flit %0d crc mismatch flag differs", dec_checked));
        end
        for (int cw = 0; cw < NumCodewords; cw++) begin
          if (want.report.status[cw] == CW_CORRECTED) corrected = 1'b1;
        end
        if (corrected) dec_corrected++;
        if (want.uncorrectable) dec_uncorrectable_seen++;
        if (!want.uncorrectable && want.crc_bad) dec_miscorrected++;
        dec_checked++;
      end
    end
  end

  // reset in mid-flit on both units, then traffic again
  task automatic reset_in_traffic();
    ready_mode = READY_ALWAYS;
    fork
      begin
        enc_send(enc_vectors[0], 0);
        @(negedge clk);
        enc_flit_valid <= 1'b0;
        @(negedge clk);
      end
      begin
        dec_send(dec_vectors[0], GAP_NONE, 2);
        dec_idle();
      end
    join
    @(negedge clk);
    rst_n <= 1'b0;
    dec_beat_valid <= 1'b0;
    enc_expected.delete();
    dec_expected.delete();
    dec_last_beat.delete();
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    fork
      enc_run(1, 8, READY_RANDOM, 1);
      dec_run(1, 8);
    join
  endtask

  initial begin
    if (!$value$plusargs(
            "vec_dir=%s", vector_dir
        ) && !$value$plusargs(
            "vector_dir=%s", vector_dir
        )) begin
      $fatal(1, "no +vec_dir or +vector_dir");
    end
    load_vectors();
    check_viral();

    enc_flit_valid = 1'b0;
    enc_flit_data  = '0;
    dec_beat_valid = 1'b0;
    dec_beat_data  = '0;
    dec_beat_idx   = '0;
    dec_beat_map   = '0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    fork
      begin
        int third;
        third = enc_vectors.size() / 3;
        enc_strict = 1'b1;
        enc_run(0, third, READY_ALWAYS, 0);
        enc_strict = 1'b0;
        enc_run(third, third, READY_RANDOM, 3);
        enc_run(2 * third, enc_vectors.size() - 2 * third, READY_HALF, 2);
      end
      dec_run(0, dec_vectors.size());
    join

    reset_in_traffic();
    repeat (5) @(negedge clk);

    $display("encoder: %0d flits checked", enc_checked);
    $display(
        "decoder: %0d flits checked, %0d with a correction, %0d uncorrectable, %0d miscorrected",
        dec_checked, dec_corrected, dec_uncorrectable_seen, dec_miscorrected);
    $display("decoder: %0d flits abandoned after 1 to 3 beats", dec_abandoned);
    if (enc_checked != enc_vectors.size() + 8) fail("not every encoder vector was checked");
    if (dec_checked != dec_vectors.size() + 8) fail("not every decoder vector was checked");
    if (dec_miscorrected == 0) fail("no miscorrected flit reached the check");
    if (dec_abandoned == 0) fail("no flit was abandoned");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
