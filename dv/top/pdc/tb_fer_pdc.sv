module tb_fer_pdc #(
    parameter int DEPTH   = 128,
    parameter int ADDR_W  = 34,
    parameter int TAG_W   = 10,
    parameter int READS   = 32,
    parameter int FLUSHES = 16
);
  import fer_pdc_tb_pkg::*;

  localparam int IndexW = $clog2(DEPTH);
  localparam int SlotW = $clog2(READS + fer_pdc_pkg::ResponseSlack);
  localparam int ID_W = 2 + (IndexW > SlotW ? IndexW : SlotW);
  localparam longint DefaultWatchdog = 200_000;

  logic clk;
  logic rst_n;

  // block ports
  logic req_valid;
  logic req_ready;
  logic [1:0] req_op;
  logic [TAG_W-1:0] req_tag;
  logic [ADDR_W-1:0] req_addr;
  logic [DataBits-1:0] req_data;
  logic [MetaBits-1:0] req_meta;
  logic req_poison;
  logic commit_valid;
  logic commit_ready;
  logic commit_discard;
  logic rsp_valid;
  logic rsp_ready;
  logic rsp_op;
  logic [TAG_W-1:0] rsp_tag;
  logic [DataBits-1:0] rsp_data;
  logic [MetaBits-1:0] rsp_meta;
  logic rsp_poison;
  logic [1:0] rsp_status;
  logic mc_valid;
  logic mc_ready;
  logic mc_write;
  logic [ID_W-1:0] mc_id;
  logic [ADDR_W-1:0] mc_addr;
  logic [DataBits-1:0] mc_data;
  logic [MetaBits-1:0] mc_meta;
  logic mc_poison;
  logic ma_valid;
  logic [ID_W-1:0] ma_id;
  logic ma_error;
  logic md_valid;
  logic [ID_W-1:0] md_id;
  logic [DataBits-1:0] md_data;
  logic [MetaBits-1:0] md_meta;
  logic md_poison;
  logic md_error;
  logic mc_idle;
  logic pf;
  logic holdup_low;
  logic pf_active;
  logic pf_done;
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

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // The synthesized netlist is of one build and takes no parameters.
  fer_pdc
