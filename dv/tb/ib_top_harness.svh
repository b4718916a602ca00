// =============================================================================
// ib_top_harness.svh : top-level testbench body, DUT and common commands
// =============================================================================

// Included in the body of each top-level testbench module, which declares
// TB_NAME (the prefix of its messages), WATCHDOG_CYCLES and RESET_CHECKS first.
// With RESET_CHECKS set, the outputs must stay quiet during the chip reset and
// an ID read is held across it.

import ib_pkg::*;
import ib_regs_pkg::*;

localparam int ADC_BITS = NLANE * P * W_ADC;
localparam int LLR_BITS = NPOL * S * 4 * W_LLR;

// -----------------------------------------------------------------------------
// Clock, reset and DUT
// -----------------------------------------------------------------------------
logic                clk = 1'b0;
logic                rst_n = 1'b0;
logic                adc_valid;
logic [ADC_BITS-1:0] adc;
logic                psel;
logic                penable;
logic                pwrite;
logic [      AW-1:0] paddr;
logic [        31:0] pwdata;
logic [         3:0] pstrb;
logic [         2:0] pprot;
logic [        31:0] prdata;
logic                pready;
logic                pslverr;
logic                llr_valid;
logic [LLR_BITS-1:0] llr_data;
logic                irq;

always #1.5625 clk = ~clk;

ib_rxeq_top u_dut (
  .i_clk       (clk),
  .i_rst_n     (rst_n),
  .i_adc_valid (adc_valid),
  .i_adc_xi    (adc[0*P*W_ADC+:P*W_ADC]),
  .i_adc_xq    (adc[1*P*W_ADC+:P*W_ADC]),
  .i_adc_yi    (adc[2*P*W_ADC+:P*W_ADC]),
  .i_adc_yq    (adc[3*P*W_ADC+:P*W_ADC]),
  .i_psel      (psel),
  .i_penable   (penable),
  .i_pwrite    (pwrite),
  .i_paddr     (paddr),
  .i_pwdata    (pwdata),
  .i_pstrb     (pstrb),
  .i_pprot     (pprot),
  .o_prdata    (prdata),
  .o_pready    (pready),
  .o_pslverr   (pslverr),
  .o_llr_tvalid(llr_valid),
  .o_llr_tdata (llr_data),
  .o_irq       (irq)
);

// -----------------------------------------------------------------------------
// Stimulus and monitors
// -----------------------------------------------------------------------------
ib_adc_src u_adc (
  .i_clk  (clk),
  .o_valid(adc_valid),
  .o_adc  (adc)
);

ib_apb_bfm #(
  .AW(AW)
) u_apb (
  .i_clk    (clk),
  .i_rst_n  (rst_n),
  .o_psel   (psel),
  .o_penable(penable),
  .o_pwrite (pwrite),
  .o_paddr  (paddr),
  .o_pwdata (pwdata),
  .o_pstrb  (pstrb),
  .o_pprot  (pprot),
  .i_prdata (prdata),
  .i_pready (pready),
  .i_pslverr(pslverr)
);

ib_llr_mon u_mon (
  .i_clk   (clk),
  .i_rst_n (rst_n),
  .i_tvalid(llr_valid),
  .i_tdata (llr_data)
);

ib_watchdog #(
  .IDLE_CYCLES (20000),
  .TOTAL_CYCLES(WATCHDOG_CYCLES)
) u_watchdog (
  .i_clk     (clk),
  .i_progress(adc_valid | llr_valid | psel)
);

// -----------------------------------------------------------------------------
// Bookkeeping
// -----------------------------------------------------------------------------
string  builddir;
int     checks = 0;
int     errors = 0;
longint cycle = 0;
longint last_llr_cycle = 0;

function automatic void check(bit ok, string what);
  checks++;
  if (!ok) begin
    errors++;
    $error("%s: %s", TB_NAME, what);
  end
endfunction

// A check with an id, whose failures print as CHECK-FAIL lines (Tests,
// section 3)
function automatic void check_id(bit ok, string id, string what);
  checks++;
  if (!ok) begin
    errors++;
    $error("CHECK-FAIL %s: %s", id, what);
  end
