module fer_pdc_invariant_monitor
  import fer_pdc_tb_pkg::*;
#(
    parameter int ADDR_W = 34,
    parameter int TAG_W = 10,
    parameter int ID_W = 9,
    parameter int MaxErrors = 20
) (
    input logic clk,
    input logic rst_n,

    input logic                req_valid,
    input logic                req_ready,
    input logic [         1:0] req_op,
    input logic [   TAG_W-1:0] req_tag,
    input logic [  ADDR_W-1:0] req_addr,
    input logic [DataBits-1:0] req_data,
    input logic [MetaBits-1:0] req_meta,
    input logic                req_poison,

    input logic commit_valid,
    input logic commit_ready,
    input logic commit_discard,

    input logic                rsp_valid,
    input logic                rsp_ready,
    input logic                rsp_op,
    input logic [   TAG_W-1:0] rsp_tag,
    input logic [DataBits-1:0] rsp_data,
    input logic [MetaBits-1:0] rsp_meta,
    input logic                rsp_poison,
    input logic [         1:0] rsp_status,

    input logic                mc_valid,
    input logic                mc_ready,
    input logic                mc_write,
    input logic [    ID_W-1:0] mc_id,
    input logic [  ADDR_W-1:0] mc_addr,
    input logic [DataBits-1:0] mc_data,
    input logic [MetaBits-1:0] mc_meta,
    input logic                mc_poison,

    input logic            ma_valid,
    input logic [ID_W-1:0] ma_id,
    input logic            ma_error,

    input logic mc_idle,
    input logic pf_active,
    input logic pf_done,

    // protection as the model computes it from the registers
    input logic block_protected,
    input logic auto_release,
    input logic [63:0] record_addr
);

  typedef struct {
    logic [ADDR_W-1:0] addr;
    bit                released;
    bit                discarded;
    bit                durable;
    longint            failed_at;
  } write_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    bit                miss;
    bit                issued;
    int                after;
  } read_t;

  typedef struct {
    int     barrier;
    bit     protected_seen;
    longint accept_cycle;
  } flush_t;

  int errors;
  longint cycle;

  write_t writes[$];
  int epoch_start;
  int released_to;
  int writes_by_line[logic [191:0]][$];
  int last_issued[logic [ADDR_W-1:0]];
  int write_of_id[logic [ID_W-1:0]];
  read_t reads[int];
  int reads_of[logic [ADDR_W-1:0]][$];
  flush_t flushes[int];
  bit idle_seen;
  int pf_cycles;
  int pf_commits;
  int record_status;

  // previous cycle of the ports that must hold while stalled
  bit mc_stalled;
  logic [ID_W+ADDR_W+DataBits+MetaBits+1:0] mc_held;
  bit rsp_stalled;
  logic [TAG_W+DataBits+MetaBits+3:0] rsp_held;

  // what was checked
  int unreleased_checks;
  int order_checks;
  int miss_checks;
  int flush_checks;
  int done_checks;
  int stall_checks;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxErrors) $error("invariant: cycle %0d: %s", cycle, text);
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    epoch_start = 0;
    released_to = 0;
    idle_seen = 1'b0;
    pf_cycles = 0;
    pf_commits = 0;
    record_status = -1;
    mc_stalled = 1'b0;
    rsp_stalled = 1'b0;
    unreleased_checks = 0;
    order_checks = 0;
    miss_checks = 0;
    flush_checks = 0;
    done_checks = 0;
    stall_checks = 0;
  end

  // a write is found again on the media by its address and a fold of its line
  function automatic logic [191:0] line_key(logic [ADDR_W-1:0] addr, logic [DataBits-1:0] data,
                                            logic [MetaBits-1:0] meta, logic poison);
    logic [63:0] fold;
    fold = meta ^ 64'(poison);
    for (int w = 0; w < DataBits / 64; w++) fold ^= {data[64*w+:64]} << (w % 7);
    return {64'(addr), fold, data[63:0]};
  endfunction

  function automatic bit durable_line(int serial);
    if (writes[serial].durable) return 1'b1;
    for (int i = serial + 1; i < writes.size(); i++)
    if (writes[i].addr == writes[serial].addr && writes[i].released && writes[i].durable) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void take_request();
    int tag;
    tag = int'(req_tag);
    if (pf_cycles > 0) fail("request accepted with pf_active_o high");
    case (req_op)
      OpWrite: begin
        writes.push_back('{req_addr, auto_release, 1'b0, 1'b0, -1});
        writes_by_line[line_key(req_addr, req_data, req_meta, req_poison)].push_back(
            writes.size() - 1);
      end
      OpRead: begin
        bit earlier;
        earlier = 1'b0;
        for (int i = epoch_start; i < writes.size(); i++)
        if (writes[i].addr == req_addr && !writes[i].discarded) earlier = 1'b1;
        reads[tag] = '{req_addr, !earlier, 1'b0, writes.size()};
        reads_of[req_addr].push_back(tag);
      end
      default: flushes[tag] = '{writes.size(), 1'b0, cycle};
    endcase
  endfunction

  function automatic void take_write_command();
    logic [191:0] key;
    int serial;
    key = line_key(mc_addr, mc_data, mc_meta, mc_poison);
    serial = -1;
    if (writes_by_line.exists(key))
      for (int i = 0; i < writes_by_line[key].size(); i++) if (writes_by_line[key][i] >= epoch_start)
        serial = writes_by_line[key][i];
    if (serial < 0) return;
    unreleased_checks++;
    if (!writes[serial].released && auto_release) writes[serial].released = 1'b1;
    if (!writes[serial].released)
      fail($sformatf("write %0d to %0h reached the media unreleased", serial, mc_addr));
    order_checks++;
    if (last_issued.exists(mc_addr) && last_issued[mc_addr] > serial)
      fail($sformatf("write %0d to %0h reached the media after the younger write %0d", serial,
                     mc_addr, last_issued[mc_addr]));
    else last_issued[mc_addr] = serial;
    write_of_id[mc_id] = serial;

    // a miss to this line accepted before this write must be at the media by now
    if (reads_of.exists(mc_addr))
      for (int i = 0; i < reads_of[mc_addr].size(); i++) begin
        int tag;
        tag = reads_of[mc_addr][i];
        if (reads[tag].miss && reads[tag].after <= serial) begin
          miss_checks++;
          if (!reads[tag].issued)
            fail($sformatf("write %0d to %0h reached the media ahead of the read %0h accepted before it",
                           serial, mc_addr, tag));
        end
      end
  endfunction

  function automatic void take_read_command();
    if (!reads_of.exists(mc_addr)) return;
    for (int i = 0; i < reads_of[mc_addr].size(); i++) begin
      int tag;
      tag = reads_of[mc_addr][i];
      if (reads[tag].miss && !reads[tag].issued) begin
        reads[tag].issued = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void take_response();
    int tag;
    tag = int'(rsp_tag);
    if (rsp_op == RspRead && reads.exists(tag)) begin
      for (int i = 0; i < reads_of[reads[tag].addr].size(); i++) if (reads_of[reads[tag].addr][i] == tag) begin
        reads_of[reads[tag].addr].delete(i);
        break;
      end
      reads.delete(tag);
    end
    if (rsp_op == RspFlush && flushes.exists(tag)) begin
      if (rsp_status == StatusOk) begin
        bit all_durable;
        flush_checks++;
        all_durable = 1'b1;
        for (int i = epoch_start; i < flushes[tag].barrier; i++) begin
          if (!writes[i].discarded && !writes[i].released)
            fail($sformatf("flush %0h completed OK with the write %0d before it unreleased", tag, i));
          // a write that failed before the flush was accepted may have been lost already
          if (!writes[i].discarded && !durable_line(i)
              && !(writes[i].failed_at >= 0 && writes[i].failed_at < flushes[tag].accept_cycle))
            all_durable = 1'b0;
        end
        if (!all_durable && !flushes[tag].protected_seen)
          fail($sformatf("flush %0h completed OK unprotected before every write before it was durable",
                         tag));
      end
      flushes.delete(tag);
    end
  endfunction

  function automatic void clean_done();
    done_checks++;
    for (int i = epoch_start; i < writes.size(); i++)
    if (writes[i].released && !writes[i].discarded && !durable_line(i))
      fail($sformatf("clean pf_done_o with the released write %0d to %0h not durable", i,
                     writes[i].addr));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) begin
      if (mc_valid === 1'b1) fail("mc_valid_o high in reset");
      epoch_start = writes.size();
      released_to = epoch_start;
      last_issued.delete();
      write_of_id.delete();
      reads.delete();
      reads_of.delete();
      flushes.delete();
      idle_seen = 1'b0;
      pf_cycles = 0;
      pf_commits = 0;
      record_status = -1;
      mc_stalled = 1'b0;
      rsp_stalled = 1'b0;
    end else begin
      // held while stalled
      if (mc_stalled) begin
        stall_checks++;
        if (mc_valid !== 1'b1 || {mc_id, mc_addr, mc_data, mc_meta, mc_poison, mc_write} !== mc_held)
          fail("media command changed or dropped while mc_ready_i was low");
      end
      if (rsp_stalled) begin
        stall_checks++;
        if (rsp_valid !== 1'b1
            || {rsp_tag, rsp_data, rsp_meta, rsp_poison, rsp_status, rsp_op} !== rsp_held)
          fail("response changed or dropped while rsp_ready_i was low");
      end
      mc_stalled = mc_valid === 1'b1 && !mc_ready;
      mc_held = {mc_id, mc_addr, mc_data, mc_meta, mc_poison, mc_write};
      rsp_stalled = rsp_valid === 1'b1 && !rsp_ready;
      rsp_held = {rsp_tag, rsp_data, rsp_meta, rsp_poison, rsp_status, rsp_op};

      if (!idle_seen && mc_valid === 1'b1)
        fail("media command issued after reset before mc_idle_i was seen high");
      if (mc_idle) idle_seen = 1'b1;

      if (pf_active) pf_cycles++;
      if (commit_valid && commit_ready) begin
        if (pf_active) begin
          pf_commits++;
          if (pf_commits > 1) fail("commit accepted after the stop step had ended");
        end
        for (int i = released_to; i < writes.size(); i++)
        if (commit_discard) begin
          if (!writes[i].released) writes[i].discarded = 1'b1;
        end else writes[i].released = 1'b1;
        released_to = writes.size();
      end
      if (req_valid && req_ready) take_request();

      if (mc_valid === 1'b1 && mc_ready) begin
        if (mc_write && pf_active && 64'(mc_addr) == record_addr) record_status = int'(mc_data[55:48]);
        else if (mc_write) take_write_command();
        else take_read_command();
      end
      if (ma_valid && write_of_id.exists(ma_id)) begin
        if (!ma_error) writes[write_of_id[ma_id]].durable = 1'b1;
        else writes[write_of_id[ma_id]].failed_at = cycle;
        write_of_id.delete(ma_id);
      end
      if (rsp_valid && rsp_ready) take_response();

      foreach (flushes[tag])
      if (block_protected && released_to >= flushes[tag].barrier) flushes[tag].protected_seen = 1'b1;
      if (pf_done && record_status == RecordClean) begin
        clean_done();
        record_status = -1;
      end
    end
  end

endmodule
