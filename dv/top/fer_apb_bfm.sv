module fer_apb_bfm #(
    parameter int AddrBits = 12,
    parameter int DataBits = 32,
    parameter int TimeoutCycles = 64
) (
    input logic clk,

    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [  AddrBits-1:0] paddr,
    output logic [  DataBits-1:0] pwdata,
    output logic [DataBits/8-1:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [  DataBits-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  int errors;
  int transfers;
  int last_wait;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    errors = 0;
    transfers = 0;
    last_wait = 0;
  end

  // Setup starts at a falling edge, access at the next rising edge, and the
  // response is sampled at the falling edge inside the access phase. The bus
  // is idled at the ending rising edge and the task returns at the falling
  // edge after it, so no pin gets two nonblocking assignments in one time step
  // (Verilator commits those in source order, not in execution order).
  task automatic transfer(input bit write, input logic [AddrBits-1:0] addr,
                          input logic [DataBits-1:0] data, input logic [DataBits/8-1:0] strb,
                          input logic [2:0] prot, output logic [DataBits-1:0] read_data,
                          output logic error);
    int   waited;
    logic ready;
    if (clk !== 1'b0) @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : '0;
    pstrb <= write ? strb : '0;
    pprot <= prot;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;

    do begin
      @(negedge clk);
      ready = pready;
      read_data = prdata;
      error = pslverr;
      @(posedge clk);
      waited++;
      if (waited > TimeoutCycles) begin
        $error("apb: no pready within %0d cycles at %03h", TimeoutCycles, addr);
        errors++;
        break;
      end
    end while (ready !== 1'b1);
    last_wait = waited - 1;
    transfers++;
    psel <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
  endtask

  task automatic write(input logic [AddrBits-1:0] addr, input logic [DataBits-1:0] data,
                       input logic [DataBits/8-1:0] strb = '1, input logic [2:0] prot = 3'b000,
                       input bit expect_error = 1'b0);
    logic [DataBits-1:0] unused;
    logic error;
    transfer(1'b1, addr, data, strb, prot, unused, error);
    if (error !== expect_error) begin
      $error("apb: write %03h pslverr %b, expected %b", addr, error, expect_error);
      errors++;
    end
  endtask

  task automatic read(input logic [AddrBits-1:0] addr, output logic [DataBits-1:0] data,
                      input logic [2:0] prot = 3'b000, input bit expect_error = 1'b0);
    logic error;
    transfer(1'b0, addr, '0, '0, prot, data, error);
    if (error !== expect_error) begin
      $error("apb: read %03h pslverr %b, expected %b", addr, error, expect_error);
      errors++;
    end
    if (!error && $isunknown(data)) begin
      $error("apb: read %03h returned unknown bits %h", addr, data);
      errors++;
    end
  endtask

  task automatic read_check(input logic [AddrBits-1:0] addr, input logic [DataBits-1:0] expected,
                            input logic [DataBits-1:0] mask = '1, input logic [2:0] prot = 3'b000);
    logic [DataBits-1:0] data;
    read(addr, data, prot);
    if ((data & mask) !== (expected & mask)) begin
      $error("apb: read %03h gave %h, expected %h under mask %h", addr, data, expected, mask);
      errors++;
    end
  endtask

endmodule
