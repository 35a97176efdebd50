module fer_pdc_supply (
    input logic clk,

    input logic mc_valid,
    input logic mc_ready,
    input logic mc_write,

    output logic pf,
    output logic holdup_low
);

  // energy store of the hold-up capacitor, in the unit of the budget
  longint store;
  longint cost_write;
  longint cost_cycle;
  longint low_level;
  bit auto_low;
  bit draining;

  // ledger
  longint cycle;
  longint pf_cycle;
  longint empty_cycle;
  longint low_cycle;
  longint min_store;
  longint drawn_writes;
  longint drawn_cycles;
  int writes_after_pf;
  longint store_at[longint];

  initial begin
    pf = 1'b0;
    holdup_low = 1'b0;
    store = 0;
    cost_write = 0;
    cost_cycle = 0;
    low_level = -1;
    auto_low = 1'b0;
    draining = 1'b0;
    cycle = 0;
    pf_cycle = -1;
    empty_cycle = -1;
    low_cycle = -1;
    min_store = 0;
    drawn_writes = 0;
    drawn_cycles = 0;
    writes_after_pf = 0;
  end

  function automatic void charge(longint energy, longint per_write, longint per_cycle);
    store = energy;
    min_store = energy;
    cost_write = per_write;
    cost_cycle = per_cycle;
    empty_cycle = -1;
    drawn_writes = 0;
    drawn_cycles = 0;
    writes_after_pf = 0;
    store_at.delete();
  endfunction

  // The inputs are asynchronous, so every edge lands part way into a cycle.
  task automatic set_pf(bit level);
    @(posedge clk);
    #($urandom_range(1200, 200) * 1ps);
    pf = level;
    if (level && !draining) begin
      draining = 1'b1;
      pf_cycle = cycle;
    end
  endtask

  task automatic set_holdup_low(bit level);
    @(posedge clk);
    #($urandom_range(1200, 200) * 1ps);
    holdup_low = level;
    if (level && low_cycle < 0) low_cycle = cycle;
  endtask

  // a pulse of pf_i shorter than the filter
  task automatic glitch(int cycles);
    @(posedge clk);
    #($urandom_range(1200, 200) * 1ps);
    pf = 1'b1;
    repeat (cycles) @(posedge clk);
    #($urandom_range(1200, 200) * 1ps);
    pf = 1'b0;
  endtask

  function automatic void restore();
    draining = 1'b0;
    pf = 1'b0;
    holdup_low = 1'b0;
    pf_cycle = -1;
    low_cycle = -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (draining) begin
      store -= cost_cycle;
      drawn_cycles++;
      if (mc_valid === 1'b1 && mc_ready && mc_write) begin
        store -= cost_write;
        drawn_writes++;
        writes_after_pf++;
      end
      if (store < min_store) min_store = store;
      store_at[cycle] = store;
      if (store < 0 && empty_cycle < 0) empty_cycle = cycle;
      if (auto_low && store < low_level && !holdup_low) begin
        holdup_low <= 1'b1;
        low_cycle = cycle;
      end
    end
  end

endmodule
