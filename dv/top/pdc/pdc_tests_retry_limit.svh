// Probes of one write line and of the RETRY_LIMIT writes, cleared for each
// round. Cycles are those of the rising edge that samples the signal.
logic [ADDR_W-1:0] limit_line;
bit limit_armed;
logic [ID_W-1:0] limit_id;
int limit_takes;
longint limit_retry_take;
longint limit_access;
longint limit_error_ack;
longint limit_durable_ack;
int limit_error_acks;
int limit_read_tag;
int limit_read_responses;
logic [1:0] limit_read_status;
line_t limit_read_line;

function automatic void limit_probe_clear(logic [ADDR_W-1:0] line);
  limit_line = line;
  limit_armed = 1'b1;
  limit_id = '0;
  limit_takes = 0;
  limit_retry_take = -1;
  limit_access = -1;
  limit_error_ack = -1;
  limit_durable_ack = -1;
  limit_error_acks = 0;
  limit_read_tag = -1;
  limit_read_responses = 0;
  limit_read_status = '0;
  limit_read_line = '{1'b0, '0, '0};
endfunction

initial limit_armed = 1'b0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && limit_armed) begin
    if (psel && penable && pready && pwrite && paddr == RegRetryLimit) limit_access = cycle;
    if (mc_valid === 1'b1 && mc_ready && mc_write && mc_addr == limit_line) begin
      limit_takes++;
      limit_id = mc_id;
      if (limit_takes == 2) limit_retry_take = cycle;
    end
    if (ma_valid === 1'b1 && limit_takes > 0 && ma_id == limit_id) begin
      if (ma_error) begin
        limit_error_acks++;
        if (limit_error_ack < 0) limit_error_ack = cycle;
      end else if (limit_durable_ack < 0) limit_durable_ack = cycle;
    end
    if (rsp_valid === 1'b1 && rsp_ready && rsp_op == RspRead && int'(rsp_tag) == limit_read_tag)
    begin
      limit_read_responses++;
      limit_read_status = rsp_status;
      limit_read_line = '{rsp_poison, rsp_meta, rsp_data};
    end
  end
end

// A write to RETRY_LIMIT whose access phase is in cycle W, and the error
// acknowledge of one write in W - 1, W or W + 1, with RETRY_LIMIT going from
// 0 to 2 and from 2 to 0. An acknowledge in W - 1 is held to the old value
// and one in W or W + 1 to the new value. Under a limit of 2 the write is
// retried and its retry is durable, and under 0 it is lost, which shows in
// the commands taken, CNT_RETRIES, CNT_WRITES_LOST, the WRITE_LOST cause,
// the error log and a read of the line after the outcome.
task automatic test_retry_limit_write();
  int limits[2][2] = '{'{0, 2}, '{2, 0}};
  int round;
  needs = NeedWrites | NeedErrors | NeedReads;
  round = 0;
  foreach (limits[direction]) begin
    for (int offset = -1; offset <= 1; offset++) begin
      int old_limit;
      int new_limit;
      bit retried;
      logic [ADDR_W-1:0] line;
      line_t data;
      longint now;
      longint ack_at;
      int moved;
      int model_retries;
      int model_lost;
      logic [31:0] value;
      string what;

      old_limit = limits[direction][0];
      new_limit = limits[direction][1];
      retried = (offset < 0 ? old_limit : new_limit) > 0;
      what = $sformatf("RETRY_LIMIT %0d to %0d, error acknowledge in W", old_limit, new_limit);
      if (offset != 0) what = {what, offset < 0 ? " - 1" : " + 1"};
      line = line_at(200 + 8 * round);
      round++;

      apb_write(RegRetryLimit, old_limit);
      apb_write(RegCntRetries, '1);
      apb_write(RegCntWritesLost, '1);
      apb_write(RegIrqStatus, '1);
      apb_write(RegErrLog, 1);
      cycles(4);
      model_retries = u_model.retries_seen;
      model_lost = u_model.lost_seen;
      limit_probe_clear(line);

      // the write waits at the media with its first command failing
      u_media.set_latency(400, 400);
      u_media.fail_writes(line, 1);
      data = new_line(line);
      u_req.push(OpWrite, '0, line, data);
      commit();
      wait_media_takes(u_media.writes + 1, 0, what);
      u_media.set_latency(4, 4);

      // The setup phase starts at the next falling edge, so the access phase
      // is W = now + 2. The media presents the held acknowledge in the cycle
      // after its due cycle.
      now = cycle;
      ack_at = now + 2 + offset;
      moved = u_media.set_due(1'b1, line, ack_at - 1);
      tick();
      apb_write(RegRetryLimit, new_limit);
      wait_settled(what);

      read(line);
      limit_read_tag = tag_next;
      wait_settled($sformatf("%s, read back", what));
      cycles(4);

      $display("retry_limit_write: %s: access phase in cycle %0d, error acknowledge in cycle %0d, %0d commands taken, retry taken in cycle %0d, durable acknowledge in cycle %0d, read status %0d",
               what, limit_access, limit_error_ack, limit_takes, limit_retry_take,
               limit_durable_ack, limit_read_status);

      // placement
      check(moved == 1 && limit_access >= 0 && limit_error_ack >= 0
            && limit_error_ack - limit_access == offset, $sformatf(
            "%s: access phase in cycle %0d and error acknowledge in cycle %0d, %0d cycles apart, expected %0d",
            what, limit_access, limit_error_ack, limit_error_ack - limit_access, offset));

      // outcome on the ports
      check(limit_error_acks == 1, $sformatf("%s: %0d error acknowledges, expected 1", what,
                                             limit_error_acks));
      if (retried) begin
        check(limit_takes == 2 && limit_durable_ack > limit_error_ack, $sformatf(
              "%s: %0d commands taken with a durable acknowledge in cycle %0d, expected a retry made durable",
              what, limit_takes, limit_durable_ack));
        check(limit_read_responses == 1 && limit_read_status == StatusOk
              && limit_read_line == data, $sformatf(
              "%s: read back %0d responses, status %0d, data %h, expected the written line %h with STATUS_OK",
              what, limit_read_responses, limit_read_status, limit_read_line.data[63:0],
              data.data[63:0]));
      end else begin
        check(limit_takes == 1, $sformatf("%s: %0d commands taken, expected the write lost unretried",
                                          what, limit_takes));
        check(limit_read_responses == 1 && limit_read_status == StatusError, $sformatf(
              "%s: read back %0d responses, status %0d, expected STATUS_ERROR", what,
              limit_read_responses, limit_read_status));
      end

      // the model's account
      check(u_model.retries_seen - model_retries == int'(retried)
            && u_model.lost_seen - model_lost == int'(!retried), $sformatf(
            "%s: the model saw %0d retries and %0d writes lost, expected %0d and %0d", what,
            u_model.retries_seen - model_retries, u_model.lost_seen - model_lost, int'(retried),
            int'(!retried)));

      // registers
      apb_read(RegCntRetries, value);
      check(value == 32'(u_model.retries_seen - model_retries) && value == 32'(retried),
            $sformatf("%s: CNT_RETRIES %0d, expected %0d", what, value, int'(retried)));
      apb_read(RegCntWritesLost, value);
      check(value == 32'(u_model.lost_seen - model_lost) && value == 32'(!retried),
            $sformatf("%s: CNT_WRITES_LOST %0d, expected %0d", what, value, int'(!retried)));
      apb_read(RegIrqStatus, value);
      check(((value & IrqWriteLost) != 0) == !retried, $sformatf(
            "%s: IRQ_STATUS %h, expected WRITE_LOST %0d", what, value, int'(!retried)));
      apb_read(RegErrLog, value);
      check(value[0] == !retried && (retried || value[2:1] == 2'(ErrKindWriteLost)), $sformatf(
            "%s: ERR_LOG %h, expected %s", what, value, retried ? "empty" : "a write lost"));
      if (!retried) apb_check(RegErrAddrLo, 32'(64'(line)));
      limit_armed = 1'b0;
    end
  end
endtask
