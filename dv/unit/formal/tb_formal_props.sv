module tb_formal_props;
  import fer_pkg::*;

  localparam int unsigned SlotDepth = 64;
  localparam int unsigned RunCycles = 40000;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned MinFollowed = 100;
  localparam int unsigned MinDeskewReads = 10000;

  logic clk;
  logic rst_ni;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // receive unpacker
  link_state_e                                       link_state;
  logic                                              verdict_valid;
  rx_verdict_t                                       verdict;
  slot_t       [    NumSlots-1:0]                    slots;
  logic                                              media_req_valid;
  logic                                              media_req_ready;
  logic        [      ClassW-1:0]                    media_req_class;
  logic        [SlotDataBits-1:0]                    media_req_data;
  logic        [SlotMetaBits-1:0]                    media_req_meta;
  logic        [        SeqW-1:0]                    media_req_seq;
  logic                                              commit_valid;
  logic                                              commit_ready;
  logic        [        SeqW-1:0]                    commit_seq;
  logic                                              commit_fence;
  logic                                              commit_cold;
  logic                                              fence_req;
  logic                                              fence_done;
  logic                                              buffer_empty;
  credit_t     [  NumClasses-1:0]                    class_room;
  credit_t     [  NumClasses-1:0]                    return_pending;
  logic                                              return_take;
  logic        [  NumClasses-1:0][CreditReturnW-1:0] return_count;
  logic                                              credit_resync;
  credit_t     [  NumClasses-1:0]                    resync_grant;
  logic                                              repartition_busy;

  fer_rx_unpack #(
      .SLOT_DEPTH(SlotDepth)
  ) u_unpack (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .link_state_i      (link_state),
      .verdict_valid_i   (verdict_valid),
      .verdict_i         (verdict),
      .slots_i           (slots),
      .media_req_valid_o (media_req_valid),
      .media_req_ready_i (media_req_ready),
      .media_req_class_o (media_req_class),
      .media_req_data_o  (media_req_data),
      .media_req_meta_o  (media_req_meta),
      .media_req_seq_o   (media_req_seq),
      .commit_valid_o    (commit_valid),
      .commit_ready_i    (commit_ready),
      .commit_seq_o      (commit_seq),
      .commit_fence_o    (commit_fence),
      .commit_cold_o     (commit_cold),
      .fence_req_i       (fence_req),
      .fence_cold_i      (1'b0),
      .fence_seq_i       (seq_t'(12'h5a5)),
      .fence_done_o      (fence_done),
      .buffer_empty_o    (buffer_empty),
      .class_limit_i     ({credit_t'(16), credit_t'(24), credit_t'(24)}),
      .limit_apply_i     (1'b0),
      .class_room_o      (class_room),
      .return_pending_o  (return_pending),
      .return_take_i     (return_take),
      .return_count_i    (return_count),
      .credit_resync_i   (credit_resync),
      .resync_grant_o    (resync_grant),
      .repartition_busy_o(repartition_busy)
  );

  // transmit packer
  logic                                            rsp_valid;
  logic                                            rsp_ready;
  logic      [      ClassW-1:0]                    rsp_class;
  logic      [SlotDataBits-1:0]                    rsp_data;
  logic      [SlotMetaBits-1:0]                    rsp_meta;
  logic                                            flit_valid;
  logic                                            flit_ready;
  logic      [    FlitBits-1:0]                    flit_data;
  logic      [        DueW-1:0]                    flit_due;
  logic                                            send_control;
  logic                                            discard;
  logic                                            credit_load;
  logic                                            credit_return_valid;
  logic      [  NumClasses-1:0][CreditReturnW-1:0] credit_return;
  logic                                            tx_return_take;
  logic      [  NumClasses-1:0][CreditReturnW-1:0] tx_return_count;
  seq_t                                            tx_seq;
  logic                                            flit_sent;
  flit_hdr_t                                       flit_sent_hdr;
  logic                                            discarded;
  credit_t   [  NumClasses-1:0]                    tx_credit;

  fer_tx_packer u_packer (
      .clk_i                (clk),
      .rst_ni               (rst_ni),
      .media_rsp_valid_i    (rsp_valid),
      .media_rsp_ready_o    (rsp_ready),
      .media_rsp_class_i    (rsp_class),
      .media_rsp_data_i     (rsp_data),
      .media_rsp_meta_i     (rsp_meta),
      .flit_valid_o         (flit_valid),
      .flit_ready_i         (flit_ready),
      .flit_data_o          (flit_data),
      .flit_due_i           (flit_due),
      .link_state_i         (LINK_ACTIVE),
      .send_control_i       (send_control),
      .resync_msg_i         ('0),
      .discard_i            (discard),
      .credit_load_i        (credit_load),
      .credit_grant_i       ({NumClasses{credit_t'(8)}}),
      .credit_return_valid_i(credit_return_valid),
      .credit_return_i      (credit_return),
      .return_pending_i     ('0),
      .return_take_o        (tx_return_take),
      .return_count_o       (tx_return_count),
      .rcfg_op_i            (RCFG_NONE),
      .rcfg_map_i           ('1),
      .rcfg_seq_i           ('0),
      .tx_seq_o             (tx_seq),
      .flit_sent_o          (flit_sent),
      .flit_sent_hdr_o      (flit_sent_hdr),
      .discarded_o          (discarded),
      .tx_credit_o          (tx_credit)
  );

  // decoder
  logic                       beat_valid;
  logic        [BeatBits-1:0] beat_data;
  logic        [BeatIdxW-1:0] beat_idx;
  logic                       dec_valid;
  logic        [FlitBits-1:0] dec_data;
  logic                       dec_uncorrectable;
  dec_report_t                dec_report;

  fer_fec_dec u_dec (
      .clk_i               (clk),
      .rst_ni              (rst_ni),
      .beat_valid_i        (beat_valid),
      .beat_data_i         (beat_data),
      .beat_idx_i          (beat_idx),
      .beat_map_i          ('1),
      .flit_valid_o        (dec_valid),
      .flit_data_o         (dec_data),
      .flit_uncorrectable_o(dec_uncorrectable),
      .report_o            (dec_report)
  );

  // 4-lane receive framer
  localparam int unsigned Lanes = 4;
  localparam int unsigned MaxSkewWords = 2;
  localparam int unsigned GapPeriod = 16;
  localparam int unsigned PeriodWords = 512;

  logic      [   Lanes-1:0][LaneWordBits-1:0] phy_data;
  logic      [   Lanes-1:0]                   phy_valid;
  logic                                       lane_beat_valid;
  logic      [BeatBits-1:0]                   lane_beat_data;
  logic      [BeatIdxW-1:0]                   lane_beat_idx;
  lane_map_t                                  lane_beat_map;
  lane_map_t                                  lane_map;
  logic      [   Lanes-1:0]                   lane_locked;
  logic                                       map_locked;
  logic                                       active_lost;
  logic                                       recovery_req;
  lane_map_t                                  recovery_map;
  logic                                       skew_error;

  fer_lane_rx #(
      .NUM_LANES(Lanes)
  ) u_lanes (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .phy_rx_data_i      (phy_data),
      .phy_rx_valid_i     (phy_valid),
      .phy_rx_block_lock_i('1),
      .phy_rx_elec_idle_i ('0),
      .lane_enable_i      ('1),
      .beat_valid_o       (lane_beat_valid),
      .beat_data_o        (lane_beat_data),
      .beat_idx_o         (lane_beat_idx),
      .beat_map_o         (lane_beat_map),
      .map_o              (lane_map),
      .lane_locked_o      (lane_locked),
      .map_locked_o       (map_locked),
      .active_lost_o      (active_lost),
      .recovery_req_o     (recovery_req),
      .recovery_map_o     (recovery_map),
      .skew_error_o       (skew_error)
  );

  // One stream of markers and data words, seen by each lane a few words
  // late. The skews are redrawn at every reset of the stream.
  typedef struct packed {
    logic                    valid;
    logic                    marker;
    logic [LaneWordBits-1:0] data;
  } lane_word_t;

  lane_word_t stream_q[MaxSkewWords + 1][Lanes];
  int unsigned stream_word;
  int unsigned lane_skew[Lanes];

  always @(posedge clk) begin
    if (!rst_ni) begin
      stream_word <= 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        lane_skew[lane] <= $urandom_range(MaxSkewWords);
        for (int stage = 0; stage <= MaxSkewWords; stage++) stream_q[stage][lane] <= '0;
      end
    end else begin
      logic valid;
      valid = (cycle % GapPeriod) != 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        stream_q[0][lane].valid <= valid;
        stream_q[0][lane].marker <= stream_word == 0;
        stream_q[0][lane].data <= stream_word == 0 ? marker_word(
            8'h0f, '0, 1'b0, LaneIdW'(lane)
        ) : {$urandom(), $urandom()};
        for (int stage = 1; stage <= MaxSkewWords; stage++) begin
          stream_q[stage][lane] <= stream_q[stage-1][lane];
        end
      end
      if (valid) stream_word <= (stream_word + 1) % (PeriodWords + 1);
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      phy_valid[lane] = stream_q[lane_skew[lane]][lane].valid;
      phy_data[lane]  = stream_q[lane_skew[lane]][lane].data;
    end
  end

  function automatic logic [SlotDataBits-1:0] random_data();
    logic [SlotDataBits-1:0] value;
    for (int word = 0; word < SlotDataBits / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  // receive stimulus: flits within the room, a containment now and then
  typedef enum logic [2:0] {
    RX_BRINGUP,
    RX_ACTIVE,
    RX_CONTAIN,
    RX_FENCE,
    RX_SYNC,
    RX_RESYNC
  } rx_phase_e;

  rx_phase_e phase;
  int unsigned phase_cycles;
  int unsigned verdict_gap;
  int unsigned episodes;
  seq_t rx_seq;
  logic return_enable;
  logic [1:0] return_shift;

  always @(posedge clk) begin
    if (!rst_ni) begin
      phase <= RX_BRINGUP;
      phase_cycles <= 0;
      link_state <= LINK_LOCKING;
      verdict_valid <= 1'b0;
      verdict <= '0;
      slots <= '0;
      fence_req <= 1'b0;
      credit_resync <= 1'b0;
      verdict_gap <= 0;
      episodes <= 0;
      rx_seq <= '0;
    end else begin
      phase_cycles  <= phase_cycles + 1;
      verdict_valid <= 1'b0;
      credit_resync <= 1'b0;
      if (verdict_gap != 0) verdict_gap <= verdict_gap - 1;
      case (phase)
        RX_BRINGUP: begin
          if (phase_cycles == 4) link_state <= LINK_DRAIN;
          if (phase_cycles == 5) begin
            link_state <= LINK_SYNC;
            phase <= RX_SYNC;
          end
        end
        RX_ACTIVE: begin
          if (verdict_gap == 0 && $urandom_range(1) == 0) begin
            rx_verdict_t next_verdict;
            logic [NumClasses-1:0][CreditW-1:0] flit_count;
            next_verdict = '0;
            flit_count = '0;
            next_verdict.deliver = 1'b1;
            next_verdict.hdr.ftype = FLIT_PAYLOAD;
            next_verdict.hdr.seq = rx_seq;
            for (int slot = 0; slot < NumSlots; slot++) begin
              int unsigned slot_class;
              slot_class = $urandom_range(NumClasses - 1);
              slots[slot].data <= random_data();
              slots[slot].meta <= {$urandom(), $urandom()};
              if ($urandom_range(3) != 0 && flit_count[slot_class] < class_room[slot_class]) begin
                next_verdict.hdr.slot_valid[slot] = 1'b1;
                next_verdict.hdr.slot_class[slot] = ClassW'(slot_class);
                flit_count[slot_class]++;
              end
            end
            verdict <= next_verdict;
            verdict_valid <= 1'b1;
            verdict_gap <= 3 + $urandom_range(3);
            rx_seq <= rx_seq + 1'b1;
          end
          if ($urandom_range(1999) == 0) begin
            link_state <= LINK_CONTAIN;
            phase <= RX_CONTAIN;
            episodes <= episodes + 1;
          end
        end
        RX_CONTAIN: begin
          fence_req <= 1'b1;
          phase <= RX_FENCE;
        end
        RX_FENCE: begin
          if (fence_done) begin
            fence_req <= 1'b0;
            link_state <= LINK_SYNC;
            phase <= RX_SYNC;
          end
        end
        RX_SYNC: begin
          if (buffer_empty) begin
            credit_resync <= 1'b1;
            phase <= RX_RESYNC;
          end
        end
        default: begin
          link_state <= LINK_ACTIVE;
          phase <= RX_ACTIVE;
        end
      endcase
    end
  end

  // returns taken by a packer, media side with back-pressure
  always @(posedge clk) begin
    media_req_ready <= $urandom_range(9) < 7;
    commit_ready <= $urandom_range(3) != 0;
    return_enable <= $urandom_range(7) == 0;
    return_shift <= 2'($urandom_range(3));
  end

  assign return_take = return_enable && link_state == LINK_ACTIVE && !credit_resync;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      return_count[c] = return_take ? CreditReturnW'(return_pending[c] >> return_shift) : '0;
    end
  end

  // A framer of five-cycle flits that stalls now and then. Its beat 0 is at
  // phase 0, and it loads the next flit once per period, after that beat.
  localparam int unsigned FramerPeriod = 5;

  int unsigned framer_phase;
  logic framer_loaded;

  always @(posedge clk) begin
    if (!rst_ni) begin
      framer_phase  <= 0;
      framer_loaded <= 1'b0;
    end else begin
      if (flit_valid && flit_ready) framer_loaded <= 1'b1;
      if ($urandom_range(9) != 0) begin
        framer_phase <= (framer_phase + 1) % FramerPeriod;
        if (framer_phase == FramerPeriod - 1) framer_loaded <= 1'b0;
      end
    end
  end

  assign flit_due   = DueW'((FramerPeriod - framer_phase) % FramerPeriod);
  assign flit_ready = rst_ni && framer_phase == 2 && !framer_loaded;

  // transmit stimulus: a media stream that holds its offer, and a partner
  // that returns the credit of every slot it received
  int unsigned returnable[NumClasses];

  always @(posedge clk) begin
    send_control <= $urandom_range(30) == 0;
    discard <= $urandom_range(500) == 0;
    credit_return_valid <= 1'b0;
    credit_return <= '0;
    if (!rst_ni) begin
      for (int c = 0; c < NumClasses; c++) returnable[c] = 0;
    end
    if (rst_ni && flit_sent) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (flit_sent_hdr.slot_valid[slot]) returnable[flit_sent_hdr.slot_class[slot]]++;
      end
    end
    if (rst_ni && $urandom_range(5) == 0) begin
      credit_return_valid <= 1'b1;
      for (int c = 0; c < NumClasses; c++) begin
        credit_return[c] <= CreditReturnW'(returnable[c]);
        returnable[c] = 0;
      end
    end
    if (!rsp_valid || rsp_ready) begin
      rsp_valid <= $urandom_range(2) != 0;
      rsp_class <= ClassW'($urandom_range(NumClasses - 1));
      rsp_data  <= random_data();
      rsp_meta  <= {$urandom(), $urandom()};
    end
  end

  // Discarded slots are lost to the partner too, so their credits come back
  // as a fresh grant.
  assign credit_load = discarded || cycle == 8;

  // decoder stimulus: beats in order with gaps
  always @(posedge clk) begin
    if (!rst_ni) begin
      beat_valid <= 1'b0;
      beat_idx   <= '0;
    end else begin
      beat_valid <= $urandom_range(3) != 0;
      if (beat_valid) beat_idx <= beat_idx + 1'b1;
      for (int word = 0; word < BeatBits / 32; word++) beat_data[32*word+:32] <= $urandom();
    end
  end

  // run and verdict
  initial begin
    int unsigned failures;
    int unsigned followed_rx;
    int unsigned followed_tx;

    rst_ni = 1'b0;
    rsp_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (RunCycles) @(posedge clk);

    failures = u_unpack.u_unpack_sva.failures + u_unpack.u_credit.u_credit_sva.failures
        + u_packer.u_packer_sva.failures + u_dec.u_dec_sva.failures
        + u_lanes.u_rx_sva.failures + u_lanes.g_lane[0].g_used.u_lane.u_lane_sva.failures
        + u_lanes.g_lane[1].g_used.u_lane.u_lane_sva.failures
        + u_lanes.g_lane[2].g_used.u_lane.u_lane_sva.failures
        + u_lanes.g_lane[3].g_used.u_lane.u_lane_sva.failures;
    followed_rx = u_unpack.u_unpack_sva.followed;
    followed_tx = u_packer.u_packer_sva.followed;
    $display(
        "followed %0d received and %0d sent slots, %0d containment episodes, %0d deskew reads, %0d failures",
        followed_rx, followed_tx, episodes, u_lanes.u_rx_sva.reads, failures);
    if (followed_rx < MinFollowed || followed_tx < MinFollowed) begin
      $error("too few slots followed to the end");
    end else if (episodes == 0) begin
      $error("no containment episode ran");
    end else if (u_lanes.u_rx_sva.reads < MinDeskewReads) begin
      $error("the lanes delivered too few beats");
    end else if (failures == 0) begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
