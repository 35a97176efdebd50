module fer_tx_packer_fv
  import fer_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              media_rsp_valid_i,
    input logic        [      ClassW-1:0]                    media_rsp_class_i,
    input logic        [SlotDataBits-1:0]                    media_rsp_data_i,
    input logic        [SlotMetaBits-1:0]                    media_rsp_meta_i,
    input logic                                              flit_ready_i,
    input logic        [        DueW-1:0]                    flit_due_i,
    input link_state_e                                       link_state_i,
    input logic                                              send_control_i,
    input resync_msg_t                                       resync_msg_i,
    input logic                                              discard_i,
    input logic                                              credit_load_i,
    input credit_t     [  NumClasses-1:0]                    credit_grant_i,
    input logic                                              credit_return_valid_i,
    input logic        [  NumClasses-1:0][CreditReturnW-1:0] credit_return_i,
    input credit_t     [  NumClasses-1:0]                    return_pending_i,
    input rcfg_op_e                                          rcfg_op_i,
    input lane_map_t                                         rcfg_map_i,
    input seq_t                                              rcfg_seq_i
);

  logic                                          media_rsp_ready;
  logic                                          flit_valid;
  logic      [  FlitBits-1:0]                    flit_data;
  logic                                          return_take;
  logic      [NumClasses-1:0][CreditReturnW-1:0] return_count;
  seq_t                                          tx_seq;
  logic                                          flit_sent;
  flit_hdr_t                                     flit_sent_hdr;
  logic                                          discarded;
  credit_t   [NumClasses-1:0]                    tx_credit;

  fer_tx_packer u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .media_rsp_valid_i    (media_rsp_valid_i),
      .media_rsp_ready_o    (media_rsp_ready),
      .media_rsp_class_i    (media_rsp_class_i),
      .media_rsp_data_i     (media_rsp_data_i),
      .media_rsp_meta_i     (media_rsp_meta_i),
      .flit_valid_o         (flit_valid),
      .flit_ready_i         (flit_ready_i),
      .flit_data_o          (flit_data),
      .flit_due_i           (flit_due_i),
      .link_state_i         (link_state_i),
      .send_control_i       (send_control_i),
      .resync_msg_i         (resync_msg_i),
      .discard_i            (discard_i),
      .credit_load_i        (credit_load_i),
      .credit_grant_i       (credit_grant_i),
      .credit_return_valid_i(credit_return_valid_i),
      .credit_return_i      (credit_return_i),
      .return_pending_i     (return_pending_i),
      .return_take_o        (return_take),
      .return_count_o       (return_count),
      .rcfg_op_i            (rcfg_op_i),
      .rcfg_map_i           (rcfg_map_i),
      .rcfg_seq_i           (rcfg_seq_i),
      .tx_seq_o             (tx_seq),
      .flit_sent_o          (flit_sent),
      .flit_sent_hdr_o      (flit_sent_hdr),
      .discarded_o          (discarded),
      .tx_credit_o          (tx_credit)
  );

  // environment, a media stream that holds what it offers
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (!media_rsp_valid_i || media_rsp_class_i != CLASS_RSVD);
  end

endmodule