`ifndef FER_GATE_LEVEL
  #(
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .TAG_W  (TAG_W),
      .READS  (READS),
      .FLUSHES(FLUSHES)
  )
`endif
  dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_op_i        (fer_pdc_pkg::op_e'(req_op)),
      .req_tag_i       (req_tag),
      .req_addr_i      (req_addr),
      .req_data_i      (req_data),
      .req_meta_i      (req_meta),
      .req_poison_i    (req_poison),
      .commit_valid_i  (commit_valid),
      .commit_ready_o  (commit_ready),
      .commit_discard_i(commit_discard),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_op_o        (rsp_op),
      .rsp_tag_o       (rsp_tag),
      .rsp_data_o      (rsp_data),
      .rsp_meta_o      (rsp_meta),
      .rsp_poison_o    (rsp_poison),
      .rsp_status_o    (rsp_status),
      .mc_valid_o      (mc_valid),
      .mc_ready_i      (mc_ready),
      .mc_write_o      (mc_write),
      .mc_id_o         (mc_id),
      .mc_addr_o       (mc_addr),
      .mc_data_o       (mc_data),
      .mc_meta_o       (mc_meta),
      .mc_poison_o     (mc_poison),
      .ma_valid_i      (ma_valid),
      .ma_id_i         (ma_id),
      .ma_error_i      (ma_error),
      .md_valid_i      (md_valid),
      .md_id_i         (md_id),
      .md_data_i       (md_data),
      .md_meta_i       (md_meta),
      .md_poison_i     (md_poison),
      .md_error_i      (md_error),
      .mc_idle_i       (mc_idle),
      .pf_i            (pf),
      .holdup_low_i    (holdup_low),
      .pf_active_o     (pf_active),
      .pf_done_o       (pf_done),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .irq_o           (irq)
  );

  fer_pdc_req_bfm #(
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W)
  ) u_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_op        (req_op),
      .req_tag       (req_tag),
      .req_addr      (req_addr),
      .req_data      (req_data),
      .req_meta      (req_meta),
      .req_poison    (req_poison),
      .commit_valid  (commit_valid),
      .commit_ready  (commit_ready),
      .commit_discard(commit_discard),
      .rsp_ready     (rsp_ready)
  );

  fer_pdc_media_bfm #(
      .ADDR_W   (ADDR_W),
      .ID_W     (ID_W),
      .MAX_READS(READS)
  ) u_media (
      .clk      (clk),
      .mc_valid (mc_valid),
      .mc_ready (mc_ready),
      .mc_write (mc_write),
      .mc_id    (mc_id),
      .mc_addr  (mc_addr),
      .mc_data  (mc_data),
      .mc_meta  (mc_meta),
      .mc_poison(mc_poison),
      .ma_valid (ma_valid),
      .ma_id    (ma_id),
      .ma_error (ma_error),
      .md_valid (md_valid),
      .md_id    (md_id),
      .md_data  (md_data),
      .md_meta  (md_meta),
      .md_poison(md_poison),
      .md_error (md_error),
      .mc_idle  (mc_idle)
  );

  fer_pdc_supply u_supply (
      .clk       (clk),
      .mc_valid  (mc_valid),
      .mc_ready  (mc_ready),
      .mc_write  (mc_write),
      .pf        (pf),
      .holdup_low(holdup_low)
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

  fer_pdc_ref_model #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W),
      .ID_W  (ID_W)
  ) u_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_op        (req_op),
      .req_tag       (req_tag),
      .req_addr      (req_addr),
      .req_data      (req_data),
      .req_meta      (req_meta),
      .req_poison    (req_poison),
      .commit_valid  (commit_valid),
      .commit_ready  (commit_ready),
      .commit_discard(commit_discard),
      .rsp_valid     (rsp_valid),
      .rsp_ready     (rsp_ready),
      .rsp_op        (rsp_op),
      .rsp_tag       (rsp_tag),
      .rsp_data      (rsp_data),
      .rsp_meta      (rsp_meta),
      .rsp_poison    (rsp_poison),
      .rsp_status    (rsp_status),
      .mc_valid      (mc_valid),
      .mc_ready      (mc_ready),
      .mc_write      (mc_write),
      .mc_id         (mc_id),
      .mc_addr       (mc_addr),
      .mc_data       (mc_data),
      .mc_meta       (mc_meta),
      .mc_poison     (mc_poison),
      .ma_valid      (ma_valid),
      .ma_id         (ma_id),
      .ma_error      (ma_error),
      .md_valid      (md_valid),
      .md_id         (md_id),
      .mc_idle       (mc_idle),
      .pf_active     (pf_active),
      .pf_done       (pf_done),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pready        (pready),
      .pslverr       (pslverr)
  );

  logic model_protected;
  logic model_auto_release;
  logic [63:0] model_record_addr;
  int model_deadline;
  int model_pf_filter;
  longint model_record_anchor;
  bit model_reserve_loss;
  bit model_writes_open;

  fer_pdc_invariant_monitor #(
      .ADDR_W(ADDR_W),
      .TAG_W (TAG_W),
      .ID_W  (ID_W)
  ) u_invariant (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_op         (req_op),
      .req_tag        (req_tag),
      .req_addr       (req_addr),
      .req_data       (req_data),
      .req_meta       (req_meta),
      .req_poison     (req_poison),
      .commit_valid   (commit_valid),
      .commit_ready   (commit_ready),
      .commit_discard (commit_discard),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_op         (rsp_op),
      .rsp_tag        (rsp_tag),
      .rsp_data       (rsp_data),
      .rsp_meta       (rsp_meta),
      .rsp_poison     (rsp_poison),
      .rsp_status     (rsp_status),
      .mc_valid       (mc_valid),
      .mc_ready       (mc_ready),
      .mc_write       (mc_write),
      .mc_id          (mc_id),
      .mc_addr        (mc_addr),
      .mc_data        (mc_data),
      .mc_meta        (mc_meta),
      .mc_poison      (mc_poison),
      .ma_valid       (ma_valid),
      .ma_id          (ma_id),
      .ma_error       (ma_error),
      .mc_idle        (mc_idle),
      .holdup_low     (holdup_low),
      .pf_active      (pf_active),
      .pf_done        (pf_done),
      .block_protected(model_protected),
      .auto_release   (model_auto_release),
      .record_addr    (model_record_addr),
      .deadline_cycles(model_deadline),
      .pf_filter      (model_pf_filter),
      .record_anchor  (model_record_anchor),
      .reserve_loss   (model_reserve_loss),
      .writes_open    (model_writes_open)
  );

  longint cycle;
  int errors;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // The model's view of protection feeds the monitor, and the media's state
  // feeds the model once the media is idle after a reset of the block. A
  // register written in cycle a reaches the monitor for cycle a + 1, when it
  // takes effect.
  always @(negedge clk) begin
    model_protected <= u_model.protected_now();
    model_auto_release <= u_model.auto_commit || u_model.cycle <= u_model.mode_change_cycle + 3;
    model_record_addr <= u_model.record_target();
    model_deadline <= int'(u_model.pf_deadline > u_model.record_reserve ?
                           u_model.pf_deadline - u_model.record_reserve : 0);
    model_pf_filter <= u_model.pf_filter;
    model_record_anchor <= u_model.record_anchor;
    model_reserve_loss <= u_model.record_reserve_loss;
    model_writes_open <= u_model.record_open;
    if (u_model.sync_wanted && rst_n && mc_idle) u_model.take_image(u_media.store);
    while (u_media.read_error_q.size() > 0) u_model.media_read_error(u_media.read_error_q.pop_front());
  end

  // port rules in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (req_ready !== 1'b0 || commit_ready !== 1'b0 || rsp_valid !== 1'b0 || mc_valid !== 1'b0
          || pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0 || irq !== 1'b0
          || pf_active !== 1'b0 || pf_done !== 1'b0)
        fail($sformatf(
             "outputs not low in reset: req_ready %b commit_ready %b rsp_valid %b mc_valid %b pready %b pslverr %b prdata %h irq %b pf_active %b pf_done %b",
             req_ready, commit_ready, rsp_valid, mc_valid, pready, pslverr, prdata, irq, pf_active,
             pf_done));
    end
  end

  `include "pdc_tests.svh"

  // control outputs known once reset has ended
  int unknown_cycles;
  initial unknown_cycles = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(
              {req_ready, commit_ready, rsp_valid, mc_valid, pready, pslverr, irq, pf_active, pf_done}
          )
          || rsp_valid === 1'b1 && $isunknown({rsp_op, rsp_tag, rsp_status})
          || mc_valid === 1'b1 && $isunknown({mc_write, mc_id, mc_addr})) begin
        unknown_cycles++;
        if (unknown_cycles <= 10)
          fail($sformatf(
               "unknown output at cycle %0d: req_ready %b commit_ready %b rsp_valid %b mc_valid %b pready %b pslverr %b irq %b pf_active %b pf_done %b",
               cycle, req_ready, commit_ready, rsp_valid, mc_valid, pready, pslverr, irq,
               pf_active, pf_done));
      end
    end
  end

endmodule
