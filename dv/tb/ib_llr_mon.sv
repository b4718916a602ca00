// =============================================================================
// ib_llr_mon.sv : LLR stream monitor and file writer
// =============================================================================

module ib_llr_mon
  import ib_pkg::*;
#(
  parameter int SYMBOLS   = S,
  parameter int WORD_BITS = NPOL * SYMBOLS * 4 * W_LLR
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_tvalid,
  input logic [WORD_BITS-1:0] i_tdata
);

  logic   [WORD_BITS-1:0] words             [$];
  longint                 word_cycles       [$];
  longint                 cycle = 0;
  int                     fd = 0;
  int                     count = 0;
  int                     unknown_words = 0;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (i_rst_n !== 1'b1) begin
      // Outputs are free while the DUT is in reset
    end else if (i_tvalid === 1'b1) begin
      if ($isunknown(i_tdata)) begin
        unknown_words++;
        $error("llr_mon: unknown bits in word %0d", count);
      end
      words.push_back(i_tdata);
      word_cycles.push_back(cycle);
      if (fd != 0) $fdisplay(fd, "%h", i_tdata);
      count++;
    end else if (i_tvalid !== 1'b0) begin
      $error("llr_mon: tvalid is %b", i_tvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  task automatic open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "llr_mon: cannot write %s", path);
  endtask

  task automatic close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endtask

  task automatic clear();
    words.delete();
    word_cycles.delete();
    count = 0;
  endtask

  task automatic wait_words(int n);
    while (count < n) @(posedge i_clk);
  endtask

  // LLR b of symbol s of polarization p in a captured word
  function automatic logic signed [W_LLR-1:0] llr(int index, int p, int s, int b);
    return words[index][W_LLR*(4*(SYMBOLS*p+s)+b)+:W_LLR];
  endfunction

endmodule