endfunction

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (llr_valid === 1'b1) last_llr_cycle <= cycle;
end

// Control outputs known, and quiet while the chip reset is held
always @(negedge clk) begin
  if (!rst_n) begin
    if (RESET_CHECKS) begin
      checks++;
      if (llr_valid !== 1'b0 || irq !== 1'b0) begin
        errors++;
        $error("%s: tvalid %b irq %b during the chip reset", TB_NAME, llr_valid, irq);
      end
    end
  end else if ($isunknown({llr_valid, irq, pready})) begin
    errors++;
    $error("%s: unknown control output tvalid %b irq %b pready %b", TB_NAME, llr_valid, irq,
           pready);
  end
end

function automatic string path(string name);
  return {builddir, "/", name};
endfunction

function automatic int open_read(string name);
  int fd = $fopen(path(name), "r");
  if (fd == 0) $fatal(1, "%s: cannot open %s", TB_NAME, path(name));
  return fd;
endfunction

function automatic logic signed [W_LLR-1:0] llr_of(int index, int p, int s, int b);
  return u_mon.llr(index, p, s, b);
endfunction

// -----------------------------------------------------------------------------
// Common commands
// -----------------------------------------------------------------------------
task automatic chip_reset(int cycles);
  logic [31:0] rdata;
  bit          slverr;
  int          held;
  @(posedge clk);
  rst_n <= 1'b0;
  if (RESET_CHECKS) begin
    fork
      begin
        repeat (cycles) @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        @(posedge clk);
        u_apb.transfer_across_reset(1'b0, A_ID, '0, rdata, slverr, held);
        check(!slverr && rdata == 32'h4942_5251, $sformatf(
              "ID read held across the chip reset: 0x%08h error %0d", rdata, slverr));
      end
    join
  end else begin
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  end
endtask

task automatic load_registers(string name);
  int          fd = open_read(name);
  int          addr;
  int unsigned data;
  while ($fscanf(fd, "%h %h\n", addr, data) == 2) u_apb.write(AW'(addr), data);
  $fclose(fd);
endtask

task automatic set_gaps(int mode, int a, int b);
  case (mode)
    0:       u_adc.set_gaps_none();
    1:       u_adc.set_gaps_periodic(a, b);
    2:       u_adc.set_gaps_random(a, b);
    3:       u_adc.set_gaps_burst(a, b);
    default: $fatal(1, "%s: gap mode %0d", TB_NAME, mode);
  endcase
endtask

task automatic flush(int quiet);
  longint start = cycle;
  while (cycle - ((last_llr_cycle > start) ? last_llr_cycle : start) < quiet) @(posedge clk);
endtask

// Script commands that every top-level testbench reads alike: rst, load,
// prog, w, r, gap, waitdone and wait. Returns 0 for any other command.
task automatic run_common(int fd, string command, output bit handled);
  string name;
  int    a;
  int    b;
  int    c;
  handled = 1'b1;
  case (command)
    "rst": begin
      void'($fscanf(fd, "%d\n", a));
      chip_reset(a);
    end
    "load": begin
      void'($fscanf(fd, "%s\n", name));
      u_adc.load(path(name));
    end
    "prog": begin
      void'($fscanf(fd, "%s\n", name));
      load_registers(name);
    end
    "w": begin
      void'($fscanf(fd, "%h %h\n", a, b));
      u_apb.write(AW'(a), b);
    end
    "r": begin
      void'($fscanf(fd, "%h %h %h\n", a, b, c));
      u_apb.read_check(AW'(a), b, "", c);
    end
    "gap": begin
      void'($fscanf(fd, "%d %d %d\n", a, b, c));
      set_gaps(a, b, c);
    end
    "waitdone": begin
      while (u_adc.busy) @(posedge clk);
    end
    "wait": begin
      void'($fscanf(fd, "%d\n", a));
      repeat (a) @(posedge clk);
    end
    default: handled = 1'b0;
  endcase
endtask
