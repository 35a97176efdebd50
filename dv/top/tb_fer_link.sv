module tb_fer_link #(
    parameter int NUM_LANES  = 8,
    parameter int SLOT_DEPTH = 128
);
  import fer_ref_pkg::*;

  localparam longint DefaultWatchdog = 400_000;
  localparam int LinkUpCycles = 20_000;
  localparam int DrainCycles = 20_000;
  localparam int LoopChannelLatency = 48;
  localparam logic [7:0] FullMap = 8'((1 << NUM_LANES) - 1);

  logic clk;
  logic rst_n;
  logic host_rst_n;

  // block ports
  logic [NUM_LANES-1:0][WordBits-1:0] phy_rx_data;
  logic [NUM_LANES-1:0] phy_rx_valid;
  logic [NUM_LANES-1:0] phy_rx_block_lock;
  logic [NUM_LANES-1:0] phy_rx_elec_idle;
  logic [NUM_LANES-1:0][WordBits-1:0] phy_tx_data;
  logic [NUM_LANES-1:0] phy_tx_elec_idle;
  logic phy_tx_ready;
  logic media_req_valid;
  logic media_req_ready;
  class_t media_req_class;
  logic [SlotDataBits-1:0] media_req_data;
  logic [SlotMetaBits-1:0] media_req_meta;
  seq_t media_req_seq;
  logic media_rsp_valid;
  logic media_rsp_ready;
  class_t media_rsp_class;
  logic [SlotDataBits-1:0] media_rsp_data;
  logic [SlotMetaBits-1:0] media_rsp_meta;
  logic commit_valid;
  logic commit_ready;
  seq_t commit_seq;
  logic commit_fence;
  logic commit_cold;
  logic viral;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // host side of the lanes
  logic [NUM_LANES-1:0][WordBits-1:0] host_tx_data;
  logic host_tx_ready;
  logic [NUM_LANES-1:0][WordBits-1:0] host_rx_data;
  logic [NUM_LANES-1:0] host_rx_valid;
  logic [NUM_LANES-1:0] host_rx_block_lock;

  // clock and resets
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // The synthesized netlist is of one build and takes no parameters.
  fer_link
