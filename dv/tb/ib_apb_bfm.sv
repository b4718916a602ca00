// =============================================================================
// ib_apb_bfm.sv : APB4 requester bus-functional model
// =============================================================================

// Requests change SKEW after a rising edge and responses are sampled on the
// falling edge, so no sample races the completer's flops. Calls that follow
// each other without an idle() in between give back-to-back transfers, with
// the next setup phase in the clock after the previous access phase.
module ib_apb_bfm #(
  parameter int  AW        = 12,
  parameter int  MAX_WAITS = 1000,
  parameter real SKEW      = 0.4
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  output logic          o_psel,
  output logic          o_penable,
  output logic          o_pwrite,
  output logic [AW-1:0] o_paddr,
  output logic [  31:0] o_pwdata,
  output logic [   3:0] o_pstrb,
  output logic [   2:0] o_pprot,
  input  logic [  31:0] i_prdata,
  input  logic          i_pready,
  input  logic          i_pslverr
);

  int checks = 0;
  int errors = 0;
  int waits = 0;  // wait states seen in the last transfer
  bit quiet = 1'b0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("apb: %s", what);
    end
  endfunction

  // The completer never answers while it is held in reset
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      checks++;
      if (i_pready) begin
        errors++;
        $error("apb: PREADY high while reset is asserted");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------
  task automatic idle(int cycles = 1);
    repeat (cycles) @(posedge i_clk);
  endtask

  // Wait for a rising edge of a selected clock and step off it
  task automatic next_edge();
    @(posedge i_clk);
    #(SKEW);
  endtask

  // One transfer, returning read data and the error response
  task automatic transfer(input bit write, input logic [AW-1:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    #(SKEW);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? data : $urandom();
    o_pstrb   = write ? strb : 4'b0000;
    o_pprot   = 3'($urandom());
    next_edge();
    o_penable = 1'b1;
    waits     = 0;
    @(negedge i_clk);
    while (!i_pready) begin
      waits++;
      if (waits > MAX_WAITS) $fatal(1, "apb: no PREADY after %0d clocks", MAX_WAITS);
      @(negedge i_clk);
    end
    rdata  = i_prdata;
    slverr = i_pslverr;
    next_edge();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
  endtask

  task automatic write(logic [AW-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          slverr;
    transfer(1'b1, addr, data, strb, rdata, slverr);
    check(!slverr, $sformatf("write 0x%03h = 0x%08h strobe %b answered PSLVERR", addr, data, strb));
  endtask

  task automatic read(logic [AW-1:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, '0, '0, data, slverr);
    check(!slverr, $sformatf("read 0x%03h answered PSLVERR", addr));
  endtask

  task automatic read_check(logic [AW-1:0] addr, logic [31:0] expected, string what = "",
                            logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    check((data & mask) === (expected & mask), $sformatf(
          "read 0x%03h %s: got 0x%08h, expected 0x%08h (mask 0x%08h)",
          addr,
          what,
          data,
          expected,
          mask
          ));
  endtask

  // Error variants
  task automatic write_error(logic [AW-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                             string what = "");
    logic [31:0] rdata;
    bit          slverr;
    transfer(1'b1, addr, data, strb, rdata, slverr);
    check(slverr, $sformatf("write 0x%03h = 0x%08h %s: expected PSLVERR", addr, data, what));
  endtask

  task automatic read_error(logic [AW-1:0] addr, string what = "");
    logic [31:0] rdata;
    bit          slverr;
    transfer(1'b0, addr, '0, '0, rdata, slverr);
    check(slverr, $sformatf("read 0x%03h %s: expected PSLVERR", addr, what));
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Starts a transfer while reset is held and checks that it completes only
  // once reset is released, with no response in between.
  task automatic transfer_across_reset(input bit write, input logic [AW-1:0] addr,
                                       input logic [31:0] data, output logic [31:0] rdata,
                                       output bit slverr, output int held);
    check(!i_rst_n, "transfer_across_reset called outside reset");
    transfer(write, addr, data, 4'hF, rdata, slverr);
    held = waits;
    check(held > 0, "transfer started in reset completed with no wait state");
  endtask

endmodule
