`include "fer_assert.svh"

module fer_pdc
  import fer_pdc_pkg::*;
#(
    parameter  int unsigned DEPTH    = 128,
    parameter  int unsigned ADDR_W   = 34,
    parameter  int unsigned TAG_W    = 10,
    parameter  int unsigned READS    = 32,
    parameter  int unsigned FLUSHES  = 16,
    localparam int unsigned IndexW   = $clog2(DEPTH),
    localparam int unsigned SlotW    = $clog2(READS + ResponseSlack),
    localparam int unsigned IdIndexW = IndexW > SlotW ? IndexW : SlotW,
    localparam int unsigned IdW      = IdIndexW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // requests
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  op_e                     req_op_i,
    input  logic [       TAG_W-1:0] req_tag_i,
    input  logic [      ADDR_W-1:0] req_addr_i,
    input  logic [LineDataBits-1:0] req_data_i,
    input  logic [LineMetaBits-1:0] req_meta_i,
    input  logic                    req_poison_i,

    // commits
    input  logic commit_valid_i,
    output logic commit_ready_o,
    input  logic commit_discard_i,

    // responses
    output logic                       rsp_valid_o,
    input  logic                       rsp_ready_i,
    output rsp_op_e                    rsp_op_o,
    output logic    [       TAG_W-1:0] rsp_tag_o,
    output logic    [LineDataBits-1:0] rsp_data_o,
    output logic    [LineMetaBits-1:0] rsp_meta_o,
    output logic                       rsp_poison_o,
    output status_e                    rsp_status_o,

    // media commands
    output logic                    mc_valid_o,
    input  logic                    mc_ready_i,
    output logic                    mc_write_o,
    output logic [         IdW-1:0] mc_id_o,
    output logic [      ADDR_W-1:0] mc_addr_o,
    output logic [LineDataBits-1:0] mc_data_o,
    output logic [LineMetaBits-1:0] mc_meta_o,
    output logic                    mc_poison_o,

    // media write acknowledges
    input logic           ma_valid_i,
    input logic [IdW-1:0] ma_id_i,
    input logic           ma_error_i,

    // media read data
    input logic                    md_valid_i,
    input logic [         IdW-1:0] md_id_i,
    input logic [LineDataBits-1:0] md_data_i,
    input logic [LineMetaBits-1:0] md_meta_i,
    input logic                    md_poison_i,
    input logic                    md_error_i,

    input logic mc_idle_i,

    // power supervisor
    input  logic pf_i,
    input  logic holdup_low_i,
    output logic pf_active_o,
    output logic pf_done_o,

    // apb4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o
);

  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned FlushW = FLUSHES > 1 ? $clog2(FLUSHES) : 1;

  // registers
  config_t                                      config_q;
  energy_config_t                               energy_shadow;
  logic                                         shadow_commit;
  logic                                         sw_pf_start;

  // intake to buffer, flush and read
  logic                                         entry_free;
  logic                                         alloc;
  line_t                                        alloc_line;
  logic           [     ADDR_W-1:0]             alloc_addr;
  logic                                         lookup_valid;
  logic                                         lookup_write;
  logic           [     ADDR_W-1:0]             lookup_addr;
  logic           [     IndexW-1:0]             lookup_entry;
  logic           [      TAG_W-1:0]             lookup_tag;
  logic           [      SlotW-1:0]             lookup_slot;
  logic           [       PtrW-1:0]             lookup_mark;
  logic                                         slot_free;
  logic           [      SlotW-1:0]             slot_index;
  logic                                         slot_take;
  logic                                         flush_free;
  logic                                         flush_push;
  logic           [      TAG_W-1:0]             flush_tag;
  logic           [       PtrW-1:0]             flush_barrier;
  logic                                         event_write;
  logic                                         event_read;
  logic                                         event_flush;

  // buffer state
  logic           [       PtrW-1:0]             head;
  logic           [       PtrW-1:0]             commit_ptr;
  logic           [       PtrW-1:0]             tail;
  logic           [     CountW-1:0]             released_count;
  logic                                         buffer_empty;
  logic                                         commit_fire;
  logic                                         drop_valid;
  logic           [     CountW-1:0]             drop_count;
  logic           [      DEPTH-1:0]             newer_valid;
  logic           [      DEPTH-1:0][IndexW-1:0] newer_entry;
  logic                                         retire_valid;
  logic           [     IndexW-1:0]             retire_entry;
  logic                                         retire_lost;

  // read lookup results
  logic                                         result_valid;
  logic                                         result_hit;
  logic           [     IndexW-1:0]             result_entry;
  logic           [     ADDR_W-1:0]             result_addr;
  logic           [      TAG_W-1:0]             result_tag;
  logic           [      SlotW-1:0]             result_slot;
  logic           [       PtrW-1:0]             result_mark;

  // data ram read port
  logic                                         hit_read_valid;
  logic           [     IndexW-1:0]             hit_read_entry;
  logic                                         hit_read_ready;
  logic                                         drain_read_valid;
  logic           [     IndexW-1:0]             drain_read_entry;
  logic                                         drain_read_ready;
  line_t                                        ram_data;
  logic           [     ADDR_W-1:0]             ram_addr;
  logic                                         drain_priority;

  // drain outcomes
  logic           [      DEPTH-1:0]             finished;
  logic           [      DEPTH-1:0]             lost;
  logic           [      DEPTH-1:0]             outcome_durable;
  logic           [      DEPTH-1:0]             outcome_lost;
  logic           [      DEPTH-1:0]             loss_decided;
  logic                                         loss_valid;
  logic           [     IndexW-1:0]             loss_entry;
  logic                                         loss_pending;
  logic                                         idle_seen;

  // read misses
  logic                                         miss_valid;
  logic           [     ADDR_W-1:0]             miss_addr;
  logic           [      SlotW-1:0]             miss_slot;
  logic                                         miss_ready;
  logic                                         miss_room;
  logic                                         miss_sent;
  logic                                         miss_mark_valid;
  logic           [       PtrW-1:0]             miss_mark;

  // flush completions
  logic                                         flush_rsp_valid;
  logic                                         flush_rsp_ready;
  logic           [      TAG_W-1:0]             flush_rsp_tag;
  status_e                                      flush_rsp_status;
  logic           [     FlushW-1:0]             flush_rsp_slot;
  logic                                         flush_taken;
  logic           [     FlushW-1:0]             flush_taken_slot;

  // energy
  logic           [     CountW-1:0]             usage;
  logic           [     CountW-1:0]             durable_count;
  logic           [     CountW-1:0]             lost_count;
  logic           [     CountW-1:0]             capacity;
  logic                                         computing;
  logic                                         protected_state;
  logic                                         over_capacity;
  logic           [            7:0]             pf_retries;

  // power fail
  pf_step_e                                     pf_step;
  logic                                         pf_stop;
  logic                                         pf_commit_close;
  logic                                         pf_drop;
  logic                                         pf_drain;
  logic                                         pf_halt;
  logic                                         record_valid;
  logic           [     ADDR_W-1:0]             record_addr;
  line_t                                        record_line;
  logic                                         record_ready;
  logic                                         record_ack;
  logic                                         record_ack_error;

  // counters and error log
  events_t                                      events;
  logic                                         event_read_hit;
  logic                                         event_read_error;
  logic                                         event_write_error;
  logic                                         event_retry;
  logic                                         event_superseded;
  logic           [     CountW-1:0]             event_writes_lost;
  logic           [FlushCountW-1:0]             event_flushes_failed;
  logic           [     CountW-1:0]             event_pf_drained;
  logic           [     CountW-1:0]             event_pf_dropped;
  error_report_t                                write_error;
  error_report_t                                read_error;
  error_report_t                                record_error;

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
      .req_ready_o     (req_ready_o),
      .req_op_i        (req_op_i),
      .req_tag_i       (req_tag_i),
      .req_addr_i      (req_addr_i),
      .req_data_i      (req_data_i),
      .req_meta_i      (req_meta_i),
      .req_poison_i    (req_poison_i),
      .commit_valid_i  (commit_valid_i),
      .commit_discard_i(commit_discard_i),
      .pf_stop_i       (pf_stop),
      .entry_free_i    (entry_free),
      .tail_i          (tail),
      .slot_free_i     (slot_free),
      .slot_index_i    (slot_index),
      .flush_free_i    (flush_free),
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
      .commit_ready_o    (commit_ready_o),
      .auto_commit_i     (config_q.auto_commit),
      .pf_commit_close_i (pf_commit_close),
      .pf_drop_i         (pf_drop),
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
      .usage_o           (released_count),
      .empty_o           (buffer_empty),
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
      .drain_read_valid_i(drain_read_valid),
      .drain_read_entry_i(drain_read_entry),
      .drain_read_ready_o(drain_read_ready),
      .drain_priority_i  (drain_priority),
      .ram_data_o        (ram_data),
      .ram_addr_o        (ram_addr),
      .newer_valid_o     (newer_valid),
      .newer_entry_o     (newer_entry),
      .finished_i        (finished),
      .lost_i            (loss_decided),
      .retire_valid_o    (retire_valid),
      .retire_entry_o    (retire_entry),
      .retire_lost_o     (retire_lost)
  );

  fer_pdc_drain #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .READS (READS)
  ) u_drain (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mc_valid_o         (mc_valid_o),
      .mc_ready_i         (mc_ready_i),
      .mc_write_o         (mc_write_o),
      .mc_id_o            (mc_id_o),
      .mc_addr_o          (mc_addr_o),
      .mc_data_o          (mc_data_o),
      .mc_meta_o          (mc_meta_o),
      .mc_poison_o        (mc_poison_o),
      .ma_valid_i         (ma_valid_i),
      .ma_id_i            (ma_id_i),
      .ma_error_i         (ma_error_i),
      .mc_idle_i          (mc_idle_i),
      .idle_seen_o        (idle_seen),
      .head_i             (head),
      .commit_ptr_i       (commit_ptr),
      .tail_i             (tail),
      .newer_valid_i      (newer_valid),
      .newer_entry_i      (newer_entry),
      .retire_valid_i     (retire_valid),
      .retire_entry_i     (retire_entry),
      .drain_read_valid_o (drain_read_valid),
      .drain_read_entry_o (drain_read_entry),
      .drain_read_ready_i (drain_read_ready),
      .ram_data_i         (ram_data),
      .ram_addr_i         (ram_addr),
      .finished_o         (finished),
      .lost_o             (lost),
      .outcome_durable_o  (outcome_durable),
      .outcome_lost_o     (outcome_lost),
      .loss_decided_o     (loss_decided),
      .loss_valid_o       (loss_valid),
      .loss_entry_o       (loss_entry),
      .loss_pending_o     (loss_pending),
      .miss_valid_i       (miss_valid),
      .miss_addr_i        (miss_addr),
      .miss_slot_i        (miss_slot),
      .miss_ready_o       (miss_ready),
      .miss_room_i        (miss_room),
      .miss_sent_o        (miss_sent),
      .miss_mark_valid_i  (miss_mark_valid),
      .miss_mark_i        (miss_mark),
      .record_valid_i     (record_valid),
      .record_addr_i      (record_addr),
      .record_line_i      (record_line),
      .record_ready_o     (record_ready),
      .record_ack_o       (record_ack),
      .record_ack_error_o (record_ack_error),
      .over_capacity_i    (over_capacity),
      .capacity_i         (capacity),
      .pf_drain_i         (pf_drain),
      .pf_halt_i          (pf_halt),
      .pf_retries_i       (pf_retries),
      .drain_high_i       (config_q.drain_high),
      .retry_limit_i      (config_q.retry_limit),
      .drain_priority_o   (drain_priority),
      .event_write_error_o(event_write_error),
      .event_retry_o      (event_retry),
      .event_superseded_o (event_superseded),
      .event_writes_lost_o(event_writes_lost),
      .write_error_o      (write_error)
  );

  fer_pdc_read #(
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .TAG_W  (TAG_W),
      .READS  (READS),
      .FLUSHES(FLUSHES)
  ) u_read (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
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
      .head_i            (head),
      .tail_i            (tail),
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
      .md_valid_i        (md_valid_i),
      .md_id_i           (md_id_i),
      .md_data_i         (md_data_i),
      .md_meta_i         (md_meta_i),
      .md_poison_i       (md_poison_i),
      .md_error_i        (md_error_i),
      .idle_seen_i       (idle_seen),
      .flush_rsp_valid_i (flush_rsp_valid),
      .flush_rsp_ready_o (flush_rsp_ready),
      .flush_rsp_tag_i   (flush_rsp_tag),
      .flush_rsp_status_i(flush_rsp_status),
      .flush_rsp_slot_i  (flush_rsp_slot),
      .flush_taken_o     (flush_taken),
      .flush_taken_slot_o(flush_taken_slot),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_ready_i       (rsp_ready_i),
      .rsp_op_o          (rsp_op_o),
      .rsp_tag_o         (rsp_tag_o),
      .rsp_data_o        (rsp_data_o),
      .rsp_meta_o        (rsp_meta_o),
      .rsp_poison_o      (rsp_poison_o),
      .rsp_status_o      (rsp_status_o),
      .event_read_hit_o  (event_read_hit),
      .event_read_error_o(event_read_error),
      .read_error_o      (read_error)
  );

  fer_pdc_flush #(
      .DEPTH  (DEPTH),
      .TAG_W  (TAG_W),
      .FLUSHES(FLUSHES)
  ) u_flush (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_free_o          (flush_free),
      .flush_push_i          (flush_push),
      .flush_tag_i           (flush_tag),
      .flush_barrier_i       (flush_barrier),
      .head_i                (head),
      .commit_ptr_i          (commit_ptr),
      .protected_i           (protected_state),
      .drop_valid_i          (drop_valid),
      .loss_valid_i          (loss_valid),
      .loss_entry_i          (loss_entry),
      .loss_pending_i        (loss_pending),
      .flush_rsp_valid_o     (flush_rsp_valid),
      .flush_rsp_ready_i     (flush_rsp_ready),
      .flush_rsp_tag_o       (flush_rsp_tag),
      .flush_rsp_status_o    (flush_rsp_status),
      .flush_rsp_slot_o      (flush_rsp_slot),
      .flush_taken_i         (flush_taken),
      .flush_taken_slot_i    (flush_taken_slot),
      .event_flushes_failed_o(event_flushes_failed)
  );

  fer_pdc_energy #(
      .DEPTH(DEPTH)
  ) u_energy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .shadow_i       (energy_shadow),
      .shadow_commit_i(shadow_commit),
      .protect_i      (config_q.protect),
      .pf_active_i    (pf_active_o),
      .released_i     (released_count),
      .durable_i      (outcome_durable),
      .lost_i         (outcome_lost),
      .retire_valid_i (retire_valid),
      .usage_o        (usage),
      .durable_count_o(durable_count),
      .lost_count_o   (lost_count),
      .capacity_o     (capacity),
      .computing_o    (computing),
      .protected_o    (protected_state),
      .over_capacity_o(over_capacity),
      .pf_retries_o   (pf_retries)
  );

  fer_pdc_pfail #(
      .ADDR_W(ADDR_W)
  ) u_pfail (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pf_i              (pf_i),
      .holdup_low_i      (holdup_low_i),
      .sw_start_i        (sw_pf_start),
      .config_i          (config_q),
      .commit_fire_i     (commit_fire),
      .usage_i           (usage),
      .durable_count_i   (durable_count),
      .lost_count_i      (lost_count),
      .drop_valid_i      (drop_valid),
      .drop_count_i      (drop_count),
      .record_valid_o    (record_valid),
      .record_addr_o     (record_addr),
      .record_line_o     (record_line),
      .record_ready_i    (record_ready),
      .record_ack_i      (record_ack),
      .record_ack_error_i(record_ack_error),
      .pf_active_o       (pf_active_o),
      .pf_done_o         (pf_done_o),
      .pf_stop_o         (pf_stop),
      .pf_commit_close_o (pf_commit_close),
      .pf_drop_o         (pf_drop),
      .pf_drain_o        (pf_drain),
      .pf_halt_o         (pf_halt),
      .step_o            (pf_step),
      .event_drained_o   (event_pf_drained),
      .event_dropped_o   (event_pf_dropped),
      .record_error_o    (record_error)
  );

  // counter increments
  always_comb begin
    events                = '0;
    events.write          = event_write;
    events.read           = event_read;
    events.read_hit       = event_read_hit;
    events.flush          = event_flush;
    events.flushes_failed = event_flushes_failed;
    events.media_errors   = 2'(event_write_error) + 2'(event_read_error) + 2'(record_ack_error);
    events.retry          = event_retry;
    events.superseded     = event_superseded;
    events.writes_lost    = event_writes_lost;
    events.pf_drained     = event_pf_drained;
    events.pf_dropped     = event_pf_dropped;
  end

  fer_pdc_csr #(
      .DEPTH  (DEPTH),
      .ADDR_W (ADDR_W),
      .TAG_W  (TAG_W),
      .READS  (READS),
      .FLUSHES(FLUSHES)
  ) u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .config_o       (config_q),
      .energy_shadow_o(energy_shadow),
      .shadow_commit_o(shadow_commit),
      .sw_pf_start_o  (sw_pf_start),
      .step_i         (pf_step),
      .protected_i    (protected_state),
      .computing_i    (computing),
      .idle_seen_i    (idle_seen),
      .capacity_i     (capacity),
      .usage_i        (usage),
      .over_capacity_i(over_capacity),
      .pf_active_i    (pf_active_o),
      .pf_done_i      (pf_done_o),
      .events_i       (events),
      .write_error_i  (write_error),
      .read_error_i   (read_error),
      .record_error_i (record_error),
      .irq_o          (irq_o)
  );

  // port contract
  `FER_ASSERT_IMPLY(req_op_known_a, req_valid_i, req_op_i != OP_RSVD)
  `FER_ASSERT_HOLD(req_hold_a, req_valid_i, req_ready_o, {req_op_i, req_tag_i, req_addr_i})
  `FER_ASSERT_HOLD(commit_hold_a, commit_valid_i, commit_ready_o, commit_discard_i)
  `FER_ASSERT_HOLD(mc_hold_a, mc_valid_o, mc_ready_i, {mc_write_o, mc_id_o, mc_addr_o})
  `FER_ASSERT_HOLD(rsp_hold_a, rsp_valid_o, rsp_ready_i, {rsp_op_o, rsp_tag_o, rsp_status_o})
  `FER_ASSERT_IMPLY(no_issue_before_idle_a, mc_valid_o, idle_seen)
  `FER_ASSERT_IMPLY(stopped_port_closed_a, pf_stop, !req_ready_o)
  `FER_ASSERT_IMPLY(empty_has_no_usage_a, buffer_empty, usage == '0)
  `FER_ASSERT_IMPLY(retired_loss_was_lost_a, retire_valid, retire_lost == lost[retire_entry])
  `FER_ASSERT_KNOWN(control_known_a, {req_ready_o, commit_ready_o, rsp_valid_o, mc_valid_o,
                                      pf_active_o, pf_done_o, irq_o})

endmodule
