// Behavioural model of the IHP SG13G2 single-port SRAM macros with bit mask and BIST port.
module srg_sram_1p_model #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 32
) (
    input  logic              A_CLK,
    input  logic              A_MEN,
    input  logic              A_WEN,
    input  logic              A_REN,
    input  logic [ADDR_W-1:0] A_ADDR,
    input  logic [DATA_W-1:0] A_DIN,
    input  logic              A_DLY,
    output logic [DATA_W-1:0] A_DOUT,
    input  logic [DATA_W-1:0] A_BM,
    input  logic              A_BIST_CLK,
    input  logic              A_BIST_EN,
    input  logic              A_BIST_MEN,
    input  logic              A_BIST_WEN,
    input  logic              A_BIST_REN,
    input  logic [ADDR_W-1:0] A_BIST_ADDR,
    input  logic [DATA_W-1:0] A_BIST_DIN,
    input  logic [DATA_W-1:0] A_BIST_BM
);

  localparam int unsigned WORDS = 2 ** ADDR_W;

  logic [DATA_W-1:0] memory [WORDS];
  logic [DATA_W-1:0] dout_q;
  logic [DATA_W-1:0] merged;
  logic              access;

  // The functional port is dead while BIST_EN is high.
  assign access = A_MEN && !A_BIST_EN;
  assign merged = (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);

  // ACCESS
  // Write-through: with WEN and REN both high, DOUT shows the merged word.
  always_ff @(posedge A_CLK) begin
    if (access && A_WEN) begin
      memory[A_ADDR] <= merged;
      if (A_REN) begin
        dout_q <= merged;
      end
    end else if (access && A_REN) begin
      dout_q <= memory[A_ADDR];
    end
  end

  assign A_DOUT = dout_q;

  // ASSERTIONS
  // Pins that must be tied in functional use.
  dly_tied_high :
  assert property (@(posedge A_CLK) A_MEN |-> A_DLY === 1'b1)
  else $error("A_DLY must be tied to 1");

  bist_tied_off :
  assert property (@(posedge A_CLK) A_MEN |-> A_BIST_EN === 1'b0 && A_BIST_MEN === 1'b0)
  else $error("BIST port is active during a functional access");

  controls_known :
  assert property (@(posedge A_CLK) A_MEN |-> !$isunknown({A_WEN, A_REN, A_ADDR}))
  else $error("unknown control or address with A_MEN high");

  mask_known :
  assert property (@(posedge A_CLK) A_MEN && A_WEN |-> !$isunknown(A_BM))
  else $error("unknown bit mask on a write");

  // The BIST port has its own clock; no flop of this model runs on it.
  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM};

endmodule
