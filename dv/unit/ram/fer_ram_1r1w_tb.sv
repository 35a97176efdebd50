module fer_ram_1r1w_tb;

  localparam int unsigned Duts = 5;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned MinChecks = 1000;

  logic clk;
  logic start;
  logic [Duts-1:0] done;
  int errors[Duts];
  int checks[Duts];

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // flop path, then every slot buffer depth on macros
  fer_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(37)
  ) u_flops (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  fer_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(590)
  ) u_depth_64 (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  fer_ram_1r1w_check #(
      .DEPTH(128),
      .WIDTH(590)
  ) u_depth_128 (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  fer_ram_1r1w_check #(
      .DEPTH(192),
      .WIDTH(590)
  ) u_depth_192 (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  fer_ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(590)
  ) u_depth_256 (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  initial begin
    int total_errors;
    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&done);
    total_errors = 0;
    for (int i = 0; i < Duts; i++) begin
      total_errors += errors[i];
      if (checks[i] < MinChecks) begin
        total_errors++;
        $error("instance %0d made only %0d checks", i, checks[i]);
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total_errors);
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
