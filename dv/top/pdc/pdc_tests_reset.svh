// reset values watched from time zero, for the reset_known test
bit reset_watch_quiet;
int reset_watch_cycles_out;
int reset_watch_low_checks;
int reset_watch_quiet_checks;
int reset_watch_known_checks;
int reset_watch_errors;

initial begin
  reset_watch_quiet = 1'b1;
  reset_watch_cycles_out = 0;
  reset_watch_low_checks = 0;
  reset_watch_quiet_checks = 0;
  reset_watch_known_checks = 0;
  reset_watch_errors = 0;
  #0.5;
  if ($test$plusargs("test=reset_known")) $display("before reset: %s", control_outputs());
end

function automatic void reset_watch_fail(string text);
  reset_watch_errors++;
  if (reset_watch_errors <= 10) fail(text);
endfunction

function automatic string control_outputs();
  return $sformatf(
      "req_ready %b commit_ready %b rsp_valid %b mc_valid %b pf_active %b pf_done %b irq %b pready %b pslverr %b prdata %h",
      req_ready, commit_ready, rsp_valid, mc_valid, pf_active, pf_done, irq, pready, pslverr,
      prdata);
endfunction

// The flops start unknown and the reset falls at 1 ns. Outputs are sampled
// at the falling edge, clear of the rising edge at which the reset ends.
always @(negedge clk) begin
  if (test_name == "reset_known") begin
    if (rst_n === 1'b0) begin
      reset_watch_cycles_out = 0;
      reset_watch_low_checks++;
      if ({req_ready, commit_ready, rsp_valid, mc_valid, pf_active, pf_done, irq, pready, pslverr}
          !== '0 || prdata !== '0)
        reset_watch_fail({"control output not low in reset: ", control_outputs()});
    end else if (rst_n === 1'b1) begin
      reset_watch_cycles_out++;
      reset_watch_known_checks++;
      if ($isunknown(
              {req_ready, commit_ready, rsp_valid, mc_valid, pf_active, pf_done, irq, pready, pslverr}
          ))
        reset_watch_fail({"control output unknown after reset: ", control_outputs()});

      // Nothing is offered to the block until the test ends the quiet
      // window, but the registers are accessed in it. pready_o is low in the
      // first cycle after reset and high from the second.
      if (reset_watch_quiet) begin
        reset_watch_quiet_checks++;
        if (req_ready !== 1'b1 || commit_ready !== 1'b1 || rsp_valid !== 1'b0
            || mc_valid !== 1'b0 || pf_active !== 1'b0 || pf_done !== 1'b0 || irq !== 1'b0
            || pready !== (reset_watch_cycles_out > 1)
            || psel && penable && pslverr !== 1'b0)
          reset_watch_fail({"control output not at its value out of reset: ", control_outputs()});
      end
    end
  end
end

// From unknown state through reset: every control output low while rst_ni is
// low, then known, with both ports ready, nothing offered and pready_o high,
// then a little traffic checked by the model with every interrupt cause
// enabled.
task automatic test_reset_known();
  needs = NeedReads | NeedFlushes | NeedWrites;

  // registers at their reset values
  apb_check(RegId, IdValue);
  apb_check(RegCtrl, CtrlProtect);
  apb_check(RegStatus, StatusMediaIdleSeen,
            StatusStepMask | StatusProtected | StatusComputing | StatusMediaIdleSeen);
  apb_check(RegCapacity, 0);
  apb_check(RegUsage, 0);
  apb_check(RegCntWrites, 0);
  apb_check(RegIrqStatus, 0);
  apb_check(RegIrqMask, 0);
  apb_write(RegIrqMask, IrqWriteLost | IrqReadError | IrqFlushFailed | IrqPfActive | IrqPfDone
            | IrqOverCapacity);
  cycles(8);
  reset_watch_quiet = 1'b0;

  // traffic
  set_capacity(64);
  for (int i = 0; i < 16; i++) write(line_at(i));
  commit();
  for (int i = 0; i < 16; i++) read(line_at(i));
  flush();
  wait_settled("buffered writes");
  for (int i = 0; i < 16; i++) read(line_at(i));
  read(line_at(100));
  flush();
  wait_settled("reads from the media");
  apb_check(RegCntWrites, 16);
  apb_check(RegCntReads, 33);
  apb_check(RegCntFlushes, 2);
  apb_check(RegIrqStatus, 0);
  check(irq === 1'b0, "interrupt high with no cause raised");

  check(reset_watch_low_checks >= reset_cycles, $sformatf(
        "outputs checked in only %0d reset cycles", reset_watch_low_checks));
  check(reset_watch_quiet_checks >= 8, $sformatf(
        "outputs checked in only %0d quiet cycles after reset", reset_watch_quiet_checks));
  check(reset_watch_known_checks > reset_watch_quiet_checks,
        "outputs not checked under traffic after reset");
  $display("checks: reset %0d cycles low, %0d quiet cycles after it, %0d cycles known",
           reset_watch_low_checks, reset_watch_quiet_checks, reset_watch_known_checks);
endtask
