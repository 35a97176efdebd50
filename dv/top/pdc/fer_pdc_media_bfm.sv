module fer_pdc_media_bfm
  import fer_pdc_tb_pkg::*;
#(
    parameter int ADDR_W = 34,
    parameter int ID_W = 9,
    // most reads the controller may have at the media at once
    parameter int MAX_READS = 32,
    parameter int MaxErrors = 20
) (
    input logic clk,

    input  logic                mc_valid,
    output logic                mc_ready,
    input  logic                mc_write,
    input  logic [    ID_W-1:0] mc_id,
    input  logic [  ADDR_W-1:0] mc_addr,
    input  logic [DataBits-1:0] mc_data,
    input  logic [MetaBits-1:0] mc_meta,
    input  logic                mc_poison,

    output logic            ma_valid,
    output logic [ID_W-1:0] ma_id,
    output logic            ma_error,

    output logic                md_valid,
    output logic [    ID_W-1:0] md_id,
    output logic [DataBits-1:0] md_data,
    output logic [MetaBits-1:0] md_meta,
    output logic                md_poison,
    output logic                md_error,

    output logic mc_idle
);

  typedef struct {
    bit               write;
    logic [ID_W-1:0]  id;
    logic [ADDR_W-1:0] addr;
    bit               error;
    line_t            line;
    longint           due;
  } completion_t;

  // knobs, set by the tests
  pacer_t ready_pacer = '{PaceAlways, 100, 16, 1'b1, 0};
  int latency_min = 2;
  int latency_max = 12;
  bit in_order = 1'b0;
  bit hold = 1'b0;
  // commands still taken before mc_ready stays low, or -1 for no limit
  int take_left = -1;
  int write_error_percent = 0;
  int read_error_percent = 0;
  int fail_next_writes = 0;
  int fail_writes_at[logic [ADDR_W-1:0]];
  // per line, one bit for each coming write: 1 fails it
  bit fail_plan[logic [ADDR_W-1:0]][$];

  // media state, kept across a reset of the block
  cell_t store[logic [63:0]];
  completion_t pending_q[$];
  bit in_flight[logic [ID_W-1:0]];

  // counters, read by the tests
  longint cycle;
  int errors;
  int writes;
  int reads;
  int write_errors;
  int read_errors;
  int injected_read_errors;
  int acks;
  int datas;
  int max_in_flight;
  int reads_in_flight;
  int max_reads_in_flight;
  logic [ADDR_W-1:0] read_error_q[$];
  longint write_cycle_q[$];
  longint last_ack_cycle;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxErrors) $error("media: %s", text);
  endfunction

  function automatic cell_t state_of(logic [ADDR_W-1:0] addr);
    if (store.exists(64'(addr))) return store[64'(addr)];
    return '{initial_line(64'(addr)), 1'b0};
  endfunction

  function automatic void set_ready_pace(pace_e mode, int percent = 100, int run_max = 16);
    ready_pacer.mode = mode;
    ready_pacer.percent = percent;
    ready_pacer.run_max = run_max;
  endfunction

  function automatic void set_latency(int low, int high);
    latency_min = low;
    latency_max = high;
  endfunction

  function automatic void fail_writes(logic [ADDR_W-1:0] addr, int count);
    fail_writes_at[addr] = count;
  endfunction

  // Moves the completion of a command still held so that it is presented in
  // the cycle after `at`. Returns the number of commands moved.
  function automatic int set_due(bit write, logic [ADDR_W-1:0] addr, longint at);
    int moved;
    moved = 0;
    foreach (pending_q[i])
    if (pending_q[i].write == write && pending_q[i].addr == addr) begin
      pending_q[i].due = at;
      moved++;
    end
    return moved;
  endfunction

  function automatic int pending();
    return pending_q.size();
  endfunction

  initial begin
    mc_ready = 1'b0;
    ma_valid = 1'b0;
    ma_id = '0;
    ma_error = 1'b0;
    md_valid = 1'b0;
    md_id = '0;
    md_data = '0;
    md_meta = '0;
    md_poison = 1'b0;
    md_error = 1'b0;
    mc_idle = 1'b1;
    cycle = 0;
    errors = 0;
    writes = 0;
    reads = 0;
    write_errors = 0;
    read_errors = 0;
    injected_read_errors = 0;
    acks = 0;
    datas = 0;
    max_in_flight = 0;
    reads_in_flight = 0;
    max_reads_in_flight = 0;
    last_ack_cycle = -1;
  end

  always @(posedge clk) begin
    int ack_pick;
    int data_pick;
    cycle <= cycle + 1;

    // commands take effect on the store in the order of the command port
    if (mc_valid === 1'b1 && mc_ready) begin
      completion_t done;
      if (take_left > 0) take_left--;
      if ($isunknown({mc_write, mc_id, mc_addr}))
        fail($sformatf("command with unknown control bits at cycle %0d", cycle));
      if (in_flight.exists(mc_id))
        fail($sformatf("id %0h reused while in flight at cycle %0d", mc_id, cycle));
      in_flight[mc_id] = 1'b1;
      if (in_flight.num() > max_in_flight) max_in_flight = in_flight.num();
      done.write = mc_write;
      done.id = mc_id;
      done.addr = mc_addr;
      // presented in the cycle after `due`, so sampled `latency` edges after the command
      done.due = cycle + $urandom_range(latency_max, latency_min) - 1;
      if (in_order && pending_q.size() > 0 && done.due < pending_q[$].due)
        done.due = pending_q[$].due;
      if (mc_write) begin
        bit error;
        writes++;
        write_cycle_q.push_back(cycle);
        error = $urandom_range(99) < write_error_percent;
        if (fail_next_writes > 0) begin
          error = 1'b1;
          fail_next_writes--;
        end
        if (fail_plan.exists(mc_addr) && fail_plan[mc_addr].size() > 0)
          error = fail_plan[mc_addr].pop_front();
        if (fail_writes_at.exists(mc_addr) && fail_writes_at[mc_addr] > 0) begin
          error = 1'b1;
          fail_writes_at[mc_addr]--;
        end
        if (error) begin
          cell_t failed;
          failed = state_of(mc_addr);
          failed.error = 1'b1;
          store[64'(mc_addr)] = failed;
          write_errors++;
        end else begin
          store[64'(mc_addr)] = '{'{mc_poison, mc_meta, mc_data}, 1'b0};
        end
        done.error = error;
      end else begin
        cell_t now;
        reads++;
        reads_in_flight++;
        if (reads_in_flight > max_reads_in_flight) max_reads_in_flight = reads_in_flight;
        if (reads_in_flight > MAX_READS)
          fail($sformatf("%0d reads in flight at cycle %0d, at most %0d allowed", reads_in_flight,
                         cycle, MAX_READS));
        now = state_of(mc_addr);
        done.line = now.line;
        done.error = now.error;
        if (!now.error && $urandom_range(99) < read_error_percent) begin
          done.error = 1'b1;
          injected_read_errors++;
          read_error_q.push_back(mc_addr);
        end
      end
      pending_q.push_back(done);
    end

    // one acknowledge and one read data a cycle, any due one of each
    ack_pick = -1;
    data_pick = -1;
    if (!hold) begin
      foreach (pending_q[i]) begin
        if (pending_q[i].due <= cycle) begin
          if (pending_q[i].write && (ack_pick < 0 || (!in_order && $urandom_range(1))))
            ack_pick = i;
          if (!pending_q[i].write && (data_pick < 0 || (!in_order && $urandom_range(1))))
            data_pick = i;
        end
      end
    end
    ma_valid <= 1'b0;
    md_valid <= 1'b0;
    if (ack_pick >= 0) begin
      ma_valid <= 1'b1;
      ma_id <= pending_q[ack_pick].id;
      ma_error <= pending_q[ack_pick].error;
      acks++;
      last_ack_cycle = cycle;
    end
    if (data_pick >= 0) begin
      reads_in_flight--;
      md_valid <= 1'b1;
      md_id <= pending_q[data_pick].id;
      md_data <= pending_q[data_pick].line.data;
      md_meta <= pending_q[data_pick].line.meta;
      md_poison <= pending_q[data_pick].line.poison;
      md_error <= pending_q[data_pick].error;
      if (pending_q[data_pick].error) read_errors++;
      datas++;
    end
    if (ack_pick >= 0) in_flight.delete(pending_q[ack_pick].id);
    if (data_pick >= 0) in_flight.delete(pending_q[data_pick].id);
    if (ack_pick > data_pick) begin
      pending_q.delete(ack_pick);
      if (data_pick >= 0) pending_q.delete(data_pick);
    end else begin
      if (data_pick >= 0) pending_q.delete(data_pick);
      if (ack_pick >= 0) pending_q.delete(ack_pick);
    end

    mc_idle <= pending_q.size() == 0 && ack_pick < 0 && data_pick < 0;
    mc_ready <= pace(ready_pacer) && take_left != 0;
  end

endmodule