`ifndef FER_GATE_LEVEL
  #(
      .NUM_LANES (NUM_LANES),
      .SLOT_DEPTH(SLOT_DEPTH)
  )
`endif
  dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .phy_rx_data_i      (phy_rx_data),
      .phy_rx_valid_i     (phy_rx_valid),
      .phy_rx_block_lock_i(phy_rx_block_lock),
      .phy_rx_elec_idle_i (phy_rx_elec_idle),
      .phy_tx_data_o      (phy_tx_data),
      .phy_tx_elec_idle_o (phy_tx_elec_idle),
      .phy_tx_ready_i     (phy_tx_ready),
      .media_req_valid_o  (media_req_valid),
      .media_req_ready_i  (media_req_ready),
      .media_req_class_o  (media_req_class),
      .media_req_data_o   (media_req_data),
      .media_req_meta_o   (media_req_meta),
      .media_req_seq_o    (media_req_seq),
      .media_rsp_valid_i  (media_rsp_valid),
      .media_rsp_ready_o  (media_rsp_ready),
      .media_rsp_class_i  (media_rsp_class),
      .media_rsp_data_i   (media_rsp_data),
      .media_rsp_meta_i   (media_rsp_meta),
      .commit_valid_o     (commit_valid),
      .commit_ready_i     (commit_ready),
      .commit_seq_o       (commit_seq),
      .commit_fence_o     (commit_fence),
      .commit_cold_o      (commit_cold),
      .viral_o            (viral),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .irq_o              (irq)
  );

  // host to module
  fer_lane_channel #(
      .NUM_LANES(NUM_LANES)
  ) u_to_module (
      .clk           (clk),
      .rst_n         (host_rst_n),
      .in_data       (host_tx_data),
      .in_elec_idle  ('0),
      .in_ready      (host_tx_ready),
      .out_data      (phy_rx_data),
      .out_valid     (phy_rx_valid),
      .out_block_lock(phy_rx_block_lock),
      .out_elec_idle (phy_rx_elec_idle)
  );

  // module to host
  fer_lane_channel #(
      .NUM_LANES  (NUM_LANES),
      .EARLY_READY(1'b1)
  ) u_to_host (
      .clk           (clk),
      .rst_n         (host_rst_n),
      .in_data       (phy_tx_data),
      .in_elec_idle  (phy_tx_elec_idle),
      .in_ready      (phy_tx_ready),
      .out_data      (host_rx_data),
      .out_valid     (host_rx_valid),
      .out_block_lock(host_rx_block_lock),
      .out_elec_idle ()
  );

  fer_host_bfm #(
      .NUM_LANES(NUM_LANES)
  ) u_host (
      .clk          (clk),
      .rst_n        (host_rst_n),
      .tx_data      (host_tx_data),
      .tx_ready     (host_tx_ready),
      .rx_data      (host_rx_data),
      .rx_valid     (host_rx_valid),
      .rx_block_lock(host_rx_block_lock)
  );

  fer_media_bfm u_media (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (media_req_valid),
      .req_ready   (media_req_ready),
      .req_class   (media_req_class),
      .req_data    (media_req_data),
      .req_meta    (media_req_meta),
      .req_seq     (media_req_seq),
      .rsp_valid   (media_rsp_valid),
      .rsp_ready   (media_rsp_ready),
      .rsp_class   (media_rsp_class),
      .rsp_data    (media_rsp_data),
      .rsp_meta    (media_rsp_meta),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq  (commit_seq),
      .commit_fence(commit_fence),
      .commit_cold (commit_cold)
  );

  fer_apb_bfm u_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  fer_ref_model #(
      .SLOT_DEPTH(SLOT_DEPTH)
  ) u_model (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (media_req_valid),
      .req_ready   (media_req_ready),
      .req_class   (media_req_class),
      .req_data    (media_req_data),
      .req_meta    (media_req_meta),
      .req_seq     (media_req_seq),
      .rsp_valid   (media_rsp_valid),
      .rsp_ready   (media_rsp_ready),
      .rsp_class   (media_rsp_class),
      .rsp_data    (media_rsp_data),
      .rsp_meta    (media_rsp_meta),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq  (commit_seq),
      .commit_fence(commit_fence),
      .commit_cold (commit_cold),
      .viral       (viral)
  );

  fer_timing_monitor #(
      .NUM_LANES(NUM_LANES)
  ) u_timing (
      .clk     (clk),
      .rx_data (phy_rx_data),
      .rx_valid(phy_rx_valid),
      .tx_data (phy_tx_data),
      .tx_ready(phy_tx_ready)
  );

  fer_invariant_monitor u_invariant (
      .clk         (clk),
      .rst_n       (rst_n),
      .viral       (viral),
      .req_valid   (media_req_valid),
      .req_ready   (media_req_ready),
      .req_seq     (media_req_seq),
      .rsp_valid   (media_rsp_valid),
      .rsp_ready   (media_rsp_ready),
      .rsp_class   (media_rsp_class),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq  (commit_seq),
      .commit_fence(commit_fence),
      .commit_cold (commit_cold)
  );

  // port rules in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (pready !== 1'b0 || irq !== 1'b0 || viral !== 1'b0)
        fail($sformatf("pready %b, irq %b or viral %b not low in reset", pready, irq, viral));
      if (phy_tx_elec_idle !== '1 || phy_tx_data !== '0)
        fail("transmit lanes not idle with zero data in reset");
    end
  end

  int unknown_cycles;

  // The checks of known outputs follow the tests, because processes declared
  // ahead of them would change the random streams of every seed.
  `include "tests.svh"

  // control outputs and transmit lanes known once reset has ended, from the
  // first falling edge after its release
  initial unknown_cycles = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      logic [10:0] unknown;
      unknown = {
        $isunknown(phy_tx_data),
        $isunknown(media_req_valid),
        $isunknown(media_rsp_ready),
        $isunknown(commit_valid),
        $isunknown(commit_fence),
        $isunknown(commit_cold),
        $isunknown(viral),
        $isunknown(irq),
        $isunknown(pready),
        $isunknown(pslverr),
        $isunknown(phy_tx_elec_idle)
      };
      if (unknown != 0) begin
        unknown_cycles++;
        if (unknown_cycles <= 10)
          fail($sformatf(
               "unknown output at cycle %0d: phy_tx_data known %b, media_req_valid %b, media_rsp_ready %b, commit_valid %b, commit_fence %b, commit_cold %b, viral %b, irq %b, pready %b, pslverr %b, phy_tx_elec_idle %b",
               u_timing.cycle,
               !unknown[10],
               media_req_valid,
               media_rsp_ready,
               commit_valid,
               commit_fence,
               commit_cold,
               viral,
               irq,
               pready,
               pslverr,
               phy_tx_elec_idle
               ));
      end
    end
  end

endmodule
