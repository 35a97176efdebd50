// order across a long stall

// waits at a falling edge until the host is about to build the flit with
// this sequence
task automatic wait_host_seq(seq_t seq, string what);
  int waited;
  waited = 0;
  while (u_host.tx_seq != seq && waited < 40_000) begin
    tick();
    waited++;
  end
  check(u_host.tx_seq == seq, $sformatf("%s: the host never reached sequence %0d", what, seq));
endtask

// the host flit with this sequence sent last, which must carry one valid
// slot; it is read well after it left, because an older flit of the same
// sequence stays in the queue
task automatic check_single_slot_flit(seq_t seq, logic [SlotDataBits-1:0] data);
  for (int i = u_host.sent_flit_q.size() - 1; i >= 0; i--) begin
    flit_fields_t fields;
    fields = decode_flit(u_host.sent_flit_q[i].flit);
    if (fields.seq != seq) continue;
    check(fields.kind == FlitPayload && fields.slot_valid == 3'b001
            && flit_slot(u_host.sent_flit_q[i].flit, 0).data == data, $sformatf(
          "host flit %0d does not carry the write alone (type %0d, slots %b)",
          seq,
          fields.kind,
          fields.slot_valid
          ));
    return;
  end
  fail($sformatf("host flit %0d was not sent", seq));
endtask

// A write of clean flit 100 waits at the head of the request stream while the
// media side holds ready low, the host sends only NOP flits up to a second
// write in flit 2200, and ready rises. The writes leave in order, 2100
// sequences apart, which is legal traffic.
task automatic test_order_long_stall();
  localparam seq_t FirstSeq = 100;
  localparam seq_t SecondSeq = 2200;
  logic [SlotDataBits-1:0] first_data;
  logic [SlotDataBits-1:0] second_data;
  int delivered_before;
  int writes_before;
  int waited;
  wait_link_up("long stall");
  u_media.set_request_pace(PaceNever);
  u_media.set_response_pace(PaceAlways);
  cycles(20);
  delivered_before = u_model.delivered;
  writes_before = u_media.writes.size();

  first_data = random_slot_data();
  second_data = random_slot_data();
  wait_host_seq(FirstSeq, "first write");
  host_send(ClassRequest, first_data);
  wait_host_seq(FirstSeq + 1, "first write sent");
  wait_host_seq(SecondSeq, "second write");
  check(media_req_valid && media_req_seq == FirstSeq, $sformatf(
        "request stream offers %b with sequence %0d, expected the write of flit %0d",
        media_req_valid,
        media_req_seq,
        FirstSeq
        ));
  host_send(ClassRequest, second_data);
  wait_host_seq(SecondSeq + 1, "second write sent");

  // the second write reaches the buffer behind the first
  cycles(200);
  check_single_slot_flit(FirstSeq, first_data);
  check_single_slot_flit(SecondSeq, second_data);
  check(u_model.delivered == delivered_before, "a slot was delivered while ready was low");
  check(u_model.pending_requests() == 2, $sformatf(
        "%0d slots expected at the request stream, the model expects the two writes",
        u_model.pending_requests()
        ));
  u_media.set_request_pace(PaceAlways);
  waited = 0;
  while (u_model.delivered < delivered_before + 2 && waited < 1000) begin
    tick();
    waited++;
  end
  check(u_media.writes.size() == writes_before + 2, $sformatf(
        "%0d of 2 writes delivered after ready rose", u_media.writes.size() - writes_before));
  if (u_media.writes.size() == writes_before + 2)
    check(
        u_media.writes[writes_before].slot.seq == FirstSeq
          && u_media.writes[writes_before+1].slot.seq == SecondSeq,
        $sformatf(
        "writes delivered with sequences %0d and %0d, expected %0d and %0d",
        u_media.writes[writes_before].slot.seq,
        u_media.writes[writes_before+1].slot.seq,
        FirstSeq,
        SecondSeq
        ));
  check(u_model.episodes == 0, $sformatf("%0d episodes on legal traffic", u_model.episodes));
  cycles(500);
endtask

// The media side holds a fence while the host sends more than a sequence
// space of viral and control flits, so the last clean sequence recurs in
// flits sent after it before the fence is accepted.
task automatic test_fence_long_wait();
  localparam int FenceWait = 20_000;
  int episodes_before;
  int sent_before;
  int fences_before;
  wait_link_up("long fence wait");
  full_load();
  cycles(2000);
  drain_both_ways();
  episodes_before = u_model.episodes;
  fences_before = u_model.fences;
  u_media.commit_delay_min = FenceWait;
  u_media.commit_delay_max = FenceWait;
  u_media.originate = 1'b1;
  u_host.inject_bad_crc_next();
  while (!viral) tick();
  sent_before = sent_seen;
  while (u_model.fences == fences_before && sent_seen - sent_before < 2 * SeqSpace) tick();
  check(sent_seen - sent_before > SeqSpace, $sformatf(
        "the fence was accepted after %0d host flits, the test needs more than %0d",
        sent_seen - sent_before,
        SeqSpace
        ));
  u_media.commit_delay_min = 0;
  u_media.commit_delay_max = 4;
  wait_link_up("resync after a long fence");
  check(u_model.episodes == episodes_before + 1, $sformatf(
        "%0d episodes for one bad flit", u_model.episodes - episodes_before));
  check(u_model.fences == fences_before + 1, $sformatf(
        "%0d fences for one bad flit", u_model.fences - fences_before));
  full_load();
  cycles(3000);
endtask
